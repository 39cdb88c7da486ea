// Timing slice of cj_router: one crossbar output, its link guard and its output port, from the
// column buffers through the packet drain into the transmit register
module cj_syn_drain #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumRows = NumPorts / Cfg.subswitch
) (
    input logic clk_i,
    input logic rst_ni,
    input cj_pkg::xbar_grant_t [NumRows-1:0] grant_i,
    input cj_pkg::flit_t [NumPorts-1:0] row_flit_i,
    output logic [NumRows-1:0] col_free_o,
    input logic link_up_i,
    input logic draw_valid_i,
    input logic [15:0] idle_time_i,
    input logic [cj_pkg::StampWidth-1:0] time_i,
    input logic busy_i,
    input logic sleep_ack_i,
    output cj_pkg::flit_t tx_flit_o,
    output logic sleep_req_o,
    output cj_pkg::link_state_e state_o,
    output logic committed_o,
    output logic pending_o,
    output logic drop_o,
    output logic [3:0] events_o
);

  cj_pkg::flit_t column_flit;
  cj_pkg::flit_t port_flit;
  logic          column_ready;
  logic          port_ready;
  logic          column_active;
  logic          guard_active;
  logic          port_active;

  cj_xbar_output #(
      .Cfg(Cfg)
  ) u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .grant_i     (grant_i),
      .row_flit_i  (row_flit_i),
      .col_free_o  (col_free_o),
      .out_flit_o  (column_flit),
      .out_ready_i (column_ready),
      .pending_o   (pending_o),
      .column_clk_i(clk_i),
      .active_o    (column_active)
  );

  cj_link_guard #(
      .Cfg(Cfg)
  ) u_link_guard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .draw_valid_i(draw_valid_i),
      .flit_i      (column_flit),
      .ready_o     (column_ready),
      .flit_o      (port_flit),
      .port_ready_i(port_ready),
      .state_o     (state_o),
      .committed_o (committed_o),
      .drop_o      (drop_o),
      .active_o    (guard_active)
  );

  cj_output_port #(
      .Cfg(Cfg)
  ) u_output_port (
      .clk_i        (clk_i),
      .timer_clk_i  (clk_i),
      .rst_ni       (rst_ni),
      .idle_time_i  (idle_time_i),
      .time_i       (time_i),
      .flit_i       (port_flit),
      .ready_o      (port_ready),
      .tx_flit_o    (tx_flit_o),
      .busy_i       (busy_i),
      .sleep_req_o  (sleep_req_o),
      .sleep_ack_i  (sleep_ack_i),
      .link_up_i    (link_up_i),
      .flit_event_o (events_o[0]),
      .sleep_event_o(events_o[1]),
      .active_o     (port_active)
  );

  assign events_o[2] = column_active || guard_active;
  assign events_o[3] = port_active;

endmodule
