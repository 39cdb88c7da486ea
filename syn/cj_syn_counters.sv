// Timing slice of cj_dfr: one endpoint with cj_regs, its events driving every terminal's counters
module cj_syn_counters #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumTerms = Cfg.num_terminals
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cj_pkg::apb_req_t                 apb_req_i,
    output cj_pkg::apb_resp_t                apb_resp_o,
    output logic                             irq_o,
    input  cj_pkg::axi_req_t                 slv_req_i,
    output cj_pkg::axi_resp_t                slv_resp_o,
    output cj_pkg::axi_req_t                 mst_req_o,
    input  cj_pkg::axi_resp_t                mst_resp_i,
    output cj_pkg::flit_t                    tx_flit_o,
    input  cj_pkg::credit_t                  tx_credit_i,
    input  cj_pkg::flit_t                    rx_flit_i,
    output cj_pkg::credit_t                  rx_credit_o,
    input  cj_pkg::estimate_t                estimate_i,
    input  logic                             router_drained_i,
    input  logic              [NumPorts-1:0] flit_in_i,
    input  logic              [NumPorts-1:0] flit_out_i,
    input  logic              [NumPorts-1:0] sleep_req_i,
    input  logic              [NumPorts-1:0] sleep_ack_i,
    input  logic              [2*NumPorts-1:0] route_drop_i,
    input  logic              [NumPorts-1:0] bellow_conflict_i,
    input  logic              [NumPorts-1:0] progressive_i
);

  cj_pkg::router_cfg_t cfg;
  logic                request;
  logic                timeout;
  logic                late;
  logic                decerr;
  logic                lifetime_drop;
  logic                cut;
  logic                route_drop;
  logic                rsp_route_drop;
  logic                nonminimal;
  logic                drained;

  cj_endpoint #(
      .Cfg      (Cfg),
      .TermIndex(0)
  ) u_endpoint (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .slv_req_i             (slv_req_i),
      .slv_resp_o            (slv_resp_o),
      .mst_req_o             (mst_req_o),
      .mst_resp_i            (mst_resp_i),
      .tx_flit_o             (tx_flit_o),
      .tx_credit_i           (tx_credit_i),
      .rx_flit_i             (rx_flit_i),
      .rx_credit_o           (rx_credit_o),
      .event_request_o       (request),
      .event_timeout_o       (timeout),
      .event_late_o          (late),
      .event_decerr_o        (decerr),
      .event_lifetime_drop_o (lifetime_drop),
      .event_route_drop_o    (route_drop),
      .drained_o             (drained),
      .event_rsp_route_drop_o(rsp_route_drop),
      .estimate_i            (estimate_i),
      .event_nonminimal_o    (nonminimal),
      .cut_event_o           (cut)
  );

  // The one endpoint stands in for all of them, so the shared sums see flops on every input
  cj_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_resp_o       (apb_resp_o),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .router_drained_i (router_drained_i),
      .ep_drained_i     ({NumTerms{drained}}),
      .flit_in_i        (flit_in_i),
      .flit_out_i       (flit_out_i),
      .sleep_req_i      (sleep_req_i),
      .sleep_ack_i      (sleep_ack_i),
      .route_drop_i     (route_drop_i),
      .bellow_conflict_i(bellow_conflict_i),
      .progressive_i    (progressive_i),
      .ep_route_drop_i  ({NumTerms{rsp_route_drop, route_drop}}),
      .nonminimal_i     ({NumTerms{nonminimal}}),
      .request_i        ({NumTerms{request}}),
      .timeout_i        ({NumTerms{timeout}}),
      .late_response_i  ({NumTerms{late}}),
      .decode_error_i   ({NumTerms{decerr}}),
      .lifetime_drop_i  ({NumTerms{lifetime_drop}}),
      .cut_packet_i     ({NumTerms{cut}})
  );

endmodule
