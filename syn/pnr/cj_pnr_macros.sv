// The buffer memories of a shallow and a deep input port, and two register files at shapes the
// design uses: 512 x 9 (the next pointers of a deep input list, and the tracking table's list
// tails) and 64 x 256 (the target's first beats)
module cj_pnr_macros (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         shallow_wr_valid_i,
    input  logic [                  5:0] shallow_wr_addr_i,
    input  logic [cj_pkg::FlitWidth-1:0] shallow_wr_data_i,
    input  logic                         shallow_rd_valid_i,
    input  logic [                  5:0] shallow_rd_addr_i,
    output logic [cj_pkg::FlitWidth-1:0] shallow_rd_data_o,
    input  logic                         shallow_next_wr_valid_i,
    input  logic                         shallow_next_wr_bank_i,
    output logic                         shallow_avoid_valid_o,
    output logic                         shallow_avoid_bank_o,
    output logic                         shallow_next_valid_o,
    output logic                         shallow_next_bank_o,
    output logic                         shallow_conflict_o,
    output logic                         shallow_busy_o,
    input  logic                         deep_wr_valid_i,
    input  logic [                  8:0] deep_wr_addr_i,
    input  logic [cj_pkg::FlitWidth-1:0] deep_wr_data_i,
    input  logic                         deep_rd_valid_i,
    input  logic [                  8:0] deep_rd_addr_i,
    output logic [cj_pkg::FlitWidth-1:0] deep_rd_data_o,
    input  logic                         deep_next_wr_valid_i,
    input  logic                         deep_next_wr_bank_i,
    output logic                         deep_avoid_valid_o,
    output logic                         deep_avoid_bank_o,
    output logic                         deep_next_valid_o,
    output logic                         deep_next_bank_o,
    output logic                         deep_conflict_o,
    output logic                         deep_busy_o,
    input  logic                         list_we_i,
    input  logic [                  8:0] list_waddr_i,
    input  logic [                  8:0] list_wdata_i,
    input  logic                         list_re_i,
    input  logic [                  8:0] list_raddr_i,
    output logic [                  8:0] list_rdata_o,
    input  logic                         beat_we_i,
    input  logic [                  5:0] beat_waddr_i,
    input  logic [cj_pkg::FlitWidth-1:0] beat_wdata_i,
    input  logic                         beat_re_i,
    input  logic [                  5:0] beat_raddr_i,
    output logic [cj_pkg::FlitWidth-1:0] beat_rdata_o
);

  cj_bellow_mem #(
      .Depth(64),
      .Width(cj_pkg::FlitWidth)
  ) u_shallow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (shallow_wr_valid_i),
      .wr_addr_i      (shallow_wr_addr_i),
      .wr_data_i      (shallow_wr_data_i),
      .rd_valid_i     (shallow_rd_valid_i),
      .rd_addr_i      (shallow_rd_addr_i),
      .rd_data_o      (shallow_rd_data_o),
      .next_wr_valid_i(shallow_next_wr_valid_i),
      .next_wr_bank_i (shallow_next_wr_bank_i),
      .avoid_valid_o  (shallow_avoid_valid_o),
      .avoid_bank_o   (shallow_avoid_bank_o),
      .next_valid_o   (shallow_next_valid_o),
      .next_bank_o    (shallow_next_bank_o),
      .conflict_o     (shallow_conflict_o),
      .busy_o         (shallow_busy_o)
  );

  cj_bellow_mem #(
      .Depth(512),
      .Width(cj_pkg::FlitWidth)
  ) u_deep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (deep_wr_valid_i),
      .wr_addr_i      (deep_wr_addr_i),
      .wr_data_i      (deep_wr_data_i),
      .rd_valid_i     (deep_rd_valid_i),
      .rd_addr_i      (deep_rd_addr_i),
      .rd_data_o      (deep_rd_data_o),
      .next_wr_valid_i(deep_next_wr_valid_i),
      .next_wr_bank_i (deep_next_wr_bank_i),
      .avoid_valid_o  (deep_avoid_valid_o),
      .avoid_bank_o   (deep_avoid_bank_o),
      .next_valid_o   (deep_next_valid_o),
      .next_bank_o    (deep_next_bank_o),
      .conflict_o     (deep_conflict_o),
      .busy_o         (deep_busy_o)
  );

  cj_rf_1r1w #(
      .Depth(512),
      .Width(9)
  ) u_list (
      .clk_i  (clk_i),
      .we_i   (list_we_i),
      .waddr_i(list_waddr_i),
      .wdata_i(list_wdata_i),
      .re_i   (list_re_i),
      .raddr_i(list_raddr_i),
      .rdata_o(list_rdata_o),
      .rst_ni (rst_ni)
  );

  cj_rf_1r1w #(
      .Depth(64),
      .Width(cj_pkg::FlitWidth)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (beat_we_i),
      .waddr_i(beat_waddr_i),
      .wdata_i(beat_wdata_i),
      .re_i   (beat_re_i),
      .raddr_i(beat_raddr_i),
      .rdata_o(beat_rdata_o),
      .rst_ni (rst_ni)
  );

endmodule
