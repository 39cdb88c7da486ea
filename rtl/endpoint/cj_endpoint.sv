// Endpoint engine of one cluster on terminal port TermIndex
module cj_endpoint #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t,
    parameter int unsigned TermIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cj_pkg::router_cfg_t cfg_i,
    input  axi_req_t            slv_req_i,
    output axi_resp_t           slv_resp_o,
    output axi_req_t            mst_req_o,
    input  axi_resp_t           mst_resp_i,
    output cj_pkg::flit_t       tx_flit_o,
    input  cj_pkg::credit_t     tx_credit_i,
    input  cj_pkg::flit_t       rx_flit_i,
    output cj_pkg::credit_t     rx_credit_o,
    output logic                event_request_o,
    output logic                event_timeout_o,
    output logic                event_late_o,
    output logic                event_decerr_o,
    output logic                event_lifetime_drop_o,
    output logic                event_route_drop_o,
    output logic                drained_o,
    output logic                event_rsp_route_drop_o,
    input  cj_pkg::estimate_t   estimate_i,
    output logic                event_nonminimal_o,
    output logic                cut_event_o
);

  import cj_pkg::*;

  flit_t request_flit;
  logic  request_ready;
  flit_t response_flit;
  logic  response_ready;
  flit_t target_in_flit;
  logic  target_in_ready;
  flit_t target_out_flit;
  logic  target_out_ready;
  logic  initiator_drained;
  logic  target_idle;
  logic  netif_idle;
  logic  netif_active;
  logic  target_active;
  logic  target_clk;
  logic  netif_clk;
  logic  started_q;

  // Unregistered events
  logic  request_event;
  logic  timeout_event;
  logic  late_event;
  logic  decerr_event;
  logic  lifetime_drop_event;
  logic  route_drop_event;
  logic  rsp_route_drop_event;
  logic  nonminimal_event;
  logic  cut_event;

  // Initiator side
  cj_ep_initiator #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_initiator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .terminal_i     (TermWidth'(TermIndex)),
      .axi_req_i      (slv_req_i),
      .axi_resp_o     (slv_resp_o),
      .req_flit_o     (request_flit),
      .req_ready_i    (request_ready),
      .resp_flit_i    (response_flit),
      .resp_ready_o   (response_ready),
      .event_request_o(request_event),
      .event_timeout_o(timeout_event),
      .event_late_o   (late_event),
      .event_decerr_o (decerr_event),
      .drained_o      (initiator_drained),
      .started_i      (started_q)
  );

  // Target side
  cj_ep_target #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t),
      .TermIndex (TermIndex)
  ) u_target (
      .clk_i      (target_clk),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .req_flit_i (target_in_flit),
      .req_ready_o(target_in_ready),
      .rsp_flit_o (target_out_flit),
      .rsp_ready_i(target_out_ready),
      .mst_req_o  (mst_req_o),
      .mst_resp_i (mst_resp_i),
      .drop_o     (lifetime_drop_event),
      .idle_o     (target_idle),
      .active_o   (target_active)
  );

  // Network interface
  cj_ep_netif #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) u_netif (
      .clk_i             (netif_clk),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .inject_req_flit_i (request_flit),
      .inject_req_ready_o(request_ready),
      .inject_rsp_flit_i (target_out_flit),
      .inject_rsp_ready_o(target_out_ready),
      .eject_req_flit_o  (target_in_flit),
      .eject_req_ready_i (target_in_ready),
      .eject_rsp_flit_o  (response_flit),
      .eject_rsp_ready_i (response_ready),
      .tx_flit_o         (tx_flit_o),
      .tx_credit_i       (tx_credit_i),
      .rx_flit_i         (rx_flit_i),
      .rx_credit_o       (rx_credit_o),
      .route_drop_o      (route_drop_event),
      .cut_o             (cut_event),
      .idle_o            (netif_idle),
      .active_o          (netif_active),
      .rsp_route_drop_o  (rsp_route_drop_event),
      .estimate_i        (estimate_i),
      .nonminimal_o      (nonminimal_event)
  );

  assign drained_o = initiator_drained && target_idle && netif_idle;

  // Event output registers
  // We register every event here because the decode and tracking-table paths behind DECERR,
  // TIMEOUT and LATE leave no room for the counter enables in cj_regs_counters. The counters
  // then count one cycle late. The flops load only on a change so the idle endpoint stays quiet.
  localparam int unsigned NumEvents = 9;

  logic [NumEvents-1:0] events;
  logic [NumEvents-1:0] events_q;

  assign events = {
    cut_event,
    nonminimal_event,
    rsp_route_drop_event,
    route_drop_event,
    lifetime_drop_event,
    decerr_event,
    late_event,
    timeout_event,
    request_event
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (events != events_q) begin
      events_q <= events;
    end
  end

  assign event_request_o        = events_q[0];
  assign event_timeout_o        = events_q[1];
  assign event_late_o           = events_q[2];
  assign event_decerr_o         = events_q[3];
  assign event_lifetime_drop_o  = events_q[4];
  assign event_route_drop_o     = events_q[5];
  assign event_rsp_route_drop_o = events_q[6];
  assign event_nonminimal_o     = events_q[7];
  assign cut_event_o            = events_q[8];

  // Section clock gates
  // As in the initiator, each enable is the section's work plus the valids that start new work.
  // The network interface may sleep with injection credits outstanding, since a returning credit
  // opens its gate in the cycle it arrives and is counted at that edge. The start flop marks the
  // first cycle after reset for every gate of the endpoint, the initiator's included.
  logic target_enable;
  logic netif_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
    end
  end

  assign target_enable = !rst_ni || !started_q || target_active || target_in_flit.valid
      || mst_resp_i.b_valid || mst_resp_i.r_valid;
  assign netif_enable = !rst_ni || !started_q || netif_active || request_flit.valid
      || target_out_flit.valid || rx_flit_i.valid || tx_credit_i.valid;

  cj_clock_gate u_target_gate (
      .clk_i    (clk_i),
      .en_i     (target_enable),
      .test_en_i(1'b0),
      .clk_o    (target_clk)
  );

  cj_clock_gate u_netif_gate (
      .clk_i    (clk_i),
      .en_i     (netif_enable),
      .test_en_i(1'b0),
      .clk_o    (netif_clk)
  );

  if (TermIndex >= Cfg.num_terminals) begin : g_bad_terminal
    $error("cj_endpoint: terminal %0d is not a cluster terminal", TermIndex);
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  /* verilator lint_off UNUSEDSIGNAL */  // the check reads the source field only
  head_t tx_head;
  /* verilator lint_on UNUSEDSIGNAL */
  assign tx_head = head_t'(tx_flit_o.data);

  a_responses_sink :
  assert property (response_flit.valid |-> response_ready);

  // The interface sleeps with credits outstanding, and a credit wakes it in its own cycle
  a_credit_wakes_interface :
  assert property (tx_credit_i.valid |-> netif_enable);
  a_interface_sleeps_on_credits :
  assert property (started_q && !netif_active && !request_flit.valid && !target_out_flit.valid
      && !rx_flit_i.valid && !tx_credit_i.valid |-> !netif_enable);
  a_sent_from_this_terminal :
  assert property (tx_flit_o.valid && tx_flit_o.head |-> tx_head.src.term == TermWidth'(TermIndex));
`endif

endmodule
