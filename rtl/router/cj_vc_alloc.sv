// Separable VC allocator, input first, in two registered stages.
// In the input pick each input offers one head whose output VC is free and that
// is not already in flight, oldest first. In the next cycle each output port
// grants one of the heads naming it, and the output VC stays held from that grant
// until the tail of the packet wins switch allocation.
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

  logic [NumPorts-1:0][   NumVcs-1:0] held_q;

  logic [NumPorts-1:0]                offer_valid_q;
  logic [NumPorts-1:0][  VcWidth-1:0] offer_vc_q;
  logic [NumPorts-1:0][PortWidth-1:0] offer_port_q;
  logic [NumPorts-1:0][  VcWidth-1:0] offer_out_vc_q;
  logic [NumPorts-1:0][RankWidth-1:0] offer_rank_q;

  // Input pick
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic     [      NumVcs-1:0]                eligible;
    logic     [      NumVcs-1:0][RankWidth-1:0] rank;
    /* verilator lint_off UNUSEDSIGNAL */  // the index form of the grant is used
    logic     [      NumVcs-1:0]                pick_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     [VcIndexWidth-1:0]                pick_index;
    logic                                       pick_valid;
    /* verilator lint_off UNUSEDSIGNAL */  // only the packet fields are registered
    vc_cand_t                                   picked;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      /* verilator lint_off UNUSEDSIGNAL */  // flit flags other than head do not concern VC allocation
      vc_cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic     target_ok;
      logic     in_flight;

      assign cand = cand_i[i][v];
      assign target_ok = 32'(cand.port) < NumPorts && 32'(cand.out_vc) < NumVcs;
      assign in_flight = offer_valid_q[i] && offer_vc_q[i] == VcWidth'(v);
      assign eligible[v] = cand.valid && cand.head && !cand.allocated && target_ok && !in_flight
          && !held_q[cand.port[PortIndexWidth-1:0]][cand.out_vc];
      assign rank[v] = cand.rank;
    end

    cj_age_arb #(
        .N(NumVcs)
    ) u_pick (
        .clk_i        (slice_clk_i[i]),
        .rst_ni       (rst_ni),
        .req_i        (eligible),
        .nonspec_i    ('1),
        .rank_i       (rank),
        .advance_i    (1'b1),
        .grant_o      (pick_grant),
        .grant_index_o(pick_index),
        .valid_o      (pick_valid)
    );

    assign picked = cand_i[i][pick_index];
    assign va_offer_o[i].valid = pick_valid;
    assign va_offer_o[i].vc = VcWidth'(pick_index);

    // Offer register, on this slice's clock
    logic                 valid_q;
    logic [  VcWidth-1:0] vc_q;
    logic [PortWidth-1:0] port_q;
    logic [  VcWidth-1:0] out_vc_q;
    logic [RankWidth-1:0] rank_q;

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
        rank_q   <= '0;
      end else if (pick_valid) begin
        vc_q     <= VcWidth'(pick_index);
        port_q   <= picked.port;
        out_vc_q <= picked.out_vc;
        rank_q   <= picked.rank;
      end
    end

    assign offer_valid_q[i]  = valid_q;
    assign offer_vc_q[i]     = vc_q;
    assign offer_port_q[i]   = port_q;
    assign offer_out_vc_q[i] = out_vc_q;
    assign offer_rank_q[i]   = rank_q;
  end

  // A head granted an output VC in the previous cycle is filtered here, because
  // its grant reached held_q only now.
  logic [NumPorts-1:0] live;

  for (genvar i = 0; i < NumPorts; i++) begin : g_live
    assign live[i] = offer_valid_q[i] && !held_q[offer_port_q[i][PortIndexWidth-1:0]][offer_out_vc_q[i]];
  end

  // Output pick
  logic [NumPorts-1:0][NumPorts-1:0] grant;
  logic [NumPorts-1:0][  NumVcs-1:0] acquire;

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    logic [      NumPorts-1:0] request;
    /* verilator lint_off UNUSEDSIGNAL */  // the one-hot form of the grant is used
    logic [PortIndexWidth-1:0] grant_index;
    logic                      grant_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar i = 0; i < NumPorts; i++) begin : g_request
      assign request[i] = live[i] && offer_port_q[i] == PortWidth'(o);
    end

    cj_age_arb #(
        .N(NumPorts)
    ) u_pick (
        .clk_i        (slice_clk_i[o]),
        .rst_ni       (rst_ni),
        .req_i        (request),
        .nonspec_i    ('1),
        .rank_i       (offer_rank_q),
        .advance_i    (1'b1),
        .grant_o      (grant[o]),
        .grant_index_o(grant_index),
        .valid_o      (grant_valid)
    );

    // The one-hot grant selects the output VC directly, which is shorter than encoding the
    // index and multiplexing by it
    for (genvar v = 0; v < NumVcs; v++) begin : g_acquire
      logic [NumPorts-1:0] takes;

      for (genvar i = 0; i < NumPorts; i++) begin : g_input
        assign takes[i] = grant[o][i] && offer_out_vc_q[i] == VcWidth'(v);
      end

      assign acquire[o][v] = takes != '0;
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_grant
    logic [NumPorts-1:0] granted;

    for (genvar o = 0; o < NumPorts; o++) begin : g_output
      assign granted[o] = grant[o][i];
    end

    assign va_grant_o[i].valid = |granted;
    assign va_grant_o[i].vc = offer_vc_q[i];
  end

  // Output VC ownership. A one-flit packet is acquired and released in the same
  // cycle and ends up free.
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

  // Slice p is input p's pick and output p's pick with its VC ownership
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice
    logic [NumVcs-1:0] cand_valid;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign cand_valid[v] = cand_i[p][v].valid;
    end

    assign slice_active_o[p] = cand_valid != '0 || offer_valid_q[p] || g_output[p].request != '0
        || release_i[p] != '0;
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
      assert property (release_i[o][v] |-> held_q[o][v] || acquire[o][v]);
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_check_input
    a_grant_implies_request :
    assert property (va_grant_o[i].valid |-> live[i]);
    a_grant_to_free_head :
    assert property (va_grant_o[i].valid |-> cand_i[i][va_grant_o[i].vc].valid
        && cand_i[i][va_grant_o[i].vc].head && !cand_i[i][va_grant_o[i].vc].allocated);
    a_offer_not_held :
    assert property (va_offer_o[i].valid |-> !held_q[g_input[i].picked.port[PortIndexWidth-1:0]][g_input[i].picked.out_vc]);
  end
`endif

endmodule
