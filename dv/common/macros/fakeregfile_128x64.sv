// Simulation model of the ASAP7 platform's fakeregfile_128x64 macro, from its LEF pins and Liberty arcs
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem       [128];
  logic [63:0] read_word;

  // Write port on the rising edge of wclk, bit by bit under the mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      for (int b = 0; b < 64; b++) begin
        if (wmask_in[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
        else if (wmask_in[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
      end
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < 128; i++) mem[i] <= 'x;
    end
  end

  // Read port on the rising edge of rclk
  // Both ports update after the edge, so a read of the word written at the same edge returns
  // the old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      read_word <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      read_word <= 'x;
    end
  end

  // Clock to read data, 218 ps in the Liberty arc. CJ_MACRO_READ_DELAY is set by the gate-level bench
  // only, because the Verilator benches clock at a few time units.
`ifdef CJ_MACRO_READ_DELAY
  assign #(`CJ_MACRO_READ_DELAY) rdata_out = read_word;
`else
  assign rdata_out = read_word;
`endif

endmodule
