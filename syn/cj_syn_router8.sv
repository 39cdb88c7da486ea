// cj_router in the eight-port configuration of the router-level tests, for the gate-level power run
module cj_syn_router8 #(
    localparam int unsigned NumPorts = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cj_pkg::router_cfg_t                cfg_i,
    input  cj_pkg::flit_t       [NumPorts-1:0] rx_flit_i,
    output cj_pkg::credit_t     [NumPorts-1:0] rx_credit_o,
    output cj_pkg::flit_t       [NumPorts-1:0] tx_flit_o,
    input  cj_pkg::credit_t     [NumPorts-1:0] tx_credit_i,
    output logic                [NumPorts-1:0] tx_sleep_req_o,
    input  logic                [NumPorts-1:0] tx_sleep_ack_i,
    input  logic                [NumPorts-1:0] link_up_i,
    output logic                [NumPorts-1:0] link_ready_o,
    output logic                               drained_o
);

  // Terminals 0 and 1, loopback 7, 512-flit buffers on ports 5 and 6
  function automatic cj_pkg::cfg_t eight_port_cfg();
    cj_pkg::cfg_t cfg;
    cfg = cj_pkg::DefaultCfg;
    cfg.num_ports = NumPorts;
    cfg.num_terminals = 2;
    cfg.deep_first = 5;
    cfg.deep_last = 6;
    cfg.loop_port = 7;
    return cfg;
  endfunction

  localparam cj_pkg::cfg_t Cfg = eight_port_cfg();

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
      /* verilator lint_off PINCONNECTEMPTY */  // counters and estimates are read by cj_regs only
      .flit_in_event_o (),
      .flit_out_event_o(),
      .sleep_event_o   (),
      .conflict_event_o(),
      .drop_event_o    (),
      .discard_event_o (),
      .credit_used_o   (),
      .estimate_o      (),
      .divert_event_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
