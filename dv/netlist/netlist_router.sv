// cj_router at the eight-port test size, for a gate-level netlist of one router
module netlist_router
  import cj_pkg::*;
#(
    localparam cfg_t Cfg = cj_test_cfg_pkg::EightPortCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  router_cfg_t                                            cfg_i,
    input  flit_t       [NumPorts-1:0]                             rx_flit_i,
    output credit_t     [NumPorts-1:0]                             rx_credit_o,
    output flit_t       [NumPorts-1:0]                             tx_flit_o,
    input  credit_t     [NumPorts-1:0]                             tx_credit_i,
    output logic        [NumPorts-1:0]                             tx_sleep_req_o,
    input  logic        [NumPorts-1:0]                             tx_sleep_ack_i,
    input  logic        [NumPorts-1:0]                             link_up_i,
    output logic        [NumPorts-1:0]                             link_ready_o,
    output logic                                                   drained_o,
    output logic        [NumPorts-1:0]                             flit_in_event_o,
    output logic        [NumPorts-1:0]                             flit_out_event_o,
    output logic        [NumPorts-1:0]                             sleep_event_o,
    output logic        [NumPorts-1:0]                             wake_event_o,
    output logic        [NumPorts-1:0]                             conflict_event_o,
    output logic        [NumPorts-1:0]                             drop_event_o,
    output logic        [NumPorts-1:0]                             discard_event_o,
    output logic        [NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] credit_used_o,
    output estimate_t                                              estimate_o,
    output logic        [NumPorts-1:0]                             divert_event_o
);

  cj_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .rx_flit_i       (rx_flit_i),
      .rx_credit_o     (rx_credit_o),
      .tx_flit_o       (tx_flit_o),
      .tx_credit_i     (tx_credit_i),
      .tx_sleep_req_o  (tx_sleep_req_o),
      .tx_sleep_ack_i  (tx_sleep_ack_i),
      .link_up_i       (link_up_i),
      .link_ready_o    (link_ready_o),
      .drained_o       (drained_o),
      .flit_in_event_o (flit_in_event_o),
      .flit_out_event_o(flit_out_event_o),
      .sleep_event_o   (sleep_event_o),
      .wake_event_o    (wake_event_o),
      .conflict_event_o(conflict_event_o),
      .drop_event_o    (drop_event_o),
      .discard_event_o (discard_event_o),
      .credit_used_o   (credit_used_o),
      .estimate_o      (estimate_o),
      .divert_event_o  (divert_event_o)
  );

endmodule
