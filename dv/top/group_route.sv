// Routing rules, Valiant transit and link power checks of the group test
package group_route_pkg;
  import cj_pkg::*;
  import group_pkg::*;
  import ep_ref_pkg::init_byte;
  import ep_ref_pkg::region_resp;

  // Incarnation field that marks packets made by the remote traffic below
  localparam logic [IncarnationWidth-1:0] Marker = 8'hC3;
  localparam int PowerPorts[5] = '{8, 9, 10, 23, 24};

  function automatic bit is_global(int port);
    return port == FirstGlobal || port == FirstGlobal + 1;
  endfunction

  function automatic bit link_used(int router, int port);
    if (port >= FirstLocal && port < FirstLocal + NumRouters - 1) return 1;
    return is_global(port) && link_of(router, port) < group_count - 1;
  endfunction

  function automatic int neighbour(int router, int port);
    int far;
    far = port - FirstLocal;
    return (far >= router) ? far + 1 : far;
  endfunction

  function automatic int class_of(head_t head);
    return int'(head.kind[1]);
  endfunction

  function automatic longint route_key(head_t head);
    return (longint'(head.src) << 42) | (longint'(head.dst) << 26) | (longint'(head.kind) << 24) |
        longint'(head.tag);
  endfunction

  function automatic bit intermediate_ok(head_t head);
    int middle;
    middle = int'(head.route.intermediate);
    return group_count >= 3 && middle < group_count && middle != int'(head.src.group) &&
        middle != int'(head.dst.group);
  endfunction

  // Port at router (group, router) by the route computation rules, or -1 for a drop
  function automatic int route_port(int group, int router, head_t head);
    int target, link, owner;
    bit nonminimal;
    if (int'(head.dst.group) >= group_count || int'(head.dst.router) >= NumRouters) return -1;
    if (head.dst.term > 7 && head.dst.term != LoopTerm) return -1;
    nonminimal = head.route.nonminimal && int'(head.route.intermediate) != group;
    if (int'(head.dst.group) == group) begin
      if (int'(head.dst.router) == router) return (head.dst.term == LoopTerm) ? 31 : int'(head.dst.term);
      return local_port(router, int'(head.dst.router));
    end
    target = nonminimal ? int'(head.route.intermediate) : int'(head.dst.group);
    link = link_toward(group, target);
    owner = owner_router(link);
    return (owner == router) ? owner_port(link) : local_port(router, owner);
  endfunction

  // Sleep handshake of one transmit direction, seen at the pins
  class route_power_port;
    int router;
    int port;
    bit request;
    bit acknowledge;
    int run;
    longint sleep_cycles;
    int wakes;
    int cancels;
    int sleeps;
    longint wake_due;
    bit wake_pending;
    longint rise_time;
    longint wake_start;
    int wakes_timed;
    int wake_shortest;
    int wake_longest;

    function new(int router, int port);
      this.router = router;
      this.port = port;
      reset();
    endfunction

    function void reset();
      request = 0;
      acknowledge = 0;
      run = 0;
      sleep_cycles = 0;
      wakes = 0;
      cancels = 0;
      sleeps = 0;
      wake_pending = 0;
      rise_time = -1;
      clear_wake_times();
    endfunction

    function void clear_wake_times();
      wakes_timed = 0;
      wake_shortest = 1 << 30;
      wake_longest = 0;
    endfunction

    function void step(bit req, bit ack, int wake_latency);
      string where;
      where = $sformatf("port %0d.%0d", router, port);
      if (req && !request && acknowledge) fail($sformatf("%s: sleep request rose again before acknowledge fell", where));
      if (ack && !acknowledge && !request) fail($sformatf("%s: link model raised acknowledge without request", where));
      if (ack && !acknowledge) sleeps++;
      if (req && !request) rise_time = now;
      if (!req && request) begin
        if (ack) begin
          wakes++;
          wake_pending = 1;
          wake_due = now + wake_latency;
          wake_start = now;
        end else cancels++;
      end
      if (!ack && !request && !req && acknowledge && !wake_pending)
        fail($sformatf("%s: acknowledge fell with request low and no wake", where));
      if (ack) run++;
      if (!ack && acknowledge) begin
        sleep_cycles += run;
        run = 0;
        if (wake_pending) begin
          wakes_timed++;
          if (now - wake_start < wake_shortest) wake_shortest = int'(now - wake_start);
          if (now - wake_start > wake_longest) wake_longest = int'(now - wake_start);
        end
        wake_pending = 0;
      end
      if (ack && wake_pending && now >= wake_due)
        fail($sformatf("%s: link model held acknowledge past the wake latency", where));
      request = req;
      acknowledge = ack;
    endfunction

    function bit asleep();
      return request || acknowledge;
    endfunction
  endclass

  // Packet as it crosses the group
  class route_path;
    int vc;
    int router;
    int lookahead;
    bit entered_local;
    bit marked;
    bit from_terminal;
    longint enter_time;
    int wake_phase[32];
    int local_hops[NumVcs];
  endclass

  // Routing rules on every head seen at a link port of the four routers
  class route_checker;
    int mode[2];
    int wake_latency;
    route_path paths[longint];
    route_power_port power[NumRouters][32];

    // Results
    int heads;
    int decisions[NumRouters];
    int nonminimal[NumRouters];
    int diverted[NumRouters];
    int kept[NumRouters];
    int marked_seen;
    int arrivals_second_hop;
    int transit_out;
    int wake_hops;
    int wake_worst;
    int wake_excess_worst;
    int late_wake_hops;
    int late_wake_worst;
    int late_wake_phases[4];
    longint marked_entry;
    int hop_latency[$];
    int hop_router[$];
    bit hop_diverted[$];
    bit record_hops;
    bit check_wake_bound;

    function new();
      mode = '{0, 0};
      wake_latency = 64;
      for (int r = 0; r < NumRouters; r++) foreach (PowerPorts[i]) power[r][PowerPorts[i]] = new(r, PowerPorts[i]);
      reset();
    endfunction

    function void reset();
      paths.delete();
      for (int r = 0; r < NumRouters; r++) foreach (PowerPorts[i]) power[r][PowerPorts[i]].reset();
    endfunction

    function void clear_counts();
      for (int r = 0; r < NumRouters; r++) begin
        decisions[r] = 0;
        nonminimal[r] = 0;
        diverted[r] = 0;
        kept[r] = 0;
      end
      marked_seen = 0;
      arrivals_second_hop = 0;
      transit_out = 0;
    endfunction

    function string describe(head_t head);
      return $sformatf("kind %0d %s->%s nm %0b mid %0d prog %0b", head.kind, node_name(head.src), node_name(head.dst),
                       head.route.nonminimal, head.route.intermediate, head.route.progressive);
    endfunction

    // Next router behind a link port
    function void far_end(int router, int port, output int group, output int next);
      if (is_global(port)) begin
        int link;
        link = link_of(router, port);
        group = far_group(own_group, link);
        next = owner_router(group_count - 2 - link);
      end else begin
        group = own_group;
        next = neighbour(router, port);
      end
    endfunction

    function void check_lookahead(string where, int group, int router, head_t head);
      int expected;
      expected = route_port(group, router, head);
      if (expected < 0) fail($sformatf("%s: head is dropped at (%0d,%0d): %s", where, group, router, describe(head)));
      else if (int'(head.lookahead) != expected)
        fail($sformatf("%s: lookahead %0d, expected %0d at (%0d,%0d): %s", where, head.lookahead, expected, group,
                       router, describe(head)));
      else pass_check();
      if (head.route.nonminimal && !intermediate_ok(head))
        fail($sformatf("%s: nonminimal with intermediate %0d: %s", where, head.route.intermediate, describe(head)));
    endfunction

    // Head on the receive pins of router r, port p
    function void enter(int router, int port, int vc, head_t head);
      route_path path;
      longint key;
      int base;
      string where;
      where = $sformatf("into %0d.%0d", router, port);
      key = route_key(head);
      base = 3 * class_of(head);
      heads++;
      check_lookahead(where, own_group, router, head);
      if (is_global(port)) begin
        path = new();
        if (vc == base + 2) begin
          arrivals_second_hop++;
          if (!intermediate_ok(head) || int'(head.dst.group) != own_group)
            fail($sformatf("%s: second global hop on VC %0d without a legal intermediate: %s", where, vc,
                           describe(head)));
        end else if (vc != base + 1) fail($sformatf("%s: VC %0d from a global link: %s", where, vc, describe(head)));
        if (int'(head.dst.group) != own_group && int'(head.route.intermediate) != own_group)
          fail($sformatf("%s: packet for another group that is not in transit here: %s", where, describe(head)));
        paths[key] = path;
      end else begin
        if (!paths.exists(key)) begin
          fail($sformatf("%s: head not seen leaving its last router: %s", where, describe(head)));
          path = new();
          paths[key] = path;
        end
        path = paths[key];
        if (path.vc != vc) fail($sformatf("%s: VC changed from %0d to %0d on a local link", where, path.vc, vc));
      end
      path.vc = vc;
      path.router = router;
      path.lookahead = int'(head.lookahead);
      path.entered_local = !is_global(port);
      path.marked = head.route.progressive;
      path.from_terminal = 0;
      path.enter_time = now;
      foreach (PowerPorts[i]) begin
        route_power_port out;
        out = power[router][PowerPorts[i]];
        path.wake_phase[PowerPorts[i]] = out.acknowledge ? 2 : (out.request ? 1 : 0);
      end
      if (path.marked) begin
        marked_seen++;
        marked_entry = now;
      end

      // A head for this router's own terminals leaves the links here
      if (int'(head.dst.group) == own_group && int'(head.dst.router) == router) paths.delete(key);
    endfunction

    // Source decision of router r's endpoints, seen on the first link
    function void source_decision(string where, int router, int port, int vc, head_t head);
      int base, minimal_port, class_mode;
      bit eligible, chose_nonminimal;
      base = 3 * class_of(head);
      class_mode = mode[class_of(head)];
      eligible = head.src.group != head.dst.group && group_count >= 3;
      if (vc != base + (is_global(port) ? 1 : 0))
        fail($sformatf("%s: VC %0d on the first link: %s", where, vc, describe(head)));
      begin
        head_t plain;
        plain = head;
        plain.route = '0;
        minimal_port = route_port(own_group, router, plain);
      end
      chose_nonminimal = head.route.nonminimal || port != minimal_port;
      decisions[router]++;
      if (head.route.progressive && is_global(port))
        fail($sformatf("%s: mark left on a global port: %s", where, describe(head)));
      if (chose_nonminimal) begin
        head_t routed;
        int group, next;
        nonminimal[router]++;
        routed = head;
        routed.route.nonminimal = 1;
        far_end(router, port, group, next);
        if (head.route.nonminimal != (group != int'(head.route.intermediate)))
          fail($sformatf("%s: nonminimal %0b toward group %0d: %s", where, head.route.nonminimal, group,
                         describe(head)));
        if (!eligible || !intermediate_ok(head))
          fail($sformatf("%s: nonminimal source decision with intermediate %0d: %s", where, head.route.intermediate,
                         describe(head)));
        else if (port != route_port(own_group, router, routed))
          fail($sformatf("%s: left on port %0d, the way to intermediate %0d is %0d: %s", where, port,
                         head.route.intermediate, route_port(own_group, router, routed), describe(head)));
        else pass_check();
        if (class_mode == ModeMinimal) fail($sformatf("%s: nonminimal decision in minimal mode: %s", where, describe(head)));
        if (head.route.progressive) fail($sformatf("%s: nonminimal packet marked progressive: %s", where, describe(head)));
      end else begin
        if (class_mode == ModeValiant && eligible)
          fail($sformatf("%s: minimal decision in Valiant mode: %s", where, describe(head)));
        else pass_check();
        if (head.route.intermediate != 0)
          fail($sformatf("%s: minimal decision with intermediate %0d: %s", where, head.route.intermediate,
                         describe(head)));
        if (head.route.progressive && (class_mode != ModeProgressive || !eligible))
          fail($sformatf("%s: marked progressive in mode %0d: %s", where, class_mode, describe(head)));
        if (!head.route.progressive && class_mode == ModeProgressive && eligible && !is_global(port))
          fail($sformatf("%s: minimal packet not marked in progressive mode: %s", where, describe(head)));
      end
    endfunction

    // Head on the transmit pins of router r, port p
    function void leave(int router, int port, int vc, head_t head);
      route_path path;
      longint key;
      int base, group, next;
      string where;
      where = $sformatf("out of %0d.%0d", router, port);
      key = route_key(head);
      base = 3 * class_of(head);
      heads++;
      if (vc > base + 2) fail($sformatf("%s: VC %0d beyond two global hops: %s", where, vc, describe(head)));
      if (!paths.exists(key)) begin
        if (int'(head.src.group) != own_group || int'(head.src.router) != router) begin
          fail($sformatf("%s: head that never entered this router: %s", where, describe(head)));
          return;
        end
        source_decision(where, router, port, vc, head);
        path = new();
        path.from_terminal = 1;
        path.router = router;
        paths[key] = path;
      end else begin
        path = paths[key];
        if (path.router != router) fail($sformatf("%s: head last entered router %0d: %s", where, path.router, describe(head)));
        if (vc != path.vc + (is_global(port) ? 1 : 0))
          fail($sformatf("%s: VC %0d after %0d: %s", where, vc, path.vc, describe(head)));
        if (path.entered_local && path.marked) begin
          int far;
          if (head.route.progressive) fail($sformatf("%s: mark not cleared at re-evaluation: %s", where, describe(head)));
          if (port == path.lookahead) begin
            kept[router]++;
            if (head.route.nonminimal) fail($sformatf("%s: kept minimal but nonminimal set: %s", where, describe(head)));
          end else if (is_global(port)) begin
            far = far_group(own_group, link_of(router, port));
            diverted[router]++;
            if (far == int'(head.src.group) || far == int'(head.dst.group) || int'(head.route.intermediate) != far ||
                head.route.nonminimal)
              fail($sformatf("%s: progressive diversion to group %0d: %s", where, far, describe(head)));
            else pass_check();
          end else fail($sformatf("%s: progressive packet left on local port %0d, lookahead %0d: %s", where, port,
                                  path.lookahead, describe(head)));
          if (record_hops) begin
            hop_latency.push_back(int'(now - path.enter_time) + 1);
            hop_router.push_back(router);
            hop_diverted.push_back(port != path.lookahead);
          end
        end else if (port != path.lookahead)
          fail($sformatf("%s: left on port %0d against lookahead %0d: %s", where, port, path.lookahead, describe(head)));
        else pass_check();
        if (head.route.progressive) fail($sformatf("%s: mark not cleared by a transit router: %s", where, describe(head)));

        // Wake bound from the receive pins. Phase 3 is a request that rose in the cycle after the head arrived.
        begin
          int phase;
          bit late;
          phase = path.wake_phase[port];
          if (phase == 0 && power[router][port].rise_time == path.enter_time + 1) phase = 3;
          late = path.entered_local && path.marked;
          if (phase != 0) begin
            int latency, bound;
            latency = int'(now - path.enter_time) + 1;
            bound = (7 + wake_latency > 9 + int'(late)) ? 7 + wake_latency : 9 + int'(late);
            wake_hops++;
            if (latency > wake_worst) wake_worst = latency;
            if (latency - wake_latency > wake_excess_worst) wake_excess_worst = latency - wake_latency;
            if (late) begin
              late_wake_hops++;
              late_wake_phases[phase]++;
              if (latency > late_wake_worst) late_wake_worst = latency;
            end
            if (latency > bound && check_wake_bound)
              fail($sformatf("%s: head for a sleeping port (phase %0d) left in cycle %0d, bound %0d: %s", where, phase,
                             latency, bound, describe(head)));
            else if (check_wake_bound) pass_check();
          end
        end
      end

      // One local hop per VC level
      if (!is_global(port)) begin
        path.local_hops[vc]++;
        if (path.local_hops[vc] > 1)
          fail($sformatf("%s: second local hop on VC %0d: %s", where, vc, describe(head)));
      end
      path.vc = vc;

      far_end(router, port, group, next);
      check_lookahead(where, group, next, head);
      if (group == int'(head.route.intermediate) && head.route.nonminimal && group != own_group)
        fail($sformatf("%s: nonminimal still set on the way into intermediate group %0d: %s", where, group,
                       describe(head)));
      if (is_global(port)) begin
        if (int'(head.dst.group) != group && int'(head.route.intermediate) != group)
          fail($sformatf("%s: sent to group %0d, neither its destination nor its intermediate: %s", where, group,
                         describe(head)));
        if (int'(head.src.group) != own_group) transit_out++;
        paths.delete(key);
      end
    endfunction

    function void step_power(int router, int port, bit req, bit ack);
      if (power[router][port] != null) power[router][port].step(req, ack, wake_latency);
    endfunction

    function int total_wakes();
      int total;
      total = 0;
      for (int r = 0; r < NumRouters; r++) foreach (PowerPorts[i]) total += power[r][PowerPorts[i]].wakes;
      return total;
    endfunction
  endclass

  // Packet between remote groups. Packets that never enter our group carry no flits, only a length.
  class fabric_packet;
    int source;
    int target;
    int middle;
    int msg_class;
    int length;
    bit answered;
    bit decided;
    bit own_request;
    longint due;
    flit_t flits[$];
  endclass

  // Global link between two remote groups, one flit per cycle after a fixed delay
  class fabric_link;
    fabric_packet queue[$];
    fabric_packet serving;
    longint serve_end;
    fabric_packet flight[$];
    longint arrival[$];
    int queued[2];

    function void add(fabric_packet packet);
      queue.push_back(packet);
      queued[packet.msg_class] += packet.length;
    endfunction

    function int estimate(int msg_class);
      return queued[msg_class];
    endfunction

    function bit empty();
      return queue.size() == 0 && serving == null && flight.size() == 0;
    endfunction
  endclass

  // Remote groups: the links between them, the routes they choose, Valiant transit and the traffic they make
  // for and through our group
  class route_transit extends group_transit;
    group_remote remotes[$];
    route_checker rules;
    fabric_link fabric[NumGroups][NumGroups];
    fabric_packet waiting[$];
    int fabric_delay;
    int threshold;
    bit adaptive;
    bit answering;
    int forwarded;
    int moved;
    int background_sent;
    int background_through;
    int decided_nonminimal[2];
    int decided_total[2];

    // Sources stop making requests at these limits, as their tracking tables would
    int background_limit;
    int request_limit;
    int background_out[NumGroups];
    int requests_out[NumGroups];
    int background_skipped;

    // Traffic made here
    int next_tag;
    head_t pending[longint];
    logic [7:0] pending_data[longint][64];
    int pending_memory[longint];
    int pending_line[longint];
    bit line_busy[longint];
    logic [7:0] shadow[longint][64];
    int requests_sent;
    int responses_checked;
    int transit_sent;
    int transit_seen;
    int transit_waiting[longint];
    bit transit_answer[longint];

    function new();
      next_tag = 0;
      fabric_delay = 20;
      threshold = 0;
      adaptive = 0;
      background_limit = 1024;
      request_limit = 256;
      background_skipped = 0;
      foreach (background_out[g]) begin
        background_out[g] = 0;
        requests_out[g] = 0;
      end
      foreach (fabric[a, b]) begin
        fabric[a][b] = new();
        fabric[a][b].queued = '{0, 0};
      end
    endfunction

    function group_remote remote_of(int group);
      foreach (remotes[i]) if (remotes[i].group == group && remotes[i].link < group_count - 1) return remotes[i];
      return null;
    endfunction

    function int random_middle(int avoid_a, int avoid_b);
      int middle;
      if (group_count < 3) return -1;
      do middle = pick(0, group_count - 1); while (middle == avoid_a || middle == avoid_b);
      return middle;
    endfunction

    function void reset();
      waiting.delete();
      foreach (fabric[a, b]) begin
        fabric[a][b] = new();
        fabric[a][b].queued = '{0, 0};
      end
      pending.delete();
      pending_data.delete();
      pending_memory.delete();
      pending_line.delete();
      line_busy.delete();
      transit_waiting.delete();
      transit_answer.delete();
      foreach (background_out[g]) begin
        background_out[g] = 0;
        requests_out[g] = 0;
      end
    endfunction

    // Flits of one class queued on a remote group's link toward another group, ours included
    function int estimate(int from, int to, int msg_class);
      group_remote via;
      if (to == own_group) begin
        via = remote_of(from);
        return (via == null) ? 0 : via.backlog(msg_class);
      end
      return fabric[from][to].estimate(msg_class);
    endfunction

    // Source decision of a remote group by the routing mode under test, on its own link queues. A remote
    // group has no second router, so progressive mode decides as UGAL-L does at the source.
    function int choose_middle(int source, int target, int msg_class);
      int middle;
      if (!adaptive || group_count < 3 || source == target) return -1;
      if (rules.mode[msg_class] == ModeMinimal) return -1;
      middle = random_middle(source, target);
      decided_total[msg_class]++;
      if (rules.mode[msg_class] != ModeValiant &&
          3 * estimate(source, target, msg_class) <= 5 * estimate(source, middle, msg_class) + threshold)
        return -1;
      decided_nonminimal[msg_class]++;
      return middle;
    endfunction

    function void route_in(ref flit_t flits[$], input group_remote via, int vc, int middle);
      head_t head;
      head = head_t'(flits[0].data);
      head.route = '0;
      if (middle >= 0) head.route.intermediate = GroupWidth'(middle);
      head.lookahead = PortWidth'(route_port(own_group, via.router, head));
      flits[0].data = head;
      foreach (flits[i]) flits[i].vc = VcWidth'(vc);
    endfunction

    function fabric_packet carry(int source, int target, int msg_class, int length, flit_t flits[$], longint due);
      fabric_packet packet;
      packet = new();
      packet.source = source;
      packet.target = target;
      packet.middle = -1;
      packet.msg_class = msg_class;
      packet.length = length;
      packet.flits = flits;
      packet.due = due;
      return packet;
    endfunction

    // Packet of one remote group toward another one, with no flits unless it crosses our group. A request
    // is answered by its target group, and its response ends the request at its source.
    function void background(int source, int target, int msg_class, int length, bit answered);
      fabric_packet packet;
      flit_t none[$];
      if (answered && background_out[source] >= background_limit) begin
        background_skipped++;
        return;
      end
      if (answered) background_out[source]++;
      packet = carry(source, target, msg_class, length, none, now);
      packet.answered = answered;
      waiting.push_back(packet);
      background_sent++;
    endfunction

    // First hop of a packet whose source has decided its route
    function void launch(fabric_packet packet);
      int first;
      if (!packet.decided) begin
        packet.middle = choose_middle(packet.source, packet.target, packet.msg_class);
        packet.decided = 1;
      end
      first = (packet.middle >= 0) ? packet.middle : packet.target;
      if (packet.middle == own_group && packet.flits.size() == 0) begin
        longint key;
        key = through_us_packet(packet.source, packet.target, packet.msg_class, packet.length);
        if (key >= 0) transit_answer[key] = packet.answered;
        background_through++;
      end else if (first == own_group) begin
        group_remote via;
        via = remote_of(packet.source);
        route_in(packet.flits, via, 3 * packet.msg_class + 1, packet.middle);
        via.push(packet.flits, PacketNormal, now);
      end else fabric[packet.source][first].add(packet);
    endfunction

    // Packet arriving over the fabric at group here
    function void arrive(int here, fabric_packet packet);
      if (here != packet.target) begin
        if (packet.target == own_group) begin
          group_remote via;
          via = remote_of(here);
          route_in(packet.flits, via, 3 * packet.msg_class + 2, here);
          via.push(packet.flits, PacketNormal, now);
          moved++;
        end else fabric[here][packet.target].add(packet);
        return;
      end
      if (packet.flits.size() > 0) begin
        group_remote at;
        at = remote_of(here);
        if (at != null) at.answer(packet.flits);
      end else if (packet.answered) background(here, packet.source, 1, (packet.length == 1) ? 3 : 1, 0);
      else if (background_out[here] > 0) background_out[here]--;
    endfunction

    function bit take(group_remote at, flit_t flits[$]);
      head_t head;
      int base;
      head = head_t'(flits[0].data);
      base = 3 * class_of(head);

      // Transit through a remote intermediate
      if (int'(head.dst.group) != at.group) begin
        fabric_packet packet;
        flit_t moved_flits[$];
        if (int'(head.route.intermediate) != at.group || !intermediate_ok(head))
          fail($sformatf("remote group %0d: packet for group %0d with intermediate %0d: %s", at.group, head.dst.group,
                         head.route.intermediate, rules.describe(head)));
        if (int'(flits[0].vc) != base + 1)
          fail($sformatf("remote group %0d: transit packet on VC %0d", at.group, flits[0].vc));
        if (remote_of(int'(head.dst.group)) == null) begin
          fail($sformatf("remote group %0d: no remote group %0d to forward to", at.group, head.dst.group));
          return 1;
        end
        moved_flits = flits;
        foreach (moved_flits[i]) moved_flits[i].vc = VcWidth'(base + 2);
        packet = carry(own_group, int'(head.dst.group), class_of(head), flits.size(), moved_flits, now);
        packet.middle = at.group;
        packet.decided = 1;
        fabric[at.group][int'(head.dst.group)].add(packet);
        forwarded++;
        return 1;
      end

      // Packets made here
      if (head.tag.incarnation == Marker) begin
        take_own(at, flits);
        return 1;
      end

      // Requests from our clusters, answered as usual, the response routed by the mode under test
      if (answering || head.kind[1] || !adaptive) return 0;
      begin
        int queued;
        group_packet reply;
        fabric_packet packet;
        queued = at.out_queue.size();
        answering = 1;
        at.answer(flits);
        answering = 0;
        if (at.out_queue.size() == queued) return 1;
        reply = at.out_queue.pop_back();
        packet = carry(at.group, own_group, 1, reply.flits.size(), reply.flits, reply.due);
        waiting.push_back(packet);
      end
      return 1;
    endfunction

    function void step();
      fabric_packet due_now[$];

      // Source decisions once a packet is ready to leave
      for (int i = 0; i < waiting.size(); i++)
      if (waiting[i].due <= now) begin
        due_now.push_back(waiting[i]);
        waiting.delete(i);
        i--;
      end
      foreach (due_now[i]) launch(due_now[i]);

      // Links between remote groups
      for (int a = 0; a < group_count; a++)
      for (int b = 0; b < group_count; b++) begin
        fabric_link link;
        if (a == b || a == own_group || b == own_group) continue;
        link = fabric[a][b];
        if (link.serving != null && now >= link.serve_end) begin
          link.queued[link.serving.msg_class] -= link.serving.length;
          link.flight.push_back(link.serving);
          link.arrival.push_back(now + fabric_delay);
          link.serving = null;
        end
        if (link.serving == null && link.queue.size() > 0) begin
          link.serving = link.queue.pop_front();
          link.serve_end = now + link.serving.length;
        end
        while (link.arrival.size() > 0 && link.arrival[0] <= now) begin
          void'(link.arrival.pop_front());
          arrive(b, link.flight.pop_front());
        end
      end
    endfunction

    function int fabric_packets();
      int total;
      total = waiting.size();
      foreach (fabric[a, b]) total += fabric[a][b].queue.size() + fabric[a][b].flight.size() +
          ((fabric[a][b].serving != null) ? 1 : 0);
      return total;
    endfunction

    function tag_t next_marker();
      tag_t tag;
      tag.index = TagIndexWidth'(next_tag % 512);
      tag.generation = TagGenWidth'(next_tag / 512);
      tag.incarnation = Marker;
      next_tag++;
      return tag;
    endfunction

    function logic [31:0] region(int group, int line);
      return 32'h0200_0000 + 32'(group) * 32'h1_0000 + 32'(line) * 64;
    endfunction

    // Request from a remote terminal to one of our clusters, minimal or through an intermediate. A middle
    // of -2 leaves the choice to the source decision.
    function bit request(int source, node_id_t target, int middle);
      head_t head;
      flit_t flits[$];
      flit_t flit;
      int memory, line;
      longint line_key, key;
      bit write;
      logic [31:0] offset;
      logic [7:0] data[64];
      fabric_packet packet;
      memory = memory_index(target);
      line = pick(0, 255);
      line_key = (longint'(memory) << 16) | longint'(source * 256 + line);
      if (line_busy.exists(line_key) || remote_of(source) == null || requests_out[source] >= request_limit) return 0;
      if (middle >= 0 && remote_of(middle) == null) return 0;
      offset = region(source, line);
      if (!shadow.exists(line_key)) for (int b = 0; b < 64; b++) shadow[line_key][b] = init_byte(memory, offset + b);
      write = chance(50);
      head = '0;
      head.dst = target;
      head.src = make_node(source, pick(0, NumRouters - 1), pick(0, TermsUsed - 1));
      head.kind = write ? KindWriteReq : KindReadReq;
      head.length = write ? 2'd3 : 2'd1;
      head.tag = next_marker();
      head.line = {target, offset[31:6]};
      head.mask = write ? '1 : '0;
      flit = '0;
      flit.valid = 1;
      flit.head = 1;
      flit.tail = !write;
      flit.data = head;
      flits.push_back(flit);
      if (write)
        for (int half = 0; half < 2; half++) begin
          flit = '0;
          flit.valid = 1;
          flit.tail = half == 1;
          for (int i = 0; i < 32; i++) begin
            data[32*half+i] = 8'($urandom);
            flit.data[8*i+:8] = data[32*half+i];
          end
          flits.push_back(flit);
        end
      key = route_key(head);
      pending[key] = head;
      pending_memory[key] = memory;
      pending_line[key] = line;
      for (int b = 0; b < 64; b++) pending_data[key][b] = data[b];
      line_busy[line_key] = 1;
      requests_out[source]++;
      requests_sent++;
      packet = carry(source, own_group, 0, flits.size(), flits, now);
      if (middle != -2) begin
        packet.middle = middle;
        packet.decided = 1;
      end
      launch(packet);
      return 1;
    endfunction

    // Packet from one remote group to another that uses our group as its intermediate
    function longint through_us_packet(int source, int target, int msg_class, int length);
      head_t head;
      flit_t flits[$];
      flit_t flit;
      group_remote via;
      longint key;
      via = remote_of(source);
      if (via == null || remote_of(target) == null) return -1;
      head = '0;
      head.src = make_node(source, pick(0, NumRouters - 1), pick(0, TermsUsed - 1));
      head.dst = make_node(target, pick(0, NumRouters - 1), pick(0, TermsUsed - 1));
      if (length == 3) head.kind = msg_class ? KindReadResp : KindWriteReq;
      else head.kind = msg_class ? KindWriteResp : KindReadReq;
      head.length = 2'(length);
      head.tag = next_marker();
      flit = '0;
      flit.valid = 1;
      flit.head = 1;
      flit.tail = head.length == 1;
      flit.data = head;
      flits.push_back(flit);
      for (int f = 1; f < int'(head.length); f++) begin
        flit = '0;
        flit.valid = 1;
        flit.tail = f == int'(head.length) - 1;
        flit.data = {8{$urandom}};
        flits.push_back(flit);
      end
      route_in(flits, via, 3 * msg_class + 1, own_group);
      via.push(flits, PacketNormal, now);
      key = route_key(head_t'(flits[0].data));
      transit_waiting[key] = int'(head.length);
      transit_sent++;
      return key;
    endfunction

    function void through_us(int source, int target);
      int msg_class;
      msg_class = pick(0, 1);
      void'(through_us_packet(source, target, msg_class, chance(50) ? 3 : 1));
    endfunction

    function void take_own(group_remote at, flit_t flits[$]);
      head_t head;
      longint key;
      head = head_t'(flits[0].data);
      key = route_key(head);

      // Transit through our group, checked on arrival at its destination group, which answers a request
      if (transit_waiting.exists(key)) begin
        if (int'(flits[0].vc) != 3 * class_of(head) + 2)
          fail($sformatf("remote group %0d: transit packet through our group on VC %0d", at.group, flits[0].vc));
        if (flits.size() != transit_waiting[key])
          fail($sformatf("remote group %0d: transit packet of %0d flits arrived with %0d", at.group, transit_waiting[key],
                         flits.size()));
        else pass_check();
        transit_waiting.delete(key);
        transit_seen++;
        if (transit_answer.exists(key)) begin
          if (transit_answer[key]) background(at.group, int'(head.src.group), 1, (head.kind == KindReadReq) ? 3 : 1, 0);
          else if (background_out[at.group] > 0) background_out[at.group]--;
          transit_answer.delete(key);
        end
        return;
      end

      // Response of one of our clusters to a request made here
      begin
        head_t request;
        longint request_key, line_key;
        int line, memory;
        request_key = -1;
        foreach (pending[k])
        if (pending[k].tag == head.tag && pending[k].src == head.dst) begin
          request_key = k;
          break;
        end
        if (request_key < 0 || !head.kind[1]) begin
          fail($sformatf("remote group %0d: unexpected packet %s", at.group, rules.describe(head)));
          return;
        end
        request = pending[request_key];
        memory = pending_memory[request_key];
        line = pending_line[request_key];
        line_key = (longint'(memory) << 16) | longint'(int'(request.src.group) * 256 + line);
        if (head.src != request.dst || head.line != request.line ||
            head.kind != ((request.kind == KindWriteReq) ? KindWriteResp : KindReadResp) || head.resp != RespOkay)
          fail($sformatf("remote group %0d: response %s does not match its request", at.group, rules.describe(head)));
        else if (request.kind == KindWriteReq) begin
          for (int b = 0; b < 64; b++) shadow[line_key][b] = pending_data[request_key][b];
          pass_check();
        end else begin
          bit same;
          same = flits.size() == 3;
          for (int f = 1; f < flits.size(); f++)
          for (int i = 0; i < 32; i++) if (flits[f].data[8*i+:8] !== shadow[line_key][32*(f-1)+i]) same = 0;
          if (!same) fail($sformatf("remote group %0d: read of line %h returned wrong data", at.group, head.line));
          else pass_check();
        end
        pending.delete(request_key);
        pending_data.delete(request_key);
        pending_memory.delete(request_key);
        pending_line.delete(request_key);
        line_busy.delete(line_key);
        requests_out[int'(request.src.group)]--;
        responses_checked++;
      end
    endfunction

    function bit idle();
      return pending.size() == 0 && transit_waiting.size() == 0 && fabric_packets() == 0;
    endfunction
  endclass

endpackage
