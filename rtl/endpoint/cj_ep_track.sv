// Every line request owns one tracking entry from allocation until its AXI response has gone out.
// The entry states and list flags sit in flops because allocation, the response check, the sweep
// and the free path all touch them in one cycle, and everything wider sits in register files. Lines
// of one AXI ID and direction form a linked list in issue order, and a burst is queued for the
// response side once all its lines have completed and its first line heads the list. The entry of a
// write that the request side sets aside neither times out nor takes a response until its release,
// which writes its issue epoch.
module cj_ep_track #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned Entries = Cfg.track_entries,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  cj_pkg::router_cfg_t                                           cfg_i,
    // allocation
    input  logic                                                          alloc_valid_i,
    output logic                                                          alloc_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the line address and attributes go to the packet
    input  cj_pkg::ep_line_t                                              alloc_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                          alloc_held_i,
    output logic                [         IndexWidth-1:0]                 alloc_index_o,
    output logic                [cj_pkg::TagGenWidth-1:0]                 alloc_generation_o,
    // set-aside write released, and counted write completed
    input  logic                                                          release_valid_i,
    input  logic                [         IndexWidth-1:0]                 release_index_i,
    output logic                                                          complete_valid_o,
    output logic                [         IndexWidth-1:0]                 complete_index_o,
    // response flit in the receive register
    input  cj_pkg::flit_t                                                 rx_flit_i,
    output logic                                                          next_write_valid_o,
    output logic                [         IndexWidth-1:0]                 next_write_index_o,
    output logic                                                          next_write_word_o,
    output logic                                                          write_valid_o,
    output logic                [         IndexWidth-1:0]                 write_index_o,
    output logic                                                          write_word_o,
    output logic                [  cj_pkg::FlitWidth-1:0]                 write_data_o,
    // ready bursts, index 0 for reads and 1 for writes
    output logic                [                    1:0]                 ready_valid_o,
    input  logic                [                    1:0]                 ready_pop_i,
    output logic                [                    1:0][IndexWidth-1:0] ready_index_o,
    // line reads for the response side
    input  logic                [                    1:0]                 line_read_i,
    input  logic                [                    1:0][IndexWidth-1:0] line_index_i,
    output cj_pkg::ep_deliver_t [                    1:0]                 line_info_o,
    output logic                [                    1:0][IndexWidth-1:0] line_next_o,
    output cj_pkg::resp_e       [                    1:0]                 line_resp_o,
    // line frees, with the burst retired on its last line
    input  logic                [                    1:0]                 free_valid_i,
    output logic                [                    1:0]                 free_ready_o,
    input  logic                [                    1:0][IndexWidth-1:0] free_index_i,
    input  cj_pkg::ep_deliver_t [                    1:0]                 free_info_i,
    output logic                                                          event_timeout_o,
    output logic                                                          event_late_o,
    output logic                                                          empty_o,
    output logic                                                          active_o
);

  import cj_pkg::*;

  localparam int unsigned ListWidth = 1 + AxiIdWidth;
  localparam int unsigned Lists = 2 ** ListWidth;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [ListWidth-1:0] list_t;

  typedef enum logic [1:0] {
    EntryFree      = 2'd0,
    EntryWaiting   = 2'd1,
    EntryReceiving = 2'd2,
    EntryDone      = 2'd3
  } entry_state_e;

  typedef struct packed {
    index_t leader;
    logic   write;
    logic   counted;
  } complete_info_t;

  typedef struct packed {
    logic   valid;
    index_t index;
    resp_e  resp;
  } completion_t;

  entry_state_e [               Entries-1:0] state_q;
  logic         [               Entries-1:0] head_q;
  logic         [               Entries-1:0] tail_q;
  logic         [               Entries-1:0] complete_q;
  logic         [               Entries-1:0] held_q;
  logic         [                 Lists-1:0] list_valid_q;

  // ------------------------------------------------------------------
  // Free list and allocation (A0)

  logic                                      free_ring_valid;
  logic         [IndexWidth+TagGenWidth-1:0] free_ring_data;
  logic                                      free_ring_pop;
  logic         [              IndexWidth:0] never_used_q;
  logic                                      alloc_possible;
  logic                                      alloc_fire;
  index_t                                    alloc_index;
  index_t                                    leader_q;
  index_t                                    alloc_leader;
  list_t                                     alloc_list;
  logic                                      c2_valid_q;
  logic                                      decerr_valid_q;
  index_t                                    decerr_index_q;
  logic                                      free_fire;
  index_t                                    free_index;
  logic         [           TagGenWidth-1:0] free_generation;
  logic         [              IndexWidth:0] in_use_q;
  logic                                      free_ring_busy;
  logic                                      lines_busy;

  assign alloc_possible = free_ring_valid || never_used_q != (IndexWidth + 1)'(Entries);
  assign alloc_index = free_ring_valid ? free_ring_data[IndexWidth-1:0] : IndexWidth'(never_used_q);
  assign alloc_generation_o = free_ring_valid ? free_ring_data[IndexWidth+:TagGenWidth] : '0;
  assign alloc_index_o = alloc_index;

  // The burst counter file has one write port, and the completion pipe owns it when busy
  assign alloc_ready_o = alloc_possible && !(alloc_line_i.first && c2_valid_q)
      && !(alloc_line_i.decerr && decerr_valid_q);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign free_ring_pop = alloc_fire && free_ring_valid;
  assign alloc_leader = alloc_line_i.first ? alloc_index : leader_q;
  assign alloc_list = {alloc_line_i.write, alloc_line_i.id};

  cj_ep_ring #(
      .Depth(Entries),
      .Width(IndexWidth + TagGenWidth)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_fire),
      .push_data_i ({free_generation + 1'b1, free_index}),
      .pop_valid_o (free_ring_valid),
      .pop_ready_i (free_ring_pop),
      .pop_data_o  (free_ring_data),
      /* verilator lint_off PINCONNECTEMPTY */  // the free list never holds more than the table
      .count_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .busy_o      (free_ring_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_used_q <= '0;
      leader_q     <= '0;
      in_use_q     <= '0;
    end else begin
      if (alloc_fire && !free_ring_valid) begin
        never_used_q <= never_used_q + 1'b1;
      end
      if (alloc_fire) begin
        leader_q <= alloc_leader;
      end
      if (alloc_fire != free_fire) begin
        in_use_q <= in_use_q + (IndexWidth + 1)'(alloc_fire) - (IndexWidth + 1)'(free_fire);
      end
    end
  end

  assign empty_o = in_use_q == '0;

  // Per-entry files written at allocation
  complete_info_t complete_info_read;
  index_t         list_tail_read;
  logic           c0_read;
  index_t         c0_index;

  cj_rf_1r1w #(
      .Depth(Entries),
      .Width($bits(complete_info_t))
  ) u_complete_info (
      .clk_i(clk_i),
      .we_i(alloc_fire),
      .waddr_i(alloc_index),
      .wdata_i({alloc_leader, alloc_line_i.write, alloc_line_i.write && !alloc_line_i.decerr}),
      .re_i(c0_read),
      .raddr_i(c0_index),
      .rdata_o(complete_info_read),
      .rst_ni(rst_ni)
  );

  // ------------------------------------------------------------------
  // List append (A1)

  logic   a1_valid_q;
  index_t a1_index_q;
  list_t  a1_list_q;
  logic   a1_first_q;
  logic   a1_last_valid_q;
  index_t a1_last_index_q;
  list_t  a1_last_list_q;
  index_t a1_tail;
  logic   a1_empty;
  logic   d0_retire;
  index_t d0_index;
  list_t  d0_list;
  logic   d0_was_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q      <= 1'b0;
      a1_index_q      <= '0;
      a1_list_q       <= '0;
      a1_first_q      <= 1'b0;
      a1_last_valid_q <= 1'b0;
      a1_last_index_q <= '0;
      a1_last_list_q  <= '0;
    end else begin
      a1_valid_q      <= alloc_fire;
      a1_last_valid_q <= a1_valid_q;
      if (alloc_fire) begin
        a1_index_q <= alloc_index;
        a1_list_q  <= alloc_list;
        a1_first_q <= alloc_line_i.first;
      end
      if (a1_valid_q) begin
        a1_last_index_q <= a1_index_q;
        a1_last_list_q  <= a1_list_q;
      end
    end
  end

  cj_rf_1r1w #(
      .Depth(Lists),
      .Width(IndexWidth)
  ) u_list_tail (
      .clk_i  (clk_i),
      .we_i   (a1_valid_q),
      .waddr_i(a1_list_q),
      .wdata_i(a1_index_q),
      .re_i   (alloc_fire),
      .raddr_i(alloc_list),
      .rdata_o(list_tail_read),
      .rst_ni (rst_ni)
  );

  // The tail file returns old data when the previous append wrote the same list
  assign a1_tail = (a1_last_valid_q && a1_last_list_q == a1_list_q) ? a1_last_index_q
                                                                    : list_tail_read;

  // A list whose tail retires in this cycle is empty for the append
  assign a1_empty = !list_valid_q[a1_list_q]
      || (d0_retire && d0_was_tail && d0_index == a1_tail && d0_list == a1_list_q);

  // ------------------------------------------------------------------
  // Response check and timeout sweep

  logic        [Entries-1:0] waiting;
  logic                      accept_valid;
  index_t                    accept_index;
  logic                      accept_whole;
  completion_t               tail_completion;
  logic                      tail_poisoned;
  index_t                    poison_index;
  logic                      sweep_fire;
  index_t                    sweep_index;
  logic                      check_active;

  // A held entry is left out of both ways to leave the waiting state
  for (genvar i = 0; i < Entries; i++) begin : g_waiting
    assign waiting[i] = state_q[i] == EntryWaiting && !held_q[i];
  end

  cj_ep_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .alloc_valid_i     (alloc_fire),
      .alloc_index_i     (alloc_index),
      .alloc_write_i     (alloc_line_i.write),
      .alloc_generation_i(alloc_generation_o),
      .release_valid_i   (release_valid_i),
      .release_index_i   (release_index_i),
      .waiting_i         (waiting),
      .empty_i           (empty_o),
      .decerr_pending_i  (decerr_valid_q),
      .rx_flit_i         (rx_flit_i),
      .next_write_valid_o(next_write_valid_o),
      .next_write_index_o(next_write_index_o),
      .next_write_word_o (next_write_word_o),
      .write_valid_o     (write_valid_o),
      .write_index_o     (write_index_o),
      .write_word_o      (write_word_o),
      .write_data_o      (write_data_o),
      .accept_valid_o    (accept_valid),
      .accept_index_o    (accept_index),
      .accept_whole_o    (accept_whole),
      .done_valid_o      (tail_completion.valid),
      .done_index_o      (tail_completion.index),
      .done_resp_o       (tail_completion.resp),
      .poison_valid_o    (tail_poisoned),
      .poison_index_o    (poison_index),
      .sweep_valid_o     (sweep_fire),
      .sweep_index_o     (sweep_index),
      .late_o            (event_late_o),
      .active_o          (check_active)
  );

  assign event_timeout_o = sweep_fire;

  // ------------------------------------------------------------------
  // Completion pipe (C0 event, C1 line info, C2 burst count)

  completion_t                       c0;
  logic                              c1_valid_q;
  index_t                            c1_index_q;
  resp_e                             c1_resp_q;
  index_t                            c2_leader_q;
  logic                              c2_write_q;
  logic        [BurstLinesWidth-1:0] count_read;
  logic        [BurstLinesWidth-1:0] count_now;
  logic        [BurstLinesWidth-1:0] count_next;
  logic                              c3_valid_q;
  index_t                            c3_leader_q;
  logic        [BurstLinesWidth-1:0] c3_count_q;
  logic                              c2_complete;
  logic                              c2_push;
  logic                              d1_valid_q;
  logic                              d1_write_q;
  index_t                            d1_next;
  logic                              d1_push;

  always_comb begin
    if (tail_completion.valid) begin
      c0 = tail_completion;
    end else if (decerr_valid_q) begin
      c0 = '{valid: 1'b1, index: decerr_index_q, resp: RespDecerr};
    end else begin
      c0 = '{valid: sweep_fire, index: sweep_index, resp: RespSlverr};
    end
  end

  assign c0_read = c0.valid;
  assign c0_index = c0.index;

  assign complete_valid_o = c1_valid_q && complete_info_read.counted;
  assign complete_index_o = c1_index_q;

  assign count_now = (c3_valid_q && c3_leader_q == c2_leader_q) ? c3_count_q : count_read;
  assign count_next = count_now - 1'b1;
  assign c2_complete = c2_valid_q && count_next == '0;
  assign c2_push = c2_complete && (head_q[c2_leader_q] || (d1_valid_q && d1_next == c2_leader_q));

  cj_rf_1r1w #(
      .Depth(Entries),
      .Width(BurstLinesWidth)
  ) u_count (
      .clk_i  (clk_i),
      .we_i   (c2_valid_q || (alloc_fire && alloc_line_i.first)),
      .waddr_i(c2_valid_q ? c2_leader_q : alloc_index),
      .wdata_i(c2_valid_q ? count_next : alloc_line_i.lines),
      .re_i   (c1_valid_q),
      .raddr_i(complete_info_read.leader),
      .rdata_o(count_read),
      .rst_ni (rst_ni)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q     <= 1'b0;
      c1_index_q     <= '0;
      c1_resp_q      <= RespOkay;
      c2_valid_q     <= 1'b0;
      c2_leader_q    <= '0;
      c2_write_q     <= 1'b0;
      c3_valid_q     <= 1'b0;
      c3_leader_q    <= '0;
      c3_count_q     <= '0;
      decerr_valid_q <= 1'b0;
      decerr_index_q <= '0;
    end else begin
      c1_valid_q <= c0.valid;
      if (c0.valid) begin
        c1_index_q <= c0.index;
        c1_resp_q  <= c0.resp;
      end
      c2_valid_q <= c1_valid_q;
      if (c1_valid_q) begin
        c2_leader_q <= complete_info_read.leader;
        c2_write_q  <= complete_info_read.write;
      end
      c3_valid_q <= c2_valid_q;
      if (c2_valid_q) begin
        c3_leader_q <= c2_leader_q;
        c3_count_q  <= count_next;
      end
      if (alloc_fire && alloc_line_i.decerr) begin
        decerr_valid_q <= 1'b1;
        decerr_index_q <= alloc_index;
      end else if (!tail_completion.valid) begin
        decerr_valid_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Per-direction files read by the response side

  logic   [1:0] retire_read;
  index_t       d0_retire_index;
  index_t [1:0] retire_next;
  logic   [1:0] push;
  index_t [1:0] push_index;

  for (genvar d = 0; d < 2; d++) begin : g_push
    assign push[d] = (c2_push && c2_write_q == 1'(d)) || (d1_push && d1_write_q == 1'(d));
    assign push_index[d] = (c2_push && c2_write_q == 1'(d)) ? c2_leader_q : d1_next;
  end

  cj_ep_lines #(
      .Entries(Entries)
  ) u_lines (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .info_write_i(alloc_fire),
      .info_dir_i(alloc_line_i.write),
      .info_index_i(alloc_index),
      .info_i({
        alloc_generation_o,
        alloc_line_i.id,
        alloc_line_i.offset,
        alloc_line_i.beats,
        alloc_line_i.size,
        alloc_line_i.wrap_mask,
        alloc_line_i.last
      }),
      .next_write_i(a1_valid_q && !a1_empty),
      .next_dir_i(a1_list_q[ListWidth-1]),
      .next_index_i(a1_tail),
      .next_i(a1_index_q),
      .resp_write_i(c1_valid_q),
      .resp_dir_i(complete_info_read.write),
      .resp_index_i(c1_index_q),
      .resp_i(c1_resp_q),
      .push_i(push),
      .push_index_i(push_index),
      .ready_valid_o(ready_valid_o),
      .ready_pop_i(ready_pop_i),
      .ready_index_o(ready_index_o),
      .line_read_i(line_read_i),
      .line_index_i(line_index_i),
      .line_info_o(line_info_o),
      .line_next_o(line_next_o),
      .line_resp_o(line_resp_o),
      .retire_read_i(retire_read),
      .retire_index_i(d0_retire_index),
      .retire_next_o(retire_next),
      .busy_o(lines_busy)
  );

  // ------------------------------------------------------------------
  // Free and retire (D0), successor becomes head (D1)

  logic d1_blocked;
  logic free_hold;
  logic free_pick_q;
  logic free_pick;
  logic d0_write;
  /* verilator lint_off UNUSEDSIGNAL */  // a free needs the generation, ID and last flag
  ep_deliver_t d0_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign d1_next = retire_next[d1_write_q];
  assign d1_blocked = d1_valid_q && complete_q[d1_next] && c2_push && c2_write_q == d1_write_q;
  assign d1_push = d1_valid_q && complete_q[d1_next] && !d1_blocked;

  // One free per cycle, alternating between the two sides when both ask. Frees wait while D1
  // queues a burst, which keeps the completion pipe out of the response side's timing path.
  assign free_hold = d1_valid_q && complete_q[d1_next];
  assign free_pick = (free_valid_i[0] && free_valid_i[1]) ? free_pick_q : free_valid_i[1];
  assign free_ready_o[0] = !free_hold && !free_pick;
  assign free_ready_o[1] = !free_hold && free_pick;
  assign free_fire = free_valid_i[free_pick] && !free_hold;
  assign d0_write = free_pick;
  assign free_index = free_index_i[free_pick];
  assign d0_info = free_info_i[free_pick];
  assign free_generation = d0_info.generation;
  assign d0_index = free_index;
  assign d0_retire = free_fire && d0_info.last;
  assign d0_list = {d0_write, d0_info.id};
  assign d0_was_tail = tail_q[free_index];
  assign d0_retire_index = free_index;
  assign retire_read[0] = d0_retire && !d0_was_tail && !d0_write;
  assign retire_read[1] = d0_retire && !d0_was_tail && d0_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_pick_q <= 1'b0;
      d1_valid_q  <= 1'b0;
      d1_write_q  <= 1'b0;
    end else begin
      if (free_valid_i[0] && free_valid_i[1] && free_fire) begin
        free_pick_q <= !free_pick;
      end
      if (!d1_blocked) begin
        d1_valid_q <= d0_retire && !d0_was_tail;
        if (d0_retire) begin
          d1_write_q <= d0_write;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Entry state and list flags

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {Entries{EntryFree}};
      head_q       <= '0;
      tail_q       <= '0;
      complete_q   <= '0;
      held_q       <= '0;
      list_valid_q <= '0;
    end else begin
      // The leader line is freed before its burst retires and may be allocated again, so its
      // burst flags are cleared with the line and never by the retire.
      if (free_fire) begin
        state_q[free_index]    <= EntryFree;
        tail_q[free_index]     <= 1'b0;
        head_q[free_index]     <= 1'b0;
        complete_q[free_index] <= 1'b0;
      end
      if (d0_retire && d0_was_tail) begin
        list_valid_q[d0_list] <= 1'b0;
      end
      if (d1_valid_q) begin
        head_q[d1_next] <= 1'b1;
      end

      // response check and timeout
      if (accept_valid) begin
        state_q[accept_index] <= accept_whole ? EntryDone : EntryReceiving;
      end
      if (tail_completion.valid) begin
        state_q[tail_completion.index] <= EntryDone;
      end
      if (tail_poisoned) begin
        state_q[poison_index] <= EntryWaiting;
      end
      if (sweep_fire) begin
        state_q[sweep_index] <= EntryDone;
      end

      // burst complete
      if (c2_complete) begin
        complete_q[c2_leader_q] <= 1'b1;
      end

      // append
      if (a1_valid_q) begin
        if (a1_empty) begin
          head_q[a1_index_q] <= 1'b1;
        end else begin
          tail_q[a1_tail] <= 1'b0;
        end
        tail_q[a1_index_q]      <= 1'b1;
        list_valid_q[a1_list_q] <= 1'b1;
      end

      // allocate and release
      if (alloc_fire) begin
        state_q[alloc_index] <= alloc_line_i.decerr ? EntryDone : EntryWaiting;
        held_q[alloc_index]  <= alloc_held_i;
      end
      if (release_valid_i) begin
        held_q[release_index_i] <= 1'b0;
      end
    end
  end

  // Work in flight that changes state with no new input. An empty table does not sweep.
  assign active_o = !empty_o || a1_valid_q || a1_last_valid_q || check_active || c1_valid_q || c2_valid_q || c3_valid_q || decerr_valid_q || d1_valid_q
      || free_ring_busy || lines_busy;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_alloc_free_entry :
  assert property (alloc_fire |-> state_q[alloc_index] == EntryFree);
  a_free_done_entry :
  assert property (free_fire |-> state_q[free_index] == EntryDone);
  a_append_first_only_when_empty :
  assert property (a1_valid_q && a1_empty |-> a1_first_q);
  a_ready_once :
  assert property (!(c2_push && d1_push && c2_write_q == d1_write_q));
  a_receiving_not_swept :
  assert property (sweep_fire |-> state_q[sweep_index] == EntryWaiting);
  a_write_to_receiving :
  assert property (write_valid_o |-> state_q[write_index_o] == EntryReceiving);
  a_completion_dropped :
  assert property (!(decerr_valid_q && tail_completion.valid && alloc_fire && alloc_line_i.decerr));
  a_in_use_bounded :
  assert property (in_use_q <= (IndexWidth + 1)'(Entries));

  // Held entries
  a_held_is_counted_write :
  assert property (alloc_fire && alloc_held_i |-> alloc_line_i.write && !alloc_line_i.decerr);
  a_release_held_entry :
  assert property (release_valid_i |-> held_q[release_index_i]
      && state_q[release_index_i] == EntryWaiting);
  a_release_not_with_alloc :
  assert property (!(release_valid_i && alloc_valid_i));
  a_held_not_completed :
  assert property (c0.valid |-> !held_q[c0.index]);

  // Register files are enabled only for an access whose result is taken
  a_info_read_used :
  assert property (c0_read |=> c1_valid_q);
  a_tail_read_used :
  assert property (alloc_fire |=> a1_valid_q);
`endif

endmodule
