// Register-file FIFO with a two-entry prefetch stage
module cj_ep_ring #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 9,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 3)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  busy_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] total_q;
  logic                  read_pending_q;
  logic                  read_issue;
  logic [     Width-1:0] read_data;
  logic                  prefetch_ready;
  logic [           1:0] prefetch_count;
  logic                  pop;

  assign pop = pop_valid_o && pop_ready_i;

  // Keep at most two words in the prefetch FIFO, counting the read in flight
  assign read_issue = (stored_q != '0)
      && ((2'(read_pending_q) + prefetch_count) < 2'd2 || (pop && !read_pending_q && prefetch_count == 2'd2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      stored_q       <= '0;
      total_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (push_valid_i) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_valid_i != read_issue) begin
        stored_q <= stored_q + CountWidth'(push_valid_i) - CountWidth'(read_issue);
      end
      if (push_valid_i != pop) begin
        total_q <= total_q + CountWidth'(push_valid_i) - CountWidth'(pop);
      end
    end
  end

  cj_rf_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (read_issue),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data),
      .rst_ni (rst_ni)
  );

  cj_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(2)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_pending_q),
      .push_ready_o(prefetch_ready),
      .push_data_i (read_data),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (prefetch_count)
  );

  assign count_o = total_q;

  // Prefetch still moving without a push or pop
  assign busy_o  = read_issue || read_pending_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_overflow :
  assert property (push_valid_i |-> stored_q < CountWidth'(Depth));
  a_prefetch_room :
  assert property (read_pending_q |-> prefetch_ready);
  a_read_behind_write :
  assert property (read_issue |-> read_ptr_q != write_ptr_q || 32'(stored_q) == Depth);
`endif

endmodule
