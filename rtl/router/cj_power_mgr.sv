// Clock gates of the router's gated regions.
// Every input port, allocator slice, output port and crossbar column has its own gate,
// open while the region reports pending work. An input port also opens for a flit on its
// receive pins, one cycle before the receive register loads it. All gates stay open
// during reset, so that a reset held from time zero still reaches the flops behind them.
module cj_power_mgr #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumPorts-1:0] rx_valid_i,
    input  logic [NumPorts-1:0] input_active_i,
    input  logic [NumPorts-1:0] va_active_i,
    input  logic [NumPorts-1:0] sa_active_i,
    input  logic [NumPorts-1:0] column_active_i,
    input  logic [NumPorts-1:0] guard_active_i,
    input  logic [NumPorts-1:0] credit_active_i,
    input  logic [NumPorts-1:0] port_active_i,
    input  logic                status_active_i,
    output logic [NumPorts-1:0] input_clk_o,
    output logic [NumPorts-1:0] alloc_clk_o,
    output logic [NumPorts-1:0] column_clk_o,
    output logic [NumPorts-1:0] output_clk_o,
    output logic                status_clk_o
);

  logic [NumPorts-1:0] input_enable;
  logic [NumPorts-1:0] alloc_enable;
  logic [NumPorts-1:0] column_enable;
  logic [NumPorts-1:0] output_enable;
  logic                status_enable;

  // Enables
  assign input_enable  = rx_valid_i | input_active_i | {NumPorts{!rst_ni}};
  assign alloc_enable  = va_active_i | sa_active_i | {NumPorts{!rst_ni}};
  assign column_enable = column_active_i | {NumPorts{!rst_ni}};
  assign output_enable = guard_active_i | credit_active_i | port_active_i | {NumPorts{!rst_ni}};
  assign status_enable = status_active_i || !rst_ni;

  // Gates
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    cj_clock_gate u_input_gate (
        .clk_i    (clk_i),
        .en_i     (input_enable[p]),
        .test_en_i(1'b0),
        .clk_o    (input_clk_o[p])
    );

    cj_clock_gate u_alloc_gate (
        .clk_i    (clk_i),
        .en_i     (alloc_enable[p]),
        .test_en_i(1'b0),
        .clk_o    (alloc_clk_o[p])
    );

    cj_clock_gate u_column_gate (
        .clk_i    (clk_i),
        .en_i     (column_enable[p]),
        .test_en_i(1'b0),
        .clk_o    (column_clk_o[p])
    );

    cj_clock_gate u_output_gate (
        .clk_i    (clk_i),
        .en_i     (output_enable[p]),
        .test_en_i(1'b0),
        .clk_o    (output_clk_o[p])
    );
  end

  cj_clock_gate u_status_gate (
      .clk_i    (clk_i),
      .en_i     (status_enable),
      .test_en_i(1'b0),
      .clk_o    (status_clk_o)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_enables_known :
  assert property (!$isunknown(
      {input_enable, alloc_enable, column_enable, output_enable, status_enable}
  ));
`endif

endmodule
