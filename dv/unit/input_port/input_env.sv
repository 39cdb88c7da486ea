// One input port between a credit-keeping link sender and an allocator stand-in
module input_env #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned PortIndex = 8
) (
    input logic clk_i
);

  import cj_pkg::*;
  import cj_route_model_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned Depth = port_depth(Cfg, PortIndex);
  localparam int unsigned NumGroups = 9;
  localparam int unsigned NumRouters = 4;

  // Entries a VC holds in flops before its flits go to the linked list. While a VC has
  // spilled, its candidate may show up later than the model's, never earlier.
  localparam int Window = 5;
  localparam int Visible = 3;
  localparam int LagBound = 40;

  logic                         rst_n;
  router_cfg_t                  cfg;
  logic                         link_up;
  logic        [StampWidth-1:0] time_now;
  flit_t                        rx_flit;
  credit_t                      rx_credit;
  logic        [  NumPorts-1:0] port_down;
  vc_cand_t    [    NumVcs-1:0] cand;
  vc_cand_t    [    NumVcs-1:0] next;
  vc_cand_t    [    NumVcs-1:0][1:0] va_cand;
  logic        [  NumPorts-1:0] head_ports;
  in_grant_t                    va_offer;
  in_grant_t                    va_refuse;
  send_t                        send;
  logic                         avoid_valid;
  logic                         avoid_bank;
  in_grant_t                    va_grant;
  in_grant_t                    sa_grant;
  flit_t                        xbar_flit;
  logic        [  NumPorts-1:0] rx_head_ports;
  logic                         drop;
  logic                         conflict;
  logic                         empty;

  cj_input_port #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .link_up_i      (link_up),
      .time_i         (time_now),
      .rx_flit_i      (rx_flit),
      .rx_credit_o    (rx_credit),
      .port_down_i    (port_down),
      .cand_o         (cand),
      .next_o         (next),
      .va_cand_o      (va_cand),
      .head_ports_o   (head_ports),
      .va_offer_i     (va_offer),
      .va_refuse_i    (va_refuse),
      .send_o         (send),
      .avoid_valid_o  (avoid_valid),
      .avoid_bank_o   (avoid_bank),
      .va_grant_i     (va_grant),
      .sa_grant_i     (sa_grant),
      .xbar_flit_o    (xbar_flit),
      .rx_head_ports_o(rx_head_ports),
      .drop_o         (drop),
      .conflict_o     (conflict),
      .empty_o        (empty),
      .reeval_i       ('0),
      .progressive_o  (),
      .active_o       ()
  );

  // Expected flit as the model queues it
  typedef struct {
    int unsigned          id;
    bit                   head;
    bit                   tail;
    bit                   poison;
    bit                   filler;
    logic [FlitWidth-1:0] data;
    int                   length;
    int                   port;
    int                   rank;
    bit                   up;
    int unsigned          pins;
  } flit_rec_t;

  typedef struct {
    flit_rec_t   flit;
    int          vc;
    int unsigned due;
  } out_rec_t;

  cj_route_model                 model;
  flit_rec_t                     queue             [NumVcs] [$];
  out_rec_t                      outputs           [     $];
  int                            committed         [NumVcs];
  int                            drawn             [NumVcs];
  bit                            decision_valid;
  bit                            decision_grant;
  int                            decision_vc;
  int unsigned                   refusals;
  int unsigned                   deep_commits;
  bit                            spilled           [NumVcs];
  int unsigned                   next_id;
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   checks;

  // Packet in progress at the switch
  bit                            send_active;
  int                            send_vc;
  int                            send_left;

  // Receive side
  bit                            rx_dropping       [NumVcs];
  int                            rx_left           [NumVcs];
  int                            rx_port           [NumVcs];
  int                            rx_rank           [NumVcs];
  bit                            rx_up             [NumVcs];
  logic          [ NumPorts-1:0] down_next;

  // Link sender: one packet open at a time, credits drawn whole at the head
  int                            used              [NumVcs];
  bit                            pending_valid     [NumVcs];
  logic          [FlitWidth-1:0] pending_head      [NumVcs];
  int                            pending_length    [NumVcs];
  int                            open_vc;
  int                            open_left;
  int                            outstanding       [NumVcs];
  int                            creditable        [NumVcs];

  // Statistics
  int unsigned                   drops_seen;
  int unsigned                   drops_down;
  int unsigned                   flits_in;
  int unsigned                   flits_out;
  int unsigned                   fillers_out;
  int unsigned                   credits_seen;
  int unsigned                   conflicts;
  int unsigned                   avoids;
  int unsigned                   back_to_back;
  int unsigned                   cut_cases         [     3] [2];

  // Phase knobs
  int                            send_percent;
  int                            va_percent;
  int                            sa_percent;
  int                            down_percent;
  bit                            stalled           [NumVcs];
  int                            bad_percent;
  int                            only_vc;
  int                            only_length;
  int                            flit_budget;
  bit                            finish_only;
  bit                            link_next;

  // The driver process is the only caller of step, so that the testbench stays small
  // after Verilator inlines its tasks. Scenarios set knobs and wait for cycles.
  bit                            running = 0;
  bit                            reset_pending = 0;
  int                            reset_cycles = 0;
  event                          stepped;
  event                          reset_done;

  // Last cycle's arrival, for the drop and head reports
  bit                            last_valid;
  bit                            last_head;
  bit                            last_drop;
  logic          [PortWidth-1:0] last_port;

  // Head identities shown last cycle (switch candidate, the head behind it, and the two VC
  // allocation candidates), and the cycle of the last tail per VC
  longint                        shown_id          [NumVcs];
  longint                        shown_next_id     [NumVcs];
  longint                        shown_va_id       [NumVcs] [2];
  int                            lag               [NumVcs];
  int unsigned                   tail_cycle        [NumVcs];
  int unsigned                   pop_log           [     $];

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $error("input port %0d, cycle %0d: %s", PortIndex, cycle, what);
    end
  endtask

  function automatic int expected_rank(int age);
    int bits;
    bits = $clog2(age + 1);
    return bits > 15 ? 15 : bits;
  endfunction

  function automatic role_e role_of(int port);
    return cfg.port[port].role;
  endfunction

  // Four routers per group, nine groups; router r owns global links 2r and 2r+1
  function automatic router_cfg_t build_cfg(int group, int router);
    router_cfg_t c;
    c = '0;
    c.group_id = GroupWidth'(group);
    c.router_id = RouterWidth'(router);
    c.num_groups = (GroupWidth + 1)'(NumGroups);
    c.num_routers = (RouterWidth + 1)'(NumRouters);
    for (int p = 0; p < 32; p++) c.port[p].role = RoleDisabled;
    for (int p = 0; p < 6; p++) c.port[p].role = RoleTerminal;
    for (int a = 0; a < NumRouters; a++) begin
      for (int b = 0; b < NumRouters; b++) begin
        c.localport[a][b] = PortWidth'((b < a) ? 8 + b : 8 + b - 1);
      end
    end
    for (int b = 0; b < NumRouters; b++) begin
      if (b != router) begin
        c.port[(b<router)?8+b : 8+b-1].role = RoleLocal;
        c.port[(b<router)?8+b : 8+b-1].neighbour = LinkWidth'(b);
      end
    end
    for (int j = 0; j < NumGroups - 1; j++) begin
      c.owner[j].router = RouterWidth'(j / 2);
      c.owner[j].port   = PortWidth'(23 + j % 2);
    end
    c.port[23].role = RoleGlobal;
    c.port[23].neighbour = LinkWidth'(2 * router);
    c.port[24].role = RoleGlobal;
    c.port[24].neighbour = LinkWidth'(2 * router + 1);
    c.port[31].role = RoleLoopback;
    c.port[PortIndex].role = (PortIndex >= 23 && PortIndex <= 30) ? RoleGlobal : RoleLocal;
    // Reset caps: three quarters of the shared pool
    for (int k = 0; k < 2; k++) begin
      c.class_cap_local[k]  = CountWidth'((64 - 18) * 3 / 4);
      c.class_cap_global[k] = CountWidth'((512 - 18) * 3 / 4);
    end
    return c;
  endfunction

  // Link rule: the head of an L-flit packet goes only if, with all L flits drawn, the
  // pool and the class stay within their limits (3 flits reserved per VC)
  function automatic bit can_send(int vc, int length);
    int after[NumVcs];
    int pool;
    int class_pool;
    int cap;
    pool = 0;
    class_pool = 0;
    for (int v = 0; v < NumVcs; v++) after[v] = used[v] + ((v == vc) ? length : 0);
    for (int v = 0; v < NumVcs; v++) begin
      if (after[v] > 3) begin
        pool += after[v] - 3;
        if ((v >= 3) == (vc >= 3)) class_pool += after[v] - 3;
      end
    end
    cap = (role_of(PortIndex) == RoleGlobal) ? int'(cfg.class_cap_global[vc>=3]) :
        int'(cfg.class_cap_local[vc>=3]);
    return pool <= int'(Depth) - 18 && class_pool <= cap;
  endfunction

  // New packet on a VC: kind from its class, lookahead mostly to live ports
  function automatic void new_packet(int vc);
    head_t head;
    int    ports[$];
    int    port;
    int    length;
    for (int unsigned i = 0; i < FlitWidth; i += 32) pending_head[vc][i+:32] = $urandom();
    head = head_t'(pending_head[vc]);
    head.kind = kind_e'({vc >= 3, 1'($urandom_range(1))});
    case (head.kind)
      KindReadReq, KindWriteResp: length = 1;
      KindWriteReq: length = 2 + $urandom_range(1);
      default: length = 3;
    endcase
    if (only_length > 0) length = only_length;
    head.length = 2'(length);
    head.dst.group = GroupWidth'($urandom_range(NumGroups - 1));
    head.dst.router = RouterWidth'($urandom_range(NumRouters - 1));
    head.dst.term = TermWidth'($urandom_range(7));
    if ($urandom_range(9) == 0) head.dst.term = LoopTerm;
    head.route.intermediate = GroupWidth'($urandom_range(NumGroups - 1));
    head.route.nonminimal = 1'($urandom_range(1));
    // Re-evaluated heads wait a cycle in the hold register, which router_level's progressive
    // scenarios check, so this model sends unmarked heads only
    head.route.progressive = 1'b0;
    head.age = AgeWidth'($urandom() >> $urandom_range(31));
    head.stamp = '0;
    for (int p = 0; p < 32; p++) begin
      if (role_of(p) != RoleDisabled && !(role_of(p) == RoleGlobal && vc % 3 == 2))
        ports.push_back(p);
    end
    port = ports[$urandom_range(ports.size()-1)];
    if ($urandom_range(99) < bad_percent) begin
      if ($urandom_range(1)) port = 7;
      else head.dst.term = TermWidth'(8 + $urandom_range(6));
    end
    head.lookahead = PortWidth'(port);
    pending_head[vc] = FlitWidth'(head);
    pending_length[vc] = length;
    pending_valid[vc] = 1;
  endfunction

  // Queue a flit on a VC, noting when the VC may have spilled into the list
  function automatic void enqueue(int vc, flit_rec_t rec);
    if (queue[vc].size() >= Window) spilled[vc] = 1;
    rec.id = next_id++;
    queue[vc].push_back(rec);
  endfunction

  // Model of the receive side for an accepted flit
  task automatic accept(flit_t flit, int unsigned pins);
    flit_rec_t rec;
    head_t     head;
    int        vc;
    vc = int'(flit.vc);
    flits_in++;
    outstanding[vc]++;
    if (flit.head) begin
      bit disabled;
      bit bad_dst;
      bit down;
      head = head_t'(flit.data);
      disabled = role_of(int'(head.lookahead)) == RoleDisabled;
      bad_dst = model.compute(0, 0, head.dst, head.route).drop;
      down = int'(head.lookahead) < NumPorts && down_next[head.lookahead];
      rx_dropping[vc] = disabled || bad_dst || down;
      if (down && !disabled && !bad_dst) drops_down++;
      rx_left[vc] = int'(head.length) - 1;
      rx_port[vc] = int'(head.lookahead);
      rx_rank[vc] = expected_rank(int'(head.age));
      rx_up[vc]   = role_of(int'(head.lookahead)) == RoleGlobal;
      rec.length  = int'(head.length);
    end else begin
      rx_left[vc]--;
      rec.length = 0;
    end
    check(flit.tail == (rx_left[vc] == 0), "sender broke the packet length");
    if (rx_dropping[vc]) begin
      creditable[vc]++;
      return;
    end
    rec.head = flit.head;
    rec.tail = flit.tail;
    rec.poison = flit.poison;
    rec.filler = 0;
    rec.data = flit.data;
    rec.port = rx_port[vc];
    rec.rank = rx_rank[vc];
    rec.up = rx_up[vc];
    rec.pins = pins;
    enqueue(vc, rec);
  endtask

  // Expected row output of a flit
  function automatic flit_t expected_out(flit_rec_t rec, int vc);
    flit_t         flit;
    head_t         head;
    route_result_t result;
    flit.valid = 1;
    flit.head = rec.head;
    flit.tail = rec.tail;
    flit.poison = rec.poison;
    flit.vc = VcWidth'(vc + int'(rec.up));
    flit.data = rec.filler ? '0 : rec.data;
    if (rec.head) begin
      head = head_t'(rec.data);
      head.stamp = StampWidth'(rec.pins + 1);
      result = model.beyond(rec.port, head.dst, head.route);
      if (result.port >= 0) begin
        head.lookahead = PortWidth'(result.port);
        head.route = result.route;
      end
      flit.data = FlitWidth'(head);
    end
    return flit;
  endfunction

  // Lookahead and route state are only meaningful toward another router
  function automatic bit data_matches(flit_t got, flit_t want, flit_rec_t rec);
    head_t got_head;
    head_t want_head;
    if (!rec.head || role_of(rec.port) == RoleLocal || role_of(rec.port) == RoleGlobal) begin
      return got.data == want.data;
    end
    got_head = head_t'(got.data);
    want_head = head_t'(want.data);
    got_head.lookahead = '0;
    got_head.route = '0;
    want_head.lookahead = '0;
    want_head.route = '0;
    return got_head == want_head;
  endfunction

  // Queue position of a VC's next head that has not left: behind the open packet's flits
  function automatic int cand_position(int vc);
    return (send_active && send_vc == vc) ? send_left : 0;
  endfunction

  function automatic bit visible(int vc, int position);
    return queue[vc].size() > position && queue[vc][position].pins + 2 <= cycle;
  endfunction

  // Window position of the k-th head from the switch candidate, or -1 when it or a head in
  // front of it is not shown. The port shows the first three window entries.
  function automatic int head_position(int vc, int k);
    int position;
    position = cand_position(vc);
    for (int j = 0; j <= k; j++) begin
      if (position >= Visible || !visible(vc, position) || !queue[vc][position].head) return -1;
      if (j < k) position += queue[vc][position].length;
    end
    return position;
  endfunction

  // Heads offered so far. In a refusal cycle the port already shows the rolled-back position.
  function automatic int offered(int vc);
    return (va_refuse.valid && int'(va_refuse.vc) == vc) ? drawn[vc] : committed[vc];
  endfunction

  task automatic reset_model();
    for (int v = 0; v < NumVcs; v++) begin
      queue[v].delete();
      committed[v] = 0;
      drawn[v] = 0;
      shown_next_id[v] = -1;
      shown_va_id[v][0] = -1;
      shown_va_id[v][1] = -1;
      spilled[v] = 0;
      rx_left[v] = 0;
      rx_dropping[v] = 0;
      used[v] = 0;
      pending_valid[v] = 0;
      outstanding[v] = 0;
      creditable[v] = 0;
      shown_id[v] = -1;
      lag[v] = 0;
      tail_cycle[v] = 0;
    end
    outputs.delete();
    decision_valid = 0;
    send_active = 0;
    open_vc = -1;
    open_left = 0;
  endtask

  task automatic do_reset(input int cycles, input bit link);
    reset_cycles = cycles;
    link_next = link;
    reset_pending = 1;
    @(reset_done);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(stepped);
  endtask

  // Reset, then one step per cycle. The first step after reset drives in the half cycle
  // of the release, so the first edge after reset already sees an access.
  initial begin : driver
    forever begin
      @(negedge clk_i);
      if (reset_pending) begin
        rst_n = 1'b0;
        rx_flit = '0;
        va_grant = '0;
        sa_grant = '0;
        va_offer = '0;
        va_refuse = '0;
        port_down = '0;
        down_next = '0;
        link_up = link_next;
        reset_model();
        last_valid = 0;
        repeat (reset_cycles) @(negedge clk_i);
        rst_n = 1'b1;
        reset_pending = 0;
        running = 1;
        ->reset_done;
      end
      if (running) begin
        step();
        ->stepped;
      end
    end
  end

  // Link falls: a kept packet that is missing flits is completed with fillers, which the
  // port adds one per cycle from the next cycle on
  function automatic void link_fall();
    flit_rec_t rec;
    for (int v = 0; v < NumVcs; v++) begin
      if (rx_left[v] > 0 && !rx_dropping[v]) begin
        cut_cases[rx_left[v]][queue[v].size()>0]++;
        for (int k = 0; k < rx_left[v]; k++) begin
          rec.head = 0;
          rec.tail = k == rx_left[v] - 1;
          rec.poison = 1;
          rec.filler = 1;
          rec.data = '0;
          rec.length = 0;
          rec.port = rx_port[v];
          rec.rank = rx_rank[v];
          rec.up = rx_up[v];
          rec.pins = cycle + k;
          enqueue(v, rec);
        end
      end
      rx_left[v] = 0;
      rx_dropping[v] = 0;
      used[v] = 0;
      outstanding[v] = 0;
      creditable[v] = 0;
    end
    open_vc   = -1;
    open_left = 0;
  endfunction

  // Sender: the open packet's next flit, else a head that the credit rule allows
  function automatic void send_flit();
    int candidates[$];
    int vc;
    if (flit_budget == 0) return;
    if (open_vc >= 0) begin
      vc = open_vc;
      rx_flit.head = 0;
      for (int unsigned i = 0; i < FlitWidth; i += 32) rx_flit.data[i+:32] = $urandom();
      open_left--;
      if (open_left == 0) open_vc = -1;
    end else begin
      if (finish_only) return;
      for (int v = 0; v < NumVcs; v++) begin
        if (only_vc >= 0 && v != only_vc) continue;
        if (!pending_valid[v]) new_packet(v);
        if (can_send(v, pending_length[v])) candidates.push_back(v);
      end
      if (candidates.size() == 0) return;
      vc = candidates[$urandom_range(candidates.size()-1)];
      rx_flit.head = 1;
      rx_flit.data = pending_head[vc];
      pending_valid[vc] = 0;
      used[vc] += pending_length[vc];
      open_left = pending_length[vc] - 1;
      open_vc   = open_left > 0 ? vc : -1;
    end
    rx_flit.valid = 1;
    rx_flit.vc = VcWidth'(vc);
    rx_flit.tail = open_vc < 0;
    rx_flit.poison = $urandom_range(49) == 0;
    if (flit_budget > 0) flit_budget--;
  endfunction

  // Compare one shown head with the model's k-th head from the switch candidate
  task automatic check_head(int vc, int k, vc_cand_t shown, bit allocated, string what);
    int        position;
    bit        ready;
    flit_rec_t rec;
    position = head_position(vc, k);
    ready = position >= 0;
    if (ready) rec = queue[vc][position];
    if (!spilled[vc]) begin
      check(shown.valid == ready, $sformatf(
            "VC %0d %s valid %0d, model %0d (head %0d)", vc, what, shown.valid, ready, k));
    end else begin
      check(!shown.valid || ready, $sformatf("VC %0d %s valid before its head is visible", vc, what));
    end
    if (shown.valid && ready) begin
      check(
          int'(shown.length) == rec.length && int'(shown.port) == rec.port
            && int'(shown.out_vc) == vc + int'(rec.up) && int'(shown.rank) == rec.rank,
          $sformatf(
          "VC %0d %s length %0d port %0d out_vc %0d rank %0d, model %0d %0d %0d %0d",
          vc,
          what,
          shown.length,
          shown.port,
          shown.out_vc,
          shown.rank,
          rec.length,
          rec.port,
          vc + int'(rec.up),
          rec.rank
          ));
      check(shown.allocated == allocated, $sformatf(
            "VC %0d %s allocated %0d, model %0d", vc, what, shown.allocated, allocated));
    end
  endtask

  // Every head the port shows for one VC
  task automatic check_cand(int vc);
    bit ready;
    ready = head_position(vc, 0) >= 0;
    if (spilled[vc]) begin
      lag[vc] = (ready && !cand[vc].valid) ? lag[vc] + 1 : 0;
      check(lag[vc] <= LagBound, $sformatf("VC %0d candidate late by %0d cycles", vc, lag[vc]));
    end
    check(committed[vc] >= drawn[vc] && drawn[vc] >= 0,
          $sformatf("VC %0d model counts %0d committed %0d drawn", vc, committed[vc], drawn[vc]));
    check_head(vc, 0, cand[vc], drawn[vc] >= 1, "candidate");
    check_head(vc, 1, next[vc], drawn[vc] >= 2, "next head");
    check_head(vc, offered(vc), va_cand[vc][0], 1'b0, "first VC candidate");
    check_head(vc, offered(vc) + 1, va_cand[vc][1], 1'b0, "second VC candidate");
    if (!va_cand[vc][0].valid)
      check(!va_cand[vc][1].valid, $sformatf("VC %0d second VC candidate without a first", vc));
  endtask

  // Compare the send state with the model
  task automatic check_send();
    bit ready;
    check(send.active == send_active, $sformatf(
          "send active %0d, model %0d", send.active, send_active));
    if (!(send.active && send_active)) return;
    check(int'(send.vc) == send_vc, $sformatf("send VC %0d, model %0d", send.vc, send_vc));
    ready = visible(send_vc, 0);
    if (!spilled[send_vc]) begin
      check(send.flit_valid == ready, $sformatf(
            "send flit valid %0d, model %0d", send.flit_valid, ready));
    end else begin
      check(!send.flit_valid || ready, "send flit valid before it is visible");
    end
    if (send.flit_valid && ready) begin
      check(send.flit_tail == queue[send_vc][0].tail, $sformatf(
            "send flit tail %0d, model %0d", send.flit_tail, queue[send_vc][0].tail));
    end
  endtask

  // Pop the front flit of a VC in the model
  function automatic void pop(int vc);
    out_rec_t rec;
    rec.flit = queue[vc].pop_front();
    rec.vc   = vc;
    rec.due  = cycle + 2;
    outputs.push_back(rec);
    pop_log.push_back(cycle);
    if (!rec.flit.filler) creditable[vc]++;
    if (rec.flit.head) begin
      drawn[vc]--;
      committed[vc]--;
      if (tail_cycle[vc] + 1 == cycle && cycle > 1) back_to_back++;
      if (rec.flit.length > 1) begin
        send_active = 1;
        send_vc = vc;
        send_left = rec.flit.length - 1;
      end
    end else begin
      send_left--;
    end
    if (rec.flit.tail) begin
      send_active = 0;
      tail_cycle[vc] = cycle;
    end
    if (queue[vc].size() == 0) spilled[vc] = 0;
  endfunction

  // One clock cycle: check outputs, drive the link, then act as the allocator
  task automatic step();
    int    candidates[$];
    int    offer_vc;
    int    sa_vc;
    bit    granted_now [NumVcs];
    flit_t want;

    cycle++;
    time_now  = StampWidth'(cycle);

    // Outcome of last cycle's VC decision: a grant, or a refusal that rolls the port back
    va_grant  = '0;
    va_refuse = '0;
    if (decision_valid) begin
      if (decision_grant) begin
        va_grant.valid = 1;
        va_grant.vc = VcWidth'(decision_vc);
      end else begin
        va_refuse.valid = 1;
        va_refuse.vc = VcWidth'(decision_vc);
        refusals++;
      end
    end
    decision_valid = 0;

    // Down ports change between cycles, as the router's guard registers them
    port_down = down_next;
    if ($urandom_range(199) < down_percent) begin
      int p;
      p = $urandom_range(NumPorts - 1);
      if (role_of(p) != RoleDisabled) down_next[p] = !down_next[p];
    end

    // Link and sender
    if (link_up && !link_next) link_fall();
    link_up = link_next;
    rx_flit = '0;
    if (!link_up) begin
      // Noise on a dead link must be ignored
      if ($urandom_range(3) == 0) begin
        rx_flit.valid = 1;
        rx_flit.vc = VcWidth'($urandom_range(NumVcs - 1));
        rx_flit.head = 1'($urandom_range(1));
        rx_flit.data = {8{$urandom()}};
      end
    end else if ($urandom_range(99) < send_percent) begin
      send_flit();
    end

    #1;

    // Row output
    if (outputs.size() > 0 && outputs[0].due == cycle) begin
      out_rec_t rec;
      rec  = outputs.pop_front();
      want = expected_out(rec.flit, rec.vc);
      check(xbar_flit.valid, "granted flit missing on the row output");
      check(
          xbar_flit.head == want.head && xbar_flit.tail == want.tail
            && xbar_flit.poison == want.poison && xbar_flit.vc == want.vc,
          $sformatf(
          "row flit sideband h%0d t%0d p%0d vc%0d, expected h%0d t%0d p%0d vc%0d",
          xbar_flit.head,
          xbar_flit.tail,
          xbar_flit.poison,
          xbar_flit.vc,
          want.head,
          want.tail,
          want.poison,
          want.vc
          ));
      check(data_matches(xbar_flit, want, rec.flit), $sformatf(
            "row flit data of VC %0d differs (head %0d)\n got  %h\n want %h",
            rec.vc,
            want.head,
            xbar_flit.data,
            want.data
            ));
      flits_out++;
      if (rec.flit.filler) fillers_out++;
    end else begin
      check(!xbar_flit.valid, "row output valid without a grant");
    end

    // Credits come only for flits that have left the buffer or were dropped
    if (rx_credit.valid) begin
      credits_seen++;
      check(link_up, "credit while the link is down");
      check(creditable[rx_credit.vc] > 0, $sformatf(
            "credit for VC %0d before a flit left or was dropped", rx_credit.vc));
      check(outstanding[rx_credit.vc] > 0, $sformatf(
            "credit for VC %0d without a flit", rx_credit.vc));
      creditable[rx_credit.vc]--;
      outstanding[rx_credit.vc]--;
      used[rx_credit.vc]--;
    end

    // Drops and the idle-timer head report for last cycle's arrival
    check(drop == (last_valid && last_head && last_drop), "drop event mismatch");
    check(
        rx_head_ports == ((last_valid && last_head && !last_drop) ? NumPorts'(1) << last_port : '0),
        "receive head report mismatch");
    if (drop) drops_seen++;
    if (conflict) conflicts++;
    if (avoid_valid) avoids++;

    // Candidates and send state against the model
    for (int v = 0; v < NumVcs; v++) check_cand(v);
    check_send();

    // Model the arrival now that the checks are done
    last_valid = 0;
    if (link_up && rx_flit.valid) begin
      accept(rx_flit, cycle);
      last_valid = 1;
      last_head  = rx_flit.head;
      last_drop  = rx_dropping[rx_flit.vc];
      last_port  = PortWidth'(rx_port[rx_flit.vc]);
    end

    // Allocator stand-in. Both allocators register their input pick, so a head is offered
    // or goes only once it was shown in the cycle before. A live offer takes the first VC
    // candidate, never on a VC refused now, and its decision is reported in the next cycle.
    sa_grant = '0;
    va_offer = '0;
    offer_vc = -1;
    sa_vc = -1;
    for (int v = 0; v < NumVcs; v++) begin
      if (va_cand[v][0].valid && !stalled[v] && shown_va_before(v)
          && !(va_refuse.valid && int'(va_refuse.vc) == v))
        candidates.push_back(v);
    end
    if (candidates.size() > 0 && $urandom_range(99) < va_percent) begin
      offer_vc = candidates[$urandom_range(candidates.size()-1)];
      va_offer.valid = 1;
      va_offer.vc = VcWidth'(offer_vc);
      decision_valid = 1;
      decision_vc = offer_vc;
      decision_grant = va_percent >= 100 || $urandom_range(99) < 75;
    end
    candidates.delete();
    for (int v = 0; v < NumVcs; v++) granted_now[v] = va_grant.valid && int'(va_grant.vc) == v;
    if (send_active) begin
      if (send.flit_valid && !(avoid_valid && send.flit_bank == avoid_bank) && $urandom_range(
              99
          ) < sa_percent) begin
        sa_vc = send_vc;
      end
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (cand[v].valid && (drawn[v] >= 1 || granted_now[v]) && !stalled[v] && shown_before(v)
            && !(avoid_valid && cand[v].bank == avoid_bank)) begin
          candidates.push_back(v);
        end
      end
      if (candidates.size() > 0 && $urandom_range(99) < sa_percent) begin
        sa_vc = candidates[$urandom_range(candidates.size()-1)];
      end
    end
    if (sa_vc >= 0) begin
      sa_grant.valid = 1;
      sa_grant.vc = VcWidth'(sa_vc);
    end

    for (int v = 0; v < NumVcs; v++) begin
      shown_id[v] = shown_identity(v, 0, cand[v].valid);
      shown_next_id[v] = shown_identity(v, 1, next[v].valid);
      for (int k = 0; k < 2; k++) shown_va_id[v][k] = shown_identity(v, offered(v) + k, va_cand[v][k].valid);
    end

    // Counts by the port's rule, then the switch grant
    for (int v = 0; v < NumVcs; v++) begin
      if (granted_now[v]) drawn[v]++;
      if (va_refuse.valid && int'(va_refuse.vc) == v) committed[v] = drawn[v];
      else if (va_offer.valid && int'(va_offer.vc) == v) committed[v]++;
      if (committed[v] >= 2) deep_commits++;
    end
    if (sa_vc >= 0) begin
      check(queue[sa_vc].size() > 0, "grant of an empty VC");
      if (queue[sa_vc].size() > 0) pop(sa_vc);
    end

    // Flits that leave while the link is down are never credited
    if (!link_up) begin
      for (int v = 0; v < NumVcs; v++) creditable[v] = 0;
    end
  endtask

  function automatic longint shown_identity(int vc, int k, bit shown);
    int position;
    position = head_position(vc, k);
    return (shown && position >= 0) ? longint'(queue[vc][position].id) : -1;
  endfunction

  // The switch candidate was shown last cycle, as the candidate or as the head behind it
  function automatic bit shown_before(int vc);
    longint id;
    id = shown_identity(vc, 0, 1'b1);
    return id >= 0 && (shown_id[vc] == id || shown_next_id[vc] == id);
  endfunction

  // The first VC candidate was shown last cycle in either slot
  function automatic bit shown_va_before(int vc);
    longint id;
    id = shown_identity(vc, offered(vc), 1'b1);
    return id >= 0 && (shown_va_id[vc][0] == id || shown_va_id[vc][1] == id);
  endfunction

  task automatic set_knobs(input int send, input int va, input int sa);
    send_percent = send;
    va_percent   = va;
    sa_percent   = sa;
  endtask

  // Traffic for a number of cycles with the given knobs
  task automatic run(input int cycles, input int send, input int va, input int sa,
                     input int stall_vc);
    set_knobs(send, va, sa);
    for (int v = 0; v < NumVcs; v++) stalled[v] = v == stall_vc;
    link_next = 1;
    wait_cycles(cycles);
    for (int v = 0; v < NumVcs; v++) stalled[v] = 0;
  endtask

  // Drain with the sender quiet and check that every credit came home
  task automatic drain(input int limit);
    int waited;
    set_knobs(100, 100, 100);
    waited = 0;
    finish_only = 1;
    link_next = link_up;
    while (waited < limit && open_vc >= 0) begin
      wait_cycles(1);
      waited++;
    end
    finish_only  = 0;
    send_percent = 0;
    while (waited < limit && !(empty && outputs.size() == 0)) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(4);
    check(empty, "port not empty after draining");
    for (int v = 0; v < NumVcs; v++) begin
      check(queue[v].size() == 0, $sformatf("VC %0d still holds %0d flits", v, queue[v].size()));
      if (link_up)
        check(outstanding[v] == 0, $sformatf("VC %0d missing %0d credits", v, outstanding[v]));
    end
  endtask

  // Link goes down, the port drains, and the link comes back once the port is empty
  task automatic link_down_and_up();
    set_knobs(0, 100, 100);
    link_next = 0;
    // Fillers are queued from the cycle after the fall
    wait_cycles(2);
    for (int i = 0; i < 2000 && !(empty && outputs.size() == 0); i++) wait_cycles(1);
    check(empty, "port not empty while the link is down");
    for (int v = 0; v < NumVcs; v++) begin
      check(queue[v].size() == 0, $sformatf(
            "VC %0d holds %0d flits with the link down", v, queue[v].size()));
    end
    wait_cycles(3);
    link_next = 1;
    wait_cycles(1);
  endtask

  // Link falls in mid-traffic
  task automatic link_cycle(input int lead_cycles);
    set_knobs(90, 60, 60);
    link_next = 1;
    wait_cycles(lead_cycles);
    link_down_and_up();
  endtask

  // Directed cases send exactly what they ask for, to live ports that stay up
  int saved_down_percent;

  task automatic directed_begin(input int vc);
    drain(2000);
    saved_down_percent = down_percent;
    down_percent = 0;
    down_next = '0;
    bad_percent = 0;
    only_vc = vc;
    pending_valid[vc] = 0;
    wait_cycles(2);
  endtask

  task automatic directed_end();
    only_vc = -1;
    only_length = 0;
    flit_budget = -1;
    bad_percent = 5;
    down_percent = saved_down_percent;
    for (int v = 0; v < NumVcs; v++) stalled[v] = 0;
  endtask

  // Packets on one VC, first held back, then released with the allocator always
  // granting. Each head after the first must leave in the cycle after the tail before it.
  task automatic burst(input int vc, input int first_length, input int second_length);
    int unsigned first_pop;
    directed_begin(vc);
    for (int v = 0; v < NumVcs; v++) stalled[v] = 1;
    set_knobs(100, 100, 100);
    only_length = first_length;
    pending_valid[vc] = 0;
    flit_budget = first_length;
    while (flit_budget > 0) wait_cycles(1);
    only_length = second_length;
    pending_valid[vc] = 0;
    flit_budget = second_length;
    while (flit_budget > 0) wait_cycles(1);
    wait_cycles(4);
    stalled[vc] = 0;
    pop_log.delete();
    for (int i = 0; i < 40 && pop_log.size() < first_length + second_length; i++) wait_cycles(1);
    check(pop_log.size() == first_length + second_length, $sformatf(
          "burst %0d+%0d on VC %0d: %0d flits left", first_length, second_length, vc, pop_log.size()
          ));
    if (pop_log.size() == first_length + second_length) begin
      first_pop = pop_log[0];
      for (int i = 1; i < pop_log.size(); i++) begin
        check(pop_log[i] == first_pop + i, $sformatf(
              "burst %0d+%0d on VC %0d: flit %0d left in cycle %0d, not %0d",
              first_length,
              second_length,
              vc,
              i,
              pop_log[i],
              first_pop + i
              ));
      end
    end
    directed_end();
    drain(2000);
  endtask

  // Link falls after part of a packet: sent flits of a length-flit packet reach the port,
  // optionally behind a complete packet, and are either held or granted as they come
  task automatic cut(input int vc, input int length, input int sent, input bit hold,
                     input bit behind);
    directed_begin(vc);
    for (int v = 0; v < NumVcs; v++) stalled[v] = hold;
    set_knobs(100, 100, 100);
    if (behind) begin
      only_length = 2;
      pending_valid[vc] = 0;
      flit_budget = 2;
      while (flit_budget > 0) wait_cycles(1);
    end
    only_length = length;
    pending_valid[vc] = 0;
    flit_budget = sent;
    while (flit_budget > 0) wait_cycles(1);
    wait_cycles(8);
    check(open_vc == vc, "cut packet is not open at the sender");
    check(queue[vc].size() == (hold ? sent + (behind ? 2 : 0) : 0), $sformatf(
          "cut on VC %0d: %0d flits buffered", vc, queue[vc].size()));
    directed_end();
    link_down_and_up();
  endtask

  task automatic cut_cases_all();
    cut(1, 3, 1, 1'b0, 1'b0);
    cut(2, 3, 2, 1'b0, 1'b0);
    cut(4, 2, 1, 1'b0, 1'b0);
    cut(0, 3, 1, 1'b1, 1'b0);
    cut(3, 3, 2, 1'b1, 1'b1);
    cut(5, 2, 1, 1'b1, 1'b1);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    next_id = 0;
    rst_n = 1'b0;
    link_up = 1'b0;
    rx_flit = '0;
    va_grant = '0;
    sa_grant = '0;
    va_offer = '0;
    va_refuse = '0;
    refusals = 0;
    deep_commits = 0;
    port_down = '0;
    down_next = '0;
    time_now = '0;
    bad_percent = 5;
    down_percent = 0;
    only_vc = -1;
    only_length = 0;
    flit_budget = -1;
    finish_only = 0;
    last_valid = 0;
    drops_seen = 0;
    drops_down = 0;
    flits_in = 0;
    flits_out = 0;
    fillers_out = 0;
    credits_seen = 0;
    conflicts = 0;
    avoids = 0;
    back_to_back = 0;
    cut_cases = '{default: '{default: 0}};
    cfg = build_cfg(3, 1);
    model = new(cfg, Cfg.loop_port);
  end

endmodule
