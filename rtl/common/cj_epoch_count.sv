// Heads buffered per queue, counted by the epoch of their stamp (bit 16 of the time base). Heads
// leave each queue in the order they came, so when the epoch advances onto a parity that still has
// heads buffered, those are the oldest heads of their queue and have waited more than 65,535
// cycles. We move their count over to a stale count, and the next that many heads to leave are
// reported stale, so their age saturates. A head that is not stale has waited less than two epochs.
module cj_epoch_count #(
    parameter int unsigned NumQueues = 1,
    parameter int unsigned Depth = 4,
    localparam int unsigned QueueWidth = NumQueues > 1 ? $clog2(NumQueues) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  epoch_i,
    input  logic                  advance_i,
    input  logic                  push_valid_i,
    input  logic [QueueWidth-1:0] push_queue_i,
    input  logic                  pop_valid_i,
    input  logic [QueueWidth-1:0] pop_queue_i,
    output logic [ NumQueues-1:0] stale_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [NumQueues-1:0][1:0][CountWidth-1:0] count_q;
  logic [NumQueues-1:0][CountWidth-1:0] stale_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic                                  push;
    logic                                  pop;
    logic                                  load;
    logic                                  previous_left;
    logic                                  stale_pop;
    logic                                  previous_pop;
    logic                                  current_pop;
    logic [CountWidth-1:0]                 stale_kept;
    logic [CountWidth-1:0]                 current_kept;
    logic [CountWidth-1:0]                 current;
    logic [CountWidth-1:0]                 previous;
    logic [           1:0][CountWidth-1:0] count;
    logic [CountWidth-1:0]                 stale;

    assign push = push_valid_i && push_queue_i == QueueWidth'(q);
    assign pop = pop_valid_i && pop_queue_i == QueueWidth'(q);
    assign stale_o[q] = stale_q[q] != '0;

    // Heads that are not stale come from this epoch or the one before, older ones first. The pop
    // arrives late from the switch allocator, so every sum is formed without it and the pop only
    // picks the decremented copy.
    assign previous_left = count_q[q][!epoch_i] != '0;
    assign stale_pop = pop && (stale_o[q] || (advance_i && previous_left));
    assign previous_pop = pop && !stale_o[q] && previous_left && !advance_i;
    assign current_pop = pop && !stale_o[q] && !previous_left;

    assign stale_kept = advance_i ? stale_q[q] + count_q[q][!epoch_i] : stale_q[q];
    assign current_kept = push ? count_q[q][epoch_i] + 1'b1 : count_q[q][epoch_i];

    assign stale = stale_pop ? stale_kept - 1'b1 : stale_kept;
    assign current = current_pop ? current_kept - 1'b1 : current_kept;
    assign previous = advance_i ? '0 : previous_pop ? count_q[q][!epoch_i] - 1'b1 : count_q[q][!epoch_i];
    assign count[0] = epoch_i ? previous : current;
    assign count[1] = epoch_i ? current : previous;

    assign load = push || pop || (advance_i && count_q[q][!epoch_i] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[q] <= '0;
        stale_q[q] <= '0;
      end else if (load) begin
        count_q[q] <= count;
        stale_q[q] <= stale;
      end
    end

`ifndef SYNTHESIS
    a_pop_has_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop |-> stale_q[q] != '0 || count_q[q] != '0);
    a_within_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(count_q[q][0]) + 32'(count_q[q][1]) + 32'(stale_q[q]) <= Depth);
`endif
  end

endmodule
