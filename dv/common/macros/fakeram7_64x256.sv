// Simulation model of the ASAP7 platform's fakeram7_64x256 macro, from its LEF pins and Liberty arcs
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem     [64];
  logic [255:0] rd_word;

  // Write or read on the rising edge
  // An unknown enable or address while the macro may be selected spoils what it could touch,
  // so X from the netlist shows up in the data rather than being read as a clean 0.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_word <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_word <= 'x;
      if (we_in !== 1'b0) begin
        for (int i = 0; i < 64; i++) mem[i] <= 'x;
      end
    end
  end

  // Clock to read data, 218 ps in the Liberty arc. CJ_MACRO_READ_DELAY is set by the gate-level bench
  // only, because the Verilator benches clock at a few time units.
`ifdef CJ_MACRO_READ_DELAY
  assign #(`CJ_MACRO_READ_DELAY) rd_out = rd_word;
`else
  assign rd_out = rd_word;
`endif

endmodule
