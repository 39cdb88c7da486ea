// Tracking table and reorder buffer testbench

module tb;

  import cj_pkg::*;

  localparam cfg_t Cfg = cj_test_cfg_pkg::TrackCfg;
  localparam int Entries = Cfg.track_entries;
  localparam int Timeout = 3000;
  localparam int Slack = 64;
  localparam int TimeoutLatest = Timeout + 1536;
  localparam int StallLimit = 2 * TimeoutLatest;
  localparam logic [GroupWidth-1:0] OwnGroup = 8'd1;
  localparam logic [RouterWidth-1:0] OwnRouter = 4'd2;
  localparam logic [TermWidth-1:0] OwnTerm = 4'd3;
  localparam logic [IncarnationWidth-1:0] Incarnation = 8'h5a;

  logic clk;
  logic rst_n;
  router_cfg_t cfg;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  flit_t req_flit;
  logic req_ready;
  flit_t resp_flit;
  logic resp_ready;
  logic event_request;
  logic event_timeout;
  logic event_late;
  logic event_decerr;
  logic drained;
  logic started;

  // The start flop that cj_endpoint keeps for its sections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  cj_ep_initiator #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .terminal_i     (OwnTerm),
      .axi_req_i      (axi_req),
      .axi_resp_o     (axi_resp),
      .req_flit_o     (req_flit),
      .req_ready_i    (req_ready),
      .resp_flit_i    (resp_flit),
      .resp_ready_o   (resp_ready),
      .event_request_o(event_request),
      .event_timeout_o(event_timeout),
      .event_late_o   (event_late),
      .event_decerr_o (event_decerr),
      .drained_o      (drained),
      .started_i      (started)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ------------------------------------------------------------------
  // Test knobs

  int bursts_total = 600;
  int id_count = 4;
  int lines_window = 8;
  int pct_decerr = 4;
  int pct_lost = 0;
  int pct_late = 0;
  int pct_race = 0;
  int pct_poison = 0;
  int pct_target_err = 2;
  int pct_r_ready = 80;
  int pct_b_ready = 80;
  int pct_req_ready = 85;
  int pct_w_valid = 85;
  int resp_delay_max = 60;
  int max_len = 15;
  int single_line = 0;
  int reset_at = 0;
  int expect_pass = 0;
  int expect_long_hold = 0;
  int stale_delivered = 0;
  longint errors = 0;
  longint cycle = 0;

  task automatic fail(string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ------------------------------------------------------------------
  // Reference model of line requests and bursts

  class LineReq;
    bit                       write;
    int                       id;
    logic   [           41:0] line;
    logic   [           63:0] mask;
    logic   [          511:0] data;
    bit                       sent;
    longint                   send_time;
    bit                       allocated;
    longint                   alloc_time;
    longint                   alloc_seq;
    int                       order;
    logic   [TagGenWidth-1:0] generation;
    int                       index;
    bit                       executed;
    logic   [          511:0] snapshot;
    bit                       responded;
    bit                       poisoned;
    longint                   arrive_time;
    resp_e                    target_resp;
    bit                       checked;
    int                       timed_out;
    resp_e                    outcome;
  endclass

  class Burst;
    bit     write;
    int     id;
    bit     decerr;
    int     beats;
    int     size;
    LineReq lines      [$];
    int     beat_line  [$];
    int     beat_offset[$];
    int     next_beat;
  endclass

  Burst           read_bursts    [int]     [$];
  Burst           write_bursts   [int]     [$];
  LineReq         read_lines     [$];
  LineReq         write_lines    [$];
  Burst           w_queue        [$];
  int             read_sent = 0;
  int             write_sent = 0;
  longint         timeout_lo = 0;
  longint         timeout_hi = 0;
  longint         late_lo = 0;
  longint         late_hi = 0;
  LineReq         all_lines      [$];
  logic   [511:0] memory         [longint];

  function automatic logic [511:0] line_init(logic [41:0] line);
    logic [511:0] value;
    for (int w = 0; w < 16; w++) value[w*32+:32] = 32'(line) * 32'h9e3779b1 + 32'(w) * 32'h85ebca6b;
    return value;
  endfunction

  function automatic logic [511:0] memory_line(logic [41:0] line);
    if (!memory.exists(longint'(line))) memory[longint'(line)] = line_init(line);
    return memory[longint'(line)];
  endfunction

  function automatic bit node_valid(logic [15:0] node);
    node_id_t n = node_id_t'(node);
    if (n.term < 8) return n.group < cfg.num_groups[7:0] && n.router < cfg.num_routers[3:0];
    return n.term == 4'd15 && n.group == OwnGroup && n.router == OwnRouter;
  endfunction

  // Beat addresses of an AXI burst
  function automatic void burst_addresses(logic [47:0] addr, int len, int size, logic [1:0] kind,
                                          ref logic [47:0] beats[$]);
    int step = 1 << size;
    logic [47:0] aligned = addr & ~48'(step - 1);
    int wrap = (len + 1) * step;
    logic [47:0] base = addr & ~48'(wrap - 1);
    beats.delete();
    for (int k = 0; k <= len; k++) begin
      if (kind == BurstFixed) beats.push_back(addr);
      else if (kind == BurstWrap)
        beats.push_back(base + 48'((int'(addr - base) + k * step) % wrap));
      else beats.push_back(k == 0 ? addr : aligned + 48'(k * step));
    end
  endfunction

  // ------------------------------------------------------------------
  // AXI master

  int bursts_issued = 0;
  int bursts_done = 0;
  int ar_pending = 0;

  typedef struct {
    axi_ax_t ax;
    bit      write;
  } ax_item_t;

  function automatic axi_ax_t random_ax(bit write);
    axi_ax_t ax;
    logic [15:0] node;
    int r;
    int size;
    int len;
    logic [1:0] kind;
    logic [47:0] addr;
    int page_room;
    ax = '0;
    r  = $urandom_range(99);
    if (r < pct_decerr) begin
      node = {8'($urandom_range(255)), 4'($urandom_range(15)), 4'(8 + $urandom_range(6))};
    end else if (r < pct_decerr + 5) begin
      node = {OwnGroup, OwnRouter, 4'd15};
    end else begin
      node = {8'($urandom_range(3)), 4'($urandom_range(3)), 4'($urandom_range(7))};
    end
    if (single_line != 0) node = {8'd0, 4'd1, 4'd2};
    size = $urandom_range(5);
    r = $urandom_range(9);
    kind = (r < 6) ? BurstIncr : (r < 8) ? BurstWrap : BurstFixed;
    addr = {
      node,
      32'h1000 * 32'($urandom_range(
          1
      )) + 32'(64 * $urandom_range(
          lines_window - 1
      )) + 32'($urandom_range(
          63
      ))
    };
    if (single_line != 0) addr[11:0] = 12'($urandom_range(63));
    if (kind == BurstWrap) begin
      len  = (1 << $urandom_range(1, 4)) - 1;
      addr = addr & ~48'((1 << size) - 1);
    end else begin
      len = $urandom_range(max_len);
      if (kind == BurstIncr) begin
        page_room = (4096 - int'(addr[11:0] & ~12'((1 << size) - 1))) >> size;
        if (len >= page_room) len = page_room - 1;
      end
    end
    ax.id = 8'($urandom_range(id_count - 1) * 37);
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = kind;
    ax.lock = 1'($urandom_range(1));
    ax.cache = 4'($urandom_range(15));
    ax.prot = 3'($urandom_range(7));
    ax.qos = 4'($urandom_range(15));
    return ax;
  endfunction

  // Build the reference burst at the address handshake
  function automatic void record_burst(axi_ax_t ax, bit write);
    Burst b = new;
    logic [47:0] beats[$];
    LineReq current;
    logic [41:0] last_line;
    b.write = write;
    b.id = int'(ax.id);
    b.decerr = !node_valid(ax.addr[47:32]);
    b.beats = int'(ax.len) + 1;
    b.size = int'(ax.size);
    burst_addresses(ax.addr, int'(ax.len), int'(ax.size), ax.burst, beats);
    current = null;
    foreach (beats[k]) begin
      if (current == null || ax.burst == BurstFixed || beats[k][47:6] != last_line) begin
        current = new;
        current.write = write;
        current.id = b.id;
        current.line = beats[k][47:6];
        current.mask = write ? '0 : '1;
        current.data = '0;
        b.lines.push_back(current);
        if (!b.decerr) begin
          current.order = write ? write_lines.size() : read_lines.size();
          if (write) write_lines.push_back(current);
          else read_lines.push_back(current);
          all_lines.push_back(current);
        end
      end
      last_line = beats[k][47:6];
      b.beat_line.push_back(b.lines.size() - 1);
      b.beat_offset.push_back(int'(beats[k][5:0]));
    end
    if (write) begin
      write_bursts[b.id].push_back(b);
      w_queue.push_back(b);
    end else begin
      read_bursts[b.id].push_back(b);
    end
    bursts_issued++;
  endfunction

  axi_ax_t                    aw_next;
  axi_ax_t                    ar_next;
  bit                         aw_have;
  bit                         ar_have;
  Burst                       w_burst;
  int                         w_beat;
  logic    [AxiStrbWidth-1:0] w_strb;
  logic    [AxiDataWidth-1:0] w_data;

  function automatic logic [AxiStrbWidth-1:0] beat_lanes(int offset, int size);
    logic [AxiStrbWidth-1:0] lanes = '0;
    int start = offset % 32;
    int stop = ((offset & ~((1 << size) - 1)) % 32) + (1 << size);
    for (int l = start; l < stop; l++) lanes[l] = 1'b1;
    return lanes;
  endfunction

  task automatic drive_axi();
    // address channels
    if (axi_req.aw_valid && axi_resp.aw_ready) begin
      record_burst(axi_req.aw, 1'b1);
      aw_have = 0;
    end
    if (axi_req.ar_valid && axi_resp.ar_ready) begin
      record_burst(axi_req.ar, 1'b0);
      ar_have = 0;
    end
    if (!aw_have && bursts_issued + int'(ar_have) < bursts_total && $urandom_range(3) == 0) begin
      aw_next = random_ax(1'b1);
      aw_have = 1;
    end
    if (!ar_have && bursts_issued + int'(aw_have) < bursts_total && $urandom_range(3) == 0) begin
      ar_next = random_ax(1'b0);
      ar_have = 1;
    end

    // write data, in address order
    if (axi_req.w_valid && axi_resp.w_ready) begin
      int li = w_burst.beat_line[w_beat];
      int word = w_burst.beat_offset[w_beat] / 32;
      for (int l = 0; l < 32; l++) begin
        if (w_strb[l]) begin
          w_burst.lines[li].mask[word*32+l] = 1'b1;
          w_burst.lines[li].data[(word*32+l)*8+:8] = w_data[l*8+:8];
        end
      end
      w_beat++;
      if (w_beat == w_burst.beats) begin
        void'(w_queue.pop_front());
        w_burst = null;
      end
    end
    if (w_burst == null && w_queue.size() > 0) begin
      w_burst = w_queue[0];
      w_beat  = 0;
    end
    // a beat is held until it is taken
    if (axi_req.w_valid && !axi_resp.w_ready) begin
      axi_req.w_valid <= 1'b1;
    end else if (w_burst != null && $urandom_range(99) < pct_w_valid) begin
      logic [AxiStrbWidth-1:0] lanes = beat_lanes(w_burst.beat_offset[w_beat], w_burst.size);
      w_strb = lanes & AxiStrbWidth'({$urandom, $urandom});
      if ($urandom_range(3) == 0) w_strb = lanes;
      for (int l = 0; l < 8; l++) w_data[l*32+:32] = $urandom;
      axi_req.w_valid <= 1'b1;
      axi_req.w.data  <= w_data;
      axi_req.w.strb  <= w_strb;
      axi_req.w.last  <= w_beat == w_burst.beats - 1;
    end else begin
      axi_req.w_valid <= 1'b0;
    end

    axi_req.aw_valid <= aw_have;
    axi_req.aw <= aw_next;
    axi_req.ar_valid <= ar_have;
    axi_req.ar <= ar_next;
    axi_req.r_ready <= $urandom_range(99) < pct_r_ready;
    axi_req.b_ready <= $urandom_range(99) < pct_b_ready;
  endtask

  // ------------------------------------------------------------------
  // Network and target model

  typedef struct {
    longint due;
    LineReq line;
    logic [TagGenWidth-1:0] generation;
    int index;
    logic [IncarnationWidth-1:0] incarnation;
    int cut;
    bit stale;
  } response_t;

  response_t pending           [$];
  flit_t     rx_flits          [$];
  flit_t     tx_flits          [$];
  LineReq    tx_line;
  int        late_sent = 0;
  longint    request_count = 0;

  // An older write from the same ID to the same line must have been sent and have completed at the
  // initiator, by its response or by its timeout. A set-aside write's timeout runs from its release,
  // a few cycles before it is sent.
  // Writes before a reset are forgotten by the endpoint, so they hold back no later write
  int write_floor = 0;

  function automatic bit write_blocked(LineReq younger);
    for (int k = younger.order - 1; k >= write_floor && k >= younger.order - 400; k--) begin
      LineReq older = write_lines[k];
      if (older.id == younger.id && older.line == younger.line && !older.checked) begin
        if (!older.sent) return 1;
        if (!(older.responded && older.arrive_time <= cycle)
            && !(cycle - older.send_time >= Timeout - Slack))
          return 1;
      end
    end
    return 0;
  endfunction

  // Line requests by tag, learned from the allocation handshake. Lines of one direction take
  // their entries in burst order, and a decode error takes an entry without a line request.
  LineReq by_index[int];
  int     read_allocated = 0;
  int     write_allocated = 0;
  longint alloc_count = 0;
  longint unsent_allocs[longint];
  longint passes = 0;
  longint long_holds = 0;

  task automatic watch_allocation();
    LineReq line;
    ep_line_t alloc;
    if (!(dut.alloc_valid && dut.alloc_ready)) return;
    alloc = dut.alloc_line;
    alloc_count++;
    if (alloc.decerr) return;
    if (alloc.write) begin
      if (write_allocated < write_lines.size()) line = write_lines[write_allocated++];
    end else begin
      if (read_allocated < read_lines.size()) line = read_lines[read_allocated++];
    end
    if (line == null) begin
      fail("allocation with no line request behind it");
      return;
    end
    if (alloc.line != line.line) fail($sformatf("line %h allocated, expected %h", alloc.line, line.line));
    line.allocated = 1;
    line.alloc_time = cycle;
    line.alloc_seq = alloc_count;
    line.index = int'(dut.alloc_index);
    line.generation = dut.alloc_generation;
    by_index[line.index] = line;
    unsent_allocs[alloc_count] = cycle;
  endtask

  task automatic take_request();
    head_t head;
    LineReq line;
    int expected_length;
    response_t resp;
    int r;
    head = head_t'(rx_flits[0].data);
    if (by_index.exists(int'(head.tag.index))) line = by_index[int'(head.tag.index)];
    if (line == null || line.sent || line.generation != head.tag.generation
        || line.write != (head.kind == KindWriteReq)) begin
      fail("request packet with no line request behind it");
      return;
    end
    if (line.checked) fail($sformatf("line %h sent after its burst was answered", line.line));
    if (line.write) write_sent++;
    else read_sent++;
    // A packet passes when an entry allocated before its own is still unsent
    unsent_allocs.delete(line.alloc_seq);
    if (unsent_allocs.size() > 0) begin
      longint oldest;
      void'(unsent_allocs.first(oldest));
      if (oldest < line.alloc_seq) passes++;
    end
    line.sent = 1;
    line.send_time = cycle;
    if (line.write && cycle - line.alloc_time >= Timeout) long_holds++;
    request_count++;
    if (head.line != line.line) fail($sformatf("line %h expected %h", head.line, line.line));
    if (head.dst != node_id_t'(line.line[41:26])) fail("destination differs from address");
    if (head.src != {OwnGroup, OwnRouter, OwnTerm}) fail("source node wrong");
    if (head.tag.incarnation != cfg.incarnation) fail("incarnation not in tag");
    if (int'(head.tag.index) >= Entries) fail("tag index out of range");
    if (line.write) begin
      if (head.mask != line.mask)
        fail($sformatf("write mask %h expected %h", head.mask, line.mask));
      expected_length = (|line.mask[31:0] && |line.mask[63:32]) ? 3 : 2;
      if (head.length != 2'(expected_length) || rx_flits.size() != expected_length)
        fail("write packet length");
      for (int b = 0; b < 64; b++) begin
        if (line.mask[b]) begin
          int flit = (expected_length == 3) ? 1 + b / 32 : 1;
          if (rx_flits[flit].data[(b%32)*8+:8] != line.data[b*8+:8])
            fail($sformatf("write byte %0d of line %h", b, line.line));
        end
      end
      if (write_blocked(line)) fail("write sent while an older write to its line was outstanding");
    end else begin
      if (head.kind != KindReadReq || rx_flits.size() != 1 || head.length != 2'd1)
        fail("read packet shape");
    end

    // Target: execute now, then respond, lose, delay or poison
    resp.line = line;
    resp.generation = head.tag.generation;
    resp.index = int'(head.tag.index);
    resp.incarnation = head.tag.incarnation;
    resp.cut = 0;
    resp.stale = 0;
    line.target_resp = ($urandom_range(99) < pct_target_err) ? RespDecerr : RespOkay;
    r = $urandom_range(99);
    if (r < pct_lost) begin
      if ($urandom_range(1)) execute(line);
      return;
    end
    execute(line);
    r = $urandom_range(99);
    if (r < pct_late) resp.due = cycle + Timeout + 4 * Entries + $urandom_range(400);
    else if (r < pct_late + pct_race)
      resp.due = cycle + Timeout + $urandom_range(4 * Entries) - 2 * Entries;
    else resp.due = cycle + 2 + $urandom_range(resp_delay_max);
    if (!line.write && $urandom_range(99) < pct_poison) resp.cut = 1 + $urandom_range(1);
    pending.push_back(resp);
  endtask

  task automatic execute(LineReq line);
    logic [511:0] value = memory_line(line.line);
    line.executed = 1;
    if (line.write) begin
      for (int b = 0; b < 64; b++) if (line.mask[b]) value[b*8+:8] = line.data[b*8+:8];
      memory[longint'(line.line)] = value;
    end else begin
      line.snapshot = value;
    end
  endtask

  task automatic send_response(response_t resp);
    head_t  head;
    flit_t  flit;
    LineReq line = resp.line;
    head = '0;
    head.kind = line.write ? KindWriteResp : KindReadResp;
    head.length = line.write ? 2'd1 : 2'd3;
    head.tag.incarnation = resp.incarnation;
    head.tag.generation = resp.generation;
    head.tag.index = TagIndexWidth'(resp.index);
    head.resp = line.target_resp;
    head.dst = {OwnGroup, OwnRouter, OwnTerm};
    flit = '0;
    flit.valid = 1'b1;
    flit.head = 1'b1;
    flit.tail = line.write;
    flit.vc = 3'd3;
    flit.data = head;
    tx_flits.push_back(flit);
    if (!line.write) begin
      for (int w = 0; w < 2; w++) begin
        flit = '0;
        flit.valid = 1'b1;
        flit.vc = 3'd3;
        flit.data = line.snapshot[w*256+:256];
        flit.tail = w == 1;
        // A cut packet is completed to its length by poisoned zero-data fillers, from the tail
        // only (cut 1) or from the first data flit on (cut 2)
        if (w >= 2 - resp.cut) begin
          flit.poison = 1'b1;
          flit.data   = '0;
        end
        tx_flits.push_back(flit);
      end
    end
    tx_line = line;
    line.poisoned = resp.cut != 0;
  endtask

  task automatic drive_network();
    // request flits
    if (req_flit.valid && req_ready) begin
      if (req_flit.head != (rx_flits.size() == 0)) fail("request flit framing");
      rx_flits.push_back(req_flit);
      if (req_flit.tail) begin
        take_request();
        rx_flits.delete();
      end
    end
    req_ready <= $urandom_range(99) < pct_req_ready;

    // response flits, one whole packet at a time, picked at random among the due ones
    if (resp_flit.valid && !resp_ready) fail("response not sunk");
    resp_flit <= '0;
    if (tx_flits.size() == 0) begin
      int due[$];
      foreach (pending[k]) if (pending[k].due <= cycle) due.push_back(k);
      if (due.size() > 0 && $urandom_range(3) != 0) begin
        int pick = due[$urandom_range(due.size()-1)];
        send_response(pending[pick]);
        if (pending[pick].stale) stale_delivered++;
        pending.delete(pick);
      end
    end
    if (tx_flits.size() > 0 && resp_ready) begin
      flit_t flit = tx_flits.pop_front();
      if (flit.head) begin
        tx_line.responded   = 1;
        tx_line.arrive_time = cycle + 1;
      end
      resp_flit <= flit;
    end
  endtask

  // ------------------------------------------------------------------
  // Response checking

  function automatic bit ok_allowed(LineReq line);
    return line.responded && !line.poisoned && line.arrive_time - line.send_time <= Timeout + 3 * Entries;
  endfunction

  function automatic bit slverr_allowed(LineReq line);
    return !line.responded || line.poisoned || line.arrive_time - line.send_time >= Timeout - Slack;
  endfunction

  // Timeout and late counts, exact or within a range where the outcome is not known
  task automatic count_timeout(LineReq line, bit certain);
    timeout_hi++;
    if (certain) timeout_lo++;
    line.timed_out = certain ? 2 : 1;
  endtask

  // A response that reaches a timed-out entry is dropped and counted late. A poisoned one is
  // counted only when its head comes after the timeout, which we cannot place exactly.
  task automatic count_late();
    foreach (all_lines[k]) begin
      LineReq line = all_lines[k];
      bit late_maybe = line.responded
          && (!line.poisoned || line.arrive_time - line.send_time >= Timeout - Slack);
      if (line.timed_out != 0 && late_maybe) late_hi++;
      if (line.timed_out == 2 && line.responded && !line.poisoned) late_lo++;
    end
  endtask

  task automatic settle_line(LineReq line, resp_e resp);
    if (line.checked) begin
      if (resp != line.outcome) fail("beats of one line disagree on the response");
      return;
    end
    line.checked = 1;
    line.outcome = resp;
    if (resp == RespSlverr) begin
      if (!slverr_allowed(line)) fail($sformatf("SLVERR for line %h answered in time", line.line));
      count_timeout(line, 1);
    end else begin
      if (!ok_allowed(line))
        fail($sformatf("line %h answered %s without a timely response", line.line, resp.name()));
      else if (resp != line.target_resp) fail("target response not passed back");
    end
  endtask

  task automatic check_r();
    Burst b;
    LineReq line;
    int beat;
    int offset;
    logic [AxiStrbWidth-1:0] lanes;
    axi_r_t r = axi_resp.r;
    if (!read_bursts.exists(int'(r.id)) || read_bursts[int'(r.id)].size() == 0) begin
      fail($sformatf("R beat for ID %0d with no read outstanding", r.id));
      return;
    end
    b = read_bursts[int'(r.id)][0];
    beat = b.next_beat++;
    if (r.last != (beat == b.beats - 1))
      fail($sformatf("RLAST wrong on beat %0d of %0d", beat, b.beats));
    if (b.decerr) begin
      if (r.resp != RespDecerr) fail("decode error not answered DECERR");
    end else begin
      line = b.lines[b.beat_line[beat]];
      settle_line(line, r.resp);
      if (r.resp == RespOkay) begin
        offset = b.beat_offset[beat];
        lanes  = beat_lanes(offset, b.size);
        for (int l = 0; l < 32; l++) begin
          if (lanes[l] && r.data[l*8+:8] != line.snapshot[((offset/32)*32+l)*8+:8])
            fail($sformatf("read data of line %h byte %0d", line.line, (offset / 32) * 32 + l));
        end
      end
    end
    if (beat == b.beats - 1) begin
      void'(read_bursts[int'(r.id)].pop_front());
      bursts_done++;
    end
  endtask

  task automatic check_b();
    Burst b;
    resp_e low;
    resp_e high;
    bit match;
    axi_b_t bresp = axi_resp.b;
    if (!write_bursts.exists(int'(bresp.id)) || write_bursts[int'(bresp.id)].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", bresp.id));
      return;
    end
    b = write_bursts[int'(bresp.id)][0];
    if (w_queue.size() > 0 && w_queue[0] == b) fail("B before the last W beat");
    if (b.decerr) begin
      if (bresp.resp != RespDecerr) fail("decode error not answered DECERR");
    end else begin
      // B is the worst of the line outcomes, and a line may time out or not inside the race window
      low  = RespOkay;
      high = RespOkay;
      foreach (b.lines[k]) begin
        LineReq line = b.lines[k];
        bit can_ok = ok_allowed(line);
        bit can_err = slverr_allowed(line);
        resp_e lo = can_ok && (!can_err || line.target_resp < RespSlverr) ? line.target_resp : RespSlverr;
        resp_e hi = can_ok && (!can_err || line.target_resp > RespSlverr) ? line.target_resp : RespSlverr;
        if (!can_ok && !can_err) fail("write line neither answered nor timed out");
        if (lo > low) low = lo;
        if (hi > high) high = hi;
      end
      match = bresp.resp == RespOkay;
      foreach (b.lines[k]) begin
        if ((ok_allowed(
                b.lines[k]
            ) && b.lines[k].target_resp == bresp.resp) || (slverr_allowed(
                b.lines[k]
            ) && bresp.resp == RespSlverr))
          match = 1;
      end
      if (bresp.resp < low || bresp.resp > high || !match) begin
        fail($sformatf("B response %s outside %s..%s", bresp.resp.name(), low.name(), high.name()));
        foreach (b.lines[k])
        $display(
            "  line %h index %0d sent %0d arrived %0d responded %b poisoned %b target %s",
            b.lines[k].line,
            b.lines[k].index,
            b.lines[k].send_time,
            b.lines[k].arrive_time,
            b.lines[k].responded,
            b.lines[k].poisoned,
            b.lines[k].target_resp.name()
        );
      end
      foreach (b.lines[k]) begin
        LineReq line = b.lines[k];
        bit can_ok = ok_allowed(line);
        bit can_err = slverr_allowed(line);
        line.checked = 1;
        if (!can_ok || (bresp.resp == RespSlverr && line.target_resp == RespDecerr))
          count_timeout(line, 1);
        else if (can_err && bresp.resp != RespOkay) count_timeout(line, 0);
      end
    end
    void'(write_bursts[int'(bresp.id)].pop_front());
    bursts_done++;
  endtask

  // ------------------------------------------------------------------
  // Main loop

  longint timeout_events = 0;
  longint late_events = 0;
  longint decerr_events = 0;
  longint request_events = 0;
  longint decerr_bursts = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (event_request || event_timeout || (axi_resp.r_valid && axi_req.r_ready)
          || (axi_resp.b_valid && axi_req.b_ready))
        last_progress = cycle;
      if (axi_resp.r_valid && axi_req.r_ready) check_r();
      if (axi_resp.b_valid && axi_req.b_ready) check_b();
      watch_allocation();
      timeout_events += longint'(event_timeout);
      late_events += longint'(event_late);
      decerr_events += longint'(event_decerr);
      request_events += longint'(event_request);
      drive_axi();
      drive_network();
    end
  end

  // Reset in mid-traffic. The cluster master resets with the endpoint, responses already in the
  // network stay there and carry the old incarnation, so every one of them must be dropped.
  task automatic abandon_traffic();
    axi_req   <= '0;
    resp_flit <= '0;
    read_bursts.delete();
    write_bursts.delete();
    w_queue.delete();
    w_burst = null;
    aw_have = 0;
    ar_have = 0;
    rx_flits.delete();
    tx_flits.delete();
    // Cleared here so that tx_line has a second writer. Otherwise Verilator 5.052 keeps it as
    // a local of the network process, and a head sent a cycle after its response was queued
    // finds it null.
    tx_line = null;
    foreach (pending[k]) pending[k].stale = 1;
    all_lines.delete();
    read_sent = read_lines.size();
    write_sent = write_lines.size();
    write_floor = write_lines.size();
    read_allocated = read_lines.size();
    write_allocated = write_lines.size();
    by_index.delete();
    unsent_allocs.delete();
    timeout_events = 0;
    late_events = 0;
    request_events = 0;
    request_count = 0;
    timeout_lo = 0;
    timeout_hi = 0;
    stale_delivered = 0;
  endtask

  function automatic bit all_idle();
    int outstanding = 0;
    foreach (read_bursts[i]) outstanding += read_bursts[i].size();
    foreach (write_bursts[i]) outstanding += write_bursts[i].size();
    return bursts_issued == bursts_total && outstanding == 0 && pending.size() == 0
        && tx_flits.size() == 0 && !aw_have && !ar_have;
  endfunction

  initial begin
    void'($value$plusargs("bursts=%d", bursts_total));
    void'($value$plusargs("ids=%d", id_count));
    void'($value$plusargs("window=%d", lines_window));
    void'($value$plusargs("decerr=%d", pct_decerr));
    void'($value$plusargs("lost=%d", pct_lost));
    void'($value$plusargs("late=%d", pct_late));
    void'($value$plusargs("race=%d", pct_race));
    void'($value$plusargs("poison=%d", pct_poison));
    void'($value$plusargs("target_err=%d", pct_target_err));
    void'($value$plusargs("r_ready=%d", pct_r_ready));
    void'($value$plusargs("b_ready=%d", pct_b_ready));
    void'($value$plusargs("req_ready=%d", pct_req_ready));
    void'($value$plusargs("delay=%d", resp_delay_max));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("single_line=%d", single_line));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("expect_pass=%d", expect_pass));
    void'($value$plusargs("expect_long_hold=%d", expect_long_hold));

    cfg = '0;
    cfg.group_id = OwnGroup;
    cfg.router_id = OwnRouter;
    cfg.num_groups = 9'd4;
    cfg.num_routers = 5'd4;
    cfg.timeout = 20'(Timeout);
    cfg.incarnation = Incarnation;
    cfg.enable = 1'b1;
    axi_req = '0;
    req_ready = 1'b0;
    resp_flit = '0;
    aw_have = 0;
    ar_have = 0;
    w_burst = null;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        if (reset_at > 0) begin
          while (cycle < longint'(reset_at)) @(posedge clk);
          rst_n <= 1'b0;
          axi_req <= '0;
          resp_flit <= '0;
          req_ready <= 1'b0;
          @(posedge clk);
          abandon_traffic();
          cfg.incarnation = cfg.incarnation + 1'b1;
          repeat (3) @(posedge clk);
          // a read waits at the port in the first cycle after the reset
          ar_next = random_ax(1'b0);
          ar_have = 1;
          axi_req.ar <= ar_next;
          axi_req.ar_valid <= 1'b1;
          rst_n <= 1'b1;
        end
        while (!all_idle()) @(posedge clk);
        repeat (20) @(posedge clk);
      end
      // Runs with many late responses mostly wait for timeouts, and their length varies widely
      // with the seed. We watch for a stall instead, since a sent request is answered or timed out
      // by its latest timeout.
      begin
        while (cycle - last_progress < StallLimit) @(posedge clk);
        fail($sformatf(
             "watchdog: no progress for %0d cycles, %0d of %0d bursts answered, %0d issued, %0d reads and %0d writes sent, %0d responses pending",
             StallLimit,
             bursts_done,
             bursts_total,
             bursts_issued,
             read_sent,
             write_sent,
             pending.size()
             ));
      end
    join_any
    disable fork;

    if (!drained) fail("endpoint not drained at the end");
    foreach (all_lines[k]) begin
      if (!all_lines[k].sent) fail($sformatf("line %h never sent", all_lines[k].line));
      if (!all_lines[k].checked) fail($sformatf("line %h never answered", all_lines[k].line));
    end
    if (expect_pass != 0 && passes == 0) fail("no request passed a held write");
    if (expect_long_hold != 0 && long_holds == 0) fail("no write was held for a whole timeout");
    count_late();
    late_lo += stale_delivered;
    late_hi += stale_delivered;
    if (timeout_events < timeout_lo || timeout_events > timeout_hi)
      fail($sformatf("timeout events %0d, expected %0d..%0d", timeout_events, timeout_lo, timeout_hi
           ));
    if (late_events < late_lo || late_events > late_hi)
      fail($sformatf("late events %0d, expected %0d..%0d", late_events, late_lo, late_hi));
    if (request_events != request_count) fail("request events do not match packets");
    $display("bursts %0d, line requests %0d, timeouts %0d, late %0d, decode errors %0d, cycles %0d",
             bursts_done, request_count, timeout_events, late_events, decerr_events, cycle);
    $display("requests sent past an older unsent entry %0d, writes held for a whole timeout %0d", passes,
             long_holds);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
