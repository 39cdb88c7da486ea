// Separable VC allocator, input first, in two registered stages.
// In the input pick each input offers one head whose output VC is free and that is
// not already in flight, oldest first, and registers it with its target decoded. In
// the next cycle each output port grants the oldest head naming it, and the grant is
// registered on its way to the input ports and the switch allocator. The output VC
// is held from that grant until the tail of the packet wins switch allocation.
module cj_vc_alloc #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cj_pkg::vc_cand_t  [NumPorts-1:0][NumVcs-1:0] cand_i,
    input  logic              [NumPorts-1:0][NumVcs-1:0] release_i,
    output cj_pkg::in_grant_t [NumPorts-1:0]             va_offer_o,
    output cj_pkg::in_grant_t [NumPorts-1:0]             va_grant_o,
    output logic              [NumPorts-1:0][NumVcs-1:0] held_o,
    output logic              [NumPorts-1:0]             request_port_o,
    input  logic              [NumPorts-1:0]             slice_clk_i,
    output logic              [NumPorts-1:0]             slice_active_o
);

  import cj_pkg::*;

  localparam int unsigned PortIndexWidth = $clog2(NumPorts);
  localparam int unsigned VcIndexWidth = $clog2(NumVcs);
  localparam int unsigned NumLevels = 2 ** RankWidth - 1;

  logic [NumPorts-1:0][   NumVcs-1:0] held_q;

  logic [NumPorts-1:0]                offer_valid_q;
  logic [NumPorts-1:0][  VcWidth-1:0] offer_vc_q;
  logic [NumPorts-1:0][ NumPorts-1:0] offer_port_q;
  logic [NumPorts-1:0][   NumVcs-1:0] offer_out_vc_q;
  logic [NumPorts-1:0][NumLevels-1:0] offer_level_q;

  logic [NumPorts-1:0]                grant_valid_q;
  logic [NumPorts-1:0][  VcWidth-1:0] grant_vc_q;

  // Input pick
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic [      NumVcs-1:0]                eligible;
    logic [      NumVcs-1:0]                oldest;
    logic [   NumLevels-1:0]                present;
    logic [      NumVcs-1:0][ NumPorts-1:0] vc_port;
    logic [      NumVcs-1:0][   NumVcs-1:0] vc_out_vc;
    logic [      NumVcs-1:0][NumLevels-1:0] vc_level;
    logic [      NumVcs-1:0]                pick_grant;
    logic [VcIndexWidth-1:0]                pick_index;
    logic                                   pick_valid;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      /* verilator lint_off UNUSEDSIGNAL */  // flit flags other than head do not concern VC allocation
      vc_cand_t                cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic     [NumPorts-1:0] held_here;
      logic                    target_ok;
      logic                    in_flight;

      assign cand = cand_i[i][v];

      for (genvar o = 0; o < NumPorts; o++) begin : g_port
        assign vc_port[v][o] = cand.port == PortWidth'(o);
        assign held_here[o]  = (held_q[o] & vc_out_vc[v]) != '0;
      end

      for (genvar w = 0; w < NumVcs; w++) begin : g_out_vc
        assign vc_out_vc[v][w] = cand.out_vc == VcWidth'(w);
      end

      // The held flag is looked up through the decoded target, which is shallower than
      // a multiplexer indexed by port and VC
      assign target_ok = 32'(cand.port) < NumPorts && 32'(cand.out_vc) < NumVcs;
      assign in_flight = offer_valid_q[i] && offer_vc_q[i] == VcWidth'(v);
      assign eligible[v] = cand.valid && cand.head && !cand.allocated && target_ok && !in_flight
          && (vc_port[v] & held_here) == '0;

      for (genvar l = 0; l < NumLevels; l++) begin : g_level
        assign vc_level[v][l] = cand.rank > RankWidth'(l);
      end
    end

    // Oldest eligible heads, as in the output pick below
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

    // Decoded target and age of the picked head
    logic [ NumPorts-1:0] port_decoded;
    logic [   NumVcs-1:0] out_vc_decoded;
    logic [NumLevels-1:0] level;

    always_comb begin
      port_decoded   = '0;
      out_vc_decoded = '0;
      level          = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (pick_grant[v]) begin
          port_decoded   = port_decoded | vc_port[v];
          out_vc_decoded = out_vc_decoded | vc_out_vc[v];
          level          = level | vc_level[v];
        end
      end
    end

    // Offer register, on this slice's clock
    logic                 valid_q;
    logic [  VcWidth-1:0] vc_q;
    logic [ NumPorts-1:0] port_q;
    logic [   NumVcs-1:0] out_vc_q;
    logic [NumLevels-1:0] level_q;

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= pick_valid;
      end
    end

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        vc_q     <= '0;
        port_q   <= '0;
        out_vc_q <= '0;
        level_q  <= '0;
      end else if (pick_valid) begin
        vc_q     <= VcWidth'(pick_index);
        port_q   <= port_decoded;
        out_vc_q <= out_vc_decoded;
        level_q  <= level;
      end
    end

    assign offer_valid_q[i]  = valid_q;
    assign offer_vc_q[i]     = vc_q;
    assign offer_port_q[i]   = port_q;
    assign offer_out_vc_q[i] = out_vc_q;
    assign offer_level_q[i]  = level_q;
  end

  // Output pick
  logic [NumPorts-1:0][NumPorts-1:0] request;
  logic [NumPorts-1:0][NumPorts-1:0] grant;
  logic [NumPorts-1:0][  NumVcs-1:0] acquire;

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    logic [      NumPorts-1:0] oldest;
    logic [     NumLevels-1:0] present;
    /* verilator lint_off UNUSEDSIGNAL */  // the one-hot form of the grant is used
    logic [PortIndexWidth-1:0] grant_index;
    logic                      grant_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // An offer whose output VC was acquired in the previous cycle is dropped here, because
    // the acquire reached held_q only after the offer was registered.
    for (genvar i = 0; i < NumPorts; i++) begin : g_request
      assign request[o][i] = offer_valid_q[i] && offer_port_q[i][o]
          && (offer_out_vc_q[i] & held_q[o]) == '0;
    end

    // Age levels present among the requests, then the requests at the top level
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

    for (genvar v = 0; v < NumVcs; v++) begin : g_acquire
      logic [NumPorts-1:0] takes;

      for (genvar i = 0; i < NumPorts; i++) begin : g_input
        assign takes[i] = grant[o][i] && offer_out_vc_q[i][v];
      end

      assign acquire[o][v] = takes != '0;
    end
  end

  // Grant register. The grant leaves the unit one cycle after the output pick, so that
  // the switch allocator confirms a speculative pick from a flop.
  for (genvar i = 0; i < NumPorts; i++) begin : g_grant
    logic [NumPorts-1:0] granted;
    logic [NumPorts-1:0] live;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign granted[o] = grant[o][i];
      assign live[o] = request[o][i];
    end

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_valid_q[i] <= 1'b0;
      end else begin
        grant_valid_q[i] <= granted != '0;
      end
    end

    always_ff @(posedge slice_clk_i[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_vc_q[i] <= '0;
      end else if (granted != '0) begin
        grant_vc_q[i] <= offer_vc_q[i];
      end
    end

    assign va_grant_o[i].valid = grant_valid_q[i];
    assign va_grant_o[i].vc    = grant_vc_q[i];

    // The offer under decision is what the switch allocator may pick speculatively
    assign va_offer_o[i].valid = live != '0;
    assign va_offer_o[i].vc    = offer_vc_q[i];
  end

  // Output VC ownership
  for (genvar o = 0; o < NumPorts; o++) begin : g_held
    logic [NumVcs-1:0] output_held_q;

    always_ff @(posedge slice_clk_i[o] or negedge rst_ni) begin
      if (!rst_ni) begin
        output_held_q <= '0;
      end else if (acquire[o] != '0 || release_i[o] != '0) begin
        output_held_q <= (output_held_q | acquire[o]) & ~release_i[o];
      end
    end

    assign held_q[o] = output_held_q;
  end

  // Slice p is input p's pick and grant register and output p's pick with its VC ownership
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice
    logic [NumVcs-1:0] cand_valid;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign cand_valid[v] = cand_i[p][v].valid;
    end

    assign slice_active_o[p] = cand_valid != '0 || offer_valid_q[p] || grant_valid_q[p]
        || request[p] != '0 || release_i[p] != '0;
  end

  assign held_o = held_q;

  // Output named by any candidate
  for (genvar o = 0; o < NumPorts; o++) begin : g_request_port
    logic [NumPorts-1:0][NumVcs-1:0] names;

    for (genvar i = 0; i < NumPorts; i++) begin : g_input
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign names[i][v] = cand_i[i][v].valid && cand_i[i][v].port == PortWidth'(o);
      end
    end

    assign request_port_o[o] = names != '0;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar o = 0; o < NumPorts; o++) begin : g_check_output
    a_one_grant_per_output :
    assert property ($onehot0(grant[o]));

    for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
      a_held_not_granted :
      assert property (acquire[o][v] |-> !held_q[o][v]);
      a_release_only_held :
      assert property (release_i[o][v] |-> held_q[o][v]);
    end

    for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
      a_grant_implies_request :
      assert property (grant[o][i] |-> request[o][i]);

      for (genvar j = 0; j < NumPorts; j++) begin : g_check_other
        a_grant_oldest :
        assert property (grant[o][i] && request[o][j] |-> (offer_level_q[j] & ~offer_level_q[i]) == '0);
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
    a_offer_decoded :
    assert property (offer_valid_q[i] |-> $onehot(offer_port_q[i]) && $onehot(offer_out_vc_q[i]));
    a_grant_to_free_head :
    assert property (va_grant_o[i].valid |-> cand_i[i][va_grant_o[i].vc].valid
        && cand_i[i][va_grant_o[i].vc].head && !cand_i[i][va_grant_o[i].vc].allocated);
    a_granted_vc_held :
    assert property (va_grant_o[i].valid |-> held_q[cand_i[i][va_grant_o[i].vc].port[PortIndexWidth-1:0]][cand_i[i][va_grant_o[i].vc].out_vc]);
    a_offer_not_held :
    assert property (g_input[i].pick_valid |-> !held_q[cand_i[i][g_input[i].pick_index].port[PortIndexWidth-1:0]][cand_i[i][g_input[i].pick_index].out_vc]);

    for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
      a_pick_oldest :
      assert property (g_input[i].pick_valid && g_input[i].eligible[v]
          |-> cand_i[i][v].rank <= cand_i[i][g_input[i].pick_index].rank);
    end
  end
`endif

endmodule
