// Speculative switch allocator, input first, in two registered stages.
// Speculative switch allocator, input first, in two registered stages.
// Each input registers one pick (cj_sa_input_pick), which already owns a credit.
// In the next cycle each row of four inputs grants every output to at most one of
// its inputs, non-speculative first, then by rank and round robin, and only with a
// column slot and a bank the input port can read. A speculative grant stands only
// when VC allocation granted the same head in the cycle before, which arrives here
// as the registered VC grant.
module cj_switch_alloc #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned NumRows = NumPorts / Cfg.subswitch
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  cj_pkg::vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] cand_i,
    input  logic                [NumPorts-1:0]               avoid_valid_i,
    input  logic                [NumPorts-1:0]               avoid_bank_i,
    input  logic                [NumPorts-1:0][  NumVcs-1:0] can_send_i,
    input  logic                [ NumRows-1:0][NumPorts-1:0] col_free_i,
    input  logic                [NumPorts-1:0][  NumVcs-1:0] held_i,
    input  cj_pkg::in_grant_t   [NumPorts-1:0]               va_offer_i,
    input  cj_pkg::in_grant_t   [NumPorts-1:0]               va_grant_i,
    output cj_pkg::in_grant_t   [NumPorts-1:0]               sa_grant_o,
    output cj_pkg::xbar_grant_t [ NumRows-1:0][NumPorts-1:0] xbar_grant_o,
    output logic                [NumPorts-1:0][  NumVcs-1:0] draw_o,
    output logic                [NumPorts-1:0][  NumVcs-1:0] release_o,
    input  logic                [NumPorts-1:0]               slice_clk_i,
    output logic                [NumPorts-1:0]               slice_active_o
);

  import cj_pkg::*;

  localparam int unsigned Subswitch = Cfg.subswitch;
  localparam int unsigned PortIndexWidth = $clog2(NumPorts);
  localparam int unsigned OffsetWidth = $bits(xbar_grant_t) - 1;

  logic [NumPorts-1:0]                pick_valid;
  logic [NumPorts-1:0]                pick_spec;
  logic [NumPorts-1:0][  VcWidth-1:0] pick_vc;
  logic [NumPorts-1:0][PortWidth-1:0] pick_port;
  logic [NumPorts-1:0][  VcWidth-1:0] pick_out_vc;
  logic [NumPorts-1:0][RankWidth-1:0] pick_rank;
  logic [NumPorts-1:0]                front_valid;
  logic [NumPorts-1:0]                front_head;
  logic [NumPorts-1:0]                front_tail;
  logic [NumPorts-1:0]                front_allocated;
  logic [NumPorts-1:0]                front_bank;
  logic [NumPorts-1:0]                eligible;
  logic [NumPorts-1:0]                avoided;
  logic [NumPorts-1:0]                request;
  logic [NumPorts-1:0]                granted;

  // Input pick and request check
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    localparam int unsigned Row = i / Subswitch;

    logic flit_ok;
    logic target_ok;

    cj_sa_input_pick #(
        .Cfg(Cfg)
    ) u_pick (
        .clk_i            (slice_clk_i[i]),
        .rst_ni           (rst_ni),
        .cand_i           (cand_i[i]),
        .avoid_valid_i    (avoid_valid_i[i]),
        .avoid_bank_i     (avoid_bank_i[i]),
        .can_send_i       (can_send_i),
        .col_free_i       (col_free_i[Row]),
        .offer_i          (va_offer_i[i]),
        .grant_i          (sa_grant_o[i]),
        .pick_valid_o     (pick_valid[i]),
        .pick_spec_o      (pick_spec[i]),
        .pick_vc_o        (pick_vc[i]),
        .pick_port_o      (pick_port[i]),
        .pick_out_vc_o    (pick_out_vc[i]),
        .pick_rank_o      (pick_rank[i]),
        .front_valid_o    (front_valid[i]),
        .front_head_o     (front_head[i]),
        .front_tail_o     (front_tail[i]),
        .front_allocated_o(front_allocated[i]),
        .front_bank_o     (front_bank[i])
    );

    assign target_ok = 32'(pick_port[i]) < NumPorts && 32'(pick_out_vc[i]) < NumVcs;

    // The credit and, for a speculative head, a free output VC were checked at the pick.
    // The front flags are those of the pick, so a speculative head still shows as not
    // allocated here, and the registered VC grant confirms it at the final grant.
    always_comb begin
      if (pick_spec[i]) begin
        flit_ok = front_valid[i] && front_head[i] && !front_allocated[i];
      end else begin
        flit_ok = front_valid[i] && front_allocated[i];
      end
    end

    assign eligible[i] = pick_valid[i] && flit_ok && target_ok;
    assign avoided[i]  = avoid_valid_i[i] && avoid_bank_i[i] == front_bank[i];
    assign request[i]  = eligible[i] && !avoided[i];
  end

  // Output pick per row and output
  logic [NumRows-1:0][NumPorts-1:0][Subswitch-1:0] final_grant;

  for (genvar r = 0; r < NumRows; r++) begin : g_row
    logic [Subswitch-1:0][  RankWidth:0] key;
    logic [Subswitch-1:0][Subswitch-1:0] beats;

    for (genvar k = 0; k < Subswitch; k++) begin : g_member
      assign key[k] = {!pick_spec[r*Subswitch+k], pick_rank[r*Subswitch+k]};
    end

    // Keys come from the pick registers
    for (genvar k = 0; k < Subswitch; k++) begin : g_beats
      for (genvar j = 0; j < Subswitch; j++) begin : g_other
        assign beats[k][j] = key[j] > key[k];
      end
    end

    // Every member asks for one output only, so we settle the row per member. Member j
    // blocks k when it asks for the same output and goes ahead on a larger key, or on an
    // equal key when it comes first in that output's round-robin order. The blockers come
    // from registers, and only the late bank checks are applied to them.
    logic [ NumPorts-1:0][Subswitch-1:0] turn;
    logic [Subswitch-1:0]                winner;
    logic [Subswitch-1:0]                row_avoided;

    for (genvar k = 0; k < Subswitch; k++) begin : g_winner
      localparam int unsigned Input = r * Subswitch + k;

      logic [Subswitch-1:0] first;
      // Kept as nets of their own, so that abc does not fold the late bank checks into the
      // blocker logic
      (* keep *) logic [Subswitch-1:0] blockers;

      assign first = turn[pick_port[Input][PortIndexWidth-1:0]];
      assign row_avoided[k] = avoided[Input];

      for (genvar j = 0; j < Subswitch; j++) begin : g_other
        localparam int unsigned Other = r * Subswitch + j;

        if (j == k) begin : g_self
          assign blockers[j] = 1'b0;
        end else begin : g_pair
          logic turn_first;
          assign turn_first = (first[j] && !first[k]) || (first[j] == first[k] && j < k);
          assign blockers[j] = eligible[Other] && pick_port[Other] == pick_port[Input]
              && (beats[k][j] || (key[j] == key[k] && turn_first));
        end
      end

      assign winner[k] = request[Input] && (blockers & ~row_avoided) == '0;
    end

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      logic [  Subswitch-1:0] row_request;
      logic [  Subswitch-1:0] row_grant;
      logic [  Subswitch-1:0] first_q;
      logic [OffsetWidth-1:0] row_index;

      assign turn[o] = first_q;

      for (genvar k = 0; k < Subswitch; k++) begin : g_member
        localparam int unsigned Input = r * Subswitch + k;

        assign row_request[k] = request[Input] && pick_port[Input] == PortWidth'(o);
        assign row_grant[k] = winner[k] && pick_port[Input] == PortWidth'(o) && col_free_i[r][o] && !avoided[Input];
        assign final_grant[r][o][k] = row_grant[k]
            && (!pick_spec[Input] || (va_grant_i[Input].valid && va_grant_i[Input].vc == pick_vc[Input]));
      end

      // Round-robin position, the bits at and above it set. A grant to the top member
      // clears them all, which orders the members as all ones would.
      always_ff @(posedge slice_clk_i[o] or negedge rst_ni) begin
        if (!rst_ni) begin
          first_q <= '1;
        end else if (final_grant[r][o] != '0) begin
          first_q <= ~((row_grant << 1) - 1'b1);
        end
      end

      always_comb begin
        row_index = '0;
        for (int k = 0; k < Subswitch; k++) begin
          if (row_grant[k]) begin
            row_index = row_index | OffsetWidth'(k);
          end
        end
      end

      assign xbar_grant_o[r][o].valid  = final_grant[r][o] != '0;
      assign xbar_grant_o[r][o].offset = row_index;
    end
  end

  // Grants to inputs
  for (genvar i = 0; i < NumPorts; i++) begin : g_grant
    localparam int unsigned Row = i / Subswitch;
    localparam int unsigned Member = i % Subswitch;

    logic [NumPorts-1:0] by_output;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign by_output[o] = final_grant[Row][o][Member];
    end

    assign granted[i] = by_output != '0;
    assign sa_grant_o[i].valid = granted[i];
    assign sa_grant_o[i].vc = pick_vc[i];
  end

  // Slice p is input p's pick and the row picks of output p
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice
    logic [  NumVcs-1:0] cand_valid;
    logic [NumPorts-1:0] names_output;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign cand_valid[v] = cand_i[p][v].valid;
    end

    for (genvar i = 0; i < NumPorts; i++) begin : g_input
      assign names_output[i] = eligible[i] && pick_port[i] == PortWidth'(p);
    end

    assign slice_active_o[p] = cand_valid != '0 || pick_valid[p] || names_output != '0;
  end

  // Credit draws and released output VCs. An input is granted only the output it picked, so the
  // final grant of its row and output stands for granted and the port compare. Taking it directly
  // keeps the OR over all outputs off the draw path.
  for (genvar o = 0; o < NumPorts; o++) begin : g_draw
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      logic [NumPorts-1:0] sends;
      logic [NumPorts-1:0] ends;

      for (genvar i = 0; i < NumPorts; i++) begin : g_input
        assign sends[i] = final_grant[i/Subswitch][o][i%Subswitch] && pick_out_vc[i] == VcWidth'(v);
        assign ends[i]  = sends[i] && front_tail[i];
      end

      assign draw_o[o][v] = sends != '0;
      assign release_o[o][v] = ends != '0;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // An allocated VC whose front flit has a credit, a column slot and a
  // readable bank in every cycle is granted within this many cycles. It covers
  // the urgency wait, the urgent VCs ahead of it in its input, and its turn in
  // the row.
  localparam int unsigned LivenessCycles = 64;

  for (genvar r = 0; r < NumRows; r++) begin : g_check_row
    for (genvar o = 0; o < NumPorts; o++) begin : g_check_output
      a_one_grant_per_row_output :
      assert property ($onehot0(final_grant[r][o]));
      a_column_free :
      assert property (xbar_grant_o[r][o].valid |-> col_free_i[r][o]);

      for (genvar k = 0; k < Subswitch; k++) begin : g_check_member
        a_row_grant_oldest :
        assert property (g_row[r].g_output[o].row_grant[k] |-> g_row[r].g_output[o].row_request[k]
            && (g_row[r].g_output[o].row_request & g_row[r].beats[k]) == '0);
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_check_draw
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_one_draw_per_vc :
      assert property ($onehot0(g_draw[o].g_vc[v].sends));
      a_draw_needs_credit :
      assert property (draw_o[o][v] |-> $past(can_send_i[o][v]));

      for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
        a_draw_matches_grant :
        assert property (g_draw[o].g_vc[v].sends[i] == (granted[i] && pick_port[i] == PortWidth'(o)
            && pick_out_vc[i] == VcWidth'(v)));
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
    localparam int unsigned Row = i / Subswitch;

    a_grant_implies_request :
    assert property (granted[i] |-> request[i]);

    // The front the pick predicted is the one the input port shows now
    /* verilator lint_off UNUSEDSIGNAL */  // second flit fields are not compared
    vc_cand_t front;
    /* verilator lint_on UNUSEDSIGNAL */

    assign front = cand_i[i][pick_vc[i]];

    a_front_predicted :
    assert property (request[i] |-> front.valid && front.head == front_head[i] && front.tail == front_tail[i]
        && front.bank == front_bank[i]);
    a_front_allocated :
    assert property (request[i] && !pick_spec[i] |-> front.allocated);
    a_spec_confirmed :
    assert property (granted[i] && pick_spec[i] |-> front.head && front.allocated);
    a_grant_needs_column :
    assert property (granted[i] |-> col_free_i[Row][pick_port[i][PortIndexWidth-1:0]]);
    a_spec_output_held :
    assert property (granted[i] && pick_spec[i] |-> held_i[pick_port[i][PortIndexWidth-1:0]][pick_out_vc[i]]);
    a_avoided_bank :
    assert property (granted[i] && avoid_valid_i[i] |-> front_bank[i] != avoid_bank_i[i]);
    a_spec_needs_va :
    assert property (granted[i] && pick_spec[i] |-> va_grant_i[i].valid && va_grant_i[i].vc == pick_vc[i]);
    a_nonspec_holds_vc :
    assert property (granted[i] && !pick_spec[i] |-> held_i[pick_port[i][PortIndexWidth-1:0]][pick_out_vc[i]]);

    for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
      /* verilator lint_off UNUSEDSIGNAL */  // the check needs only the target and bank of the front flit
      vc_cand_t       cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic           ready;
      logic     [7:0] starved_q;

      assign cand = cand_i[i][v];
      assign ready = cand.valid && cand.allocated && 32'(cand.port) < NumPorts
          && can_send_i[cand.port[PortIndexWidth-1:0]][cand.out_vc]
          && col_free_i[Row][cand.port[PortIndexWidth-1:0]]
          && !(avoid_valid_i[i] && avoid_bank_i[i] == cand.bank);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          starved_q <= '0;
        end else if (!ready || (granted[i] && pick_vc[i] == VcWidth'(v))) begin
          starved_q <= '0;
        end else if (starved_q != '1) begin
          starved_q <= starved_q + 1'b1;
        end
      end

      a_liveness :
      assert property (starved_q < 8'(LivenessCycles));
    end
  end
`endif

endmodule
