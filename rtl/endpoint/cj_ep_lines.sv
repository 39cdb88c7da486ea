// Per-direction line files of the tracking table and the ready burst queues
module cj_ep_lines #(
    parameter int unsigned Entries = 512,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // written at allocation, append and completion
    input  logic                                                 info_write_i,
    input  logic                                                 info_dir_i,
    input  logic                [IndexWidth-1:0]                 info_index_i,
    input  cj_pkg::ep_deliver_t                                  info_i,
    input  logic                                                 next_write_i,
    input  logic                                                 next_dir_i,
    input  logic                [IndexWidth-1:0]                 next_index_i,
    input  logic                [IndexWidth-1:0]                 next_i,
    input  logic                                                 resp_write_i,
    input  logic                                                 resp_dir_i,
    input  logic                [IndexWidth-1:0]                 resp_index_i,
    input  cj_pkg::resp_e                                        resp_i,
    // ready queues, index 0 for reads and 1 for writes
    input  logic                [           1:0]                 push_i,
    input  logic                [           1:0][IndexWidth-1:0] push_index_i,
    output logic                [           1:0]                 ready_valid_o,
    input  logic                [           1:0]                 ready_pop_i,
    output logic                [           1:0][IndexWidth-1:0] ready_index_o,
    // reads by the response side and by the retire stage
    input  logic                [           1:0]                 line_read_i,
    input  logic                [           1:0][IndexWidth-1:0] line_index_i,
    output cj_pkg::ep_deliver_t [           1:0]                 line_info_o,
    output logic                [           1:0][IndexWidth-1:0] line_next_o,
    output cj_pkg::resp_e       [           1:0]                 line_resp_o,
    input  logic                [           1:0]                 retire_read_i,
    input  logic                [IndexWidth-1:0]                 retire_index_i,
    output logic                [           1:0][IndexWidth-1:0] retire_next_o,
    output logic                                                 busy_o
);

  import cj_pkg::*;

  logic [1:0] ready_busy;

  // Each file copy is written only for lines of its own direction, and the response side and the
  // retire stage each read their own copy of the next pointers.
  for (genvar d = 0; d < 2; d++) begin : g_dir
    logic       write_info;
    logic       write_next;
    logic       write_resp;
    logic [1:0] resp_read;

    assign write_info = info_write_i && info_dir_i == 1'(d);
    assign write_next = next_write_i && next_dir_i == 1'(d);
    assign write_resp = resp_write_i && resp_dir_i == 1'(d);
    assign line_resp_o[d] = resp_e'(resp_read);

    cj_rf_1r1w #(
        .Depth(Entries),
        .Width($bits(ep_deliver_t))
    ) u_info (
        .clk_i  (clk_i),
        .we_i   (write_info),
        .waddr_i(info_index_i),
        .wdata_i(info_i),
        .re_i   (line_read_i[d]),
        .raddr_i(line_index_i[d]),
        .rdata_o(line_info_o[d]),
        .rst_ni (rst_ni)
    );

    cj_rf_1r1w #(
        .Depth(Entries),
        .Width(IndexWidth)
    ) u_next (
        .clk_i  (clk_i),
        .we_i   (write_next),
        .waddr_i(next_index_i),
        .wdata_i(next_i),
        .re_i   (line_read_i[d]),
        .raddr_i(line_index_i[d]),
        .rdata_o(line_next_o[d]),
        .rst_ni (rst_ni)
    );

    cj_rf_1r1w #(
        .Depth(Entries),
        .Width(IndexWidth)
    ) u_retire_next (
        .clk_i  (clk_i),
        .we_i   (write_next),
        .waddr_i(next_index_i),
        .wdata_i(next_i),
        .re_i   (retire_read_i[d]),
        .raddr_i(retire_index_i),
        .rdata_o(retire_next_o[d]),
        .rst_ni (rst_ni)
    );

    cj_rf_1r1w #(
        .Depth(Entries),
        .Width($bits(resp_e))
    ) u_resp (
        .clk_i  (clk_i),
        .we_i   (write_resp),
        .waddr_i(resp_index_i),
        .wdata_i(resp_i),
        .re_i   (line_read_i[d]),
        .raddr_i(line_index_i[d]),
        .rdata_o(resp_read),
        .rst_ni (rst_ni)
    );

    cj_ep_ring #(
        .Depth(Entries),
        .Width(IndexWidth)
    ) u_ready (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_i[d]),
        .push_data_i (push_index_i[d]),
        .pop_valid_o (ready_valid_o[d]),
        .pop_ready_i (ready_pop_i[d]),
        .pop_data_o  (ready_index_o[d]),
        /* verilator lint_off PINCONNECTEMPTY */  // at most one ready burst per entry
        .count_o     (),
        /* verilator lint_on PINCONNECTEMPTY */
        .busy_o      (ready_busy[d])
    );
  end

  assign busy_o = |ready_busy;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_push_per_queue :
  assert property (!(push_i[0] && push_i[1] && push_index_i[0] == push_index_i[1]));
`endif

endmodule
