// One product-size node, which Verilator builds once as a hierarchical block and links four times. The
// block is this wrapper rather than cj_dfr because Verilator's hierarchical mode fails on type parameters.
module group_node (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cj_pkg::apb_req_t           apb_req_i,
    output cj_pkg::apb_resp_t          apb_resp_o,
    output logic                       irq_o,
    input  cj_pkg::axi_req_t           cl_req_i        [8],
    output cj_pkg::axi_resp_t          cl_resp_o       [8],
    output cj_pkg::axi_req_t           mem_req_o       [8],
    input  cj_pkg::axi_resp_t          mem_resp_i      [8],
    input  cj_pkg::flit_t       [30:8] link_rx_flit_i,
    output cj_pkg::credit_t     [30:8] link_rx_credit_o,
    output cj_pkg::flit_t       [30:8] link_tx_flit_o,
    input  cj_pkg::credit_t     [30:8] link_tx_credit_i,
    output logic                [30:8] link_sleep_req_o,
    input  logic                [30:8] link_sleep_ack_i,
    input  logic                [30:8] link_up_i,
    output logic                [30:8] link_ready_o,
    input  logic                       quiet_watch_i,
    input  logic                       quiet_settled_i,
    input  int                         quiet_scope_i,
    output logic                [ 7:0] quiet_credits_out_o,
    output int                         quiet_netif_probes_o,
    output int                         quiet_gate_probes_o,
    output int                         quiet_sram_probes_o,
    output int                         quiet_file_probes_o,
    output int                         quiet_enables_o,
    output logic                [31:0] quiet_sleep_req_o,
    output int                         quiet_load_probes_o,
    output int                         rule_packets_o
);

  cj_dfr u_dfr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_resp_o      (apb_resp_o),
      .irq_o           (irq_o),
      .cl_req_i        (cl_req_i),
      .cl_resp_o       (cl_resp_o),
      .mem_req_o       (mem_req_o),
      .mem_resp_i      (mem_resp_i),
      .link_rx_flit_i  (link_rx_flit_i),
      .link_rx_credit_o(link_rx_credit_o),
      .link_tx_flit_o  (link_tx_flit_o),
      .link_tx_credit_i(link_tx_credit_i),
      .link_sleep_req_o(link_sleep_req_o),
      .link_sleep_ack_i(link_sleep_ack_i),
      .link_up_i       (link_up_i),
      .link_ready_o    (link_ready_o)
  );

  // Reset synchronizer at power-on
  // We start the synchronizer at 1, as if rst_ni had been high before, so the first reset reaches every
  // flop when rst_ni falls. From a random 0 the synchronized reset would get no falling edge in this
  // two-state simulation, and the flops behind it would keep their random state until the first clock
  // edge, where in silicon the low level clears them at once.
  initial u_dfr.u_reset_sync.sync_q = '1;

  // The quiet probes bind inside this block, which keeps its own copy of group_quiet_pkg, so the window and
  // the totals pass through ports
  always_comb group_quiet_pkg::watching = quiet_watch_i;
  always_comb group_quiet_pkg::settled = quiet_settled_i;
  always_comb group_quiet_pkg::scope = quiet_scope_i;
  assign quiet_gate_probes_o = group_quiet_pkg::gate_probes;
  assign quiet_sram_probes_o = group_quiet_pkg::sram_probes;
  assign quiet_file_probes_o = group_quiet_pkg::file_probes;
  assign quiet_enables_o     = group_quiet_pkg::enables_high;
  assign quiet_load_probes_o = group_quiet_pkg::load_probes;
  assign quiet_netif_probes_o = group_quiet_pkg::netif_probes;

  // Terminal link checkers bound in the endpoints
  assign rule_packets_o      = group_rule_pkg::packets;

  // Terminal and loopback outputs never sleep, so the window waits for their requests inside the node
  assign quiet_sleep_req_o = u_dfr.sleep_req;

  // Injection credits outstanding per endpoint, which the held-credit check needs as its condition
  for (genvar k = 0; k < 8; k++) begin : g_credits
    assign quiet_credits_out_o[k] = !u_dfr.g_endpoint[k].u_endpoint.u_netif.u_inject.credits_home;
  end

  always @(negedge quiet_watch_i) group_quiet_pkg::list_loud();

endmodule
