// Two single-port banks behind a one-entry write bellow give one write and one read
// per cycle, as in the TFP Micro-Supercomputer Chipset slides, Interleaved Access
// Patterns, with the bank in the address LSB ({index, bank}). A read always gets its
// bank, a write that collides with it waits one cycle in the bellow, and a read of
// the slot held there is forwarded. Avoid is raised when the bellow stays full and
// the next write targets its bank, since a read of that bank would leave two writes
// for it.
module cj_bellow_mem #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    parameter int unsigned MacroBits = 4096,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned IndexWidth = AddrWidth - 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_valid_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_valid_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 next_wr_valid_i,
    input  logic                 next_wr_bank_i,
    output logic                 avoid_valid_o,
    output logic                 avoid_bank_o,
    output logic                 next_valid_o,
    output logic                 next_bank_o,
    output logic                 conflict_o,
    output logic                 busy_o
);

  localparam int unsigned BankDepth = Depth / 2;

  logic                  bellow_valid_q;
  logic [ AddrWidth-1:0] bellow_addr_q;
  logic [     Width-1:0] bellow_data_q;
  logic                  bellow_bank;

  logic                  wr_bank;
  logic                  rd_bank;
  logic                  read_forward;
  logic [           1:0] read_uses_bank;
  logic                  superseded;
  logic                  bellow_drain;
  logic                  bellow_stays;
  logic                  write_blocked;
  logic                  write_direct;
  logic                  bellow_next_valid;
  logic                  bellow_next_bank;

  logic [           1:0] bank_ce;
  logic [           1:0] bank_we;
  logic [IndexWidth-1:0] bank_addr         [2];
  logic [     Width-1:0] bank_wdata        [2];
  logic [     Width-1:0] bank_rdata        [2];

  logic                  forward_q;
  logic                  read_bank_q;

  assign wr_bank = wr_addr_i[0];
  assign rd_bank = rd_addr_i[0];
  assign bellow_bank = bellow_addr_q[0];

  // Bank arbitration
  // A forwarded read leaves both banks free, and in that cycle the bellow holds
  // still so that its data register is the read data of the next cycle.
  assign read_forward = rd_valid_i && bellow_valid_q && (rd_addr_i == bellow_addr_q);
  assign read_uses_bank[0] = rd_valid_i && !read_forward && !rd_bank;
  assign read_uses_bank[1] = rd_valid_i && !read_forward && rd_bank;
  assign superseded = wr_valid_i && bellow_valid_q && (wr_addr_i == bellow_addr_q);
  assign bellow_drain = bellow_valid_q && !superseded && !read_forward
      && !read_uses_bank[bellow_bank];
  assign bellow_stays = bellow_valid_q && !superseded && !bellow_drain;
  assign write_blocked = wr_valid_i
      && (read_uses_bank[wr_bank] || (bellow_drain && (bellow_bank == wr_bank)));
  assign write_direct = wr_valid_i && !write_blocked;

  assign bellow_next_valid = write_blocked || bellow_stays;
  assign bellow_next_bank = write_blocked ? wr_bank : bellow_bank;

  assign avoid_valid_o = bellow_next_valid && next_wr_valid_i
      && (next_wr_bank_i == bellow_next_bank);
  assign avoid_bank_o = bellow_next_bank;
  assign next_valid_o = bellow_next_valid;
  assign next_bank_o = bellow_next_bank;
  assign conflict_o = write_blocked;
  assign busy_o = bellow_valid_q;

  // Bellow register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bellow_valid_q <= 1'b0;
      bellow_addr_q  <= '0;
    end else begin
      bellow_valid_q <= bellow_next_valid;
      if (write_blocked) begin
        bellow_addr_q <= wr_addr_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_blocked) begin
      bellow_data_q <= wr_data_i;
    end
  end

  // Banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic drain_here;
    logic write_here;

    assign drain_here = bellow_drain && (bellow_bank == 1'(b));
    assign write_here = write_direct && (wr_bank == 1'(b));

    assign bank_ce[b] = read_uses_bank[b] || drain_here || write_here;
    assign bank_we[b] = !read_uses_bank[b];
    assign bank_addr[b] = read_uses_bank[b] ? rd_addr_i[AddrWidth-1:1]
        : drain_here ? bellow_addr_q[AddrWidth-1:1] : wr_addr_i[AddrWidth-1:1];
    assign bank_wdata[b] = drain_here ? bellow_data_q : wr_data_i;

    cj_sram_sp #(
        .Depth    (BankDepth),
        .Width    (Width),
        .MacroBits(MacroBits)
    ) u_bank (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Read data select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q   <= 1'b0;
      read_bank_q <= 1'b0;
    end else if (rd_valid_i) begin
      forward_q   <= read_forward;
      read_bank_q <= rd_bank;
    end
  end

  // Forwarded data is held only for the cycle after the read, unlike bank data
  assign rd_data_o = forward_q ? bellow_data_q : bank_rdata[read_bank_q];

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_bellow_overflow :
  assert property (!(write_blocked && bellow_stays));
  a_forward_holds_bellow :
  assert property (read_forward |-> !write_blocked);
  a_controls_known :
  assert property (!$isunknown({wr_valid_i, rd_valid_i, next_wr_valid_i}));
  a_addresses_known :
  assert property ((!wr_valid_i || !$isunknown(
      wr_addr_i
  )) && (!rd_valid_i || !$isunknown(
      rd_addr_i
  )));
`endif

endmodule
