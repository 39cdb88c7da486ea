// Cluj-DFR node: router, eight endpoints, register block and management loopback
module cj_dfr #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t,
    parameter type apb_req_t = cj_pkg::apb_req_t,
    parameter type apb_resp_t = cj_pkg::apb_resp_t,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumTerms = Cfg.num_terminals,
    localparam int unsigned FirstLink = Cfg.num_terminals,
    localparam int unsigned LastLink = Cfg.loop_port - 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  apb_req_t  apb_req_i,
    output apb_resp_t apb_resp_o,
    output logic      irq_o,

    // Clusters
    input  axi_req_t  cl_req_i  [NumTerms],
    output axi_resp_t cl_resp_o [NumTerms],
    output axi_req_t  mem_req_o [NumTerms],
    input  axi_resp_t mem_resp_i[NumTerms],

    // Link ports
    input  cj_pkg::flit_t   [LastLink:FirstLink] link_rx_flit_i,
    output cj_pkg::credit_t [LastLink:FirstLink] link_rx_credit_o,
    output cj_pkg::flit_t   [LastLink:FirstLink] link_tx_flit_o,
    input  cj_pkg::credit_t [LastLink:FirstLink] link_tx_credit_i,
    output logic            [LastLink:FirstLink] link_sleep_req_o,
    input  logic            [LastLink:FirstLink] link_sleep_ack_i,
    input  logic            [LastLink:FirstLink] link_up_i,
    output logic            [LastLink:FirstLink] link_ready_o
);

  import cj_pkg::*;

  localparam int unsigned LoopPort = Cfg.loop_port;

  // Reset
  logic rst_n;

  cj_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Router
  router_cfg_t                                                 cfg;
  flit_t       [NumPorts-1:0]                                  router_rx_flit;
  credit_t     [NumPorts-1:0]                                  router_rx_credit;
  flit_t       [NumPorts-1:0]                                  router_tx_flit;
  credit_t     [NumPorts-1:0]                                  router_tx_credit;
  logic        [NumPorts-1:0]                                  sleep_req;
  logic        [NumPorts-1:0]                                  sleep_ack;
  logic        [NumPorts-1:0]                                  link_up;
  logic                                                        router_drained;
  logic        [NumPorts-1:0]                                  flit_in_event;
  logic        [NumPorts-1:0]                                  flit_out_event;
  logic        [NumPorts-1:0]                                  conflict_event;
  logic        [NumPorts-1:0]                                  drop_event;
  logic        [NumPorts-1:0]                                  discard_event;
  logic        [NumPorts-1:0]                                  divert_event;
  estimate_t                                                   estimate;

  // The register block measures sleep from the handshake levels, and the estimator inside the
  // router already takes the credit counts, so these router outputs stay open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NumPorts-1:0]                                  router_link_ready;
  logic        [NumPorts-1:0]                                  sleep_event;
  logic        [NumPorts-1:0][Cfg.num_vcs-1:0][CountWidth-1:0] credit_used;
  /* verilator lint_on UNUSEDSIGNAL */

  cj_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .rx_flit_i       (router_rx_flit),
      .rx_credit_o     (router_rx_credit),
      .tx_flit_o       (router_tx_flit),
      .tx_credit_i     (router_tx_credit),
      .tx_sleep_req_o  (sleep_req),
      .tx_sleep_ack_i  (sleep_ack),
      .link_up_i       (link_up),
      .link_ready_o    (router_link_ready),
      .drained_o       (router_drained),
      .flit_in_event_o (flit_in_event),
      .flit_out_event_o(flit_out_event),
      .sleep_event_o   (sleep_event),
      .conflict_event_o(conflict_event),
      .drop_event_o    (drop_event),
      .discard_event_o (discard_event),
      .credit_used_o   (credit_used),
      .estimate_o      (estimate),
      .divert_event_o  (divert_event)
  );

  // Internal links
  // The endpoint and loopback links come up one cycle after reset and never sleep. Their
  // sleep acknowledge stays low, which the link rules allow, so an idle request just lapses.
  logic internal_up_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      internal_up_q <= 1'b0;
    end else if (!internal_up_q) begin
      internal_up_q <= 1'b1;
    end
  end

  // Endpoints
  logic [NumTerms-1:0] ep_drained;
  logic [NumTerms-1:0] request_event;
  logic [NumTerms-1:0] timeout_event;
  logic [NumTerms-1:0] late_event;
  logic [NumTerms-1:0] decerr_event;
  logic [NumTerms-1:0] lifetime_drop_event;
  logic [NumTerms-1:0][1:0] ep_route_drop_event;
  logic [NumTerms-1:0] nonminimal_event;
  logic [NumTerms-1:0] cut_event;

  for (genvar k = 0; k < NumTerms; k++) begin : g_endpoint
    cj_endpoint #(
        .Cfg       (Cfg),
        .axi_req_t (axi_req_t),
        .axi_resp_t(axi_resp_t),
        .TermIndex (k)
    ) u_endpoint (
        .clk_i                (clk_i),
        .rst_ni               (rst_n),
        .cfg_i                (cfg),
        .slv_req_i            (cl_req_i[k]),
        .slv_resp_o           (cl_resp_o[k]),
        .mst_req_o            (mem_req_o[k]),
        .mst_resp_i           (mem_resp_i[k]),
        .tx_flit_o            (router_rx_flit[k]),
        .tx_credit_i          (router_rx_credit[k]),
        .rx_flit_i            (router_tx_flit[k]),
        .rx_credit_o          (router_tx_credit[k]),
        .event_request_o      (request_event[k]),
        .event_timeout_o      (timeout_event[k]),
        .event_late_o         (late_event[k]),
        .event_decerr_o       (decerr_event[k]),
        .event_lifetime_drop_o(lifetime_drop_event[k]),
        .event_route_drop_o   (ep_route_drop_event[k][0]),
        .drained_o            (ep_drained[k]),
        .event_rsp_route_drop_o(ep_route_drop_event[k][1]),
        .estimate_i           (estimate),
        .event_nonminimal_o   (nonminimal_event[k]),
        .cut_event_o          (cut_event[k])
    );

    assign sleep_ack[k] = 1'b0;
    assign link_up[k]   = internal_up_q;
  end

  // Link ports
  for (genvar p = FirstLink; p <= LastLink; p++) begin : g_link
    assign router_rx_flit[p]   = link_rx_flit_i[p];
    assign link_rx_credit_o[p] = router_rx_credit[p];
    assign link_tx_flit_o[p]   = router_tx_flit[p];
    assign router_tx_credit[p] = link_tx_credit_i[p];
    assign link_sleep_req_o[p] = sleep_req[p];
    assign sleep_ack[p]        = link_sleep_ack_i[p];
    assign link_up[p]          = link_up_i[p];
    assign link_ready_o[p]     = router_link_ready[p];
  end

  // Management loopback
  cj_loopback #(
      .Cfg(Cfg)
  ) u_loopback (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tx_flit_i  (router_tx_flit[LoopPort]),
      .tx_credit_o(router_tx_credit[LoopPort]),
      .rx_flit_o  (router_rx_flit[LoopPort]),
      .rx_credit_i(router_rx_credit[LoopPort])
  );

  assign sleep_ack[LoopPort] = 1'b0;
  assign link_up[LoopPort]   = internal_up_q;

  // Registers
  cj_regs #(
      .Cfg       (Cfg),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req_i),
      .apb_resp_o       (apb_resp_o),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .router_drained_i (router_drained),
      .ep_drained_i     (ep_drained),
      .flit_in_i        (flit_in_event),
      .flit_out_i       (flit_out_event),
      .sleep_req_i      (sleep_req),
      .sleep_ack_i      (sleep_ack),
      .route_drop_i     ({discard_event, drop_event}),
      .bellow_conflict_i(conflict_event),
      .progressive_i    (divert_event),
      .ep_route_drop_i  (ep_route_drop_event),
      .nonminimal_i     (nonminimal_event),
      .request_i        (request_event),
      .timeout_i        (timeout_event),
      .late_response_i  (late_event),
      .decode_error_i   (decerr_event),
      .lifetime_drop_i  (lifetime_drop_event),
      .cut_packet_i     (cut_event)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_n); a_loop_port_last :
  assert property (LoopPort == NumPorts - 1 && FirstLink == NumTerms);
  a_link_quiet_while_down :
  assert property (!link_up[LoopPort] |-> !router_tx_flit[LoopPort].valid);

  // Ports in reset
  // The check starts one edge into reset, because a reset held from time zero reaches the flops
  // in simulation only at the first edge. The edge count therefore needs a known start value and
  // samples the reset as data, which is fine for a checker.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  int unsigned reset_edges = 0;
  logic        ports_quiet;

  always @(posedge clk_i) begin
    reset_edges <= rst_n ? 0 : (reset_edges == 2 ? 2 : reset_edges + 1);
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    ports_quiet = !apb_resp_o.pready && !irq_o;
    for (int k = 0; k < NumTerms; k++) begin
      ports_quiet &= !cl_resp_o[k].aw_ready && !cl_resp_o[k].ar_ready && !cl_resp_o[k].w_ready;
      ports_quiet &= !cl_resp_o[k].b_valid && !cl_resp_o[k].r_valid;
      ports_quiet &= !mem_req_o[k].b_ready && !mem_req_o[k].r_ready;
      ports_quiet &= !mem_req_o[k].aw_valid && !mem_req_o[k].ar_valid && !mem_req_o[k].w_valid;
    end
    for (int p = FirstLink; p <= LastLink; p++) begin
      ports_quiet &= !link_rx_credit_o[p].valid && !link_tx_flit_o[p].valid;
      ports_quiet &= !link_sleep_req_o[p] && !link_ready_o[p];
    end
  end

  a_ports_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n && reset_edges != 0 |-> ports_quiet);
`endif

endmodule
