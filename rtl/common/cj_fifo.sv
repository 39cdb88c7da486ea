// First-word fall-through FIFO in flops
module cj_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  T                      push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output T                      pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  T                      mem_q       [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  // Ready stays low in reset and in the cycle after it, so nothing is taken while the pointers
  // are reset. It does not look at pop_ready_i, so a full FIFO takes no push in the cycle it pops.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign push_ready_o = running_q && count_q != CountWidth'(Depth);
  assign pop_valid_o  = count_q != '0;
  assign pop_data_o   = mem_q[read_ptr_q];
  assign count_o      = count_q;

  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_overflow :
  assert property (32'(count_q) <= Depth);
  a_no_push_when_full :
  assert property (push |-> count_q < CountWidth'(Depth));
  a_no_pop_when_empty :
  assert property (pop |-> count_q != '0);
  a_count_tracks :
  assert property (##1 count_q == $past(
      count_q
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )));
  a_ptr_in_range :
  assert property (32'(write_ptr_q) < Depth && 32'(read_ptr_q) < Depth);
`endif

endmodule
