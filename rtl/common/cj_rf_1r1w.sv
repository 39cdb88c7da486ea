// One-read one-write register file wrapper.
// The array is split into banks of at most MacroBits so that synthesis never
// sees one memory above its size limit. Every bank is read combinationally and
// the selected word is registered, so the caller sees one read port.

// Synthesis always takes the macros. CJ_RAM_MACROS selects them in simulation, with the models of
// dv/common/macros.
`ifdef SYNTHESIS
`define CJ_RF_1R1W_MACROS
`elsif CJ_RAM_MACROS
`define CJ_RF_1R1W_MACROS
`endif

module cj_rf_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 16,
    parameter int unsigned MacroBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 rst_ni
);

  // Rows per bank are a power of two unless one bank holds everything
  localparam int unsigned MaxRows = (MacroBits / Width > 0) ? MacroBits / Width : 1;
  localparam int unsigned RowWidth = ($clog2(MaxRows + 1) > 2) ? $clog2(MaxRows + 1) - 1 : 1;
  localparam int unsigned BankRows = (Depth <= MaxRows) ? Depth : (1 << RowWidth);
  localparam int unsigned Banks = (Depth + BankRows - 1) / BankRows;

  logic [Banks-1:0][Width-1:0] bank_word;
  logic [Width-1:0]            rdata_q;

`ifdef CJ_RF_1R1W_MACROS
  // Arrays above MacroBits become tiles of a register-file macro, whose read data is registered
  // inside. Up to 64 words take fakeregfile_64x64 and deeper arrays fakeregfile_128x64, and the last
  // tile row may be partly unused. The tile row of a read is registered beside it to pick the word
  // a cycle later.
  localparam int unsigned TileRows = (Depth <= 64) ? 64 : 128;
  localparam int unsigned TileWidth = 64;
  localparam bit UseMacro = (Depth * Width) > MacroBits;

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + TileRows - 1) / TileRows;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrWidth = $clog2(TileRows);
    localparam int unsigned RowSelectWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + RowSelectWidth;

    logic [    FullAddrWidth-1:0]                        write_address;
    logic [    FullAddrWidth-1:0]                        read_address;
    logic [   RowSelectWidth-1:0]                        write_row;
    logic [   RowSelectWidth-1:0]                        read_row;
    logic [   RowSelectWidth-1:0]                        read_row_q;
    logic [             Rows-1:0][Columns*TileWidth-1:0] row_word;
    logic [Columns*TileWidth-1:0]                        padded_wdata;

    assign write_address = FullAddrWidth'(waddr_i);
    assign read_address = FullAddrWidth'(raddr_i);
    assign write_row = (Rows > 1) ? write_address[FullAddrWidth-1:TileAddrWidth] : '0;
    assign read_row = (Rows > 1) ? read_address[FullAddrWidth-1:TileAddrWidth] : '0;
    assign padded_wdata = (Columns * TileWidth)'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (TileRows == 64) begin : g_short
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (re_i && read_row == RowSelectWidth'(r)),
              .raddr_in (read_address[TileAddrWidth-1:0]),
              .rdata_out(row_word[r][c*TileWidth+:TileWidth]),
              .wen_in   (we_i && write_row == RowSelectWidth'(r)),
              .waddr_in (write_address[TileAddrWidth-1:0]),
              .wdata_in (padded_wdata[c*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_long
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (re_i && read_row == RowSelectWidth'(r)),
              .raddr_in (read_address[TileAddrWidth-1:0]),
              .rdata_out(row_word[r][c*TileWidth+:TileWidth]),
              .wen_in   (we_i && write_row == RowSelectWidth'(r)),
              .waddr_in (write_address[TileAddrWidth-1:0]),
              .wdata_in (padded_wdata[c*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    logic             read_q;
    logic [Width-1:0] macro_word;
    logic [Width-1:0] held_word_q;

    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // The macro's output is only good for the cycle after a read, so we keep a copy to hold the
    // word until the next read as the flop model does
    assign macro_word = Width'(row_word[read_row_q]);

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        held_word_q <= macro_word;
      end
    end

    assign bank_word = '0;
    assign rdata_q   = read_q ? macro_word : held_word_q;
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro && Banks == 1) begin : g_single
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    assign bank_word[0] = mem_q[raddr_i];

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= bank_word[0];
      end
    end
  end else if (!UseMacro) begin : g_banked
    localparam int unsigned SelectWidth = AddrWidth - RowWidth;

    logic [SelectWidth-1:0] write_bank;
    logic [SelectWidth-1:0] read_bank;

    assign write_bank = waddr_i[AddrWidth-1:RowWidth];
    assign read_bank  = raddr_i[AddrWidth-1:RowWidth];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      localparam int unsigned Rows = (Depth - b * BankRows < BankRows) ? Depth - b * BankRows : BankRows;
      localparam int unsigned BankRowWidth = (Rows > 1) ? $clog2(Rows) : 1;

      logic [BankRowWidth-1:0] write_row;
      logic [BankRowWidth-1:0] read_row;
      logic [       Width-1:0] mem_q     [Rows];

      // The last bank can be shorter, so the row index is cut to its size
      assign write_row = BankRowWidth'(waddr_i[RowWidth-1:0]);
      assign read_row  = BankRowWidth'(raddr_i[RowWidth-1:0]);

      always_ff @(posedge clk_i) begin
        if (we_i && write_bank == SelectWidth'(b)) begin
          mem_q[write_row] <= wdata_i;
        end
      end

      assign bank_word[b] = mem_q[read_row];
    end

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= bank_word[read_bank];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_waddr_in_range :
  assert property (we_i |-> 32'(waddr_i) < Depth);
  a_raddr_in_range :
  assert property (re_i |-> 32'(raddr_i) < Depth);
`endif

endmodule

`undef CJ_RF_1R1W_MACROS
