// Per-VC flit queues of the input buffer. The first Window entries of every VC sit
// in flops, and the first Visible of them are shown from registers, so the input port
// can offer the head behind a packet that is still leaving. The rest of the queue is a
// linked list through the slot-indexed next-pointer file. One
// list entry per cycle is fetched into a window, chasing the pointer returned in the
// same cycle, which keeps a single VC streaming at one flit per cycle. An arrival
// enters its window directly when nothing of its VC is left in the list.
module cj_input_list #(
    parameter int unsigned Depth = 64,
    parameter int unsigned NumVcs = 6,
    parameter type info_t = logic,
    parameter int unsigned Visible = 3,
    localparam int unsigned SlotWidth = $clog2(Depth),
    localparam int unsigned VcIndexWidth = (NumVcs > 1) ? $clog2(NumVcs) : 1,
    localparam int unsigned Window = 5,
    localparam type entry_t = struct packed {
      logic                 synthetic;
      logic [SlotWidth-1:0] slot;
      info_t                info;
    }
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   push_valid_i,
    input  logic   [VcIndexWidth-1:0]              push_vc_i,
    input  logic   [   SlotWidth-1:0]              push_slot_i,
    input  info_t                                  push_info_i,
    input  logic   [      NumVcs-1:0]              synthetic_valid_i,
    input  info_t  [      NumVcs-1:0]              synthetic_info_i,
    output logic   [      NumVcs-1:0]              synthetic_done_o,
    input  logic                                   pop_valid_i,
    input  logic   [VcIndexWidth-1:0]              pop_vc_i,
    output logic   [      NumVcs-1:0][Visible-1:0] entry_valid_o,
    output entry_t [      NumVcs-1:0][Visible-1:0] entry_o,
    output logic                                   empty_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WindowCountWidth = $clog2(Window + 1);
  localparam int unsigned WindowIndexWidth = $clog2(Window);

  // Window and list state
  entry_t [      NumVcs-1:0][          Window-1:0] window_q;
  logic   [      NumVcs-1:0][WindowCountWidth-1:0] window_count_q;
  logic   [      NumVcs-1:0][       SlotWidth-1:0] list_head_q;
  logic   [      NumVcs-1:0][       SlotWidth-1:0] list_tail_q;
  logic   [      NumVcs-1:0][      CountWidth-1:0] list_count_q;

  logic                                            fetch_valid_q;
  logic   [VcIndexWidth-1:0]                       fetch_vc_q;
  logic   [   SlotWidth-1:0]                       fetch_slot_q;
  logic                                            fetch_last_q;

  logic   [   SlotWidth-1:0]                       next_rdata;
  info_t                                           info_rdata;

  logic   [      NumVcs-1:0]                       returning;
  logic   [      NumVcs-1:0][       SlotWidth-1:0] first_unfetched;
  logic   [      NumVcs-1:0][  WindowCountWidth:0] filled;
  logic   [      NumVcs-1:0]                       direct;
  logic   [      NumVcs-1:0]                       synthetic_push;
  logic   [      NumVcs-1:0]                       fetch_need;
  logic   [      NumVcs-1:0]                       fetch_urgent;
  logic   [      NumVcs-1:0]                       fetch_request;
  logic   [      NumVcs-1:0]                       fetch_grant;
  logic   [VcIndexWidth-1:0]                       fetch_vc;
  logic                                            fetch_valid;
  logic   [   SlotWidth-1:0]                       fetch_slot;
  logic                                            fetch_last;

  logic                                            to_list;
  logic                                            list_link;
  logic   [  CountWidth-1:0]                       push_list_count;

  // Window fill without this cycle's pop, which arrives late from the allocator
  for (genvar v = 0; v < NumVcs; v++) begin : g_fill
    assign returning[v] = fetch_valid_q && (fetch_vc_q == VcIndexWidth'(v));
    assign first_unfetched[v] = (returning[v] && !fetch_last_q) ? next_rdata : list_head_q[v];
    assign filled[v] = {1'b0, window_count_q[v]} + (WindowCountWidth + 1)'(returning[v]);

    assign direct[v] = push_valid_i && (push_vc_i == VcIndexWidth'(v))
        && (list_count_q[v] == '0) && (filled[v] < (WindowCountWidth + 1)'(Window));
    assign synthetic_push[v] = synthetic_valid_i[v] && !direct[v] && (list_count_q[v] == '0)
        && (filled[v] < (WindowCountWidth + 1)'(Window));

    assign fetch_need[v] = (list_count_q[v] != '0) && (filled[v] < (WindowCountWidth + 1)'(Window));
    assign fetch_urgent[v] = fetch_need[v] && (filled[v] < (WindowCountWidth + 1)'(Window - 1));
  end

  assign synthetic_done_o = synthetic_push;

  // Fetch pick, urgent windows first
  assign fetch_request = (|fetch_urgent) ? fetch_urgent : fetch_need;

  cj_rr_arb #(
      .N(NumVcs)
  ) u_fetch_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (fetch_request),
      .advance_i    (1'b1),
      .grant_o      (fetch_grant),
      .grant_index_o(fetch_vc),
      .valid_o      (fetch_valid)
  );

  assign fetch_slot = first_unfetched[fetch_vc];
  assign fetch_last = list_count_q[fetch_vc] == CountWidth'(1);

  // List append
  assign to_list = push_valid_i && !direct[push_vc_i];
  assign push_list_count = list_count_q[push_vc_i] - CountWidth'(fetch_grant[push_vc_i]);
  assign list_link = to_list && (push_list_count != '0);

  // Window shift and append
  logic [NumVcs-1:0][WindowCountWidth-1:0] window_count_next;
  logic [NumVcs-1:0]                       append_here;

  // The pop comes late from the switch allocator, so the window and its count are formed both with
  // and without it, and the pop only selects
  logic [NumVcs-1:0]                       pop;
  logic [NumVcs-1:0]                       fill;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [WindowCountWidth-1:0] kept;
      pop[v] = pop_valid_i && (pop_vc_i == VcIndexWidth'(v));
      fill[v] = returning[v] || direct[v] || synthetic_push[v];
      append_here[v] = to_list && (push_vc_i == VcIndexWidth'(v));
      kept = window_count_q[v] + WindowCountWidth'(returning[v]) + WindowCountWidth'(direct[v])
          + WindowCountWidth'(synthetic_push[v]);
      window_count_next[v] = pop[v] ? kept - 1'b1 : kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      list_count_q   <= '0;
      list_head_q    <= '0;
      list_tail_q    <= '0;
      fetch_valid_q  <= 1'b0;
      fetch_vc_q     <= '0;
      fetch_slot_q   <= '0;
      fetch_last_q   <= 1'b0;
    end else begin
      fetch_valid_q <= fetch_valid;
      if (fetch_valid) begin
        fetch_vc_q   <= fetch_vc;
        fetch_slot_q <= fetch_slot;
        fetch_last_q <= fetch_last;
      end

      window_count_q <= window_count_next;
      for (int v = 0; v < NumVcs; v++) begin
        list_count_q[v] <= list_count_q[v] + CountWidth'(append_here[v])
            - CountWidth'(fetch_grant[v]);
        if (append_here[v] && (push_list_count == '0)) begin
          list_head_q[v] <= push_slot_i;
        end else begin
          list_head_q[v] <= first_unfetched[v];
        end
        if (append_here[v]) begin
          list_tail_q[v] <= push_slot_i;
        end
      end
    end
  end

  function automatic entry_t [Window-1:0] filled_window(
      entry_t [Window-1:0] window, logic [WindowCountWidth-1:0] count, logic add_fetched,
      entry_t fetched, logic add_pushed, entry_t pushed, logic add_synthetic,
      entry_t synthetic_entry);
    logic [WindowCountWidth-1:0] position;
    position = count;
    if (add_fetched) begin
      window[position[WindowIndexWidth-1:0]] = fetched;
      position = position + 1'b1;
    end
    if (add_pushed) begin
      window[position[WindowIndexWidth-1:0]] = pushed;
    end else if (add_synthetic) begin
      window[position[WindowIndexWidth-1:0]] = synthetic_entry;
    end
    return window;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumVcs; v++) begin
      entry_t [Window-1:0] shifted;
      entry_t              fetched;
      entry_t              pushed;
      entry_t              synthetic_entry;
      fetched = '{synthetic: 1'b0, slot: fetch_slot_q, info: info_rdata};
      pushed = '{synthetic: 1'b0, slot: push_slot_i, info: push_info_i};
      synthetic_entry = '{synthetic: 1'b1, slot: '0, info: synthetic_info_i[v]};
      shifted = window_q[v];
      for (int i = 0; i < Window - 1; i++) begin
        shifted[i] = window_q[v][i+1];
      end
      if (pop[v]) begin
        window_q[v] <= filled_window(
            shifted,
            window_count_q[v] - 1'b1,
            returning[v],
            fetched,
            direct[v],
            pushed,
            synthetic_push[v],
            synthetic_entry
        );
      end else if (fill[v]) begin
        window_q[v] <= filled_window(
            window_q[v],
            window_count_q[v],
            returning[v],
            fetched,
            direct[v],
            pushed,
            synthetic_push[v],
            synthetic_entry
        );
      end
    end
  end

  // Visible window entries
  for (genvar v = 0; v < NumVcs; v++) begin : g_out
    for (genvar i = 0; i < Visible; i++) begin : g_entry
      assign entry_valid_o[v][i] = window_count_q[v] > WindowCountWidth'(i);
      assign entry_o[v][i]       = window_q[v][i];
    end
  end

  assign empty_o = (window_count_q == '0) && (list_count_q == '0) && !fetch_valid_q;

  // Slot-indexed side files
  cj_rf_1r1w #(
      .Depth(Depth),
      .Width(SlotWidth)
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (list_link),
      .waddr_i(list_tail_q[push_vc_i]),
      .wdata_i(push_slot_i),
      .re_i   (fetch_valid),
      .raddr_i(fetch_slot),
      .rdata_o(next_rdata),
      .rst_ni (rst_ni)
  );

  cj_rf_1r1w #(
      .Depth(Depth),
      .Width($bits(info_t))
  ) u_info (
      .clk_i  (clk_i),
      .we_i   (to_list),
      .waddr_i(push_slot_i),
      .wdata_i(push_info_i),
      .re_i   (fetch_valid),
      .raddr_i(fetch_slot),
      .rdata_o(info_rdata),
      .rst_ni (rst_ni)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pop_needs_front :
  assert property (pop_valid_i |-> entry_valid_o[pop_vc_i][0]);
  a_push_vc_in_range :
  assert property (push_valid_i |-> 32'(push_vc_i) < NumVcs);
  a_list_count_bound :
  assert property (push_valid_i |-> 32'(list_count_q[push_vc_i]) < Depth);

  for (genvar v = 0; v < NumVcs; v++) begin : g_assert
    a_window_bound :
    assert property (window_count_q[v] <= WindowCountWidth'(Window));
    a_one_append :
    assert property (!(direct[v] && synthetic_valid_i[v]));
  end
`endif

endmodule
