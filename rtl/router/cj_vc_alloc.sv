// Separable VC allocator for cut-through, input first, in two registered stages.
// Each input offers one head whose output VC can take a whole packet, oldest first, and
// registers it with its target decoded. In the next cycle every output grants the oldest
// offer naming it while its credit manager still shows room, and that grant draws all of
// the packet's credits at once. A VC whose head sits in the offer register offers the head
// behind it, which is refused when the one in front is not granted, and every failed
// decision is reported to the input port so that it offers the failed head again.
module cj_vc_alloc #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cj_pkg::vc_cand_t  [NumPorts-1:0][NumVcs-1:0][1:0] cand_i,
    input  logic              [NumPorts-1:0][NumVcs-1:0]      ready_i,
    output cj_pkg::in_grant_t [NumPorts-1:0]                  va_offer_o,
    output cj_pkg::in_grant_t [NumPorts-1:0]                  va_grant_o,
    output cj_pkg::in_grant_t [NumPorts-1:0]                  va_refuse_o,
    output logic              [NumPorts-1:0][NumVcs-1:0]      draw_o,
    output logic              [NumPorts-1:0][       1:0]      draw_length_o,
    output logic              [NumPorts-1:0]                  draw_valid_o,
    input  logic              [NumPorts-1:0]                  slice_clk_i,
    output logic              [NumPorts-1:0]                  slice_active_o
);

  import cj_pkg::*;

  localparam int unsigned PortIndexWidth = $clog2(NumPorts);
  localparam int unsigned VcIndexWidth = $clog2(NumVcs);
  localparam int unsigned NumLevels = 2 ** RankWidth - 1;
  localparam int unsigned LengthWidth = 2;

  logic [NumPorts-1:0]                  offer_valid_q;
  logic [NumPorts-1:0][    VcWidth-1:0] offer_vc_q;
  logic [NumPorts-1:0][   NumPorts-1:0] offer_port_q;
  logic [NumPorts-1:0][     NumVcs-1:0] offer_out_vc_q;
  logic [NumPorts-1:0][  NumLevels-1:0] offer_level_q;
  logic [NumPorts-1:0][LengthWidth-1:0] offer_length_q;

  logic [NumPorts-1:0]                  grant_valid_q;

  // Last decision per input, and whether the offer now under decision is a follower
  logic [NumPorts-1:0]                  decided_q;
  logic [NumPorts-1:0][    VcWidth-1:0] decided_vc_q;
  logic [NumPorts-1:0]                  follower_q;
  logic [NumPorts-1:0]                  refused;
  logic [NumPorts-1:0]                  missed;

  for (genvar i = 0; i < NumPorts; i++) begin : g_refuse
    assign refused[i] = follower_q[i] && !grant_valid_q[i];
    assign missed[i]  = decided_q[i] && !grant_valid_q[i];
  end

  // Input pick
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic     [      NumVcs-1:0]                eligible;
    logic     [      NumVcs-1:0]                oldest;
    logic     [   NumLevels-1:0]                present;
    logic     [      NumVcs-1:0][ NumPorts-1:0] vc_port;
    logic     [      NumVcs-1:0][   NumVcs-1:0] vc_out_vc;
    logic     [      NumVcs-1:0][NumLevels-1:0] vc_level;
    logic     [      NumVcs-1:0]                pick_grant;
    logic     [VcIndexWidth-1:0]                pick_index;
    logic                                       pick_valid;
    logic     [      NumVcs-1:0]                behind;
    vc_cand_t [      NumVcs-1:0]                seen;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      /* verilator lint_off UNUSEDSIGNAL */  // the bank matters to switch allocation only
      vc_cand_t                cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic     [NumPorts-1:0] ready_here;
      logic                    target_ok;

      // The head in the offer register is counted by the port only at the end of this cycle,
      // so its VC shows the head behind it in slot 1. A refused follower was never counted, and
      // after a failed decision the port shows the failed head in slot 0 again.
      assign behind[v] = offer_valid_q[i] && offer_vc_q[i] == VcWidth'(v) && !refused[i];
      assign cand = behind[v] ? cand_i[i][v][1] : cand_i[i][v][0];
      assign seen[v] = cand;

      for (genvar o = 0; o < NumPorts; o++) begin : g_port
        assign vc_port[v][o] = cand.port == PortWidth'(o);
        assign ready_here[o] = (ready_i[o] & vc_out_vc[v]) != '0;
      end

      for (genvar w = 0; w < NumVcs; w++) begin : g_out_vc
        assign vc_out_vc[v][w] = cand.out_vc == VcWidth'(w);
      end

      assign target_ok   = 32'(cand.port) < NumPorts && 32'(cand.out_vc) < NumVcs;
      assign eligible[v] = cand.valid && target_ok && (vc_port[v] & ready_here) != '0;

      for (genvar l = 0; l < NumLevels; l++) begin : g_level
        assign vc_level[v][l] = cand.rank > RankWidth'(l);
      end
    end

    // Oldest eligible heads
    for (genvar l = 0; l < NumLevels; l++) begin : g_level
      logic [NumVcs-1:0] at_level;

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign at_level[v] = eligible[v] && vc_level[v][l];
      end

      assign present[l] = at_level != '0;
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_oldest
      assign oldest[v] = eligible[v] && (present & ~vc_level[v]) == '0;
    end

    cj_rr_arb #(
        .N(NumVcs)
    ) u_pick (
        .clk_i        (slice_clk_i[i]),
        .rst_ni       (rst_ni),
        .req_i        (oldest),
        .advance_i    (1'b1),
        .grant_o      (pick_grant),
        .grant_index_o(pick_index),
        .valid_o      (pick_valid)
    );

    // Decoded target, age and length of the picked head
    logic [   NumPorts-1:0] port_decoded;
    logic [     NumVcs-1:0] out_vc_decoded;
    logic [  NumLevels-1:0] level;
    logic [LengthWidth-1:0] length;

    always_comb begin
      port_decoded   = '0;
      out_vc_decoded = '0;
      level          = '0;
      length         = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (pick_grant[v]) begin
          port_decoded   = port_decoded | vc_port[v];
          out_vc_decoded = out_vc_decoded | vc_out_vc[v];
          level          = level | vc_level[v];
          length         = length | seen[v].length;
        end
      end
    end

    // Offer register, on this slice's clock
    logic                   valid_q;
    logic [    VcWidth-1:0] vc_q;
    logic [   NumPorts-1:0] port_q;
    logic [     NumVcs-1:0] out_vc_q;
    logic [  NumLevels-1:0] level_q;
    logic [LengthWidth-1:0] length_q;

    logic                   follow_q;

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q  <= 1'b0;
        follow_q <= 1'b0;
      end else begin
        valid_q  <= pick_valid;
        follow_q <= (pick_grant & behind) != '0;
      end
    end

    assign follower_q[i] = follow_q;

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        vc_q     <= '0;
        port_q   <= '0;
        out_vc_q <= '0;
        level_q  <= '0;
        length_q <= '0;
      end else if (pick_valid) begin
        vc_q     <= VcWidth'(pick_index);
        port_q   <= port_decoded;
        out_vc_q <= out_vc_decoded;
        level_q  <= level;
        length_q <= length;
      end
    end

    assign offer_valid_q[i]  = valid_q;
    assign offer_vc_q[i]     = vc_q;
    assign offer_port_q[i]   = port_q;
    assign offer_out_vc_q[i] = out_vc_q;
    assign offer_level_q[i]  = level_q;
    assign offer_length_q[i] = length_q;
  end

  // Output pick
  logic [NumPorts-1:0][NumPorts-1:0] request;
  logic [NumPorts-1:0][NumPorts-1:0] grant;

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    logic [      NumPorts-1:0] oldest;
    logic [     NumLevels-1:0] present;
    /* verilator lint_off UNUSEDSIGNAL */  // the one-hot form of the grant is used
    logic [PortIndexWidth-1:0] grant_index;
    logic                      grant_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // The ready bit was already checked at the input pick, but a draw in between may
    // have used up the room, so we look again here
    for (genvar i = 0; i < NumPorts; i++) begin : g_request
      assign request[o][i] = offer_valid_q[i] && !refused[i] && offer_port_q[i][o]
          && (offer_out_vc_q[i] & ready_i[o]) != '0;
    end

    for (genvar l = 0; l < NumLevels; l++) begin : g_level
      logic [NumPorts-1:0] at_level;

      for (genvar i = 0; i < NumPorts; i++) begin : g_input
        assign at_level[i] = request[o][i] && offer_level_q[i][l];
      end

      assign present[l] = at_level != '0;
    end

    for (genvar i = 0; i < NumPorts; i++) begin : g_oldest
      assign oldest[i] = request[o][i] && (present & ~offer_level_q[i]) == '0;
    end

    cj_rr_arb #(
        .N(NumPorts)
    ) u_pick (
        .clk_i        (slice_clk_i[o]),
        .rst_ni       (rst_ni),
        .req_i        (oldest),
        .advance_i    (1'b1),
        .grant_o      (grant[o]),
        .grant_index_o(grant_index),
        .valid_o      (grant_valid)
    );

    // An output with any request always grants one, so this is draw_o != '0 without the
    // arbitration in front of it. The clock gates and the link guard's count take it.
    assign draw_valid_o[o] = request[o] != '0;

    // Credit draw. This sits on the loop through the credit manager's ready register,
    // so the grant only selects from the decoded offer registers.
    always_comb begin
      draw_o[o]        = '0;
      draw_length_o[o] = '0;
      for (int i = 0; i < NumPorts; i++) begin
        if (grant[o][i]) begin
          draw_o[o]        = draw_o[o] | offer_out_vc_q[i];
          draw_length_o[o] = draw_length_o[o] | offer_length_q[i];
        end
      end
    end
  end

  // Grant register. The grant leaves the unit one cycle after the output pick, so the
  // switch allocator confirms a speculative pick from a flop.
  for (genvar i = 0; i < NumPorts; i++) begin : g_grant
    logic [NumPorts-1:0] granted;
    logic [NumPorts-1:0] live;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign granted[o] = grant[o][i];
      assign live[o]    = request[o][i];
    end

    logic               valid_q;
    logic               live_q;
    logic [VcWidth-1:0] live_vc_q;

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= granted != '0;
      end
    end

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q    <= 1'b0;
        live_vc_q <= '0;
      end else begin
        live_q <= live != '0;
        if (live != '0) begin
          live_vc_q <= offer_vc_q[i];
        end
      end
    end

    assign grant_valid_q[i]     = valid_q;
    assign decided_q[i]         = live_q;
    assign decided_vc_q[i]      = live_vc_q;

    assign va_refuse_o[i].valid = missed[i];
    assign va_refuse_o[i].vc    = decided_vc_q[i];

    assign va_grant_o[i].valid  = grant_valid_q[i];
    assign va_grant_o[i].vc     = decided_vc_q[i];

    // Offer under decision, which switch allocation may pick speculatively
    assign va_offer_o[i].valid  = live != '0;
    assign va_offer_o[i].vc     = offer_vc_q[i];
  end

  // Slice p is input p's pick and grant register and output p's pick
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice
    logic [NumVcs-1:0] cand_valid;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign cand_valid[v] = cand_i[p][v][0].valid;
    end

    assign slice_active_o[p] = cand_valid != '0 || offer_valid_q[p] || grant_valid_q[p]
        || decided_q[p] || request[p] != '0;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar o = 0; o < NumPorts; o++) begin : g_check_output
    a_one_grant_per_output :
    assert property ($onehot0(grant[o]));
    a_draw_onehot :
    assert property ($onehot0(draw_o[o]) && ((draw_o[o] != '0) == (grant[o] != '0)));
    a_draw_length :
    assert property (draw_o[o] != '0 |-> draw_length_o[o] != '0);
    a_draw_valid :
    assert property (draw_valid_o[o] == (draw_o[o] != '0));
    a_draw_needs_ready :
    assert property ((draw_o[o] & ~ready_i[o]) == '0);

    for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
      a_grant_implies_request :
      assert property (grant[o][i] |-> request[o][i]);

      for (genvar j = 0; j < NumPorts; j++) begin : g_check_other
        a_grant_oldest :
        assert property (grant[o][i] && request[o][j]
            |-> (offer_level_q[j] & ~offer_level_q[i]) == '0);
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
    a_offer_decoded :
    assert property (offer_valid_q[i] |-> $onehot(offer_port_q[i]) && $onehot(offer_out_vc_q[i]));
    a_offer_ready :
    assert property (g_input[i].pick_valid
        |-> ready_i[g_input[i].seen[g_input[i].pick_index].port[PortIndexWidth-1:0]][g_input[i].seen[g_input[i].pick_index].out_vc]);
    a_no_grant_refused :
    assert property (refused[i] |-> g_grant[i].live == '0);
    a_follower_after_grant :
    assert property (offer_valid_q[i] && follower_q[i] && !refused[i] |-> grant_valid_q[i]
        && decided_vc_q[i] == offer_vc_q[i]);
    a_refuse_after_live :
    assert property (va_refuse_o[i].valid |-> $past(
        va_offer_o[i].valid
    ) && $past(
        va_offer_o[i].vc
    ) == va_refuse_o[i].vc);

    for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
      a_pick_oldest :
      assert property (g_input[i].pick_valid && g_input[i].eligible[v]
          |-> g_input[i].seen[v].rank <= g_input[i].seen[g_input[i].pick_index].rank);
    end
  end
`endif

endmodule
