// One crossbar output with its column buffers at NumPorts ports
module cj_pnr_xbar_output #(
    parameter int unsigned NumPorts = 8,
    localparam cj_pkg::cfg_t Cfg = cj_pnr_pkg::ports_cfg(NumPorts),
    localparam int unsigned NumRows = NumPorts / Cfg.subswitch
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cj_pkg::xbar_grant_t [ NumRows-1:0] grant_i,
    input  cj_pkg::flit_t       [NumPorts-1:0] row_flit_i,
    output logic                [ NumRows-1:0] col_free_o,
    output cj_pkg::flit_t                      out_flit_o,
    input  logic                               out_ready_i,
    output logic                               pending_o,
    output logic                               active_o
);

  // The column clock comes from a gate in the router. The unit runs on the core clock, as the
  // gate's enable is timed in the allocator units.
  cj_xbar_output #(
      .Cfg(Cfg)
  ) u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .grant_i     (grant_i),
      .row_flit_i  (row_flit_i),
      .col_free_o  (col_free_o),
      .out_flit_o  (out_flit_o),
      .out_ready_i (out_ready_i),
      .pending_o   (pending_o),
      .column_clk_i(clk_i),
      .active_o    (active_o)
  );

endmodule
