// Timing slice of cj_dfr: one endpoint injecting into the router's input port of its terminal
module cj_syn_inject #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cj_pkg::router_cfg_t                               cfg_i,
    input  cj_pkg::axi_req_t                                  slv_req_i,
    output cj_pkg::axi_resp_t                                 slv_resp_o,
    output cj_pkg::axi_req_t                                  mst_req_o,
    input  cj_pkg::axi_resp_t                                 mst_resp_i,
    input  cj_pkg::flit_t                                     rx_flit_i,
    output cj_pkg::credit_t                                   rx_credit_o,
    input  cj_pkg::estimate_t                                 estimate_i,
    output logic                [                   8:0]      events_o,
    output logic                                              drained_o,
    input  logic                                              link_up_i,
    input  logic                [          NumPorts-1:0]      port_down_i,
    input  logic                [cj_pkg::StampWidth-1:0]      time_i,
    output cj_pkg::vc_cand_t    [            NumVcs-1:0]      cand_o,
    output cj_pkg::vc_cand_t    [            NumVcs-1:0]      next_o,
    output cj_pkg::vc_cand_t    [            NumVcs-1:0][1:0] va_cand_o,
    output logic                [          NumPorts-1:0]      head_ports_o,
    input  cj_pkg::in_grant_t                                 va_offer_i,
    input  cj_pkg::in_grant_t                                 va_refuse_i,
    output cj_pkg::send_t                                     send_o,
    output logic                                              avoid_valid_o,
    output logic                                              avoid_bank_o,
    input  cj_pkg::in_grant_t                                 va_grant_i,
    input  cj_pkg::in_grant_t                                 sa_grant_i,
    output cj_pkg::flit_t                                     xbar_flit_o,
    output logic                [          NumPorts-1:0]      rx_head_ports_o,
    output logic                                              drop_o,
    output logic                                              conflict_o,
    output logic                                              empty_o,
    input  cj_pkg::ugal_table_t                               reeval_i,
    output logic                                              progressive_o,
    output logic                                              active_o
);

  cj_pkg::flit_t   inject_flit;
  cj_pkg::credit_t inject_credit;

  cj_endpoint #(
      .Cfg      (Cfg),
      .TermIndex(0)
  ) u_endpoint (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .slv_req_i             (slv_req_i),
      .slv_resp_o            (slv_resp_o),
      .mst_req_o             (mst_req_o),
      .mst_resp_i            (mst_resp_i),
      .tx_flit_o             (inject_flit),
      .tx_credit_i           (inject_credit),
      .rx_flit_i             (rx_flit_i),
      .rx_credit_o           (rx_credit_o),
      .event_request_o       (events_o[0]),
      .event_timeout_o       (events_o[1]),
      .event_late_o          (events_o[2]),
      .event_decerr_o        (events_o[3]),
      .event_lifetime_drop_o (events_o[4]),
      .event_route_drop_o    (events_o[5]),
      .drained_o             (drained_o),
      .event_rsp_route_drop_o(events_o[6]),
      .estimate_i            (estimate_i),
      .event_nonminimal_o    (events_o[7]),
      .cut_event_o           (events_o[8])
  );

  // Terminal 0 is router port 0, whose input port takes the flits straight from the pins
  cj_input_port #(
      .Cfg      (Cfg),
      .PortIndex(0)
  ) u_input_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .link_up_i      (link_up_i),
      .port_down_i    (port_down_i),
      .time_i         (time_i),
      .rx_flit_i      (inject_flit),
      .rx_credit_o    (inject_credit),
      .cand_o         (cand_o),
      .next_o         (next_o),
      .va_cand_o      (va_cand_o),
      .head_ports_o   (head_ports_o),
      .va_offer_i     (va_offer_i),
      .va_refuse_i    (va_refuse_i),
      .send_o         (send_o),
      .avoid_valid_o  (avoid_valid_o),
      .avoid_bank_o   (avoid_bank_o),
      .va_grant_i     (va_grant_i),
      .sa_grant_i     (sa_grant_i),
      .xbar_flit_o    (xbar_flit_o),
      .rx_head_ports_o(rx_head_ports_o),
      .drop_o         (drop_o),
      .conflict_o     (conflict_o),
      .empty_o        (empty_o),
      .reeval_i       (reeval_i),
      .progressive_o  (progressive_o),
      .active_o       (active_o)
  );

endmodule
