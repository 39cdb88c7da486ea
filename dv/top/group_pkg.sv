// Models and checkers of the four-router group test
package group_pkg;
  import cj_pkg::*;
  import group_rule_pkg::*;
  import ep_ref_pkg::ep_burst;
  import ep_ref_pkg::ep_line;
  import ep_ref_pkg::init_byte;
  import ep_ref_pkg::region_resp;
  import ep_ref_pkg::worse;
  import ep_ref_pkg::region_action;
  import ep_ref_pkg::action_e;
  import ep_ref_pkg::ActNormal;
  import ep_ref_pkg::ActDrop;
  import ep_ref_pkg::ActLate;

  localparam int NumGroups = 9;
  localparam int NumRouters = 4;
  localparam int TermsUsed = 2;
  localparam int NumMasters = NumRouters * TermsUsed;
  localparam int NumLinks = NumGroups - 1;
  localparam int FirstLocal = 8;
  localparam int FirstGlobal = 23;
  localparam int LocalDepth = 64;
  localparam int GlobalDepth = 512;
  localparam int NumVcs = 6;

  int own_group = 3;
  int group_count = NumGroups;
  longint now;
  int error_count;
  int check_count;

  // Up to 1,000 errors are printed, so that make test can check every error of a listed run against its
  // shortfall
  function automatic void fail(string message);
    error_count++;
    if (error_count <= 1000) $display("ERROR [cycle %0d] %s", now, message);
  endfunction

  function automatic void pass_check();
    check_count++;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Wiring of every group
  function automatic int local_port(int from, int to);
    return FirstLocal + ((to < from) ? to : to - 1);
  endfunction

  function automatic int owner_router(int link);
    return link / 2;
  endfunction

  function automatic int owner_port(int link);
    return FirstGlobal + link % 2;
  endfunction

  function automatic int far_router(int router, int port);
    int index;
    index = port - FirstLocal;
    return (index < router) ? index : index + 1;
  endfunction

  function automatic int link_of(int router, int port);
    return 2 * router + port - FirstGlobal;
  endfunction

  function automatic int far_group(int group, int link);
    return (group + link + 1) % group_count;
  endfunction

  function automatic int link_toward(int group, int target);
    return (target - group - 1 + 2 * group_count) % group_count;
  endfunction

  // Minimal output port at router (group, router) for a packet to dst
  function automatic int port_at(int group, int router, node_id_t dst);
    int link;
    if (int'(dst.group) == group) begin
      if (int'(dst.router) == router) return (dst.term == LoopTerm) ? 31 : int'(dst.term);
      return local_port(router, int'(dst.router));
    end
    link = link_toward(group, int'(dst.group));
    if (owner_router(link) == router) return owner_port(link);
    return local_port(router, owner_router(link));
  endfunction

  function automatic node_id_t make_node(int group, int router, int term);
    node_id_t node;
    node.group  = GroupWidth'(group);
    node.router = RouterWidth'(router);
    node.term   = TermWidth'(term);
    return node;
  endfunction

  // Every memory of the network has its own index, so its untouched content differs
  function automatic int memory_index(node_id_t node);
    return int'(node.group) * 128 + int'(node.router) * 8 + int'(node.term);
  endfunction

  function automatic string node_name(node_id_t node);
    return $sformatf("(%0d,%0d,%0d)", node.group, node.router, node.term);
  endfunction

  function automatic string packet_name(head_t head);
    return $sformatf("kind %0d line %h from %s to %s tag %0d", head.kind, head.line, node_name(head.src),
                     node_name(head.dst), head.tag.index);
  endfunction

  function automatic int request_flits(bit write, logic [MaskWidth-1:0] mask);
    if (!write) return 1;
    return (mask[31:0] != 0 && mask[63:32] != 0) ? 3 : 2;
  endfunction

  // Event counts the reference expects since the last reset
  class group_counts;
    int requests[NumRouters][8];
    int timeouts[NumRouters][8];
    int late[NumRouters][8];
    int decode_errors[NumRouters][8];
    int lifetime_drops[NumRouters][8];
    int cut_packets[NumRouters][8];
    int route_drops[NumRouters];
    int flits_in[NumRouters][32];
    int flits_out[NumRouters][32];
    int drop_slack[NumRouters][32];

    // Cleared by scenarios whose drops or timeouts only the counters can tell
    bit flits_known;
    bit timeouts_known;

    // Cleared while links go down alone. Every packet lost then is counted once, by a router (ROUTE_DROPS),
    // by the endpoint that drops it cut (CUT_PACKETS) or by the testbench (lost on the pins or in a remote
    // group), and costs its line one timeout.
    bit losses_known;
    int lost_outside;

    function new();
      clear();
    endfunction

    function void clear();
      for (int r = 0; r < NumRouters; r++) begin
        route_drops[r] = 0;
        for (int t = 0; t < 8; t++) begin
          requests[r][t] = 0;
          timeouts[r][t] = 0;
          late[r][t] = 0;
          decode_errors[r][t] = 0;
          lifetime_drops[r][t] = 0;
          cut_packets[r][t] = 0;
        end
        for (int p = 0; p < 32; p++) begin
          flits_in[r][p] = 0;
          flits_out[r][p] = 0;
          drop_slack[r][p] = 0;
        end
      end
      flits_known = 1;
      timeouts_known = 1;
      losses_known = 1;
      lost_outside = 0;
    endfunction

    // Minimal path of one packet through the group, from the input port where it enters
    function void walk(int router, int in_port, node_id_t src, node_id_t dst, int flits);
      for (int hop = 0; hop < 2 * NumRouters + 2; hop++) begin
        int port;
        flits_in[router][in_port] += flits;
        port = port_at(own_group, router, dst);

        // Whether a dropped packet is written into the input buffer is not specified
        if (port < 8 && port >= TermsUsed) begin
          route_drops[router]++;
          drop_slack[router][in_port] += flits;
          return;
        end

        flits_out[router][port] += flits;
        if (port < 8 || (port >= FirstGlobal && port < 31)) return;
        if (port == 31) begin
          node_id_t swap;
          swap = dst;
          dst = src;
          src = swap;
          in_port = 31;
        end else begin
          int far;
          far = far_router(router, port);
          in_port = local_port(far, router);
          router = far;
        end
      end
      fail($sformatf("packet from %s to %s loops in the group", node_name(src), node_name(dst)));
    endfunction
  endclass

  // Memory content of every cluster, local and remote
  class group_store;
    logic [7:0] content[int][longint];

    function logic [7:0] read_byte(int memory, logic [31:0] offset);
      if (content.exists(memory) && content[memory].exists(longint'(offset))) return content[memory][longint'(offset)];
      return init_byte(memory, offset);
    endfunction

    function void write_byte(int memory, logic [31:0] offset, logic [7:0] value);
      content[memory][longint'(offset)] = value;
    endfunction
  endclass

  class group_line_state;
    logic [7:0] values[64][$];
    ep_line pending[$];
  endclass

  // Values each byte may hold, following the ordering rules of the initiator ports
  class group_memref;
    group_line_state lines[longint];
    ep_burst reads[$];

    // Writes of one ID that found an older write of the line pending under its other name
    int cross_name_writes;

    static function longint key_of(int memory, logic [LineAddrWidth-1:0] line);
      return (longint'(memory) << 26) | longint'(line[25:0]);
    endfunction

    static function void add_value(ref logic [7:0] set[$], input logic [7:0] value);
      foreach (set[i]) if (set[i] == value) return;
      set.push_back(value);
    endfunction

    function group_line_state state(int memory, logic [LineAddrWidth-1:0] line);
      longint key;
      key = key_of(memory, line);
      if (!lines.exists(key)) begin
        group_line_state fresh;
        fresh = new();
        for (int b = 0; b < 64; b++) fresh.values[b].push_back(init_byte(memory, {line[25:0], 6'(b)}));
        lines[key] = fresh;
      end
      return lines[key];
    endfunction

    function void on_read_issue(ep_burst burst);
      if (burst.decerr) return;
      foreach (burst.lines[l]) begin
        group_line_state s;
        ep_line request;
        request = burst.lines[l];
        s = state(burst.target, request.line);
        for (int b = 0; b < 64; b++) begin
          request.allowed[b] = s.values[b];
          foreach (s.pending[p]) if (s.pending[p].mask[b]) add_value(request.allowed[b], s.pending[p].data[b]);
        end
      end
      reads.push_back(burst);
    endfunction

    function void on_read_done(ep_burst burst);
      foreach (reads[i])
      if (reads[i] == burst) begin
        reads.delete(i);
        break;
      end
    endfunction

    function void on_write_issue(ep_burst burst);
      if (burst.decerr) return;
      foreach (burst.lines[l]) begin
        ep_line request;
        group_line_state s;
        request = burst.lines[l];
        s = state(burst.target, request.line);

        // Terminal 15 and the node ID of the issuing cluster name one memory, so its lines are kept by
        // memory and offset. Writes of one ID to a line wait for each other under either name, and only
        // writes of different IDs race.
        foreach (s.pending[p]) begin
          ep_line other;
          other = s.pending[p];
          if (other.burst.master != burst.master || other.burst.ax.id != burst.ax.id) begin
            other.raced |= other.mask & request.mask;
            request.raced |= other.mask & request.mask;
          end else if (other.line != request.line) cross_name_writes++;
        end
        s.pending.push_back(request);

        // Reads outstanding to the same memory line, under either address
        foreach (reads[r]) begin
          if (reads[r].target != burst.target) continue;
          foreach (reads[r].lines[k]) begin
            if (key_of(reads[r].target, reads[r].lines[k].line) != key_of(burst.target, request.line)) continue;
            for (int b = 0; b < 64; b++)
            if (request.mask[b]) add_value(reads[r].lines[k].allowed[b], request.data[b]);
          end
        end
      end
    endfunction

    // A line settles to its value only when it landed and no other ID raced it. A line that timed out
    // may still land, but before any later write of its ID to the line, which waited for the timeout.
    function void on_write_done(ep_burst burst);
      if (burst.decerr) return;
      foreach (burst.lines[l]) begin
        ep_line request;
        group_line_state s;
        bit landed, maybe;
        request = burst.lines[l];
        landed = request.memory_resp(1) == RespOkay && !request.dropped;
        maybe = landed && request.observed_resp == int'(RespSlverr);
        s = state(burst.target, request.line);
        foreach (s.pending[p])
        if (s.pending[p] == request) begin
          s.pending.delete(p);
          break;
        end
        if (!landed) continue;
        for (int b = 0; b < 64; b++) begin
          if (!request.mask[b]) continue;
          if (!request.raced[b] && !maybe) begin
            s.values[b].delete();
            s.values[b].push_back(request.data[b]);
          end else add_value(s.values[b], request.data[b]);
        end
      end
    endfunction

    // Writes lost in a reset may or may not have landed
    function void on_reset(ep_burst lost[$]);
      foreach (lost[i]) begin
        if (!lost[i].write || lost[i].decerr) continue;
        foreach (lost[i].lines[l]) begin
          ep_line request;
          group_line_state s;
          request = lost[i].lines[l];
          s = state(lost[i].target, request.line);
          foreach (s.pending[p])
          if (s.pending[p] == request) begin
            s.pending.delete(p);
            break;
          end
          for (int b = 0; b < 64; b++) if (request.mask[b]) add_value(s.values[b], request.data[b]);
        end
      end
      reads.delete();
    endfunction
  endclass

  // Request lines expected at the remote groups, matched by content
  class group_remote_expect;
    ep_line waiting[$];
    int received;
    int expected;

    function void add(ep_burst burst);
      foreach (burst.lines[l]) waiting.push_back(burst.lines[l]);
      expected += burst.lines.size();
    endfunction

    function ep_line take(node_id_t src, node_id_t dst, bit write, logic [LineAddrWidth-1:0] line,
                          logic [MaskWidth-1:0] mask, logic [7:0] data[64]);
      foreach (waiting[i]) begin
        ep_line request;
        bit same;
        request = waiting[i];
        if (request.burst.master != int'(src.router) * TermsUsed + int'(src.term)) continue;
        if (request.burst.write != write || request.line != line) continue;
        if (request.line[41:26] != dst) continue;
        if (write) begin
          if (request.mask != mask) continue;
          same = 1;
          for (int b = 0; b < 64; b++) if (mask[b] && request.data[b] !== data[b]) same = 0;
          if (!same) continue;
        end
        waiting.delete(i);
        received++;
        return request;
      end
      return null;
    endfunction

    function void forget_all();
      waiting.delete();
      expected = received;
    endfunction
  endclass

  group_store store;
  group_memref memref;
  group_remote_expect remote_expect;
  group_counts counts;

  // What the reads answered SLVERR where the reference expects OKAY left in the counters
  group_counts slverr_trace;
  int incarnation[NumRouters];
  bit remote_hold;
  int links_down;

  // Adaptive routing and link power extensions
  bit route_checked;
  bit wake_worst;
  int ack_delay_max = 4;
  typedef class group_remote;

  virtual class group_transit;
    pure virtual function bit take(group_remote at, flit_t flits[$]);
  endclass

  group_transit transit;

  function automatic int wake_delay(int latency);
    return wake_worst ? latency - 1 : pick(0, latency - 2);
  endfunction

  // Register values the models need
  int lifetime = 16'h4000;
  int late_delay = 0;

  // Last link sighting of every packet
  class group_sighting;
    int vc;
    int age;
    longint seen;
    int cable;
  endclass

  group_sighting sighting[longint];

  function automatic longint packet_key(head_t head);
    return (longint'(head.src) << 42) | (longint'(head.dst) << 26) | (longint'(head.kind) << 24) |
        longint'(head.tag);
  endfunction

  // VC and age of a packet from one link to the next. A router adds the cycles the head spent in it,
  // less at most 3 pipeline cycles, and nothing for the cable.
  function automatic void check_path(head_t head, int vc, string where, int cable);
    longint key;
    group_sighting last;
    key = packet_key(head);
    if (sighting.exists(key)) begin
      int waited, added;
      last = sighting[key];
      if (vc < last.vc)
        fail($sformatf("%s: VC fell from %0d to %0d for kind %0d from %s", where, last.vc, vc, head.kind,
                       node_name(head.src)));
      else pass_check();
      waited = int'(now - last.seen) - last.cable;
      added = int'(head.age) - last.age;
      if (last.age < 65535 && (added > waited || added < waited - 4))
        fail($sformatf("%s: age of kind %0d from %s went from %0d to %0d in %0d router cycles", where, head.kind,
                       node_name(head.src), last.age, head.age, waited));
      else pass_check();
    end else begin
      last = new();
      sighting[key] = last;
    end
    last.vc = vc;
    last.age = int'(head.age);
    last.seen = now;
    last.cable = cable;
  endfunction

  // Sleep time and wakes of one output, from the levels on the node's pins in each cycle. A wake is a request
  // that is high in cycle c - 1 and low in cycle c while the acknowledge is high in cycle c, so an
  // acknowledge rising in the cycle the request falls makes one.
  class group_sleep_meter;
    int cycles;
    int wakes;
    int rising_wakes;
    int asleep;
    logic last_request;
    logic last_ack;

    function new();
      reset();
    endfunction

    function void reset();
      cycles = 0;
      wakes = 0;
      rising_wakes = 0;
      asleep = 0;
      last_request = 0;
      last_ack = 0;
    endfunction

    function void sample(logic request, logic ack);
      if (last_request && !request && ack) begin
        wakes++;
        if (!last_ack) rising_wakes++;
      end

      // Sleep cycles are added in the first cycle with the acknowledge low
      if (ack) asleep++;
      else if (last_ack) begin
        cycles += asleep;
        asleep = 0;
      end
      last_request = request;
      last_ack = ack;
    endfunction
  endclass

  // Flit order, VC and lookahead of every packet on a link
  class group_link_checker;
    string name;
    bit to_global;
    bit from_global;
    int next_group;
    int next_router;
    int open_vc;
    int left;
    int length;
    bit poisoned;
    int flits;
    int heads;

    function new(string name, bit to_global, bit from_global, int next_group, int next_router);
      this.name = name;
      this.to_global = to_global;
      this.from_global = from_global;
      this.next_group = next_group;
      this.next_router = next_router;
      reset();
    endfunction

    // A packet cut by the link going down ends here
    function void reset();
      open_vc = -1;
      left = 0;
      poisoned = 0;
    endfunction

    function void observe(flit_t flit, int cable);
      int vc;
      vc = int'(flit.vc);
      flits++;
      if (vc >= NumVcs) begin
        fail($sformatf("%s: flit on VC %0d", name, vc));
        return;
      end
      if (flit.head) begin
        head_t head;
        int hops, expected_vc, expected_port;
        head = head_t'(flit.data);
        heads++;
        if (open_vc >= 0)
          fail($sformatf("%s: head on VC %0d while a packet on VC %0d has %0d flits to go", name, vc, open_vc, left));
        if (flit.poison) fail($sformatf("%s: poisoned head on VC %0d", name, vc));
        hops = (to_global || from_global || int'(head.src.group) != own_group) ? 1 : 0;
        expected_vc = 3 * int'(head.kind[1]) + hops;
        if (vc != expected_vc && !route_checked)
          fail($sformatf("%s: %s kind %0d from %s to %s on VC %0d, expected %0d", name, "head", head.kind,
                         node_name(head.src), node_name(head.dst), vc, expected_vc));
        else if (!route_checked) pass_check();
        check_path(head, vc, name, cable);
        expected_port = port_at(next_group, next_router, head.dst);
        if (int'(head.lookahead) != expected_port && !route_checked)
          fail($sformatf("%s: head to %s has lookahead %0d, expected %0d", name, node_name(head.dst),
                         head.lookahead, expected_port));
        if (head.stamp != 0) fail($sformatf("%s: head with stamp %h on the link", name, head.stamp));
        if ((head.kind == KindReadResp) ? head.length != 3 : (head.kind == KindWriteReq) ? head.length < 2 :
            head.length != 1)
          fail($sformatf("%s: kind %0d with length %0d", name, head.kind, head.length));
        open_vc = vc;
        left = int'(head.length);
        length = left;
        poisoned = 0;
      end else if (open_vc < 0) begin
        fail($sformatf("%s: body flit on VC %0d outside a packet", name, vc));
        return;
      end else if (vc != open_vc) begin
        fail($sformatf("%s: flit on VC %0d between the head and tail of a packet on VC %0d", name, vc, open_vc));
        return;
      end else begin
        if (poisoned && !flit.poison) fail($sformatf("%s: clean flit after a filler flit on VC %0d", name, vc));
        if (flit.poison && flit.data != '0) fail($sformatf("%s: filler flit with data on VC %0d", name, vc));
      end
      poisoned |= flit.poison;
      left--;
      if (flit.tail != (left == 0))
        fail($sformatf("%s: tail %0b with %0d flits left on VC %0d", name, flit.tail, left, vc));
      if (left <= 0) open_vc = -1;
    endfunction
  endclass

  // Router-to-router link and the link layer at both ends
  class group_link;
    string name;
    int router[2];
    int port[2];
    int cable_delay;
    int credit_delay;
    int wake_max;
    bit up;
    flit_t rx_flit[2];
    credit_t tx_credit[2];
    logic sleep_ack[2];
    longint flit_due[2][$];
    flit_t flit_wire[2][$];
    longint credit_due[2][$];
    int credit_vc[2][$];
    int used[2][NumVcs];
    int cap[2];
    longint ack_due[2];
    bit ack_armed[2];
    bit wake_armed[2];
    group_link_checker watcher[2];
    group_sleep_meter meter[2];
    int flits_out[2];
    int flits_in[2];
    int stale_flits;

    // Link taken down alone, and the heads it lost on the lanes or on the pins
    longint down_time;
    longint hold_until;
    int lost_heads;
    int downs;
    int cut_sending;
    int late_flits;

    // A packet still open at a transmit pin when the link fell is cut at its sender only if it is still
    // open after the edge that follows, because the node sees link-up low one edge after the link does
    bit judge_cut[2];
    bit open_at_down[2];
    head_t tx_head[2];
    head_t rx_head[2];
    bit rx_open[2];

    // A 3-flit packet whose head has reached end e and whose tail has not
    bit arriving[2];

    function new(int router_a, int port_a, int router_b, int port_b);
      router = '{router_a, router_b};
      port = '{port_a, port_b};
      name = $sformatf("link %0d.%0d-%0d.%0d", router_a, port_a, router_b, port_b);
      cable_delay = 1;
      credit_delay = 1;
      wake_max = 16;
      cap = '{34, 34};
      watcher[0] = new($sformatf("link %0d.%0d->%0d", router_a, port_a, router_b), 0, 0, own_group, router_b);
      watcher[1] = new($sformatf("link %0d.%0d->%0d", router_b, port_b, router_a), 0, 0, own_group, router_a);
      for (int e = 0; e < 2; e++) begin
        meter[e] = new();
        rx_flit[e] = '0;
        tx_credit[e] = '0;
      end
      stale_flits = 0;
      lost_heads = 0;
      downs = 0;
      reset();
    endfunction

    function void drop_state();
      up = 0;
      down_time = now;
      for (int e = 0; e < 2; e++) begin
        sleep_ack[e] = 0;
        ack_armed[e] = 0;
        wake_armed[e] = 0;
        arriving[e] = 0;
        rx_open[e] = 0;
        for (int v = 0; v < NumVcs; v++) used[e][v] = 0;
        watcher[e].reset();
      end
    endfunction

    // Link down for a reset. Flits and credits already on the lanes still arrive, with link-up low.
    function void reset();
      drop_state();
      hold_until = 0;
      for (int e = 0; e < 2; e++) begin
        judge_cut[e] = 0;
        meter[e].reset();
        flits_out[e] = 0;
        flits_in[e] = 0;
      end
    endfunction

    // Link layer retrained with both nodes running
    function void link_down(int hold);
      for (int e = 0; e < 2; e++) begin
        open_at_down[e] = watcher[e].open_vc >= 0;
        judge_cut[e] = 1;
        if (rx_open[e])
          $display("link trace %0d: %s: end %0d was receiving %s", now, name, e, packet_name(rx_head[e]));
      end
      drop_state();
      hold_until = now + hold;
      downs++;
    endfunction

    function bit flushed();
      return flit_due[0].size() == 0 && flit_due[1].size() == 0 && credit_due[0].size() == 0 &&
          credit_due[1].size() == 0;
    endfunction

    // Pins of both ends as sampled at this edge
    function void step(flit_t tx_flit[2], credit_t rx_credit[2], logic sleep_req[2], logic ready[2]);
      bit busy;
      for (int e = 0; e < 2; e++) begin
        int other;
        other = 1 - e;

        // Transmit side of end e. The pin falls one edge after the link does, so a flit sampled at that edge
        // was sent with link-up high and is lost on the lanes. Any later one breaks the link contract.
        if (tx_flit[e].valid && !up) begin
          flits_out[e]++;
          if (now - down_time > 1) late_flits++;
          else begin
            if (tx_flit[e].head) begin
              lost_heads++;
              tx_head[e] = head_t'(tx_flit[e].data);
              $display("link trace %0d: %s: end %0d sent %s as the link fell, lost on the lanes", now, name, e,
                       packet_name(tx_head[e]));
            end
            if (tx_flit[e].head) open_at_down[e] = !tx_flit[e].tail;
            else if (tx_flit[e].tail) open_at_down[e] = 0;
          end
        end else if (tx_flit[e].valid) begin
          int vc;
          vc = int'(tx_flit[e].vc);
          if (sleep_req[e] || sleep_ack[e])
            fail($sformatf("%s: end %0d sent with sleep request %0b acknowledge %0b", name, e, sleep_req[e],
                           sleep_ack[e]));
          if (tx_flit[e].head && vc < NumVcs) begin
            int length;
            length = length_of(tx_flit[e]);
            if (!cj_link_pkg::packet_allows(used[e], NumVcs, LocalDepth, cap, vc, length))
              fail($sformatf("%s: end %0d sent a %0d-flit packet on VC %0d without credit (%p)", name, e, length,
                             vc, used[e]));
            used[e][vc] += length;
          end
          watcher[e].observe(tx_flit[e], cable_delay);
          if (tx_flit[e].head) tx_head[e] = head_t'(tx_flit[e].data);
          flits_out[e]++;
          flit_due[e].push_back(now + cable_delay);
          flit_wire[e].push_back(tx_flit[e]);
        end

        // What the sending node counts of a packet it had open
        if (judge_cut[e] && !up && now - down_time >= 1) begin
          judge_cut[e] = 0;
          if (open_at_down[e]) begin
            cut_sending++;
            $display("link trace %0d: %s: end %0d had %s open at its pins", now, name, e, packet_name(tx_head[e]));
          end
        end

        // Credit from end e for flits it received
        if (rx_credit[e].valid && !up) begin
          if (now - down_time > DownGrace) fail($sformatf("%s: end %0d returned a credit while link down", name, e));
        end else if (rx_credit[e].valid) begin
          credit_due[other].push_back(now + credit_delay);
          credit_vc[other].push_back(int'(rx_credit[e].vc));
        end
      end

      // Lanes
      busy = 0;
      for (int e = 0; e < 2; e++) begin
        int other;
        other = 1 - e;
        rx_flit[other] = '0;
        if (flit_due[e].size() > 0 && flit_due[e][0] <= now) begin
          void'(flit_due[e].pop_front());
          rx_flit[other] = flit_wire[e].pop_front();
          busy = 1;
          if (up) begin
            flits_in[other]++;
            if (rx_flit[other].head) begin
              arriving[other] = length_of(rx_flit[other]) == 3;
              rx_head[other] = head_t'(rx_flit[other].data);
              rx_open[other] = !rx_flit[other].tail;
            end else if (rx_flit[other].tail) begin
              arriving[other] = 0;
              rx_open[other] = 0;
            end
          end else begin
            stale_flits++;
            if (rx_flit[other].head) begin
              lost_heads++;
              if (downs > 0)
                $display("link trace %0d: %s: %s lost on the lanes toward end %0d", now, name,
                         packet_name(head_t'(rx_flit[other].data)), other);
            end
          end
        end
        tx_credit[e] = '0;
        if (credit_due[e].size() > 0 && credit_due[e][0] <= now) begin
          int vc;
          void'(credit_due[e].pop_front());
          vc = credit_vc[e].pop_front();
          tx_credit[e] = '{valid: 1'b1, vc: VcWidth'(vc)};
          busy = 1;
          if (up) begin
            used[e][vc]--;
            if (used[e][vc] < 0) fail($sformatf("%s: end %0d got a credit on VC %0d it did not spend", name, e, vc));
          end
        end
      end

      // Sleep acknowledge within the wake bound
      for (int e = 0; e < 2; e++) begin
        if (!up) begin
          sleep_ack[e] = 0;
          ack_armed[e] = 0;
          wake_armed[e] = 0;
        end else if (!sleep_ack[e]) begin
          if (!sleep_req[e]) ack_armed[e] = 0;
          else if (!ack_armed[e]) begin
            ack_armed[e] = 1;
            ack_due[e] = now + pick(1, ack_delay_max);
          end else if (now >= ack_due[e]) begin
            sleep_ack[e] = 1;
            ack_armed[e] = 0;
          end
        end else if (!sleep_req[e]) begin
          if (!wake_armed[e]) begin
            wake_armed[e] = 1;
            ack_due[e] = now + wake_delay(wake_max);
          end
          if (now >= ack_due[e]) begin
            sleep_ack[e] = 0;
            wake_armed[e] = 0;
          end
        end
      end

      // Up again once both ends are empty and nothing from before is left on the lanes
      if (!up && !busy && ready[0] && ready[1] && flushed() && now >= hold_until) up = 1;
    endfunction
  endclass

  // What a packet from a remote group is for, as far as the counters go
  typedef enum int {
    PacketNormal,
    PacketLate,
    PacketAged,
    PacketMisrouted
  } packet_e;

  // Whole packet waiting in a remote group for its link toward us
  class group_packet;
    flit_t flits[$];
    packet_e kind;
    longint due;

    function int vc();
      return int'(flits[0].vc);
    endfunction
  endclass

  class group_remote;
    int link;
    int group;
    int router;
    int port;
    int far_router;
    bit up;
    int latency_max;
    int cable_delay;
    flit_t rx_flit;
    credit_t tx_credit;
    logic sleep_ack;
    int used[NumVcs];
    int cap[2];
    int credits_owed[$];
    flit_t assembly[NumVcs][$];

    // Packets toward us go whole, in any order once due, each with credits for all its flits
    group_packet out_queue[$];
    group_packet sending;
    int send_index;
    bit credit_stalled;
    group_link_checker checker_out;
    group_link_checker checker_in;
    int requests;
    int responses;
    longint ack_due;
    bit ack_armed;
    bit wake_armed;
    int out_used[NumVcs];
    int stale_heads;
    int lost_heads;
    int wake_max;
    int credit_percent;
    int dropped_requests;
    bit probe;

    // Link taken down alone, and the packets it lost on this side
    longint down_time;
    longint hold_until;
    int lost_packets;
    int poisoned_packets;
    int downs;
    int cut_by_node;
    int late_flits;
    bit arriving;
    bit judge_cut;
    bit open_at_down;
    head_t tx_head;
    head_t rx_head;
    bit rx_open;

    // Lanes toward the node
    flit_t cable_flit[$];
    packet_e cable_kind[$];
    longint cable_due[$];
    int credit_cable[$];
    longint credit_cable_due[$];

    // Counts seen at the node's pins
    group_sleep_meter meter;
    int flits_out;
    int flits_in;
    int stale_flits;

    // Requests sourced by this group toward one cluster of ours
    int source_left;
    int source_router;
    int source_term;
    int source_outstanding;
    int source_done;
    int source_lines;
    int source_serial;
    head_t source_head[int];
    logic [7:0] source_data[int][64];
    logic [MaskWidth-1:0] source_mask[int];
    bit line_busy[int];
    logic [7:0] shadow[int][64];

    // Requests that must never be answered
    int aged_left;
    int misrouted_left;

    function new(int link);
      this.link = link;
      group = far_group(own_group, link);
      router = owner_router(link);
      port = owner_port(link);
      far_router = owner_router(group_count - 2 - link);
      latency_max = 40;
      wake_max = 16;
      credit_percent = 80;
      cable_delay = 2;
      cap = '{370, 370};
      source_left = 0;
      source_lines = 32;
      source_serial = 0;
      aged_left = 0;
      misrouted_left = 0;
      stale_flits = 0;
      rx_flit = '0;
      tx_credit = '0;
      probe = 0;
      lost_packets = 0;
      lost_heads = 0;
      poisoned_packets = 0;
      downs = 0;
      hold_until = 0;
      meter = new();
      checker_out = new($sformatf("global %0d.%0d->group %0d", router, port, group), 1, 0, group, far_router);
      checker_in = new($sformatf("group %0d->global %0d.%0d", group, router, port), 0, 1, own_group, router);
      reset();
    endfunction

    // Link down for a reset of our group. The far group keeps its own state, so responses it still owes
    // go out once the link is back, and flits already on the cable arrive with link-up low.
    function void drop_state();
      up = 0;
      down_time = now;
      sleep_ack = 0;
      ack_armed = 0;
      wake_armed = 0;
      for (int v = 0; v < NumVcs; v++) begin
        used[v] = 0;
        out_used[v] = 0;
        assembly[v].delete();
      end
      credits_owed.delete();
      sending = null;
      arriving = 0;
      rx_open = 0;
      checker_out.reset();
      checker_in.reset();
    endfunction

    function void reset();
      group_packet keep[$];
      drop_state();
      judge_cut = 0;
      hold_until = 0;
      meter.reset();
      flits_out = 0;
      flits_in = 0;
      source_head.delete();
      source_data.delete();
      source_mask.delete();
      line_busy.delete();
      source_outstanding = 0;

      // Responses owed by the far group go out once the link is back, but our own requests are lost
      stale_heads = 0;
      foreach (out_queue[i])
      if (out_queue[i].vc() >= 3) begin
        out_queue[i].kind = PacketLate;
        keep.push_back(out_queue[i]);
        stale_heads++;
      end
      out_queue = keep;
    endfunction

    // Link retrained while both groups keep running. A packet being received is lost here, and a packet
    // being sent is cut, which the node completes with filler flits.
    function void link_down(int hold);
      foreach (assembly[v])
      if (assembly[v].size() > 0) begin
        lost_packets++;
        $display("link trace %0d: group %0d lost %s, of which it had %0d flits", now, group,
                 packet_name(head_t'(assembly[v][0].data)), assembly[v].size());
      end
      if (rx_open) $display("link trace %0d: global %0d.%0d was receiving %s", now, router, port, packet_name(rx_head));
      open_at_down = checker_out.open_vc >= 0;
      judge_cut = 1;
      drop_state();
      hold_until = now + hold;
      downs++;
    endfunction

    function int queued_flits();
      int total;
      total = (sending != null) ? sending.flits.size() - send_index : 0;
      foreach (out_queue[i]) total += out_queue[i].flits.size();
      return total;
    endfunction

    // Flits of one class waiting for this link
    function int backlog(int msg_class);
      int total;
      total = 0;
      if (sending != null && sending.vc() / 3 == msg_class) total += sending.flits.size() - send_index;
      foreach (out_queue[i])
      if (out_queue[i].due <= now && out_queue[i].vc() / 3 == msg_class) total += out_queue[i].flits.size();
      return total;
    endfunction

    function bit output_idle();
      return out_queue.size() == 0 && sending == null;
    endfunction

    function void push(flit_t flits[$], packet_e kind, longint due);
      group_packet packet;
      packet = new();
      packet.flits = flits;
      packet.kind = kind;
      packet.due = due;
      out_queue.push_back(packet);
    endfunction

    // Lines of our target memory that only this group touches
    function logic [31:0] source_offset(int line);
      return 32'h0100_0000 + 32'(group) * 32'h1_0000 + 32'(line) * 64;
    endfunction

    function void queue_packet(head_t head, logic [7:0] data[64], packet_e kind, longint due);
      flit_t flits[$];
      flit_t flit;
      bit write;
      write = head.kind == KindWriteReq;
      flit = '0;
      flit.valid = 1;
      flit.head = 1;
      flit.tail = head.length == 1;
      flit.vc = head.kind[1] ? 3'd4 : 3'd1;
      flit.data = head;
      flits.push_back(flit);
      for (int half = 0; half < 2; half++) begin
        if (head.length == 1) break;
        if (write && head.length == 2 && (half == 0) != (head.mask[31:0] != 0 || head.mask == 0)) continue;
        flit = '0;
        flit.valid = 1;
        flit.vc = head.kind[1] ? 3'd4 : 3'd1;
        flit.tail = half == 1 || head.length == 2;
        for (int i = 0; i < 32; i++) flit.data[8*i+:8] = data[32*half+i];
        flits.push_back(flit);
      end
      push(flits, kind, due);
    endfunction

    function head_t source_head_for(node_id_t target, bit write, logic [31:0] offset, logic [MaskWidth-1:0] mask);
      head_t head;
      head = '0;
      head.dst = target;
      head.src = make_node(group, pick(0, NumRouters - 1), pick(0, 7));
      head.kind = write ? KindWriteReq : KindReadReq;
      head.length = 2'(request_flits(write, mask));
      head.lookahead = PortWidth'(port_at(own_group, router, target));
      head.tag.index = TagIndexWidth'(source_serial);
      head.tag.generation = TagGenWidth'(source_serial >> TagIndexWidth);
      head.line = {target, offset[31:6]};
      head.mask = mask;
      source_serial++;
      return head;
    endfunction

    function void source_request();
      head_t head;
      node_id_t target;
      int line, tag, memory;
      bit write;
      logic [31:0] offset;
      logic [7:0] data[64];
      logic [MaskWidth-1:0] mask;

      line = pick(0, source_lines - 1);
      if (line_busy.exists(line)) return;
      target = make_node(own_group, source_router, source_term);
      memory = memory_index(target);
      offset = source_offset(line);
      if (!shadow.exists(line)) for (int b = 0; b < 64; b++) shadow[line][b] = init_byte(memory, offset + b);
      write = chance(50);
      mask = '0;
      for (int b = 0; b < 64; b++) data[b] = 8'($urandom);
      if (write) begin
        case (pick(0, 2))
          0: mask = {32'h0, 32'hFFFF_FFFF};
          1: mask = {32'hFFFF_FFFF, 32'h0};
          default: mask = '1;
        endcase
        for (int b = 0; b < 64; b++) if (chance(15)) mask[b] = 1'b0;
        if (mask == 0) mask[0] = 1'b1;
      end
      head = source_head_for(target, write, offset, mask);
      tag = int'(head.tag.index);
      queue_packet(head, data, PacketNormal, now);
      source_head[tag] = head;
      for (int b = 0; b < 64; b++) source_data[tag][b] = data[b];
      source_mask[tag] = mask;
      line_busy[line] = 1;
      source_outstanding++;
      source_left--;
    endfunction

    // A request already older than LIFETIME, or one for a terminal whose port is disabled
    function void source_doomed(bit aged);
      head_t head;
      node_id_t target;
      logic [7:0] data[64];
      bit write;
      write = chance(50);
      for (int b = 0; b < 64; b++) data[b] = 8'($urandom);
      if (aged) target = make_node(own_group, source_router, source_term);
      else target = make_node(own_group, pick(0, NumRouters - 1), pick(TermsUsed, 7));
      head = source_head_for(target, write, source_offset(source_lines + pick(0, 7)), '1);
      if (aged) head.age = AgeWidth'(lifetime);
      queue_packet(head, data, aged ? PacketAged : PacketMisrouted, now);
      if (aged) aged_left--;
      else misrouted_left--;
    endfunction

    function void take_response(flit_t flits[$]);
      head_t reply, request;
      int tag, line;
      reply = head_t'(flits[0].data);
      tag = int'(reply.tag.index);
      if (!source_head.exists(tag) || reply.dst != source_head[tag].src) begin
        fail($sformatf("remote group %0d: response for tag %0d to %s not outstanding", group, tag,
                       node_name(reply.dst)));
        return;
      end
      request = source_head[tag];
      line = (int'(reply.line[25:0]) * 64 - int'(source_offset(0))) / 64;
      if (reply.src != request.dst || reply.line != request.line || reply.tag != request.tag ||
          reply.kind != ((request.kind == KindWriteReq) ? KindWriteResp : KindReadResp))
        fail($sformatf("remote group %0d: response kind %0d line %h does not match request tag %0d", group, reply.kind,
                       reply.line, tag));
      else if (reply.resp != RespOkay)
        fail($sformatf("remote group %0d: response %0d for line %h", group, reply.resp, reply.line));
      else if (request.kind == KindWriteReq) begin
        for (int b = 0; b < 64; b++) if (source_mask[tag][b]) shadow[line][b] = source_data[tag][b];
        pass_check();
      end else begin
        bit same;
        same = flits.size() == 3;
        for (int f = 1; f < flits.size(); f++)
        for (int i = 0; i < 32; i++) if (flits[f].data[8*i+:8] !== shadow[line][32*(f-1)+i]) same = 0;
        if (!same) fail($sformatf("remote group %0d: read of line %h returned wrong data", group, reply.line));
        else pass_check();
      end
      source_head.delete(tag);
      line_busy.delete(line);
      source_outstanding--;
      source_done++;
    endfunction

    function void answer(flit_t flits[$]);
      head_t request, reply;
      logic [7:0] data[64];
      logic [MaskWidth-1:0] mask;
      int memory;
      logic [31:0] base;
      resp_e resp;
      ep_line line;
      action_e action;
      bit write;
      longint due;

      request = head_t'(flits[0].data);

      // A packet cut upstream is dropped here as a far endpoint would drop it
      foreach (flits[i])
      if (flits[i].poison) begin
        poisoned_packets++;
        $display("link trace %0d: group %0d dropped cut %s", now, group, packet_name(request));
        return;
      end
      if (transit != null && transit.take(this, flits)) return;
      if (request.kind[1]) begin
        take_response(flits);
        return;
      end
      write = request.kind == KindWriteReq;
      requests++;
      if (int'(request.dst.group) != group || int'(request.dst.router) >= NumRouters || request.dst.term > 7) begin
        fail($sformatf("remote group %0d: request for %s", group, node_name(request.dst)));
        return;
      end
      if (request.line[41:26] != request.dst)
        fail($sformatf("remote group %0d: line %h does not name %s", group, request.line, node_name(request.dst)));
      if (int'(request.tag.incarnation) != incarnation[request.src.router])
        fail($sformatf("remote group %0d: tag incarnation %0d from router %0d", group, request.tag.incarnation,
                       request.src.router));
      memory = memory_index(request.dst);
      base = {request.line[25:0], 6'd0};
      mask = request.mask;
      for (int b = 0; b < 64; b++) data[b] = 'x;
      if (write) begin
        int first_half;
        first_half = (flits.size() == 3 || mask[31:0] != 0 || mask == 0) ? 0 : 1;
        if (flits.size() != ((mask[31:0] != 0 && mask[63:32] != 0) ? 3 : 2))
          fail($sformatf("remote group %0d: write with mask %h in %0d flits", group, mask, flits.size()));
        for (int f = 1; f < flits.size(); f++)
        for (int i = 0; i < 32; i++) data[32*(first_half+f-1)+i] = flits[f].data[8*i+:8];
        if ((first_half == 0 && mask[31:0] == 0 && mask != 0) || (first_half == 1 && mask[31:0] != 0))
          fail($sformatf("remote group %0d: write data halves disagree with mask %h", group, mask));
      end
      line = remote_expect.take(request.src, request.dst, write, request.line, mask, data);
      if (line == null) begin
        fail($sformatf("remote group %0d: unexpected or duplicate %s of line %h from %s tag %0d", group,
                       write ? "write" : "read", request.line, node_name(request.src), request.tag.index));
        return;
      end
      pass_check();
      line.delivered = 1;
      line.delivered_time = now;

      // Requests steered to be lost or answered after their timeout
      action = region_action(line.offset());
      if (action == ActDrop) begin
        line.dropped = 1;
        dropped_requests++;
        return;
      end

      // Response as the far endpoint would give it
      resp = RespOkay;
      if (write) begin
        if (mask[31:0] != 0 || mask == 0) resp = worse(resp, region_resp(base, 0));
        if (mask[63:32] != 0) resp = worse(resp, region_resp(base, 1));
        if (resp == RespOkay)
          for (int b = 0; b < 64; b++) if (mask[b]) store.write_byte(memory, base + b, data[b]);
      end else resp = worse(region_resp(base, 0), region_resp(base, 1));
      reply = '0;
      reply.dst = request.src;
      reply.src = request.dst;
      reply.kind = write ? KindWriteResp : KindReadResp;
      reply.length = write ? 2'd1 : 2'd3;
      reply.lookahead = PortWidth'(port_at(own_group, router, request.src));
      reply.tag = request.tag;
      reply.line = request.line;
      reply.resp = resp;
      if (!write)
        for (int b = 0; b < 64; b++) data[b] = store.read_byte(memory, base + b);
      due = now + pick(2, latency_max);

      // A late response waits in the queue without holding back the others
      if (action == ActLate) queue_packet(reply, data, PacketLate, now + late_delay);
      else queue_packet(reply, data, PacketNormal, due);
    endfunction

    // Counts for a head as it reaches the node's pins with the link up. Only a request for one of our own
    // clusters is answered here, because transit between two remote groups passes through unanswered.
    function void count_head(head_t head, packet_e kind);
      int target_router, target_term;
      counts.walk(router, port, head.src, head.dst, int'(head.length));
      target_router = int'(head.dst.router);
      target_term = int'(head.dst.term);
      if (head.kind[1]) begin
        if (kind == PacketLate) counts.late[target_router][target_term]++;
      end else if (kind == PacketAged) counts.lifetime_drops[target_router][target_term]++;
      else if (kind == PacketNormal && int'(head.dst.group) == own_group)
        counts.walk(target_router, target_term, head.dst, head.src, (head.kind == KindWriteReq) ? 1 : 3);
    endfunction

    function void step(flit_t tx_flit, credit_t rx_credit, logic sleep_req, logic ready);
      bit busy;

      // Flits from the global port
      if (tx_flit.valid && !up) begin
        flits_out++;
        if (now - down_time > 1) late_flits++;
        else begin
          if (tx_flit.head) begin
            lost_packets++;
            tx_head = head_t'(tx_flit.data);
            $display("link trace %0d: global %0d.%0d sent %s as the link fell, lost", now, router, port,
                     packet_name(tx_head));
          end
          if (tx_flit.head) open_at_down = !tx_flit.tail;
          else if (tx_flit.tail) open_at_down = 0;
        end
      end else if (tx_flit.valid) begin
        int vc;
        vc = int'(tx_flit.vc);
        if (sleep_req || sleep_ack) fail($sformatf("remote group %0d: flit sent while asleep", group));
        checker_out.observe(tx_flit, 0);
        if (tx_flit.head) tx_head = head_t'(tx_flit.data);
        flits_out++;
        if (tx_flit.head && vc < NumVcs) begin
          int length;
          length = length_of(tx_flit);
          if (!cj_link_pkg::packet_allows(out_used, NumVcs, GlobalDepth, cap, vc, length))
            fail($sformatf("global %0d.%0d: sent a %0d-flit packet on VC %0d without credit (%p)", router, port,
                           length, vc, out_used));
          out_used[vc] += length;
        end
        if (vc < NumVcs) begin
          assembly[vc].push_back(tx_flit);
          if (tx_flit.tail) begin
            answer(assembly[vc]);
            assembly[vc].delete();
          end
        end
        credits_owed.push_back(vc);
      end
      if (judge_cut && !up && now - down_time >= 1) begin
        judge_cut = 0;
        if (open_at_down) begin
          cut_by_node++;
          $display("link trace %0d: global %0d.%0d had %s open at its pins", now, router, port, packet_name(tx_head));
        end
      end
      if (credits_owed.size() > 0 && chance(credit_percent)) begin
        credit_cable.push_back(credits_owed.pop_front());
        credit_cable_due.push_back(now + cable_delay);
      end
      if (up && !remote_hold) begin
        if (source_left > 0 && source_outstanding < 24 && chance(30)) source_request();
        if (aged_left > 0 && chance(5)) source_doomed(1);
        if (misrouted_left > 0 && chance(5)) source_doomed(0);
      end

      // Credits for our responses
      if (rx_credit.valid && !up) begin
        if (now - down_time > DownGrace) fail($sformatf("remote group %0d: credit while link down", group));
      end else if (rx_credit.valid) begin
        used[rx_credit.vc]--;
        if (used[rx_credit.vc] < 0) fail($sformatf("remote group %0d: extra credit on VC %0d", group, rx_credit.vc));
      end

      // Responses and requests toward the global port, a packet only with credits for all its flits
      credit_stalled = 0;
      if (up && !remote_hold && sending == null) begin
        bit blocked[NumVcs][4];
        foreach (blocked[v, length])
        blocked[v][length] = (length == 0) || !cj_link_pkg::packet_allows(used, NumVcs, GlobalDepth, cap, v, length);
        foreach (out_queue[i]) begin
          int vc, length;
          vc = out_queue[i].vc();
          length = out_queue[i].flits.size();
          if (out_queue[i].due > now) continue;
          if (vc >= NumVcs || length > 3 || blocked[vc][length]) begin
            credit_stalled = 1;
            continue;
          end
          sending = out_queue[i];
          send_index = 0;
          out_queue.delete(i);
          used[vc] += length;
          credit_stalled = 0;
          break;
        end
      end
      if (up && sending != null) begin
        flit_t flit;
        flit = sending.flits[send_index];
        checker_in.observe(flit, cable_delay);
        if (flit.head) responses++;
        cable_flit.push_back(flit);
        cable_kind.push_back(flit.head ? sending.kind : PacketNormal);
        cable_due.push_back(now + cable_delay);
        send_index++;
        if (send_index == sending.flits.size()) sending = null;
      end

      // Cable toward the node
      busy = 0;
      rx_flit = '0;
      tx_credit = '0;
      if (probe) begin
        head_t head;
        head = source_head_for(make_node(own_group, 0, 0), 0, source_offset(0), '0);
        rx_flit = '{valid: 1'b1, head: 1'b1, tail: 1'b1, poison: 1'b0, vc: 3'd1, data: head};
        tx_credit = '{valid: 1'b1, vc: 3'd4};
        probe = 0;
        busy = 1;
      end else begin
        if (cable_flit.size() > 0 && cable_due[0] <= now) begin
          packet_e kind;
          rx_flit = cable_flit.pop_front();
          kind = cable_kind.pop_front();
          void'(cable_due.pop_front());
          busy = 1;
          if (!up) begin
            stale_flits++;
            if (rx_flit.head) begin
              lost_heads++;
              if (downs > 0)
                $display("link trace %0d: group %0d: %s lost on the cable", now, group,
                         packet_name(head_t'(rx_flit.data)));
            end
          end else begin
            flits_in++;
            if (rx_flit.head) count_head(head_t'(rx_flit.data), kind);
            if (rx_flit.head) begin
              arriving = length_of(rx_flit) == 3;
              rx_head = head_t'(rx_flit.data);
              rx_open = !rx_flit.tail;
            end else if (rx_flit.tail) begin
              arriving = 0;
              rx_open = 0;
            end
          end
        end
        if (credit_cable.size() > 0 && credit_cable_due[0] <= now) begin
          int vc;
          vc = credit_cable.pop_front();
          void'(credit_cable_due.pop_front());
          tx_credit = '{valid: 1'b1, vc: VcWidth'(vc)};
          busy = 1;
          if (up) out_used[vc]--;
        end
      end

      // Sleep handshake of the global port
      if (!up) begin
        sleep_ack = 0;
        ack_armed = 0;
        wake_armed = 0;
      end else if (!sleep_ack) begin
        if (!sleep_req) ack_armed = 0;
        else if (!ack_armed) begin
          ack_armed = 1;
          ack_due = now + pick(1, ack_delay_max);
        end else if (now >= ack_due) begin
          sleep_ack = 1;
          ack_armed = 0;
        end
      end else if (!sleep_req) begin
        if (!wake_armed) begin
          wake_armed = 1;
          ack_due = now + wake_delay(wake_max);
        end
        if (now >= ack_due) begin
          sleep_ack = 0;
          wake_armed = 0;
        end
      end

      if (!up && !busy && ready && cable_flit.size() == 0 && credit_cable.size() == 0 && now >= hold_until) up = 1;
    endfunction
  endclass

  // Cluster memory with random latency and out-of-order answers
  class group_mem_txn;
    bit write;
    axi_ax_t ax;
    logic [255:0] data[2];
    logic [31:0] strb[2];
    int w_count;
    longint ready_time;
    int r_sent;
    bit loaded;
    resp_e resp[2];
  endclass

  class group_memory;
    int router;
    int term;
    int memory;
    axi_resp_t rsp;
    group_mem_txn aw_queue[$];
    group_mem_txn reads[$];
    group_mem_txn writes[$];
    group_mem_txn r_current;
    group_mem_txn r_driven;
    bit id_busy[64];
    int outstanding;
    int ready_percent;
    int latency_max;
    int accesses;

    // Read data of different IDs interleaved beat by beat, as AXI4 allows
    bit interleave;
    int interleaved_beats;

    // Until this cycle no response is given and requests are taken only now and then
    longint hold_until;
    int hold_ready_percent;

    function new(int router, int term);
      this.router = router;
      this.term = term;
      memory = memory_index(make_node(own_group, router, term));
      ready_percent = 75;
      latency_max = 30;
      interleave = 0;
      interleaved_beats = 0;
      hold_until = 0;
      hold_ready_percent = 5;
      reset();
    endfunction

    function void reset();
      rsp = '0;
      aw_queue.delete();
      reads.delete();
      writes.delete();
      r_current = null;
      r_driven = null;
      outstanding = 0;
      for (int i = 0; i < 64; i++) id_busy[i] = 0;
    endfunction

    function bit held();
      return now < hold_until;
    endfunction

    function void check_address(axi_ax_t ax, bit write);
      node_id_t node;
      node = node_id_t'(ax.addr[47:32]);
      if (int'(node.group) != own_group || int'(node.router) != router || (int'(node.term) != term && node.term != LoopTerm))
        fail($sformatf("memory %0d.%0d: address %h names another node", router, term, ax.addr));
      if (ax.size != 3'd5 || ax.burst != BurstIncr || ax.lock || ax.region != 0 || ax.user != 0)
        fail($sformatf("memory %0d.%0d: size %0d burst %0d lock %0d", router, term, ax.size, ax.burst, ax.lock));
      if (write ? !((ax.len == 1 && ax.addr[5:0] == 0) || (ax.len == 0 && ax.addr[4:0] == 0))
                : !(ax.len == 1 && ax.addr[5:0] == 0))
        fail($sformatf("memory %0d.%0d: %s of %h len %0d is no line access", router, term, write ? "write" : "read",
                       ax.addr, ax.len));
      if (int'(ax.id) >= 64) fail($sformatf("memory %0d.%0d: AXI ID %0d", router, term, ax.id));
      else if (id_busy[ax.id]) fail($sformatf("memory %0d.%0d: AXI ID %0d reused", router, term, ax.id));
      else id_busy[ax.id] = 1;
      outstanding++;
      accesses++;
    endfunction

    function void load(group_mem_txn txn);
      logic [31:0] base;
      base = txn.ax.addr[31:0];
      for (int beat = 0; beat < 2; beat++) begin
        txn.resp[beat] = region_resp(base, beat);
        for (int lane = 0; lane < 32; lane++)
        txn.data[beat][8*lane+:8] = store.read_byte(memory, base + 32 * beat + lane);
      end
      txn.loaded = 1;
    endfunction

    function void step(axi_req_t req);
      if (req.aw_valid && rsp.aw_ready) begin
        group_mem_txn txn;
        txn = new();
        txn.write = 1;
        txn.ax = req.aw;
        check_address(req.aw, 1);
        foreach (writes[i])
        if (writes[i].ax.addr[47:6] == req.aw.addr[47:6])
          fail($sformatf("memory %0d.%0d: write to %h while an older one is outstanding", router, term, req.aw.addr));
        foreach (aw_queue[i])
        if (aw_queue[i].ax.addr[47:6] == req.aw.addr[47:6])
          fail($sformatf("memory %0d.%0d: write to %h while an older one is outstanding", router, term, req.aw.addr));
        aw_queue.push_back(txn);
      end
      if (req.w_valid && rsp.w_ready) begin
        group_mem_txn txn;
        txn = aw_queue[0];
        if (txn.w_count < 2) begin
          txn.data[txn.w_count] = req.w.data;
          txn.strb[txn.w_count] = req.w.strb;
        end
        txn.w_count++;
        if (req.w.last != (txn.w_count == int'(txn.ax.len) + 1))
          fail($sformatf("memory %0d.%0d: WLAST %0b on beat %0d", router, term, req.w.last, txn.w_count));
        if (req.w.last) begin
          int beats;
          logic [31:0] base;
          resp_e resp;
          void'(aw_queue.pop_front());
          beats = int'(txn.ax.len) + 1;
          base = txn.ax.addr[31:0];
          resp = RespOkay;
          for (int beat = 0; beat < beats; beat++)
          resp = worse(resp, region_resp(base, (beats == 2) ? beat : int'(base[5])));
          if (resp == RespOkay)
            for (int beat = 0; beat < beats; beat++)
            for (int lane = 0; lane < 32; lane++)
            if (txn.strb[beat][lane]) store.write_byte(memory, base + 32 * beat + lane, txn.data[beat][8*lane+:8]);
          txn.resp[0] = resp;
          txn.ready_time = now + pick(1, latency_max);
          writes.push_back(txn);
        end
      end
      if (req.ar_valid && rsp.ar_ready) begin
        group_mem_txn txn;
        txn = new();
        txn.ax = req.ar;
        check_address(req.ar, 0);
        txn.ready_time = now + pick(1, latency_max);
        reads.push_back(txn);
      end
      if (rsp.r_valid && req.r_ready) begin
        if (r_current != null && r_driven != r_current) interleaved_beats++;
        r_driven.r_sent++;
        if (r_driven.r_sent == 2) begin
          foreach (reads[i])
          if (reads[i] == r_driven) begin
            reads.delete(i);
            break;
          end
          id_busy[r_driven.ax.id] = 0;
          outstanding--;
          if (r_current == r_driven) r_current = null;
        end else if (r_current == null) r_current = r_driven;
      end
      if (rsp.b_valid && req.b_ready) begin
        foreach (writes[i])
        if (writes[i].ax.id == rsp.b.id) begin
          writes.delete(i);
          break;
        end
        id_busy[rsp.b.id] = 0;
        outstanding--;
      end

      rsp.aw_ready = chance(held() ? hold_ready_percent : ready_percent);
      rsp.w_ready = aw_queue.size() != 0 && chance(held() ? hold_ready_percent : ready_percent);
      rsp.ar_ready = chance(held() ? hold_ready_percent : ready_percent);

      // Read data, a burst's beats back to back unless interleaving
      if (!(rsp.r_valid && !req.r_ready)) begin
        group_mem_txn ready[$];
        rsp.r_valid = 0;
        r_driven = null;
        foreach (reads[i]) if (reads[i].ready_time <= now) ready.push_back(reads[i]);
        if (held()) r_driven = null;
        else if (r_current != null && !(interleave && chance(50))) r_driven = r_current;
        else if (ready.size() != 0 && chance(ready_percent)) r_driven = ready[pick(0, ready.size() - 1)];
        if (r_driven != null) begin
          if (!r_driven.loaded) load(r_driven);
          rsp.r_valid = 1;
          rsp.r.id = r_driven.ax.id;
          rsp.r.data = r_driven.data[r_driven.r_sent];
          rsp.r.resp = r_driven.resp[r_driven.r_sent];
          rsp.r.last = (r_driven.r_sent == 1);
          rsp.r.user = '0;
        end
      end

      if (!(rsp.b_valid && !req.b_ready)) begin
        group_mem_txn ready[$];
        rsp.b_valid = 0;
        foreach (writes[i]) if (writes[i].ready_time <= now) ready.push_back(writes[i]);
        if (!held() && ready.size() != 0 && chance(ready_percent)) begin
          group_mem_txn txn;
          txn = ready[pick(0, ready.size() - 1)];
          rsp.b_valid = 1;
          rsp.b.id = txn.ax.id;
          rsp.b.resp = txn.resp[0];
          rsp.b.user = '0;
        end
      end
    endfunction
  endclass

  // Traffic mixes of the cluster masters
  typedef enum int {
    TargetLocal,
    TargetRemote,
    TargetLoop,
    TargetOwnCluster,
    TargetDecerr
  } target_e;

  // Cluster master with random bursts, checked against the reference
  class group_master;
    int router;
    int term;
    int index;
    node_id_t node;
    axi_req_t req;
    ep_burst aw_pending[$];
    ep_burst ar_pending[$];
    ep_burst w_order[$];
    int w_beat;
    ep_burst read_out[256][$];
    ep_burst write_out[256][$];
    int read_beat[256];
    int in_flight;

    // Knobs
    int bursts_left;
    int write_percent;
    int weight[5];
    int num_ids;
    int max_len;
    int max_outstanding;
    int valid_percent;
    int ready_percent;
    int error_percent;
    int window;
    int hot_router;
    int hot_term;
    int fixed_group;
    bit full_lines;
    bit hold;
    int drop_percent;
    int late_percent;
    bit timeouts_allowed;

    // Only bursts caught by a link going down may time out. A burst is caught when it is outstanding as a
    // link goes down or is taken while one is down, and is then marked with epoch 1.
    bit caught_only;

    // Results
    int bursts_done;
    int beats_checked;
    int issued[5];
    int timeouts_seen;

    // Line latency from the AR or AW handshake to the last R beat or B, and cycles a request waits for ready
    longint issue_time[2][256][$];
    longint latency_sum;
    int latency_count;
    longint ready_waits;

    function new(int router, int term);
      this.router = router;
      this.term = term;
      index = router * TermsUsed + term;
      node = make_node(own_group, router, term);
      bursts_left = 0;
      write_percent = 50;
      weight = '{1, 0, 0, 0, 0};
      num_ids = 4;
      max_len = 7;
      max_outstanding = 16;
      valid_percent = 70;
      ready_percent = 70;
      error_percent = 0;
      window = 'h4000;
      hot_router = -1;
      fixed_group = -1;
      full_lines = 0;
      hold = 0;
      drop_percent = 0;
      late_percent = 0;
      timeouts_allowed = 0;
      caught_only = 0;
      timeouts_seen = 0;
      reset();
    endfunction

    function void reset();
      for (int id = 0; id < 256; id++) begin
        read_out[id].delete();
        write_out[id].delete();
        issue_time[0][id].delete();
        issue_time[1][id].delete();
        read_beat[id] = 0;
      end
      aw_pending.delete();
      ar_pending.delete();
      w_order.delete();
      w_beat = 0;
      in_flight = 0;
      req = '0;
    endfunction

    function void lost_bursts(ref ep_burst lost[$]);
      for (int id = 0; id < 256; id++) foreach (write_out[id][i]) lost.push_back(write_out[id][i]);
    endfunction

    function bit idle();
      return bursts_left == 0 && in_flight == 0 && aw_pending.size() == 0 && ar_pending.size() == 0;
    endfunction

    function target_e choose_target();
      int total, draw;
      total = 0;
      foreach (weight[i]) total += weight[i];
      draw = pick(0, total - 1);
      foreach (weight[i]) begin
        if (draw < weight[i]) return target_e'(i);
        draw -= weight[i];
      end
      return TargetLocal;
    endfunction

    function node_id_t choose_node(target_e kind, output int memory, output bit decerr);
      node_id_t target;
      decerr = 0;
      case (kind)
        TargetRemote: begin
          int group;
          group = (fixed_group >= 0) ? fixed_group : (own_group + pick(1, group_count - 1)) % group_count;
          target = make_node(group, pick(0, NumRouters - 1), pick(0, 7));
        end
        TargetLoop: target = make_node(own_group, router, 15);
        TargetOwnCluster: target = make_node(own_group, hot_router, hot_term);
        TargetDecerr: begin
          case (pick(0, 3))
            0: target = make_node(NumGroups + pick(0, 20), 0, 0);
            1: target = make_node(own_group, NumRouters + pick(0, 11), 0);
            2: target = make_node(pick(0, NumGroups - 1), pick(0, 3), pick(8, 14));
            default: target = make_node(own_group, (router + 1) % NumRouters, 15);
          endcase
          decerr = 1;
        end
        default: target = make_node(own_group, pick(0, NumRouters - 1), pick(0, TermsUsed - 1));
      endcase
      memory = memory_index((target.term == LoopTerm) ? node : target);
      return target;
    endfunction

    function ep_burst make_burst(bit write);
      ep_burst burst;
      target_e kind;
      node_id_t target;
      int memory, nbytes, beats;
      bit decerr;
      logic [31:0] offset;
      logic [3:0] region;

      burst = new();
      burst.master = index;
      burst.write = write;
      kind = choose_target();
      target = choose_node(kind, memory, decerr);
      burst.target = memory;
      burst.decerr = decerr;
      burst.ax = '0;
      burst.ax.id = AxiIdWidth'(index * 16 + pick(0, num_ids - 1));
      burst.ax.size = full_lines ? 3'd5 : 3'(pick(0, 5));
      nbytes = 1 << burst.ax.size;
      case (full_lines ? 1 : pick(0, 2))
        0: begin
          burst.ax.burst = BurstFixed;
          beats = pick(1, 4);
        end
        2: begin
          burst.ax.burst = BurstWrap;
          beats = 2 << pick(0, 3);
        end
        default: begin
          burst.ax.burst = BurstIncr;
          beats = pick(1, max_len + 1);
        end
      endcase
      if (full_lines) beats = 2 * pick(1, (max_len + 1) / 2);
      burst.ax.len = 8'(beats - 1);
      region = 4'h0;
      if (chance(error_percent)) region = (pick(0, 2) == 0) ? 4'hC : ((pick(0, 1) == 0) ? 4'hD : 4'hE);
      offset = {region, 28'(pick(0, window - 1))};

      // Remote groups lose some requests and answer others after the timeout
      if (kind == TargetRemote && chance(drop_percent + late_percent))
        offset[27:26] = chance(drop_percent * 100 / (drop_percent + late_percent)) ? 2'(ActDrop) : 2'(ActLate);
      if (burst.ax.burst == BurstWrap || full_lines) offset = offset & ~32'(nbytes - 1);
      if (full_lines) offset = offset & ~32'h3F;
      if (burst.ax.burst == BurstIncr) begin
        // Keep INCR bursts inside one 4 KB page
        longint last;
        last = longint'(offset & ~32'(nbytes - 1)) + longint'(nbytes) * beats - 1;
        if ((last >> 12) != (longint'(offset) >> 12)) offset = offset & ~32'hFFF;
      end
      burst.ax.addr = {target, offset};
      burst.ax.cache = 4'(pick(0, 15));
      burst.ax.prot = 3'(pick(0, 7));
      burst.ax.qos = 4'(pick(0, 15));
      burst.ax.lock = chance(5);
      burst.split();
      if (write) begin
        for (int i = 0; i < beats; i++) begin
          logic [AxiDataWidth-1:0] data;
          logic [AxiStrbWidth-1:0] strb;
          for (int w = 0; w < 8; w++) data[32*w+:32] = $urandom;
          strb = '0;
          for (int lane = 0; lane < 32; lane++)
          if (burst.is_active_lane(i, lane) && (full_lines || chance(85))) strb[lane] = 1'b1;
          burst.wdata.push_back(data);
          burst.wstrb.push_back(strb);
        end
        burst.fill_masks();
      end
      issued[kind]++;
      return burst;
    endfunction

    function void generate_bursts();
      while (bursts_left > 0 && in_flight + aw_pending.size() + ar_pending.size() < max_outstanding) begin
        bit write;
        write = chance(write_percent);
        if (write) aw_pending.push_back(make_burst(1));
        else ar_pending.push_back(make_burst(0));
        bursts_left--;
      end
    endfunction

    function bit remote_target(ep_burst burst);
      return int'(burst.ax.addr[47:40]) != own_group;
    endfunction

    function bit times_out(ep_burst burst, ep_line line);
      return !burst.decerr && remote_target(burst) && region_action(line.offset()) inside {ActDrop, ActLate};
    endfunction

    function resp_e line_resp(ep_burst burst, ep_line line);
      if (burst.decerr) return RespDecerr;
      if (times_out(burst, line)) return RespSlverr;
      return line.memory_resp(burst.write);
    endfunction

    // Expected counts and flits of a burst the port has taken
    function void count_burst(ep_burst burst);
      node_id_t target;
      if (burst.decerr) begin
        counts.decode_errors[router][term]++;
        return;
      end
      target = node_id_t'(burst.ax.addr[47:32]);
      counts.requests[router][term] += burst.lines.size();
      foreach (burst.lines[l]) begin
        int flits;
        flits = request_flits(burst.write, burst.lines[l].mask);
        if (times_out(burst, burst.lines[l])) counts.timeouts[router][term]++;
        counts.walk(router, term, node, target, flits);
        if (remote_target(burst)) continue;

        // A loopback response leaves from the issuing endpoint toward terminal 15 and turns round again
        if (target.term == LoopTerm) counts.walk(router, term, node, target, burst.write ? 1 : 3);
        else counts.walk(int'(target.router), int'(target.term), target, node, burst.write ? 1 : 3);
      end
    endfunction

    // One line per timeout in the link reset scenario, with where its request got to
    function void report_timeout(ep_burst burst, longint issued);
      ep_line line;
      string fate;
      if (!caught_only) return;
      line = burst.lines[0];
      if (!remote_target(burst)) fate = "target in our group";
      else if (line.delivered) fate = $sformatf("request reached its remote group in cycle %0d", line.delivered_time);
      else fate = "request never reached its remote group";
      $display("timeout: master %0d.%0d %s ID %0d line %h of %s, issued in cycle %0d, SLVERR in cycle %0d, %s", router,
               term, burst.write ? "write" : "read", burst.ax.id, line.line, node_name(node_id_t'(line.line[41:26])),
               issued, now, fate);
    endfunction

    // A line of our group answered SLVERR where the reference expects OKAY has timed out here, was dropped at
    // its target for its lifetime, and its three response flits are missing on every port of their path. The
    // counter checks report a counter that is off by exactly this trace together with that error.
    function void trace_slverr(ep_burst burst);
      node_id_t target;
      target = node_id_t'(burst.ax.addr[47:32]);
      if (remote_target(burst) || target.term == LoopTerm) return;
      slverr_trace.timeouts[router][term]++;
      slverr_trace.lifetime_drops[target.router][target.term]++;
      slverr_trace.walk(int'(target.router), int'(target.term), target, node, 3);
    endfunction

    function bit may_time_out(ep_burst burst);
      return timeouts_allowed && (!caught_only || burst.epoch == 1);
    endfunction

    function void mark_caught();
      for (int id = 0; id < 256; id++) begin
        foreach (read_out[id][i]) read_out[id][i].epoch = 1;
        foreach (write_out[id][i]) write_out[id][i].epoch = 1;
      end
    endfunction

    // Lines taken but not yet answered
    function int lines_out();
      int total;
      total = 0;
      for (int id = 0; id < 256; id++) begin
        foreach (read_out[id][i]) total += read_out[id][i].lines.size();
        foreach (write_out[id][i]) total += write_out[id][i].lines.size();
      end
      return total;
    endfunction

    function void check_read(axi_r_t r);
      ep_burst burst;
      int beat, id;
      ep_line line;
      resp_e expected;
      id = int'(r.id);
      if (read_out[id].size() == 0) begin
        fail($sformatf("master %0d: R beat with ID %0d and no read outstanding", index, id));
        return;
      end
      burst = read_out[id][0];
      beat = read_beat[id];
      line = burst.lines[burst.beat_line[beat]];
      expected = line_resp(burst, line);
      if (line.observed_resp < 0) begin
        line.observed_resp = int'(r.resp);
        if (may_time_out(burst) && r.resp == RespSlverr && expected == RespOkay) begin
          timeouts_seen++;
          report_timeout(burst, issue_time[0][id].size() > 0 ? issue_time[0][id][0] : -1);
        end else if (r.resp == RespSlverr && expected == RespOkay) trace_slverr(burst);
      end else if (line.observed_resp != int'(r.resp))
        fail($sformatf("master %0d: read %h ID %0d beat %0d resp %0d, earlier beats of its line had %0d", index,
                       burst.ax.addr, id, beat, r.resp, line.observed_resp));
      if (may_time_out(burst) && r.resp == RespSlverr && expected == RespOkay) expected = RespSlverr;
      if (r.resp == RespSlverr && expected == RespOkay)
        fail($sformatf("master %0d: read %h ID %0d beat %0d answered SLVERR where the reference expects OKAY", index,
                       burst.ax.addr, id, beat));
      else if (r.resp != expected)
        fail($sformatf("master %0d: read %h ID %0d beat %0d resp %0d, expected %0d", index, burst.ax.addr, id, beat,
                       r.resp, expected));
      if (r.last != (beat == burst.beats() - 1))
        fail($sformatf("master %0d: read %h ID %0d RLAST %0b on beat %0d of %0d", index, burst.ax.addr, id, r.last,
                       beat, burst.beats()));
      // The data of an error beat is not compared, because its response check has already failed
      if (expected == RespOkay && r.resp == RespOkay)
        for (int lane = 0; lane < 32; lane++) begin
          bit found;
          int byte_index;
          if (!burst.is_active_lane(beat, lane)) continue;
          byte_index = int'((burst.beat_addr[beat] & ~longint'(31)) % 64) + lane;
          found = 0;
          foreach (line.allowed[byte_index][v]) if (line.allowed[byte_index][v] === r.data[8*lane+:8]) found = 1;
          if (!found) begin
            fail($sformatf("master %0d: read %h ID %0d beat %0d lane %0d = %h, allowed %p", index, burst.ax.addr, id,
                           beat, lane, r.data[8*lane+:8], line.allowed[byte_index]));
            break;
          end
        end
      beats_checked++;
      pass_check();
      read_beat[id]++;
      if (read_beat[id] == burst.beats()) begin
        read_beat[id] = 0;
        void'(read_out[id].pop_front());
        if (issue_time[0][id].size() > 0) begin
          latency_sum += now - issue_time[0][id].pop_front();
          latency_count++;
        end
        memref.on_read_done(burst);
        in_flight--;
        bursts_done++;
      end
    endfunction

    function void check_write(axi_b_t b);
      ep_burst burst;
      resp_e expected;
      int id;
      id = int'(b.id);
      if (write_out[id].size() == 0) begin
        fail($sformatf("master %0d: B with ID %0d and no write outstanding", index, id));
        return;
      end
      burst = write_out[id][0];
      if (burst.w_beats_done != burst.beats())
        fail($sformatf("master %0d: B for %h before its last W beat", index, burst.ax.addr));
      expected = RespOkay;
      foreach (burst.lines[l]) expected = worse(expected, line_resp(burst, burst.lines[l]));
      foreach (burst.lines[l]) burst.lines[l].observed_resp = int'(b.resp);

      // With timeouts allowed every burst is one line, so SLVERR tells that line timed out
      if (may_time_out(burst) && b.resp == RespSlverr && expected == RespOkay) begin
        expected = RespSlverr;
        timeouts_seen++;
        report_timeout(burst, issue_time[1][id].size() > 0 ? issue_time[1][id][0] : -1);
      end
      if (b.resp != expected)
        fail($sformatf("master %0d: write %h ID %0d resp %0d, expected %0d", index, burst.ax.addr, id, b.resp,
                       expected));
      else pass_check();
      void'(write_out[id].pop_front());
      if (issue_time[1][id].size() > 0) begin
        latency_sum += now - issue_time[1][id].pop_front();
        latency_count++;
      end
      memref.on_write_done(burst);
      in_flight--;
      bursts_done++;
    endfunction

    function void step(axi_resp_t rsp);
      // Handshakes at this edge
      if (req.aw_valid && rsp.aw_ready) begin
        ep_burst burst;
        burst = aw_pending.pop_front();
        burst.epoch = (links_down != 0) ? 1 : 0;
        memref.on_write_issue(burst);
        count_burst(burst);
        if (!burst.decerr && remote_target(burst)) remote_expect.add(burst);
        write_out[burst.ax.id].push_back(burst);
        issue_time[1][burst.ax.id].push_back(now);
        w_order.push_back(burst);
        in_flight++;
      end
      if (req.w_valid && rsp.w_ready) begin
        ep_burst burst;
        burst = w_order[0];
        burst.w_beats_done++;
        if (burst.w_beats_done == burst.beats()) void'(w_order.pop_front());
      end
      if (req.ar_valid && rsp.ar_ready) begin
        ep_burst burst;
        burst = ar_pending.pop_front();
        burst.epoch = (links_down != 0) ? 1 : 0;
        memref.on_read_issue(burst);
        count_burst(burst);
        if (!burst.decerr && remote_target(burst)) remote_expect.add(burst);
        read_out[burst.ax.id].push_back(burst);
        issue_time[0][burst.ax.id].push_back(now);
        in_flight++;
      end
      if ((req.ar_valid && !rsp.ar_ready) || (req.aw_valid && !rsp.aw_ready)) ready_waits++;
      if (rsp.r_valid && req.r_ready) check_read(rsp.r);
      if (rsp.b_valid && req.b_ready) check_write(rsp.b);

      generate_bursts();

      // Requests hold until taken
      if (!(req.aw_valid && !rsp.aw_ready)) begin
        req.aw_valid = !hold && aw_pending.size() > 0 && chance(valid_percent);
        if (req.aw_valid) req.aw = aw_pending[0].ax;
      end
      if (!(req.ar_valid && !rsp.ar_ready)) begin
        req.ar_valid = !hold && ar_pending.size() > 0 && chance(valid_percent);
        if (req.ar_valid) req.ar = ar_pending[0].ax;
      end
      if (!(req.w_valid && !rsp.w_ready)) begin
        req.w_valid = w_order.size() > 0 && chance(valid_percent);
        if (req.w_valid) begin
          ep_burst burst;
          int beat;
          burst = w_order[0];
          beat = burst.w_beats_done;
          req.w.data = burst.wdata[beat];
          req.w.strb = burst.wstrb[beat];
          req.w.last = beat == burst.beats() - 1;
          req.w.user = '0;
        end
      end
      req.r_ready = chance(ready_percent);
      req.b_ready = chance(ready_percent);
    endfunction
  endclass

  // APB accesses queued by the scenarios, one at a time
  class group_apb_op;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    int expect_error;
    logic [31:0] read_data;
    bit error;
    bit done;
    int wait_states;
  endclass

  class group_apb;
    int router;
    apb_req_t req;
    group_apb_op queue[$];
    group_apb_op current;
    group_apb_op finished;

    // The access started in the first cycle after reset may take one wait state more
    bit first_after_reset;
    int wait_limit;

    function new(int router);
      this.router = router;
      reset();
    endfunction

    function void reset();
      req = '0;
      current = null;
      queue.delete();
      first_after_reset = 0;
    endfunction

    function group_apb_op push(bit write, logic [11:0] addr, logic [31:0] data, int expect_error);
      group_apb_op op;
      op = new();
      op.write = write;
      op.addr = addr;
      op.data = data;
      op.expect_error = expect_error;
      queue.push_back(op);
      return op;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void step(apb_resp_t rsp);
      finished = null;
      if (current != null && req.penable && !rsp.pready) begin
        current.wait_states++;
        if (current.wait_states == wait_limit + 1)
          fail($sformatf("router %0d: APB %s %h takes more than %0d wait states", router,
                         current.write ? "write" : "read", current.addr, wait_limit));
      end
      if (current != null && req.penable && rsp.pready) begin
        finished = current;
        current.error = rsp.pslverr;
        current.read_data = rsp.prdata;
        current.done = 1;
        if (current.expect_error >= 0 && current.error != current.expect_error[0])
          fail($sformatf("router %0d: APB %s %h PSLVERR %0b, expected %0d", router, current.write ? "write" : "read",
                         current.addr, current.error, current.expect_error));
        else if (current.expect_error >= 0) pass_check();
        current = null;
        req = '0;
        return;
      end
      if (current != null) begin
        req.penable = 1;
        return;
      end
      if (queue.size() > 0) begin
        current = queue.pop_front();
        wait_limit = first_after_reset ? 3 : 2;
        first_after_reset = 0;
        req.psel = 1;
        req.penable = 0;
        req.pwrite = current.write;
        req.paddr = current.addr;
        req.pwdata = current.data;
        req.pstrb = 4'hF;
        req.pprot = '0;
      end
    endfunction
  endclass

endpackage
