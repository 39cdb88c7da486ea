// Tiled crossbar of 4x4 subswitches with column buffers
module cj_crossbar #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumRows = NumPorts / Cfg.subswitch
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  cj_pkg::xbar_grant_t [ NumRows-1:0][NumPorts-1:0] grant_i,
    output logic                [ NumRows-1:0][NumPorts-1:0] col_free_o,
    input  cj_pkg::flit_t       [NumPorts-1:0]               row_flit_i,
    output cj_pkg::flit_t       [NumPorts-1:0]               out_flit_o,
    input  logic                [NumPorts-1:0]               out_ready_i,
    output logic                [NumPorts-1:0]               pending_o,
    input  logic                [NumPorts-1:0]               column_clk_i,
    output logic                [NumPorts-1:0]               active_o
);

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    cj_pkg::xbar_grant_t [NumRows-1:0] column_grant;
    logic                [NumRows-1:0] column_free;

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      assign column_grant[r]  = grant_i[r][o];
      assign col_free_o[r][o] = column_free[r];
    end

    cj_xbar_output #(
        .Cfg(Cfg)
    ) u_output (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .grant_i     (column_grant),
        .row_flit_i  (row_flit_i),
        .col_free_o  (column_free),
        .out_flit_o  (out_flit_o[o]),
        .out_ready_i (out_ready_i[o]),
        .pending_o   (pending_o[o]),
        .column_clk_i(column_clk_i[o]),
        .active_o    (active_o[o])
    );
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Every input sends one flit per cycle at most, so a row grants each of its inputs once
  for (genvar r = 0; r < NumRows; r++) begin : g_check_row
    for (genvar k = 0; k < Cfg.subswitch; k++) begin : g_check_input
      logic [NumPorts-1:0] names_input;
      for (genvar o = 0; o < NumPorts; o++) begin : g_check_output
        assign names_input[o] = grant_i[r][o].valid && 32'(grant_i[r][o].offset) == k;
      end
      a_input_granted_once :
      assert property ($onehot0(names_input));
    end
  end
`endif

endmodule
