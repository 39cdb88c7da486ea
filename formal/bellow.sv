// Abstract environments of the two-bank bellow memory

// Shared driver rules: the write announced in the cycle before, reads that keep off the avoided bank
module bellow_rules #(
    parameter int unsigned AddrWidth = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wr_valid,
    input logic [AddrWidth-1:0] wr_addr,
    input logic                 rd_valid,
    input logic [AddrWidth-1:0] rd_addr,
    input logic                 next_wr_valid,
    input logic                 next_wr_bank,
    input logic                 avoid_valid,
    input logic                 avoid_bank
);

  logic announced_valid_q;
  logic announced_bank_q;
  logic avoid_valid_q;
  logic avoid_bank_q;
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= rst_n;
    announced_valid_q <= next_wr_valid;
    announced_bank_q <= next_wr_bank;
    avoid_valid_q <= avoid_valid;
    avoid_bank_q <= avoid_bank;
  end

  always @* begin
    if (started_q && rst_n) begin
      assume (wr_valid == announced_valid_q);
      if (wr_valid) assume (wr_addr[0] == announced_bank_q);
      if (rd_valid && avoid_valid_q) assume (rd_addr[0] != avoid_bank_q);
    end
    if (!started_q || !rst_n) begin
      assume (!wr_valid && !rd_valid);
    end
  end

endmodule

// Every read returns the last data written to its slot, watched on one symbolic slot
module bellow_last_write (
    input logic clk
);

  localparam int unsigned Width = 5;
  localparam int unsigned AddrWidth = 3;

  (* anyseq *) logic                 wr_valid;
  (* anyseq *) logic [AddrWidth-1:0] wr_addr;
  (* anyseq *) logic [    Width-1:0] wr_data;
  (* anyseq *) logic                 rd_valid;
  (* anyseq *) logic [AddrWidth-1:0] rd_addr;
  (* anyseq *) logic                 next_wr_valid;
  (* anyseq *) logic                 next_wr_bank;
  (* anyconst *) logic [AddrWidth-1:0] watch;

  logic             rst_n;
  logic [Width-1:0] rd_data;
  logic             avoid_valid;
  logic             avoid_bank;

  logic             reset_done_q;
  logic             known_q;
  logic [Width-1:0] value_q;
  logic             check_q;
  logic [Width-1:0] expect_q;

  initial reset_done_q = 1'b0;
  assign rst_n = reset_done_q;

  bellow_dut dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_valid_i     (wr_valid),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .rd_valid_i     (rd_valid),
      .rd_addr_i      (rd_addr),
      .rd_data_o      (rd_data),
      .next_wr_valid_i(next_wr_valid),
      .next_wr_bank_i (next_wr_bank),
      .avoid_valid_o  (avoid_valid),
      .avoid_bank_o   (avoid_bank),
      .conflict_o     (),
      .busy_o         ()
  );

  bellow_rules rules (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .next_wr_valid(next_wr_valid),
      .next_wr_bank (next_wr_bank),
      .avoid_valid  (avoid_valid),
      .avoid_bank   (avoid_bank)
  );

  // Shadow of the watched slot
  always @(posedge clk) begin
    reset_done_q <= 1'b1;
    if (!rst_n) begin
      known_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      check_q <= rd_valid && rd_addr == watch && known_q;
      expect_q <= value_q;
      if (wr_valid && wr_addr == watch) begin
        known_q <= 1'b1;
        value_q <= wr_data;
      end
    end
  end

  always @* begin
    if (rst_n && check_q) assert (rd_data == expect_q);
  end

endmodule

// Reads of one VC return its writes in order. Slots are taken from a free pool and each VC reads
// its slots in the order it wrote them, as the input port's lists do, and the data carry the VC
// and a write count so that a read from the wrong slot or of stale data is seen.
module bellow_vc_order (
    input logic clk
);

  localparam int unsigned Depth = 8;
  localparam int unsigned AddrWidth = 3;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned Width = 1 + CountWidth;

  (* anyseq *) logic                 wr_valid;
  (* anyseq *) logic [AddrWidth-1:0] wr_addr;
  (* anyseq *) logic                 wr_vc;
  (* anyseq *) logic                 rd_valid;
  (* anyseq *) logic [AddrWidth-1:0] rd_addr;
  (* anyseq *) logic                 rd_vc;
  (* anyseq *) logic                 next_wr_valid;
  (* anyseq *) logic                 next_wr_bank;

  logic                  rst_n;
  logic [     Width-1:0] wr_data;
  logic [     Width-1:0] rd_data;
  logic                  avoid_valid;
  logic                  avoid_bank;

  logic                  reset_done_q;
  logic [     Depth-1:0] used_q;
  logic [     Depth-1:0] slot_vc_q;
  logic [CountWidth-1:0] slot_count_q [Depth];
  logic [CountWidth-1:0] written_q    [2];
  logic [CountWidth-1:0] read_q       [2];
  logic                  check_q;
  logic [     Width-1:0] expect_q;

  initial reset_done_q = 1'b0;
  assign rst_n = reset_done_q;
  assign wr_data = {wr_vc, written_q[wr_vc]};

  bellow_dut dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_valid_i     (wr_valid),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .rd_valid_i     (rd_valid),
      .rd_addr_i      (rd_addr),
      .rd_data_o      (rd_data),
      .next_wr_valid_i(next_wr_valid),
      .next_wr_bank_i (next_wr_bank),
      .avoid_valid_o  (avoid_valid),
      .avoid_bank_o   (avoid_bank),
      .conflict_o     (),
      .busy_o         ()
  );

  bellow_rules rules (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .next_wr_valid(next_wr_valid),
      .next_wr_bank (next_wr_bank),
      .avoid_valid  (avoid_valid),
      .avoid_bank   (avoid_bank)
  );

  // Slot bookkeeping of the driver
  always @(posedge clk) begin
    reset_done_q <= 1'b1;
    if (!rst_n) begin
      used_q <= '0;
      written_q[0] <= '0;
      written_q[1] <= '0;
      read_q[0] <= '0;
      read_q[1] <= '0;
      check_q <= 1'b0;
    end else begin
      check_q  <= rd_valid;
      expect_q <= {rd_vc, read_q[rd_vc]};
      if (rd_valid) begin
        used_q[rd_addr] <= 1'b0;
        read_q[rd_vc]   <= read_q[rd_vc] + 1'b1;
      end
      if (wr_valid) begin
        used_q[wr_addr]       <= 1'b1;
        slot_vc_q[wr_addr]    <= wr_vc;
        slot_count_q[wr_addr] <= written_q[wr_vc];
        written_q[wr_vc]      <= written_q[wr_vc] + 1'b1;
      end
    end
  end

  // A slot is written only when free and read only as the oldest unread flit of its VC
  always @* begin
    if (rst_n && wr_valid) assume (!used_q[wr_addr]);
    if (rst_n && rd_valid) begin
      assume (used_q[rd_addr] && slot_vc_q[rd_addr] == rd_vc);
      assume (slot_count_q[rd_addr] == read_q[rd_vc]);
      assume (!(wr_valid && wr_addr == rd_addr));
    end
  end

  always @* begin
    if (rst_n && check_q) assert (rd_data == expect_q);
  end

endmodule
