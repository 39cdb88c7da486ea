// Packet scoreboard for one router
package cj_router_scoreboard_pkg;
  import cj_pkg::*;
  import cj_link_pkg::*;
  import cj_route_model_pkg::*;

  class cj_packet_record;
    cj_packet packet;
    int expected_port;
    int expected_vc;
    bit drop;
    bit cut;
    int received;
    int sent;
    bit started;
    bit done;
    longint arrival[$];
    longint departure[$];
    longint head_out;
  endclass

  typedef struct {
    int count;
    longint low;
    longint high;
    longint total;
  } latency_t;

  class cj_router_scoreboard extends cj_link_monitor;
    cj_route_model model;
    int num_ports;
    int num_vcs;
    int errors;
    int error_limit;
    bit verbose;
    int packets_in;
    int packets_out;
    int packets_dropped;
    int packets_cut;
    int flits_out;
    int filler_flits;
    int age_low;
    int age_high;
    cj_packet_record records[int];
    cj_packet_record receiving[MaxPorts][MaxVcs];
    cj_packet_record sending[MaxPorts];
    int order[string][$];
    latency_t head_latency[string];
    latency_t tail_latency[string];
    longint last_head_latency;

    function new(cj_route_model model, int num_ports, int num_vcs);
      this.model = model;
      this.num_ports = num_ports;
      this.num_vcs = num_vcs;
      errors = 0;
      error_limit = 20;
      age_low = 1 << 30;
      age_high = -1;
    endfunction

    virtual function void error(string message);
      errors++;
      if (errors <= error_limit) $display("ERROR at cycle %0d: %s", cycle, message);
      if (errors == error_limit) $fatal(1, "too many errors");
    endfunction

    function string role_name(int port);
      case (model.cfg.port[port].role)
        RoleTerminal: return "terminal";
        RoleLocal: return "local";
        RoleGlobal: return "global";
        RoleLoopback: return "loopback";
        default: return "disabled";
      endcase
    endfunction

    function string order_key(int in_port, int in_vc, int out_port);
      return $sformatf("%0d.%0d.%0d", in_port, in_vc, out_port);
    endfunction

    // Expected outcome, decided when the head reaches the pins
    function void admit(cj_packet_record record);
      route_result_t next;
      int port;
      head_t head;
      head = record.packet.head;
      port = int'(head.lookahead);
      record.expected_port = port;
      record.expected_vc = model.is_global(port) ? record.packet.in_vc + 1 : record.packet.in_vc;
      record.drop = 0;
      if (port >= num_ports || model.cfg.port[port].role == RoleDisabled) record.drop = 1;
      else begin
        next = model.beyond(port, head.dst, head.route);
        if (next.drop) record.drop = 1;
      end
      if (!record.drop) order[order_key(record.packet.in_port, record.packet.in_vc, port)].push_back(record.packet.id);
    endfunction

    virtual function void rx_flit(int port, cj_packet packet, int index, longint now);
      cj_packet_record record;
      int vc;
      vc = packet.in_vc;
      if (verbose)
        $display(
            "cycle %0d: port %0d receives flit %0d of packet %0d on VC %0d (%0d flits, to port %0d)",
            now,
            port,
            index,
            packet.id,
            vc,
            packet.flits.size(),
            packet.head.lookahead
        );
      if (index == 0) begin
        if (receiving[port][vc] != null) error($sformatf("tb: head on port %0d VC %0d inside a packet", port, vc));
        record = new();
        record.packet = packet;
        record.received = 0;
        record.sent = 0;
        records[packet.id] = record;
        receiving[port][vc] = record;
        packets_in++;
        admit(record);
      end
      record = receiving[port][vc];
      if (record == null || record.packet != packet || record.received != index) begin
        error($sformatf("tb: flit %0d of packet %0d out of order on port %0d", index, packet.id, port));
        return;
      end
      record.arrival.push_back(now);
      record.received++;
      if (record.received == packet.flits.size()) receiving[port][vc] = null;
    endfunction

    virtual function void link_down(int port, longint now);
      // A packet in progress on the output is cut there, and its other flits are discarded
      if (sending[port] != null) begin
        sending[port].done = 1;
        sending[port] = null;
      end
      for (int v = 0; v < num_vcs; v++) begin
        if (receiving[port][v] != null) begin
          receiving[port][v].cut = 1;
          packets_cut++;
          receiving[port][v] = null;
        end
      end
    endfunction

    function void check_head(cj_packet_record record, int port, flit_t flit, longint now);
      head_t sent_head;
      head_t seen;
      head_t expected;
      route_result_t next;
      longint dwell;
      longint low;
      longint high;
      longint max_age;
      string where;

      sent_head = record.packet.head;
      seen = head_t'(flit.data);
      expected = sent_head;
      where = $sformatf("packet %0d (port %0d VC %0d to port %0d)", record.packet.id, record.packet.in_port,
                        record.packet.in_vc, port);

      // Lookahead and route state for the next router
      if (model.cfg.port[port].role inside {RoleLocal, RoleGlobal}) begin
        next = model.beyond(port, sent_head.dst, sent_head.route);
        expected.lookahead = PortWidth'(next.port);
        expected.route = next.route;
        if (seen.lookahead != expected.lookahead)
          error($sformatf("%s: lookahead %0d, expected %0d", where, seen.lookahead, expected.lookahead));
        if (seen.route.nonminimal != expected.route.nonminimal || seen.route.progressive != expected.route.progressive
            || (expected.route.nonminimal && seen.route.intermediate != expected.route.intermediate))
          error($sformatf("%s: route state %p, expected %p", where, seen.route, expected.route));
      end

      // Age grows by the time between buffer write and transmit register
      dwell = now - record.arrival[0];
      max_age = (longint'(1) << AgeWidth) - 1;
      low = longint'(sent_head.age) + dwell - 4;
      high = longint'(sent_head.age) + dwell;
      if (low > max_age) low = max_age;
      if (high > max_age) high = max_age;
      if (longint'(seen.age) < low || longint'(seen.age) > high)
        error($sformatf(
              "%s: age %0d after %0d cycles in the router, expected %0d..%0d", where, seen.age, dwell, low, high));
      if (sent_head.age < 16'hff00) begin
        if (int'(seen.age - sent_head.age) - int'(dwell) < age_low)
          age_low = int'(seen.age - sent_head.age) - int'(dwell);
        if (int'(seen.age - sent_head.age) - int'(dwell) > age_high)
          age_high = int'(seen.age - sent_head.age) - int'(dwell);
      end
      if (seen.stamp != '0) error($sformatf("%s: stamp %0h on the link", where, seen.stamp));

      // Everything else travels unchanged
      expected.age   = seen.age;
      expected.stamp = '0;
      if (!(model.cfg.port[port].role inside {RoleLocal, RoleGlobal})) begin
        expected.lookahead = seen.lookahead;
        expected.route = seen.route;
      end
      if (expected.route.nonminimal == 0) expected.route.intermediate = seen.route.intermediate;
      if (seen != expected) error($sformatf("%s: head %h, expected %h", where, seen, expected));
    endfunction

    function void record_latency(bit last_flit, string key, longint value);
      latency_t entry;
      if (!(last_flit ? tail_latency.exists(key) : head_latency.exists(key))) begin
        entry.count = 0;
        entry.low   = value;
        entry.high  = value;
        entry.total = 0;
      end else entry = last_flit ? tail_latency[key] : head_latency[key];
      entry.count++;
      entry.total += value;
      if (value < entry.low) entry.low = value;
      if (value > entry.high) entry.high = value;
      if (last_flit) tail_latency[key] = entry;
      else head_latency[key] = entry;
    endfunction

    virtual function void tx_flit(int port, flit_t flit, longint now);
      cj_packet_record record;
      head_t head;
      int id;
      int vc;
      int index;
      flit_t expected;
      string key;
      string hop;

      vc = int'(flit.vc);
      flits_out++;
      head = head_t'(flit.data);
      if (verbose)
        $display(
            "cycle %0d: port %0d sends VC %0d head %0b tail %0b poison %0b%s",
            now,
            port,
            vc,
            flit.head,
            flit.tail,
            flit.poison,
            flit.head ? $sformatf(
                " packet %0d", head.line[31:0]
            ) : ""
        );
      if (vc >= num_vcs) begin
        error($sformatf("port %0d: flit on VC %0d", port, vc));
        return;
      end

      // Head opens the packet on its output, which carries nothing else until the tail
      if (flit.head) begin
        if (sending[port] != null)
          error($sformatf("port %0d: head on VC %0d inside packet %0d", port, vc, sending[port].packet.id));
        head = head_t'(flit.data);
        id   = int'(head.line[31:0]);
        if (!records.exists(id)) begin
          error($sformatf("port %0d VC %0d: unknown head %h", port, vc, flit.data));
          return;
        end
        record = records[id];
        if (record.started) error($sformatf("port %0d: packet %0d sent twice", port, id));
        if (record.drop) error($sformatf("port %0d: packet %0d should have been dropped", port, id));
        if (record.expected_port != port)
          error($sformatf("packet %0d left on port %0d, expected %0d", id, port, record.expected_port));
        if (record.expected_vc != vc)
          error($sformatf("packet %0d left port %0d on VC %0d, expected %0d", id, port, vc, record.expected_vc));
        key = order_key(record.packet.in_port, record.packet.in_vc, port);
        if (order.exists(key) && order[key].size() > 0) begin
          if (order[key][0] != id)
            error($sformatf("packet %0d left port %0d ahead of packet %0d from the same VC", id, port, order[key][0]));
          foreach (order[key][i])
          if (order[key][i] == id) begin
            order[key].delete(i);
            break;
          end
        end
        record.started  = 1;
        record.head_out = now;
        sending[port]   = record;
        check_head(record, port, flit, now);
        hop = {role_name(record.packet.in_port), " to ", role_name(port)};
        last_head_latency = now - record.arrival[0];
        record_latency(0, hop, last_head_latency);
      end

      record = sending[port];
      if (record == null) begin
        error($sformatf("port %0d VC %0d: body flit outside a packet", port, vc));
        return;
      end
      if (vc != record.expected_vc) begin
        error($sformatf(
              "port %0d: flit on VC %0d inside packet %0d on VC %0d", port, vc, record.packet.id, record.expected_vc));
        return;
      end
      index = record.sent;
      record.departure.push_back(now);

      // Compare with the flit that arrived, or with a filler flit completing a cut packet
      if (index < record.received) begin
        expected = record.packet.flits[index];
        expected.vc = VcWidth'(record.expected_vc);
        if (flit.head != expected.head || flit.tail != expected.tail || flit.poison != expected.poison)
          error($sformatf(
                "packet %0d flit %0d on port %0d: head/tail/poison %b%b%b, expected %b%b%b",
                record.packet.id,
                index,
                port,
                flit.head,
                flit.tail,
                flit.poison,
                expected.head,
                expected.tail,
                expected.poison
                ));
        if (!flit.head && flit.data != expected.data)
          error($sformatf(
                "packet %0d flit %0d on port %0d: data %h, expected %h",
                record.packet.id,
                index,
                port,
                flit.data,
                expected.data
                ));
        if (index > 0 && index == record.packet.flits.size() - 1)
          record_latency(1, {role_name(record.packet.in_port), " to ", role_name(port)}, now - record.arrival[index]);
      end else if (record.cut && index < record.packet.flits.size()) begin
        filler_flits++;
        if (flit.head || !flit.poison || flit.data != '0 || flit.tail != (index == record.packet.flits.size() - 1))
          error($sformatf(
                "packet %0d on port %0d: flit %0d should be a zero poisoned filler%s, saw head/tail/poison %b%b%b data %h",
                record.packet.id,
                port,
                index,
                index == record.packet.flits.size() - 1 ? " with tail" : "",
                flit.head,
                flit.tail,
                flit.poison,
                flit.data
                ));
      end else begin
        error($sformatf(
              "packet %0d on port %0d: flit %0d beyond the %0d received", record.packet.id, port, index, record.received
              ));
      end

      record.sent++;
      if (flit.tail) begin
        sending[port] = null;
        if (record.sent != record.packet.flits.size())
          error($sformatf(
                "packet %0d on port %0d: tail after %0d of %0d flits",
                record.packet.id,
                port,
                record.sent,
                record.packet.flits.size()
                ));
        record.done = 1;
        packets_out++;
      end
    endfunction

    // Every packet out or dropped, nothing half sent
    function void final_check();
      int missing;
      missing = 0;
      foreach (records[id]) begin
        cj_packet_record record;
        record = records[id];
        if (record.drop) begin
          if (record.received == record.packet.flits.size() || record.cut) packets_dropped++;
          continue;
        end
        if (!record.done) begin
          missing++;
          if (missing <= 10)
            error($sformatf(
                  "packet %0d (port %0d VC %0d, %0d of %0d flits in%s) never left port %0d, %0d flits out",
                  id,
                  record.packet.in_port,
                  record.packet.in_vc,
                  record.received,
                  record.packet.flits.size(),
                  record.cut ? ", cut" : "",
                  record.expected_port,
                  record.sent
                  ));
        end
      end
      if (missing > 0) error($sformatf("%0d packets missing", missing));
    endfunction

    function void report_latency();
      foreach (head_latency[key])
      $display(
          "latency %-22s head %0d..%0d cycles over %0d packets",
          key,
          head_latency[key].low,
          head_latency[key].high,
          head_latency[key].count
      );
      foreach (tail_latency[key])
      $display(
          "latency %-22s last flit %0d..%0d cycles over %0d packets",
          key,
          tail_latency[key].low,
          tail_latency[key].high,
          tail_latency[key].count
      );
    endfunction
  endclass

endpackage
