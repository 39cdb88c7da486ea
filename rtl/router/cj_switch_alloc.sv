// Speculative switch allocator for cut-through packets, in two registered stages.
// An input that is sending a packet gets its next flit through as soon as the flit is
// there, on the (row, output) path its head took, and that path stays closed to other
// heads until the tail has gone. Otherwise each input registers one head pick
// (cj_sa_input_pick), and in the next cycle each row of four inputs gives every free
// path to one head, non-speculative first, then by rank and round robin. A speculative
// head goes only when VC allocation granted it in the cycle before.
module cj_switch_alloc #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned NumRows = NumPorts / Cfg.subswitch
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  cj_pkg::vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] cand_i,
    input  cj_pkg::vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] next_i,
    input  cj_pkg::send_t       [NumPorts-1:0]               send_i,
    input  logic                [NumPorts-1:0]               avoid_valid_i,
    input  logic                [NumPorts-1:0]               avoid_bank_i,
    input  logic                [ NumRows-1:0][NumPorts-1:0] col_free_i,
    input  cj_pkg::in_grant_t   [NumPorts-1:0]               va_offer_i,
    input  cj_pkg::in_grant_t   [NumPorts-1:0]               va_grant_i,
    output cj_pkg::in_grant_t   [NumPorts-1:0]               sa_grant_o,
    output cj_pkg::xbar_grant_t [ NumRows-1:0][NumPorts-1:0] xbar_grant_o,
    input  logic                [NumPorts-1:0]               slice_clk_i,
    output logic                [NumPorts-1:0]               slice_active_o
);

  import cj_pkg::*;

  localparam int unsigned Subswitch = Cfg.subswitch;
  localparam int unsigned PortIndexWidth = $clog2(NumPorts);
  localparam int unsigned OffsetWidth = $clog2(Subswitch);
  localparam int unsigned LengthWidth = 2;

  logic [NumPorts-1:0]                  pick_valid;
  logic [NumPorts-1:0]                  pick_spec;
  logic [NumPorts-1:0][    VcWidth-1:0] pick_vc;
  logic [NumPorts-1:0][  PortWidth-1:0] pick_port;
  logic [NumPorts-1:0][LengthWidth-1:0] pick_length;
  logic [NumPorts-1:0][  RankWidth-1:0] pick_rank;
  logic [NumPorts-1:0]                  pick_bank;
  logic [NumPorts-1:0]                  eligible;
  logic [NumPorts-1:0]                  avoided;
  logic [NumPorts-1:0]                  request;
  logic [NumPorts-1:0]                  head_grant;
  logic [NumPorts-1:0]                  body_grant;
  logic [NumPorts-1:0][   NumPorts-1:0] route;
  logic [NumPorts-1:0][   NumPorts-1:0] holding;
  logic [NumPorts-1:0][   NumPorts-1:0] keeps;

  // Packet in progress per input
  for (genvar i = 0; i < NumPorts; i++) begin : g_send
    logic [PortWidth-1:0] route_q;
    logic                 body_avoided;
    logic                 tail_ready;

    // The output of the packet is kept from its head grant, which is the only time the
    // input port and this unit agree on it without a lookup
    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        route_q <= '0;
      end else if (head_grant[i]) begin
        route_q <= pick_port[i];
      end
    end

    assign body_avoided  = avoid_valid_i[i] && avoid_bank_i[i] == send_i[i].flit_bank;
    assign body_grant[i] = send_i[i].active && send_i[i].flit_valid && !body_avoided;

    // The path hint for the picks assumes a tail that is present leaves now. Its bank check
    // comes from the receive pins and would reach the pick registers too late. When the tail
    // is held back after all, the final grant sees the lock and the pick behind it loses once.
    assign tail_ready    = send_i[i].active && send_i[i].flit_valid && send_i[i].flit_tail;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign route[i][o]   = route_q == PortWidth'(o);
      assign holding[i][o] = send_i[i].active && route[i][o];
      assign keeps[i][o]   = holding[i][o] && !tail_ready;
    end
  end

  // Paths held now, and paths still held in the next cycle by the packets in progress
  logic [NumRows-1:0][NumPorts-1:0] locked;
  logic [NumRows-1:0][NumPorts-1:0] path_open;

  for (genvar r = 0; r < NumRows; r++) begin : g_lock
    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      logic [Subswitch-1:0] member_holds;
      logic [Subswitch-1:0] member_keeps;

      for (genvar k = 0; k < Subswitch; k++) begin : g_member
        assign member_holds[k] = holding[r*Subswitch+k][o];
        assign member_keeps[k] = keeps[r*Subswitch+k][o];
      end

      // A head granted this cycle also closes its path for the next one, but that grant
      // is too late for the pick, so a pick behind it loses once and then sees the lock
      assign locked[r][o]    = member_holds != '0;
      assign path_open[r][o] = col_free_i[r][o] && member_keeps == '0;
    end
  end

  // Head picks and requests
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    localparam int unsigned Row = i / Subswitch;

    logic target_ok;
    logic confirmed;

    cj_sa_input_pick #(
        .Cfg(Cfg)
    ) u_pick (
        .clk_i        (slice_clk_i[i]),
        .rst_ni       (rst_ni),
        .cand_i       (cand_i[i]),
        .next_i       (next_i[i]),
        .avoid_valid_i(avoid_valid_i[i]),
        .avoid_bank_i (avoid_bank_i[i]),
        .path_open_i  (path_open[Row]),
        .offer_i      (va_offer_i[i]),
        .head_grant_i (head_grant[i]),
        .pick_valid_o (pick_valid[i]),
        .pick_spec_o  (pick_spec[i]),
        .pick_vc_o    (pick_vc[i]),
        .pick_port_o  (pick_port[i]),
        .pick_length_o(pick_length[i]),
        .pick_rank_o  (pick_rank[i]),
        .pick_bank_o  (pick_bank[i])
    );

    assign target_ok   = 32'(pick_port[i]) < NumPorts;
    assign confirmed   = !pick_spec[i] || (va_grant_i[i].valid && va_grant_i[i].vc == pick_vc[i]);

    assign eligible[i] = pick_valid[i] && target_ok && confirmed && !send_i[i].active;
    assign avoided[i]  = avoid_valid_i[i] && avoid_bank_i[i] == pick_bank[i];
    assign request[i]  = eligible[i] && !avoided[i];
  end

  // Head grants per row and output
  logic [NumRows-1:0][NumPorts-1:0][Subswitch-1:0] final_grant;
  logic [NumRows-1:0][NumPorts-1:0][Subswitch-1:0] body_row;

  for (genvar r = 0; r < NumRows; r++) begin : g_row
    logic [Subswitch-1:0][  RankWidth:0] key;
    logic [Subswitch-1:0][Subswitch-1:0] beats;

    for (genvar k = 0; k < Subswitch; k++) begin : g_member
      assign key[k] = {!pick_spec[r*Subswitch+k], pick_rank[r*Subswitch+k]};
    end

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
      (* keep *)logic [Subswitch-1:0] blockers;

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

      // A member asks for one output only, so its grant to the input needs just that path's
      // state, which comes from registers, and the late bank check meets a single AND here.
      // The crossbar's per-output grants below are formed on their own for the same reason.
      logic path_free;

      assign path_free = col_free_i[r][pick_port[Input][PortIndexWidth-1:0]]
          && !locked[r][pick_port[Input][PortIndexWidth-1:0]];
      assign head_grant[Input] = winner[k] && path_free;
    end

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      logic [  Subswitch-1:0] row_request;
      logic [  Subswitch-1:0] first_q;
      logic [OffsetWidth-1:0] head_index;
      logic [OffsetWidth-1:0] body_index;
      logic [LengthWidth-1:0] head_length;

      assign turn[o] = first_q;

      for (genvar k = 0; k < Subswitch; k++) begin : g_member
        localparam int unsigned Input = r * Subswitch + k;

        assign row_request[k] = request[Input] && pick_port[Input] == PortWidth'(o);
        assign final_grant[r][o][k] = winner[k] && pick_port[Input] == PortWidth'(o)
            && col_free_i[r][o] && !locked[r][o];
        assign body_row[r][o][k] = body_grant[Input] && route[Input][o];
      end

      // Round-robin position, the bits at and above it set. A grant to the top member
      // clears them all, which orders the members as all ones would.
      always_ff @(posedge slice_clk_i[o] or negedge rst_ni) begin
        if (!rst_ni) begin
          first_q <= '1;
        end else if (final_grant[r][o] != '0) begin
          first_q <= ~((final_grant[r][o] << 1) - 1'b1);
        end
      end

      always_comb begin
        head_index  = '0;
        body_index  = '0;
        head_length = '0;
        for (int k = 0; k < Subswitch; k++) begin
          if (final_grant[r][o][k]) begin
            head_index  = head_index | OffsetWidth'(k);
            head_length = head_length | pick_length[r*Subswitch+k];
          end
          if (body_row[r][o][k]) begin
            body_index = body_index | OffsetWidth'(k);
          end
        end
      end

      assign xbar_grant_o[r][o].valid  = final_grant[r][o] != '0 || body_row[r][o] != '0;
      assign xbar_grant_o[r][o].head   = final_grant[r][o] != '0;
      assign xbar_grant_o[r][o].length = head_length;
      assign xbar_grant_o[r][o].offset = head_index | body_index;
    end
  end

  // Grants to inputs
  for (genvar i = 0; i < NumPorts; i++) begin : g_grant
    assign sa_grant_o[i].valid = head_grant[i] || body_grant[i];
    assign sa_grant_o[i].vc = send_i[i].active ? send_i[i].vc : pick_vc[i];
  end

  // Slice p is input p's pick and packet route and the row picks of output p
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

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // An allocated head that has had an open path and a readable bank, with its input
  // free, for two cycles in a row (the pick and the grant) is granted within this many
  // such cycles. It covers the urgency wait, the urgent VCs ahead of it in its input,
  // and its turn in the row.
  localparam int unsigned LivenessCycles = 64;

  for (genvar r = 0; r < NumRows; r++) begin : g_check_row
    for (genvar o = 0; o < NumPorts; o++) begin : g_check_output
      a_one_grant_per_path :
      assert property ($onehot0(
          final_grant[r][o] | body_row[r][o]
      ) && !(final_grant[r][o] != '0 && body_row[r][o] != '0));
      a_head_needs_column :
      assert property (final_grant[r][o] != '0 |-> col_free_i[r][o]);
      a_head_not_into_locked_path :
      assert property (final_grant[r][o] != '0 |-> !locked[r][o]);
      a_head_length :
      assert property (final_grant[r][o] != '0 |-> xbar_grant_o[r][o].length != '0);

      for (genvar k = 0; k < Subswitch; k++) begin : g_check_member
        localparam int unsigned Input = r * Subswitch + k;

        a_row_grant_oldest :
        assert property (final_grant[r][o][k] |-> g_row[r].g_output[o].row_request[k]
            && (g_row[r].g_output[o].row_request & g_row[r].beats[k]) == '0);
        a_body_on_own_path :
        assert property (body_row[r][o][k] |-> holding[Input][o]);
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
    localparam int unsigned Row = i / Subswitch;
    localparam int unsigned Member = i % Subswitch;

    logic [NumPorts-1:0] by_output;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign by_output[o] = final_grant[Row][o][Member];
    end

    a_head_grant_matches_path :
    assert property (head_grant[i] == (by_output != '0));

    /* verilator lint_off UNUSEDSIGNAL */  // the pick keeps no out VC or rank to compare
    vc_cand_t picked;
    /* verilator lint_on UNUSEDSIGNAL */
    assign picked = cand_i[i][pick_vc[i]];

    a_one_flit_per_input :
    assert property (!(head_grant[i] && body_grant[i]));
    a_head_implies_request :
    assert property (head_grant[i] |-> request[i]);
    a_head_only_when_idle :
    assert property (head_grant[i] |-> !send_i[i].active);
    a_body_only_open_packet :
    assert property (body_grant[i] |-> send_i[i].active && send_i[i].flit_valid
        && sa_grant_o[i].vc == send_i[i].vc);
    a_head_is_picked_candidate :
    assert property (head_grant[i] |-> picked.valid && picked.allocated
        && picked.port == pick_port[i] && picked.length == pick_length[i]
        && picked.bank == pick_bank[i]);
    a_spec_confirmed_by_va :
    assert property (head_grant[i] && pick_spec[i]
        |-> va_grant_i[i].valid && va_grant_i[i].vc == pick_vc[i]);
    a_head_bank_readable :
    assert property (head_grant[i] && avoid_valid_i[i] |-> pick_bank[i] != avoid_bank_i[i]);
    a_body_bank_readable :
    assert property (body_grant[i] && avoid_valid_i[i] |-> send_i[i].flit_bank != avoid_bank_i[i]);

    for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
      /* verilator lint_off UNUSEDSIGNAL */  // only the target and bank matter here
      vc_cand_t       cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic           allocated_head;
      logic           ready;
      logic           ready_q;
      logic     [7:0] waited_q;

      assign cand = cand_i[i][v];
      assign allocated_head = cand.valid && cand.allocated && 32'(cand.port) < NumPorts;
      assign ready = allocated_head && !send_i[i].active
          && col_free_i[Row][cand.port[PortIndexWidth-1:0]]
          && !locked[Row][cand.port[PortIndexWidth-1:0]]
          && !(avoid_valid_i[i] && avoid_bank_i[i] == cand.bank);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ready_q  <= 1'b0;
          waited_q <= '0;
        end else begin
          ready_q <= ready;
          if (!allocated_head || (head_grant[i] && pick_vc[i] == VcWidth'(v))) begin
            waited_q <= '0;
          end else if (ready && ready_q && waited_q != '1) begin
            waited_q <= waited_q + 1'b1;
          end
        end
      end

      a_allocated_head_granted :
      assert property (waited_q < 8'(LivenessCycles));
    end
  end
`endif

endmodule
