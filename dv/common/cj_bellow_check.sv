// Bellow memory ordering: every read returns the last data written to its slot
module cj_bellow_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 wr_valid_i,
    input logic [AddrWidth-1:0] wr_addr_i,
    input logic [    Width-1:0] wr_data_i,
    input logic                 rd_valid_i,
    input logic [AddrWidth-1:0] rd_addr_i,
    input logic [    Width-1:0] rd_data_o
);

  // Slot contents survive a reset, but a write still in the bellow does not, so reads are checked
  // only against writes made since the last reset
  logic [Depth-1:0] known_q;
  logic [Width-1:0] value_q  [Depth];
  logic             expect_valid_q;
  logic [Width-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= rd_valid_i && known_q[rd_addr_i];
      expect_q <= value_q[rd_addr_i];
      if (wr_valid_i) begin
        known_q[wr_addr_i] <= 1'b1;
        value_q[wr_addr_i] <= wr_data_i;
      end
    end
  end

  a_read_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_valid_q |-> rd_data_o == expect_q);

endmodule

bind cj_bellow_mem cj_bellow_check #(
    .Depth(Depth),
    .Width(Width)
) u_order_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_addr_i (wr_addr_i),
    .wr_data_i (wr_data_i),
    .rd_valid_i(rd_valid_i),
    .rd_addr_i (rd_addr_i),
    .rd_data_o (rd_data_o)
);
