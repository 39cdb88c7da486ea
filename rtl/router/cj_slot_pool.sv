// Free slot pool of one buffer bank. Slots come first from a never-used counter, so
// nothing is swept at reset, and freed slots go to a FIFO in a register file. Two
// ready slots are kept in flops so that a slot can be taken every cycle in spite of
// the register file latency. The pool is unordered, so a freed slot may skip the
// FIFO whenever the ready pair has room.
module cj_slot_pool #(
    parameter int unsigned Entries = 32,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  free_valid_i,
    input  logic [IndexWidth-1:0] free_index_i,
    input  logic                  take_i,
    output logic                  ready_valid_o,
    output logic [IndexWidth-1:0] ready_index_o,
    output logic                  ready_next_o,
    output logic                  busy_o
);

  logic [IndexWidth-1:0] ready_q          [2];
  logic [           1:0] ready_count_q;
  logic [CountWidth-1:0] never_used_q;
  logic [CountWidth-1:0] stored_q;
  logic [IndexWidth-1:0] write_ptr_q;
  logic [IndexWidth-1:0] read_ptr_q;
  logic                  return_q;
  logic [IndexWidth-1:0] return_index;

  logic [IndexWidth-1:0] candidate        [4];
  logic [           2:0] candidate_count;
  logic [IndexWidth-1:0] ready_next       [2];
  logic [           1:0] ready_count_next;
  logic                  free_to_ready;
  logic                  free_to_store;
  logic                  never_used_take;
  logic                  store_read;

  // Ready pair, then last cycle's read
  always_comb begin
    candidate[0] = ready_q[0];
    candidate[1] = ready_q[1];
    candidate[2] = return_index;
    candidate[3] = return_index;
    if (ready_count_q == 2'd0) begin
      candidate[0] = return_index;
    end else if (ready_count_q == 2'd1) begin
      candidate[1] = return_index;
    end
    candidate_count = {1'b0, ready_count_q} + {2'b00, return_q};
  end

  assign ready_valid_o = candidate_count != '0;
  assign ready_index_o = candidate[0];

  // Refill the ready pair
  always_comb begin
    logic [2:0] kept;
    kept = candidate_count - {2'b00, take_i && ready_valid_o};
    ready_next[0] = take_i ? candidate[1] : candidate[0];
    ready_next[1] = take_i ? candidate[2] : candidate[1];

    free_to_ready = free_valid_i && kept < 3'd2;
    free_to_store = free_valid_i && !free_to_ready;
    if (free_to_ready) begin
      ready_next[kept[0]] = free_index_i;
    end
    kept = kept + {2'b00, free_to_ready};

    never_used_take = (never_used_q != CountWidth'(Entries)) && kept < 3'd2;
    if (never_used_take) begin
      ready_next[kept[0]] = IndexWidth'(never_used_q);
    end
    kept = kept + {2'b00, never_used_take};
    ready_count_next = kept[1:0];

    store_read = (stored_q != '0) && kept < 3'd2;
  end

  // The take arrives late from the drop decision, so these two are written out from the
  // registered state with the take one gate from the output
  logic refill_ready;

  assign refill_ready = (never_used_q != CountWidth'(Entries)) || (stored_q != '0);
  assign ready_next_o = (candidate_count > {2'b00, take_i}) || free_valid_i || refill_ready;

  // Any state change, for the port clock gate
  assign busy_o = free_valid_i || take_i || return_q || (candidate_count < 3'd2 && refill_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_count_q <= '0;
      never_used_q  <= '0;
      stored_q      <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      return_q      <= 1'b0;
    end else begin
      ready_count_q <= ready_count_next;
      return_q      <= store_read;
      if (never_used_take) begin
        never_used_q <= never_used_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(free_to_store) - CountWidth'(store_read);
      if (free_to_store) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (store_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_count_next != '0) begin
      ready_q[0] <= ready_next[0];
    end
    if (ready_count_next == 2'd2) begin
      ready_q[1] <= ready_next[1];
    end
  end

  // Freed slot FIFO
  cj_rf_1r1w #(
      .Depth(Entries),
      .Width(IndexWidth)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (free_to_store),
      .waddr_i(write_ptr_q),
      .wdata_i(free_index_i),
      .re_i   (store_read),
      .raddr_i(read_ptr_q),
      .rdata_o(return_index),
      .rst_ni (rst_ni)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_take_needs_slot :
  assert property (take_i |-> ready_valid_o);
  a_never_overfilled :
  assert property (32'(ready_count_q) + 32'(return_q) + 32'(stored_q)
                   + (Entries - 32'(never_used_q)) <= Entries);
  a_store_no_overflow :
  assert property (free_to_store |-> 32'(stored_q) < Entries);
  a_ready_count_range :
  assert property (ready_count_q <= 2'd2);
  a_ready_next_exact :
  assert property (ready_next_o == ((ready_count_next != '0) || store_read));
  a_busy_exact :
  assert property (busy_o == (free_valid_i || take_i || never_used_take || store_read || return_q));
`endif

endmodule
