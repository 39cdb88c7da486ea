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
  localparam int unsigned Depth = port_depth(Cfg, PortIndex);
  localparam int unsigned NumGroups = 9;
  localparam int unsigned NumRouters = 4;

  logic                         rst_n;
  router_cfg_t                  cfg;
  logic                         link_up;
  logic        [StampWidth-1:0] time_now;
  flit_t                        rx_flit;
  credit_t                      rx_credit;
  vc_cand_t    [    NumVcs-1:0] cand;
  logic                         avoid_valid;
  logic                         avoid_bank;
  in_grant_t                    va_grant;
  in_grant_t                    sa_grant;
  flit_t                        xbar_flit;
  logic                         rx_head_valid;
  logic        [ PortWidth-1:0] rx_head_port;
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
      .cand_o         (cand),
      .avoid_valid_o  (avoid_valid),
      .avoid_bank_o   (avoid_bank),
      .va_grant_i     (va_grant),
      .sa_grant_i     (sa_grant),
      .xbar_flit_o    (xbar_flit),
      .rx_head_valid_o(rx_head_valid),
      .rx_head_port_o (rx_head_port),
      .drop_o         (drop),
      .conflict_o     (conflict),
      .empty_o        (empty),
      .reeval_i       ('0),
      .progressive_o  ()
  );

  // Expected flit as the model queues it
  typedef struct {
    bit                   head;
    bit                   tail;
    bit                   poison;
    bit                   synthetic;
    logic [FlitWidth-1:0] data;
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
  flit_rec_t                     queue           [NumVcs] [$];
  out_rec_t                      outputs         [     $];
  bit                            allocated       [NumVcs];
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   checks;

  // Receive-side packet state of the model
  bit                            rx_open         [NumVcs];
  bit                            rx_dropping     [NumVcs];
  int                            rx_port         [NumVcs];
  int                            rx_rank         [NumVcs];
  bit                            rx_up           [NumVcs];

  // Sender state
  int                            used            [NumVcs];
  int                            left            [NumVcs];
  logic          [FlitWidth-1:0] pending_head    [NumVcs];
  bit                            send_head       [NumVcs];
  int                            outstanding     [NumVcs];

  // Statistics
  int unsigned                   drops_expected;
  int unsigned                   drops_seen;
  int unsigned                   flits_in;
  int unsigned                   flits_out;
  int unsigned                   poisoned_out;
  int unsigned                   credits_seen;
  int unsigned                   conflicts;
  int unsigned                   avoids;
  int unsigned                   tail_followups;

  // Phase knobs
  int                            send_percent;
  int                            va_percent;
  int                            sa_percent;
  bit                            stalled         [NumVcs];
  int                            bad_percent;
  bit                            finish_only;
  bit                            no_wait;
  bit                            last_valid;
  bit                            last_head;
  bit                            last_drop;
  logic          [PortWidth-1:0] last_port;

  // Previous cycle's view for the grant follow-up check
  bit                            granted_prev;
  int                            granted_vc_prev;
  vc_cand_t                      cand_prev       [NumVcs];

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
    for (int k = 0; k < 2; k++) begin
      c.class_cap_local[k]  = CountWidth'((Depth - NumVcs) * 3 / 4);
      c.class_cap_global[k] = CountWidth'((Depth - NumVcs) * 3 / 4);
    end
    return c;
  endfunction

  // Credit rule of the upstream credit manager
  function automatic bit can_send(int vc);
    int pool;
    int class_pool;
    int cap;
    if (used[vc] == 0) return 1;
    pool = 0;
    class_pool = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (used[v] > 1) begin
        pool += used[v] - 1;
        if ((v >= 3) == (vc >= 3)) class_pool += used[v] - 1;
      end
    end
    cap = (role_of(PortIndex) == RoleGlobal) ? int'(cfg.class_cap_global[vc>=3]) :
        int'(cfg.class_cap_local[vc>=3]);
    return pool < int'(Depth - NumVcs) && class_pool < cap;
  endfunction

  // New packet on a VC: kind from its class, lookahead mostly to live ports
  function automatic void new_packet(int vc);
    head_t head;
    int    ports[$];
    int    port;
    for (int unsigned i = 0; i < FlitWidth; i += 32) pending_head[vc][i+:32] = $urandom();
    head = head_t'(pending_head[vc]);
    head.kind = kind_e'({vc >= 3, 1'($urandom_range(1))});
    case (head.kind)
      KindReadReq, KindWriteResp: left[vc] = 1;
      KindWriteReq: left[vc] = 2 + $urandom_range(1);
      default: left[vc] = 3;
    endcase
    head.length = 2'(left[vc]);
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
    send_head[vc] = 1;
  endfunction

  // The front flit was offered last cycle, as front or as the second of a granted VC
  function automatic bit shown_before(int vc);
    if (granted_prev && granted_vc_prev == vc) return cand_prev[vc].second_valid;
    return cand_prev[vc].valid;
  endfunction

  // Model of the receive side for an accepted flit
  function automatic void accept(flit_t flit, int unsigned pins);
    flit_rec_t rec;
    head_t     head;
    int        vc;
    bit        head_drop;
    vc = int'(flit.vc);
    flits_in++;
    outstanding[vc]++;
    if (flit.head) begin
      head = head_t'(flit.data);
      head_drop = role_of(int'(head.lookahead)) == RoleDisabled ||
          model.compute(0, 0, head.dst, head.route).drop;
      rx_dropping[vc] = head_drop;
      rx_port[vc] = int'(head.lookahead);
      rx_rank[vc] = expected_rank(int'(head.age));
      rx_up[vc] = role_of(int'(head.lookahead)) == RoleGlobal;
      if (head_drop) drops_expected++;
    end
    rx_open[vc] = !flit.tail;
    if (rx_dropping[vc]) return;
    rec.head = flit.head;
    rec.tail = flit.tail;
    rec.poison = flit.poison;
    rec.synthetic = 0;
    rec.data = flit.data;
    rec.port = rx_port[vc];
    rec.rank = rx_rank[vc];
    rec.up = rx_up[vc];
    rec.pins = pins;
    queue[vc].push_back(rec);
  endfunction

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
    flit.data = rec.synthetic ? '0 : rec.data;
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

  task automatic reset_model();
    for (int v = 0; v < NumVcs; v++) begin
      queue[v].delete();
      allocated[v] = 0;
      rx_open[v] = 0;
      rx_dropping[v] = 0;
      used[v] = 0;
      left[v] = 0;
      outstanding[v] = 0;
      cand_prev[v] = '0;
    end
    outputs.delete();
    granted_prev = 0;
  endtask

  task automatic do_reset(input int cycles, input bit link);
    rst_n = 1'b0;
    rx_flit = '0;
    va_grant = '0;
    sa_grant = '0;
    link_up = link;
    reset_model();
    last_valid = 0;
    repeat (cycles) @(negedge clk_i);
    rst_n   = 1'b1;
    // The next step drives in this same half cycle, so the first edge after reset
    // already sees an access
    no_wait = 1;
  endtask

  // Link falls: open packets that are being kept get a poisoned tail
  function automatic void link_fall();
    flit_rec_t rec;
    for (int v = 0; v < NumVcs; v++) begin
      if (rx_open[v] && !rx_dropping[v]) begin
        rec.head = 0;
        rec.tail = 1;
        rec.poison = 1;
        rec.synthetic = 1;
        rec.data = '0;
        rec.port = rx_port[v];
        rec.rank = rx_rank[v];
        rec.up = rx_up[v];
        rec.pins = cycle;
        queue[v].push_back(rec);
      end
      rx_open[v] = 0;
      rx_dropping[v] = 0;
      used[v] = 0;
      left[v] = 0;
      outstanding[v] = 0;
    end
  endfunction

  // One clock cycle: check outputs, drive the link, then act as the allocator
  task automatic step(input bit link_next);
    int    candidates[$];
    int    vc;
    int    va_vc;
    int    sa_vc;
    flit_t want;

    if (!no_wait) @(negedge clk_i);
    no_wait = 0;
    cycle++;
    time_now = StampWidth'(cycle);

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
      for (int v = 0; v < NumVcs; v++) begin
        if (can_send(v) && (!finish_only || left[v] != 0)) candidates.push_back(v);
      end
      if (candidates.size() > 0) begin
        vc = candidates[$urandom_range(candidates.size()-1)];
        if (left[vc] == 0) new_packet(vc);
        rx_flit.valid = 1;
        rx_flit.vc = VcWidth'(vc);
        rx_flit.head = send_head[vc];
        rx_flit.tail = left[vc] == 1;
        rx_flit.poison = $urandom_range(49) == 0;
        if (send_head[vc]) rx_flit.data = pending_head[vc];
        else for (int unsigned i = 0; i < FlitWidth; i += 32) rx_flit.data[i+:32] = $urandom();
        send_head[vc] = 0;
        left[vc]--;
        used[vc]++;
      end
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
      if (want.poison && rec.flit.synthetic) poisoned_out++;
    end else begin
      check(!xbar_flit.valid, "row output valid without a grant");
    end

    // Credits, drops and the idle-timer head report for last cycle's arrival
    if (rx_credit.valid) begin
      credits_seen++;
      check(link_up, "credit while the link is down");
      check(outstanding[rx_credit.vc] > 0, $sformatf(
            "credit for VC %0d without a flit", rx_credit.vc));
      outstanding[rx_credit.vc]--;
      used[rx_credit.vc]--;
    end
    check(drop == (last_valid && last_head && last_drop), "drop event mismatch");
    check(
        rx_head_valid == (last_valid && last_head && !last_drop)
          && (!rx_head_valid || rx_head_port == last_port),
        "receive head report mismatch");
    if (drop) drops_seen++;
    if (conflict) conflicts++;
    if (avoid_valid) avoids++;

    // Model the arrival now that the checks of the older one are done
    last_valid = 0;
    if (link_up && rx_flit.valid) begin
      accept(rx_flit, cycle);
      last_valid = 1;
      last_head  = rx_flit.head;
      last_drop  = rx_dropping[rx_flit.vc];
      last_port  = PortWidth'(rx_port[rx_flit.vc]);
    end

    // Candidates against the model: every flit on the pins two cycles ago is offered
    for (int v = 0; v < NumVcs; v++) begin
      bit ready0;
      bit ready1;
      ready0 = queue[v].size() > 0 && queue[v][0].pins + 2 <= cycle;
      ready1 = queue[v].size() > 1 && queue[v][1].pins + 2 <= cycle;
      check(cand[v].valid == ready0, $sformatf(
            "VC %0d front valid %0d, model %0d", v, cand[v].valid, ready0));
      if (cand[v].valid && ready0) begin
        flit_rec_t f;
        f = queue[v][0];
        check(cand[v].head == f.head && cand[v].tail == f.tail, $sformatf(
              "VC %0d front head/tail %0d/%0d, model %0d/%0d",
              v,
              cand[v].head,
              cand[v].tail,
              f.head,
              f.tail
              ));
        check(
            int'(cand[v].port) == f.port && int'(cand[v].out_vc) == v + int'(f.up)
              && int'(cand[v].rank) == f.rank,
            $sformatf(
            "VC %0d front port %0d out_vc %0d rank %0d, model %0d %0d %0d",
            v,
            cand[v].port,
            cand[v].out_vc,
            cand[v].rank,
            f.port,
            v + int'(f.up),
            f.rank
            ));
        check(cand[v].allocated == allocated[v], $sformatf("VC %0d allocated flag", v));
        check(cand[v].second_valid == (ready1 && !f.tail), $sformatf(
              "VC %0d second valid %0d, model %0d", v, cand[v].second_valid, ready1 && !f.tail));
        if (cand[v].second_valid && ready1) begin
          check(cand[v].second_tail == queue[v][1].tail, $sformatf("VC %0d second tail", v));
        end
      end
    end

    // After a grant the second flit moves to the front with the same bank
    if (granted_prev && cand_prev[granted_vc_prev].second_valid) begin
      check(
          cand[granted_vc_prev].valid
            && cand[granted_vc_prev].bank == cand_prev[granted_vc_prev].second_bank
            && cand[granted_vc_prev].tail == cand_prev[granted_vc_prev].second_tail,
          $sformatf("VC %0d second flit did not move to the front", granted_vc_prev));
    end
    if (granted_prev && cand_prev[granted_vc_prev].tail && queue[granted_vc_prev].size() > 0
        && queue[granted_vc_prev][0].pins + 3 <= cycle) begin
      tail_followups++;
    end

    // Allocator stand-in
    va_grant = '0;
    sa_grant = '0;
    va_vc = -1;
    candidates.delete();
    for (int v = 0; v < NumVcs; v++) begin
      // The allocator registers its input pick, so a head goes one cycle after it shows
      if (cand[v].valid && cand[v].head && !cand[v].allocated && !stalled[v] && shown_before(
              v
          )) begin
        candidates.push_back(v);
      end
    end
    if (candidates.size() > 0 && $urandom_range(99) < va_percent) begin
      va_vc = candidates[$urandom_range(candidates.size()-1)];
      va_grant.valid = 1;
      va_grant.vc = VcWidth'(va_vc);
    end
    candidates.delete();
    for (int v = 0; v < NumVcs; v++) begin
      if (cand[v].valid && !stalled[v] && (!cand[v].head || cand[v].allocated || v == va_vc)
          && shown_before(
              v
          ) && !(avoid_valid && cand[v].bank == avoid_bank)) begin
        candidates.push_back(v);
      end
    end
    sa_vc = -1;
    if (candidates.size() > 0 && $urandom_range(99) < sa_percent) begin
      sa_vc = candidates[$urandom_range(candidates.size()-1)];
      sa_grant.valid = 1;
      sa_grant.vc = VcWidth'(sa_vc);
    end

    for (int v = 0; v < NumVcs; v++) cand_prev[v] = cand[v];
    granted_prev = sa_grant.valid;
    granted_vc_prev = sa_vc;

    if (va_vc >= 0) allocated[va_vc] = 1;
    if (sa_vc >= 0) begin
      out_rec_t rec;
      check(queue[sa_vc].size() > 0, "grant of an empty VC");
      rec.flit = queue[sa_vc].pop_front();
      rec.vc   = sa_vc;
      rec.due  = cycle + 2;
      outputs.push_back(rec);
      if (rec.flit.tail) allocated[sa_vc] = 0;
    end
  endtask

  // Traffic for a number of cycles with the given knobs
  task automatic run(input int cycles, input int send, input int va, input int sa,
                     input int stall_vc);
    send_percent = send;
    va_percent   = va;
    sa_percent   = sa;
    for (int v = 0; v < NumVcs; v++) stalled[v] = v == stall_vc;
    repeat (cycles) step(1'b1);
    for (int v = 0; v < NumVcs; v++) stalled[v] = 0;
  endtask

  // Drain with the sender quiet and check that every credit came home
  task automatic drain(input int limit);
    int waited;
    send_percent = 0;
    va_percent = 100;
    sa_percent = 100;
    waited = 0;
    // Finish open packets first
    finish_only = 1;
    while (waited < limit) begin
      bit open;
      open = 0;
      for (int v = 0; v < NumVcs; v++) if (left[v] != 0) open = 1;
      if (!open) break;
      send_percent = 100;
      step(link_up);
      waited++;
    end
    finish_only  = 0;
    send_percent = 0;
    while (waited < limit && !(empty && outputs.size() == 0)) begin
      step(link_up);
      waited++;
    end
    repeat (4) step(link_up);
    check(empty, "port not empty after draining");
    for (int v = 0; v < NumVcs; v++) begin
      check(queue[v].size() == 0, $sformatf("VC %0d still holds %0d flits", v, queue[v].size()));
      if (link_up)
        check(outstanding[v] == 0, $sformatf("VC %0d missing %0d credits", v, outstanding[v]));
    end
  endtask

  // Link goes down in mid-traffic, drains, and comes back once the port is empty
  task automatic link_cycle(input int lead_cycles);
    send_percent = 90;
    va_percent   = 60;
    sa_percent   = 60;
    repeat (lead_cycles) step(1'b1);
    step(1'b0);
    for (int i = 0; i < 2000 && !(empty && outputs.size() == 0); i++) step(1'b0);
    check(empty, "port not empty while the link is down");
    repeat (3) step(1'b0);
    step(1'b1);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    link_up = 1'b0;
    rx_flit = '0;
    va_grant = '0;
    sa_grant = '0;
    time_now = '0;
    bad_percent = 5;
    finish_only = 0;
    no_wait = 0;
    last_valid = 0;
    drops_expected = 0;
    drops_seen = 0;
    flits_in = 0;
    flits_out = 0;
    poisoned_out = 0;
    credits_seen = 0;
    conflicts = 0;
    avoids = 0;
    tail_followups = 0;
    cfg = build_cfg(3, 1);
    model = new(cfg, Cfg.loop_port);
  end

endmodule
