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
  logic [NumQueues-1:0][1:0] pending_count_q;
  logic [NumQueues-1:0] pending_stale_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic                                  push;
    logic                                  pop;
    logic                                  load;
    logic                                  pending_load;
    logic [           1:0][CountWidth-1:0] count_now;
    logic [CountWidth-1:0]                 stale_now;
    logic                                  previous_left;
    logic                                  stale_hit;
    logic                                  previous_hit;
    logic                                  current_hit;
    logic [CountWidth-1:0]                 current;
    logic [CountWidth-1:0]                 previous;
    logic [           1:0][CountWidth-1:0] count;
    logic [CountWidth-1:0]                 stale;
    logic [           1:0]                 pending_count;

    assign push = push_valid_i && push_queue_i == QueueWidth'(q);
    assign pop = pop_valid_i && pop_queue_i == QueueWidth'(q);

    // The pop arrives late from the switch allocator, so it is only registered here and taken
    // off the count it hit in the next cycle. The counts below are those after last cycle's pop.
    assign count_now[0] = count_q[q][0] - CountWidth'(pending_count_q[q][0]);
    assign count_now[1] = count_q[q][1] - CountWidth'(pending_count_q[q][1]);
    assign stale_now = stale_q[q] - CountWidth'(pending_stale_q[q]);
    assign stale_o[q] = stale_now != '0;

    // Heads that are not stale come from this epoch or the one before, older ones first
    assign previous_left = count_now[!epoch_i] != '0;
    assign stale_hit = stale_o[q] || (advance_i && previous_left);
    assign previous_hit = !stale_o[q] && previous_left && !advance_i;
    assign current_hit = !stale_o[q] && !previous_left;

    assign stale = advance_i ? stale_now + count_now[!epoch_i] : stale_now;
    assign current = push ? count_now[epoch_i] + 1'b1 : count_now[epoch_i];
    assign previous = advance_i ? '0 : count_now[!epoch_i];
    assign count[0] = epoch_i ? previous : current;
    assign count[1] = epoch_i ? current : previous;

    assign pending_count[0] = pop && (epoch_i ? previous_hit : current_hit);
    assign pending_count[1] = pop && (epoch_i ? current_hit : previous_hit);

    assign load = push || pending_stale_q[q] || pending_count_q[q] != '0
        || (advance_i && previous_left);
    assign pending_load = pop || pending_stale_q[q] || pending_count_q[q] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[q] <= '0;
        stale_q[q] <= '0;
      end else if (load) begin
        count_q[q] <= count;
        stale_q[q] <= stale;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_count_q[q] <= '0;
        pending_stale_q[q] <= 1'b0;
      end else if (pending_load) begin
        pending_count_q[q] <= pending_count;
        pending_stale_q[q] <= pop && stale_hit;
      end
    end

`ifndef SYNTHESIS
    a_pop_has_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop |-> stale_now != '0 || count_now != '0);
    a_pending_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {pending_stale_q[q], pending_count_q[q]}
    ));
    a_within_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(count_now[0]) + 32'(count_now[1]) + 32'(stale_now) <= Depth);
`endif
  end

endmodule
