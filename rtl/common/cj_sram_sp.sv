// Single-port SRAM wrapper

// Synthesis always takes the macros. CJ_RAM_MACROS selects them in simulation, with the models of
// dv/common/macros.
`ifdef SYNTHESIS
`define CJ_SRAM_SP_MACROS
`elsif CJ_RAM_MACROS
`define CJ_SRAM_SP_MACROS
`endif

module cj_sram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned MacroBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam bit UseMacro = (Depth * Width) > MacroBits;
  localparam bit Shape256x256 = (Depth == 256) && (Width == 256);
  localparam bit Shape32x256 = (Depth == 32) && (Width == 256);

  // The shape check also runs in simulation so that a bad size fails before synthesis.
  if (UseMacro && !Shape256x256 && !Shape32x256) begin : g_bad_shape
    $fatal(1, "cj_sram_sp: no fakeram7 macro for %0d x %0d", Depth, Width);
  end

`ifdef CJ_SRAM_SP_MACROS
  localparam bit UseFlops = !UseMacro;

  if (UseMacro && Shape256x256) begin : g_macro_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (UseMacro && Shape32x256) begin : g_macro_64x256
    // Only the lower half of the 64-word macro is used, which keeps one macro per bank.
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in({1'b0, addr_i}),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end
`else
  localparam bit UseFlops = 1'b1;
`endif

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking

  a_addr_in_range :
  assert property (ce_i |-> 32'(addr_i) < Depth);
  a_controls_known :
  assert property (!$isunknown(ce_i) && (!ce_i || !$isunknown(we_i)));
`endif

endmodule

`undef CJ_SRAM_SP_MACROS
