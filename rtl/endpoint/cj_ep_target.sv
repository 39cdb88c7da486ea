// Target side of the endpoint. Request packets from the network interface become AXI4 bursts on
// the cluster memory port, with the target-table index as the AXI ID, so the memory may answer
// in any order and may interleave read data of different IDs. The first beat of each read is
// parked in a register file by ID until its last beat arrives. A head waits in one decide
// register until it can take a table entry. A write to a line that an older write still holds,
// on the memory port or held here, takes its entry and moves into the held store (cj_ep_held), and
// the held head issues once its line is free. Answers become response packets to the request's
// source with the request's tag.
//
// Network side, as assumed from the network interface:
// - req_flit_i brings whole request packets, the flits of one packet back to back, head first.
//   A read request is one head flit, a write request a head and one or two data flits. The
//   head's age already includes every cycle the packet waited in the network interface.
// - rsp_flit_o offers whole response packets back to back (read response: head and two data
//   flits, write response: head). The lookahead, route state and VC are left for the network
//   interface to fill.
// - Both streams hold their flit stable while valid is asserted without ready, except that the
//   age of a waiting request head keeps counting up.
module cj_ep_target #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t,
    parameter int unsigned TermIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only a few configuration fields and no flit VC are read
    input  cj_pkg::router_cfg_t cfg_i,
    input  cj_pkg::flit_t       req_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                req_ready_o,
    output cj_pkg::flit_t       rsp_flit_o,
    input  logic                rsp_ready_i,
    output axi_req_t            mst_req_o,
    input  axi_resp_t           mst_resp_i,
    output logic                drop_o,
    output logic                idle_o,
    output logic                active_o
);

  import cj_pkg::*;

  localparam int unsigned Entries = Cfg.target_entries;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned HalfBytes = LineBytes / 2;
  localparam logic [2:0] BeatSize = 3'd5;

  typedef enum logic [1:0] {
    PhaseDecide,
    PhaseData,
    PhaseDrop,
    PhaseHold
  } phase_e;

  typedef struct packed {
    node_id_t                 src;
    tag_t                     tag;
    logic [LineAddrWidth-1:0] line;
    logic [3:0]               qos;
    logic                     write;
  } entry_t;

  function automatic resp_e worse(resp_e a, resp_e b);
    return (a > b) ? a : b;
  endfunction

  head_t                    in_head;
  logic                     in_fire;

  // Decide register
  logic                     hold_valid_q;
  phase_e                   phase_q;
  /* verilator lint_off UNUSEDSIGNAL */  // routing fields of the head are not needed past the network
  head_t                    hold_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [           1:0] data_left_q;
  logic                     beat_index_q;
  logic                     single_half_q;
  logic                     hold_write;
  logic                     expired;
  logic                     line_busy;
  logic                     entry_free;
  logic                     issue_read;
  logic                     issue_write;
  logic                     issue;
  logic                     hold_now;
  logic                     drop_now;
  logic                     waiting;
  logic                     hold_done;
  logic                     take_head;
  logic                     take_data;

  // Target table
  logic    [   Entries-1:0] free_q;
  logic    [EntryWidth-1:0] alloc_index;
  entry_t                   table_q        [Entries];

  // Same-line writes
  logic    [   Entries-1:0] held_entry_q;
  logic    [   Entries-1:0] line_hit;
  logic    [   Entries-1:0] held_line_hit;
  logic                     held_valid;
  logic    [EntryWidth-1:0] held_entry;
  head_t                    held_head;
  logic                     held_expired;
  logic                     held_full;
  logic                     held_line_busy;
  logic                     held_issue;
  logic                     held_drop;
  logic                     held_w_valid;
  axi_w_t                   held_w;
  logic                     held_empty;

  // AXI request registers
  logic                     ar_valid_q;
  axi_ar_t                  ar_q;
  logic                     aw_valid_q;
  axi_aw_t                  aw_q;
  logic                     w_valid_q;
  axi_w_t                   w_q;
  logic                     ar_free;
  logic                     aw_free;
  logic                     w_free;

  // Answer capture
  logic                     b_valid_q;
  logic    [EntryWidth-1:0] b_index_q;
  resp_e                    b_resp_q;
  resp_e                    first_resp_q   [Entries];
  logic    [ FlitWidth-1:0] first_data;
  logic                     r_full_q;
  logic    [EntryWidth-1:0] r_index_q;
  resp_e                    r_resp_q;
  logic    [ FlitWidth-1:0] r_last_data_q;
  logic                     r_fire;
  logic                     r_first;
  logic                     r_last;
  logic                     b_fire;

  // Response emitter
  logic    [           1:0] emit_count_q;
  logic    [           1:0] emit_ptr_q;
  logic    [ FlitWidth-1:0] emit_data_q    [      3];
  logic                     emit_take;
  logic                     emit_free;
  logic                     pick_read_q;
  logic                     load_read;
  logic                     load_write;
  logic                     load;
  logic    [EntryWidth-1:0] done_index;
  /* verilator lint_off UNUSEDSIGNAL */  // the direction bit is read by assertions only
  entry_t                   done_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  head_t                    rsp_head;

  assign in_head = head_t'(req_flit_i.data);

  // Decide stage
  assign hold_write = hold_q.kind == KindWriteReq;
  assign expired = hold_q.age >= cfg_i.lifetime;
  // Exact line compares against every write entry, one for the decide head (outstanding and held
  // writes) and one for the held head (outstanding writes only)
  for (genvar i = 0; i < Entries; i++) begin : g_line_hit
    assign line_hit[i] = !free_q[i] && table_q[i].write && table_q[i].line == hold_q.line;
    assign held_line_hit[i] = !free_q[i] && table_q[i].write && !held_entry_q[i]
        && table_q[i].line == held_head.line;
  end

  assign line_busy = hold_write && |line_hit;
  assign held_line_busy = |held_line_hit;
  assign entry_free = |free_q;
  assign ar_free = !ar_valid_q || mst_resp_i.ar_ready;
  assign aw_free = !aw_valid_q || mst_resp_i.aw_ready;
  assign w_free = !w_valid_q || mst_resp_i.w_ready;

  // The held head goes first on AW. W beats follow AW order, so a write issues only while no
  // other write is playing out its W beats.
  assign held_issue = held_valid && !held_expired && !held_line_busy && aw_free
      && !held_w_valid && !(hold_valid_q && phase_q == PhaseData);
  assign held_drop = held_valid && held_expired && !drop_now;

  always_comb begin
    drop_now    = 1'b0;
    issue_read  = 1'b0;
    issue_write = 1'b0;
    hold_now    = 1'b0;
    if (hold_valid_q && phase_q == PhaseDecide) begin
      if (expired) begin
        drop_now = 1'b1;
      end else if (entry_free && !hold_write) begin
        issue_read = ar_free;
      end else if (entry_free && line_busy) begin
        hold_now = !held_full;
      end else if (entry_free) begin
        issue_write = aw_free && !held_issue && !held_w_valid;
      end
    end
  end

  assign issue = issue_read || issue_write || hold_now;
  assign waiting = hold_valid_q && phase_q == PhaseDecide && !issue && !drop_now;
  assign take_data = hold_valid_q && req_flit_i.valid && !req_flit_i.head &&
      ((phase_q == PhaseData && w_free) || phase_q == PhaseDrop || phase_q == PhaseHold);
  assign hold_done = (phase_q == PhaseDecide && (issue_read || (drop_now && !hold_write)))
      || (take_data && data_left_q == 2'd1);

  // A read head leaves the decide register in the cycle it issues, so the next head can follow
  // without a bubble.
  assign take_head = req_flit_i.valid && req_flit_i.head && (!hold_valid_q || hold_done);
  assign req_ready_o = take_head || take_data;
  assign in_fire = take_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      phase_q      <= PhaseDecide;
      data_left_q  <= '0;
      beat_index_q <= 1'b0;
    end else begin
      if (in_fire) begin
        hold_valid_q <= 1'b1;
        phase_q      <= PhaseDecide;
      end else if (hold_done) begin
        hold_valid_q <= 1'b0;
        phase_q      <= PhaseDecide;
      end else if (issue_write) begin
        phase_q <= PhaseData;
      end else if (hold_now) begin
        phase_q <= PhaseHold;
      end else if (drop_now) begin
        phase_q <= PhaseDrop;
      end

      if (issue_write || hold_now || drop_now) begin
        data_left_q  <= hold_q.length - 2'd1;
        beat_index_q <= 1'b0;
      end else if (take_data) begin
        data_left_q  <= data_left_q - 2'd1;
        beat_index_q <= 1'b1;
      end
    end
  end

  // Held head and its age
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      hold_q        <= in_head;
      single_half_q <= in_head.length == 2'd2;
    end else if (waiting && hold_q.age != '1) begin
      hold_q.age <= hold_q.age + 1'b1;
    end
  end

  assign drop_o = drop_now || held_drop;

  // Held writes
  cj_ep_held #(
      .Cfg(Cfg)
  ) u_held (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lifetime_i    (cfg_i.lifetime),
      .push_valid_i  (hold_now),
      .push_entry_i  (alloc_index),
      .push_head_i   (hold_q),
      .data_valid_i  (take_data && phase_q == PhaseHold),
      .data_beat_i   (beat_index_q),
      .data_last_i   (data_left_q == 2'd1),
      .data_i        (req_flit_i.data),
      .full_o        (held_full),
      .head_valid_o  (held_valid),
      .head_entry_o  (held_entry),
      .head_o        (held_head),
      .head_expired_o(held_expired),
      .issue_i       (held_issue),
      .drop_i        (held_drop),
      .w_valid_o     (held_w_valid),
      .w_o           (held_w),
      .w_ready_i     (w_free),
      .empty_o       (held_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_entry_q <= '0;
    end else begin
      if (hold_now) begin
        held_entry_q[alloc_index] <= 1'b1;
      end
      if (held_issue || held_drop) begin
        held_entry_q[held_entry] <= 1'b0;
      end
    end
  end

  // Table allocation
  always_comb begin
    alloc_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        alloc_index = EntryWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (issue && alloc_index == EntryWidth'(i)) begin
          free_q[i] <= 1'b0;
        end else if ((load && done_index == EntryWidth'(i))
            || (held_drop && held_entry == EntryWidth'(i))) begin
          free_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      table_q[alloc_index] <= '{
          src: hold_q.src,
          tag: hold_q.tag,
          line: hold_q.line,
          qos: hold_q.qos,
          write: hold_write
      };
    end
  end

  // AR channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue_read) begin
      ar_valid_q <= 1'b1;
    end else if (mst_resp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read) begin
      ar_q <= '{
          id: AxiIdWidth'(alloc_index),
          addr: {hold_q.line, LineOffsetWidth'(0)},
          len: 8'd1,
          size: BeatSize,
          burst: BurstIncr,
          lock: 1'b0,
          cache: hold_q.cache,
          prot: hold_q.prot,
          qos: hold_q.qos,
          region: '0,
          user: '0
      };
    end
  end

  // AW channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (issue_write || held_issue) begin
      aw_valid_q <= 1'b1;
    end else if (mst_resp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // A write with one data flit carries the half of the line that has mask bits set, and the lower
  // half when the mask is empty
  logic  upper_only;
  logic  aw_single_half;
  logic  aw_upper_only;
  /* verilator lint_off UNUSEDSIGNAL */  // AW takes the line, size and attributes of a head
  head_t aw_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign upper_only = single_half_q && hold_q.mask[HalfBytes-1:0] == '0
      && hold_q.mask[LineBytes-1:HalfBytes] != '0;
  assign aw_head = held_issue ? held_head : hold_q;
  assign aw_single_half = aw_head.length == 2'd2;
  assign aw_upper_only = aw_single_half && aw_head.mask[HalfBytes-1:0] == '0
      && aw_head.mask[LineBytes-1:HalfBytes] != '0;

  always_ff @(posedge clk_i) begin
    if (issue_write || held_issue) begin
      aw_q <= '{
          id: AxiIdWidth'(held_issue ? held_entry : alloc_index),
          addr: {aw_head.line, aw_upper_only, 5'd0},
          len: aw_single_half ? 8'd0 : 8'd1,
          size: BeatSize,
          burst: BurstIncr,
          lock: 1'b0,
          cache: aw_head.cache,
          prot: aw_head.prot,
          qos: aw_head.qos,
          region: '0,
          user: '0
      };
    end
  end

  // W channel
  logic upper_beat;
  assign upper_beat = single_half_q ? upper_only : beat_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if ((take_data && phase_q == PhaseData) || (held_w_valid && w_free)) begin
      w_valid_q <= 1'b1;
    end else if (mst_resp_i.w_ready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_w_valid && w_free) begin
      w_q <= held_w;
    end else if (take_data && phase_q == PhaseData) begin
      w_q <= '{
          data: req_flit_i.data,
          strb: upper_beat ? hold_q.mask[LineBytes-1:HalfBytes] : hold_q.mask[HalfBytes-1:0],
          last: data_left_q == 2'd1,
          user: '0
      };
    end
  end

  // Memory answers
  // BREADY and RREADY are flops that hold the inverse of the next capture flags. They reset low
  // and first load at the edge that ends reset, so no answer is taken in reset.
  logic b_ready_q;
  logic r_ready_q;
  logic b_valid_next;
  logic r_full_next;

  assign b_fire = mst_resp_i.b_valid && b_ready_q;
  assign r_fire = mst_resp_i.r_valid && r_ready_q;
  assign r_first = r_fire && !mst_resp_i.r.last;
  assign r_last = r_fire && mst_resp_i.r.last;
  assign b_valid_next = b_fire || (b_valid_q && !load_write);
  assign r_full_next = r_last || (r_full_q && !load_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      r_full_q  <= 1'b0;
      b_ready_q <= 1'b0;
      r_ready_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid_next;
      r_full_q  <= r_full_next;
      b_ready_q <= !b_valid_next;
      r_ready_q <= !r_full_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      b_index_q <= EntryWidth'(mst_resp_i.b.id);
      b_resp_q  <= mst_resp_i.b.resp;
    end
    if (r_first) begin
      first_resp_q[EntryWidth'(mst_resp_i.r.id)] <= mst_resp_i.r.resp;
    end
    if (r_last) begin
      r_index_q     <= EntryWidth'(mst_resp_i.r.id);
      r_resp_q      <= worse(first_resp_q[EntryWidth'(mst_resp_i.r.id)], mst_resp_i.r.resp);
      r_last_data_q <= mst_resp_i.r.data;
    end
  end

  // First read beats by ID. The last beat reads its partner out in the cycle it is taken, and
  // the word stays on the read port until the response is loaded, because R ready is low
  // meanwhile.
  cj_rf_1r1w #(
      .Depth(Entries),
      .Width(FlitWidth)
  ) u_first_beats (
      .clk_i  (clk_i),
      .we_i   (r_first),
      .waddr_i(EntryWidth'(mst_resp_i.r.id)),
      .wdata_i(mst_resp_i.r.data),
      .re_i   (r_last),
      .raddr_i(EntryWidth'(mst_resp_i.r.id)),
      .rdata_o(first_data),
      .rst_ni (rst_ni)
  );

  // Emitter load, alternating between read and write answers
  assign emit_take = emit_count_q != '0 && rsp_ready_i;
  assign emit_free = emit_count_q == '0 || (emit_count_q == 2'd1 && rsp_ready_i);
  assign load_read = emit_free && r_full_q && (pick_read_q || !b_valid_q);
  assign load_write = emit_free && b_valid_q && !load_read;
  assign load = load_read || load_write;
  assign done_index = load_read ? r_index_q : b_index_q;
  assign done_entry = table_q[done_index];

  always_comb begin
    rsp_head = '0;
    rsp_head.dst = done_entry.src;
    rsp_head.src = '{
        group: cfg_i.group_id,
        router: cfg_i.router_id,
        term: TermWidth'(TermIndex)
    };
    rsp_head.kind = load_read ? KindReadResp : KindWriteResp;
    rsp_head.length = load_read ? 2'd3 : 2'd1;
    rsp_head.tag = done_entry.tag;
    rsp_head.line = done_entry.line;
    rsp_head.qos = done_entry.qos;
    rsp_head.resp = load_read ? r_resp_q : b_resp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_count_q <= '0;
      emit_ptr_q   <= '0;
      pick_read_q  <= 1'b0;
    end else begin
      if (load) begin
        emit_count_q <= load_read ? 2'd3 : 2'd1;
        emit_ptr_q   <= '0;
        pick_read_q  <= !load_read;
      end else if (emit_take) begin
        emit_count_q <= emit_count_q - 1'b1;
        emit_ptr_q   <= emit_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      emit_data_q[0] <= FlitWidth'(rsp_head);
    end
    if (load_read) begin
      emit_data_q[1] <= first_data;
      emit_data_q[2] <= r_last_data_q;
    end
  end

  always_comb begin
    rsp_flit_o       = '0;
    rsp_flit_o.valid = emit_count_q != '0;
    rsp_flit_o.head  = emit_ptr_q == '0;
    rsp_flit_o.tail  = emit_count_q == 2'd1;
    rsp_flit_o.vc    = vc_of(ClassResponse, 2'd0);
    rsp_flit_o.data  = emit_data_q[emit_ptr_q];
  end

  // AXI master port
  always_comb begin
    mst_req_o          = '0;
    mst_req_o.ar       = ar_q;
    mst_req_o.ar_valid = ar_valid_q;
    mst_req_o.aw       = aw_q;
    mst_req_o.aw_valid = aw_valid_q;
    mst_req_o.w        = w_q;
    mst_req_o.w_valid  = w_valid_q;
    mst_req_o.b_ready  = b_ready_q;
    mst_req_o.r_ready  = r_ready_q;
  end

  assign idle_o = &free_q && !hold_valid_q && !ar_valid_q && !aw_valid_q && !w_valid_q
      && !b_valid_q && !r_full_q && emit_count_q == '0;

  // Outstanding memory transactions and a lone R beat wait for the memory's valids, which
  // open the clock gate by themselves
  // Held writes age and issue on their own, so they keep the section clocked
  assign active_o = hold_valid_q || ar_valid_q || aw_valid_q || w_valid_q || b_valid_q
      || r_full_q || emit_count_q != '0 || !held_empty;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Network streams
  a_req_head_is_request :
  assert property (in_fire |-> in_head.kind inside {KindReadReq, KindWriteReq});
  a_req_read_length :
  assert property (in_fire && in_head.kind == KindReadReq |-> in_head.length == 2'd1 && req_flit_i.tail);
  a_req_write_length :
  assert property (in_fire && in_head.kind == KindWriteReq |-> in_head.length inside {2'd2, 2'd3});
  a_req_tail_matches :
  assert property (take_data |-> req_flit_i.tail == (data_left_q == 2'd1));
  a_req_no_stray_data :
  assert property (req_flit_i.valid && !req_flit_i.head |-> hold_valid_q && hold_write);
  a_rsp_stable :
  assert property (rsp_flit_o.valid && !rsp_ready_i |=> $stable(rsp_flit_o));

  // AXI handshakes
  a_ar_stable :
  assert property (ar_valid_q && !mst_resp_i.ar_ready |=> ar_valid_q && $stable(ar_q));
  a_aw_stable :
  assert property (aw_valid_q && !mst_resp_i.aw_ready |=> aw_valid_q && $stable(aw_q));
  a_w_stable :
  assert property (w_valid_q && !mst_resp_i.w_ready |=> w_valid_q && $stable(w_q));
  a_b_names_write :
  assert property (b_fire |-> !free_q[EntryWidth'(mst_resp_i.b.id)]
      && table_q[EntryWidth'(mst_resp_i.b.id)].write);
  a_r_names_read :
  assert property (r_fire |-> !free_q[EntryWidth'(mst_resp_i.r.id)]
      && !table_q[EntryWidth'(mst_resp_i.r.id)].write);

  // Two beats per read, in order per ID, beats of other IDs allowed in between
  logic [Entries-1:0] first_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= '0;
    end else if (r_fire) begin
      first_seen_q[EntryWidth'(mst_resp_i.r.id)] <= r_first;
    end
  end

  a_r_two_beats :
  assert property (r_fire |-> mst_resp_i.r.last == first_seen_q[EntryWidth'(mst_resp_i.r.id)]);

  a_ready_flags :
  assert property (##1 b_ready_q == !b_valid_q && r_ready_q == !r_full_q);

  // Table and filter
  a_issue_has_entry :
  assert property (issue |-> free_q[alloc_index]);
  a_free_only_used :
  assert property (load |-> !free_q[done_index]);
  a_issue_line_clear :
  assert property (issue_write |-> !line_busy);
  a_held_issue_line_clear :
  assert property (held_issue |-> !held_line_busy && held_entry_q[held_entry]
      && !free_q[held_entry]);
  a_w_not_mixed :
  assert property (!(held_w_valid && w_free && take_data && phase_q == PhaseData));
  a_held_one_drop :
  assert property (!(held_drop && drop_now));
`endif

endmodule
