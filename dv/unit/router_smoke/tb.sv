// Router smoke test at eight ports: a few packets through by hand
module tb;
  import cj_pkg::*;

  localparam cfg_t Cfg = cj_test_cfg_pkg::EightPortCfg;
  localparam int NumPorts = Cfg.num_ports;
  localparam int CreditDelay = 3;

  logic clk;
  logic rst_n;
  router_cfg_t cfg;
  flit_t [NumPorts-1:0] rx_flit;
  credit_t [NumPorts-1:0] rx_credit;
  flit_t [NumPorts-1:0] tx_flit;
  credit_t [NumPorts-1:0] tx_credit;
  logic [NumPorts-1:0] sleep_req;
  logic [NumPorts-1:0] sleep_ack;
  logic [NumPorts-1:0] link_up;
  logic [NumPorts-1:0] link_ready;
  logic drained;
  logic [NumPorts-1:0] flit_in_event;
  logic [NumPorts-1:0] flit_out_event;
  logic [NumPorts-1:0] sleep_event;
  logic [NumPorts-1:0] conflict_event;
  logic [NumPorts-1:0] drop_event;
  logic [NumPorts-1:0] discard_event;
  logic [NumPorts-1:0][Cfg.num_vcs-1:0][CountWidth-1:0] credit_used;

  cj_router #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .rx_flit_i       (rx_flit),
      .rx_credit_o     (rx_credit),
      .tx_flit_o       (tx_flit),
      .tx_credit_i     (tx_credit),
      .tx_sleep_req_o  (sleep_req),
      .tx_sleep_ack_i  (sleep_ack),
      .link_up_i       (link_up),
      .link_ready_o    (link_ready),
      .drained_o       (drained),
      .flit_in_event_o (flit_in_event),
      .flit_out_event_o(flit_out_event),
      .sleep_event_o   (sleep_event),
      .conflict_event_o(conflict_event),
      .drop_event_o    (drop_event),
      .discard_event_o (discard_event),
      .credit_used_o   (credit_used)
  );

  // Link rule on every link, both directions
  logic [CountWidth-1:0] in_depth[NumPorts];
  logic [CountWidth-1:0] out_depth[NumPorts];
  logic [1:0][CountWidth-1:0] in_cap[NumPorts];
  logic [1:0][CountWidth-1:0] out_cap[NumPorts];
  int unsigned rx_packets[NumPorts];
  int unsigned rx_filled[NumPorts];
  int unsigned tx_packets[NumPorts];
  int unsigned tx_filled[NumPorts];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_depth[p] = CountWidth'(port_depth(Cfg, p));
      in_cap[p] = cfg.port[p].role == RoleGlobal ? cfg.class_cap_global : cfg.class_cap_local;
      out_depth[p] = in_depth[p];
      out_cap[p] = in_cap[p];
      if (cfg.port[p].role == RoleTerminal) begin
        out_depth[p] = CountWidth'(Cfg.eject_depth);
        out_cap[p]   = {2{CountWidth'(16)}};
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check
    cj_link_check #(
        .NumVcs(Cfg.num_vcs),
        .Name  ($sformatf("input %0d", p))
    ) rx_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .link_up_i  (link_up[p]),
        .flit_i     (rx_flit[p]),
        .credit_i   (rx_credit[p]),
        .depth_i    (in_depth[p]),
        .class_cap_i(in_cap[p]),
        .packets_o  (rx_packets[p]),
        .filled_o   (rx_filled[p])
    );

    cj_link_check #(
        .NumVcs(Cfg.num_vcs),
        .Name  ($sformatf("output %0d", p))
    ) tx_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .link_up_i  (link_up[p]),
        .flit_i     (tx_flit[p]),
        .credit_i   (tx_credit[p]),
        .depth_i    (out_depth[p]),
        .class_cap_i(out_cap[p]),
        .packets_o  (tx_packets[p]),
        .filled_o   (tx_filled[p])
    );
  end

  // Clock-gate enables of the router, which must be low while it idles
  logic [4*NumPorts:0] gate_enable;
  assign gate_enable = {
    dut.u_power_mgr.input_enable,
    dut.u_power_mgr.alloc_enable,
    dut.u_power_mgr.column_enable,
    dut.u_power_mgr.output_enable,
    dut.u_power_mgr.status_enable
  };

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    int    in_port;
    int    out_port;
    int    out_vc;
    int    next_port;
    flit_t flits[$];
  } packet_t;

  packet_t packets       [       $];
  flit_t   expected      [NumPorts] [$];
  int      expected_vc   [NumPorts] [$];
  int      expected_next [NumPorts] [$];
  longint  sent_cycle    [NumPorts] [$];
  int      credits_owed  [NumPorts];
  int      credits_back  [NumPorts];
  longint  credit_due    [NumPorts] [$];
  int      credit_vc     [NumPorts] [$];
  longint  cycle;
  int      errors;
  int      worst_latency;
  int      flits_out;

  function automatic node_id_t node(int group, int router, int term);
    node_id_t id;
    id.group  = GroupWidth'(group);
    id.router = RouterWidth'(router);
    id.term   = TermWidth'(term);
    return id;
  endfunction

  function automatic packet_t make_packet(int in_port, int out_port, int vc, int length,
                                          node_id_t dst, int next_port);
    packet_t packet;
    head_t   head;
    head = '0;
    for (int w = 0; w < FlitWidth / 32; w++) head[w*32+:32] = $urandom;
    head.reserved = '0;
    head.dst = dst;
    head.src = node(0, 1, 3);
    head.kind = (vc >= 3) ? KindReadResp : KindWriteReq;
    head.length = 2'(length);
    head.lookahead = PortWidth'(out_port);
    head.route = '0;
    head.age = 16'd100;
    head.stamp = '0;
    head.poison = 1'b0;
    packet.in_port = in_port;
    packet.out_port = out_port;
    packet.out_vc = (cfg.port[out_port].role == RoleGlobal) ? vc + 1 : vc;
    packet.next_port = next_port;
    for (int f = 0; f < length; f++) begin
      flit_t flit;
      flit.valid = 1'b1;
      flit.head = f == 0;
      flit.tail = f == length - 1;
      flit.poison = 1'b0;
      flit.vc = VcWidth'(vc);
      if (f == 0) flit.data = FlitWidth'(head);
      else for (int w = 0; w < FlitWidth / 32; w++) flit.data[w*32+:32] = $urandom;
      packet.flits.push_back(flit);
    end
    return packet;
  endfunction

  // Compare a transmitted flit with the one expected next on that output
  task automatic check_output(int o);
    flit_t want;
    head_t got_head;
    head_t want_head;
    if (expected[o].size() == 0) begin
      $error("cycle %0d unexpected flit on output %0d", cycle, o);
      errors++;
      return;
    end
    want = expected[o].pop_front();
    if (tx_flit[o].head !== want.head || tx_flit[o].tail !== want.tail ||
        tx_flit[o].poison !== want.poison || 32'(tx_flit[o].vc) != expected_vc[o][0]) begin
      $error("cycle %0d output %0d flags head %b tail %b poison %b vc %0d, expected %b %b %b %0d",
             cycle, o, tx_flit[o].head, tx_flit[o].tail, tx_flit[o].poison, tx_flit[o].vc,
             want.head, want.tail, want.poison, expected_vc[o][0]);
      errors++;
    end
    if (want.head) begin
      int latency;
      got_head  = head_t'(tx_flit[o].data);
      want_head = head_t'(want.data);
      if (got_head.dst !== want_head.dst || got_head.src !== want_head.src ||
          got_head.tag !== want_head.tag || got_head.line !== want_head.line ||
          got_head.mask !== want_head.mask || got_head.kind !== want_head.kind) begin
        $error("cycle %0d output %0d head fields changed", cycle, o);
        errors++;
      end
      if (got_head.stamp !== '0) begin
        $error("cycle %0d output %0d head stamp %0d not cleared", cycle, o, got_head.stamp);
        errors++;
      end
      if (32'(got_head.lookahead) != expected_next[o][0]) begin
        $error("cycle %0d output %0d lookahead %0d, expected %0d", cycle, o, got_head.lookahead,
               expected_next[o][0]);
        errors++;
      end
      latency = int'($time / 10 - sent_cycle[o][0]) + 1;
      if (got_head.age <= want_head.age || got_head.age > want_head.age + AgeWidth'(latency)) begin
        $error("cycle %0d output %0d age %0d after %0d cycles from %0d", cycle, o, got_head.age,
               latency, want_head.age);
        errors++;
      end
      if (latency > worst_latency) worst_latency = latency;
      if (latency > latency_bound) begin
        $error("cycle %0d output %0d head took %0d cycles, bound %0d", cycle, o, latency,
               latency_bound);
        errors++;
      end
      $display("output %0d head after %0d cycles, pins to pins", o, latency);
      void'(sent_cycle[o].pop_front());
    end else if (tx_flit[o].data !== want.data) begin
      $error("cycle %0d output %0d body data differs", cycle, o);
      errors++;
    end
    if (want.tail) begin
      void'(expected_vc[o].pop_front());
      void'(expected_next[o].pop_front());
    end
    flits_out++;
    credit_due[o].push_back(cycle + CreditDelay);
    credit_vc[o].push_back(int'(tx_flit[o].vc));
  endtask

  int sleeps_seen;
  int drops_seen;
  int latency_bound;
  int wakes_seen;
  localparam int WakeLatency = 4;

  task automatic queue_expected(packet_t packet);
    foreach (packet.flits[f]) expected[packet.out_port].push_back(packet.flits[f]);
    expected_vc[packet.out_port].push_back(packet.out_vc);
    expected_next[packet.out_port].push_back(packet.next_port);
    credits_owed[packet.in_port] += packet.flits.size();
  endtask

  task automatic send_packet(packet_t packet);
    foreach (packet.flits[f]) begin
      rx_flit[packet.in_port] = packet.flits[f];
      if (f == 0 && link_up[packet.out_port]) sent_cycle[packet.out_port].push_back($time / 10);
      @(negedge clk);
    end
    rx_flit[packet.in_port] = '0;
  endtask

  // Nothing left inside, every credit back
  task automatic check_quiet(string phase);
    int pending_flits = 0;
    foreach (expected[o]) pending_flits += expected[o].size();
    if (pending_flits != 0) begin
      $error("%s: %0d flits never left the router", phase, pending_flits);
      errors++;
    end
    foreach (credits_owed[p]) begin
      if (credits_back[p] != credits_owed[p]) begin
        $error("%s: input %0d returned %0d credits for %0d flits", phase, p, credits_back[p],
               credits_owed[p]);
        errors++;
      end
    end
    if (!drained || link_ready !== '1) begin
      $error("%s: not drained, drained %b link_ready %b", phase, drained, link_ready);
      errors++;
    end
  endtask

  // Outputs, credits and the downstream credit lanes
  // A wake is a fall of the sleep request while the acknowledge is high, as WAKES counts it
  task automatic monitor();
    logic [NumPorts-1:0] sleep_req_seen = '0;
    forever begin
      #1;
      for (int o = 0; o < NumPorts; o++) begin
        if (tx_flit[o].valid && link_up[o]) check_output(o);
        if (rx_credit[o].valid) credits_back[o]++;
        if (sleep_event[o]) sleeps_seen++;
        if (sleep_req_seen[o] && !sleep_req[o] && sleep_ack[o]) wakes_seen++;
        if (drop_event[o]) drops_seen++;
        if (discard_event[o]) drops_seen++;
      end
      sleep_req_seen = sleep_req;
      for (int o = 0; o < NumPorts; o++) begin
        tx_credit[o] = '0;
        if (credit_due[o].size() != 0 && credit_due[o][0] <= cycle) begin
          tx_credit[o].valid = 1'b1;
          tx_credit[o].vc = VcWidth'(credit_vc[o][0]);
          void'(credit_due[o].pop_front());
          void'(credit_vc[o].pop_front());
        end
      end
      @(negedge clk);
      cycle++;
    end
  endtask

  // Link layer sleep: acknowledge two cycles after the request, wake after exactly WakeLatency
  task automatic link_model();
    int count[NumPorts];
    foreach (count[o]) count[o] = 0;
    forever begin
      @(negedge clk);
      for (int o = 0; o < NumPorts; o++) begin
        if (!link_up[o]) begin
          sleep_ack[o] = 1'b0;
          count[o] = 0;
        end else if (sleep_req[o] && !sleep_ack[o]) begin
          count[o]++;
          if (count[o] == 2) begin
            sleep_ack[o] = 1'b1;
            count[o] = 0;
          end
        end else if (!sleep_req[o] && sleep_ack[o]) begin
          count[o]++;
          if (count[o] == WakeLatency) begin
            sleep_ack[o] = 1'b0;
            count[o] = 0;
          end
        end else begin
          count[o] = 0;
        end
        if (tx_flit[o].valid && (sleep_req[o] || sleep_ack[o])) begin
          $error("output %0d sends during the sleep handshake", o);
          errors++;
        end
      end
    end
  endtask

  // One IDLE_TIME write, and optionally a second one some cycles later, with every output idle
  // and awake. Cycle n is the n-th cycle after the first write, and the second write applies from
  // cycle after + 1. The request must be high from the first cycle n in which n reaches the
  // IDLE_TIME then in effect, so it is seen at the n-th falling edge.
  task automatic idle_write_trial(int first, int after, int second);
    int expected_cycle;
    int seen_cycle;
    expected_cycle = 0;
    for (int n = 1; expected_cycle == 0; n++) begin
      if (n >= ((after != 0 && n > after) ? second : first)) expected_cycle = n;
    end
    seen_cycle = 0;
    cfg.idle_time = 16'(first);
    for (int n = 1; n <= expected_cycle + 4; n++) begin
      @(negedge clk);
      if (seen_cycle == 0 && sleep_req !== '0) begin
        seen_cycle = n;
        if (sleep_req !== '1) begin
          $error("IDLE_TIME %0d then %0d after %0d: requests %b rose apart", first, second, after,
                 sleep_req);
          errors++;
        end
      end
      if (n == after) cfg.idle_time = 16'(second);
    end
    if (seen_cycle != expected_cycle) begin
      $error("IDLE_TIME %0d then %0d after %0d: request in cycle %0d, expected %0d", first, second,
             after, seen_cycle, expected_cycle);
      errors++;
    end
    cfg.idle_time = 16'd0;
    repeat (12) @(negedge clk);
    if (sleep_req !== '0 || sleep_ack !== '0) begin
      $error("links still asleep after IDLE_TIME 0: req %b ack %b", sleep_req, sleep_ack);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    worst_latency = 0;
    flits_out = 0;
    cfg = '0;
    cfg.group_id = 8'd0;
    cfg.router_id = 4'd0;
    cfg.num_groups = 9'd2;
    cfg.num_routers = 5'd2;
    cfg.port[0].role = RoleTerminal;
    cfg.port[1].role = RoleTerminal;
    for (int p = 2; p < 6; p++) begin
      cfg.port[p].role = RoleLocal;
      cfg.port[p].neighbour = 7'd1;
    end
    cfg.port[6].role = RoleGlobal;
    cfg.port[6].neighbour = 7'd0;
    cfg.port[7].role = RoleLoopback;
    cfg.localport[0][1] = 5'd2;
    cfg.localport[1][0] = 5'd2;
    cfg.owner[0].router = 4'd0;
    cfg.owner[0].port = 5'd6;
    cfg.class_cap_local = {10'd34, 10'd34};
    cfg.class_cap_global = {10'd370, 10'd370};
    cfg.idle_time = 16'd0;
    cfg.enable = 1'b1;
    rx_flit = '0;
    tx_credit = '0;
    sleep_ack = '0;
    link_up = '0;
    foreach (credits_owed[p]) credits_owed[p] = 0;
    sleeps_seen = 0;
    drops_seen = 0;
    latency_bound = 9;
    wakes_seen = 0;
    foreach (credits_back[p]) credits_back[p] = 0;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    link_up = '1;
    repeat (4) @(negedge clk);
    if (!drained || link_ready !== '1) begin
      $error("not drained after reset: drained %b link_ready %b", drained, link_ready);
      errors++;
    end

    // Packets by hand: terminal, local and global outputs, two sharing one output
    packets.push_back(make_packet(2, 0, 0, 3, node(0, 0, 0), 0));
    packets.push_back(make_packet(0, 2, 0, 1, node(0, 1, 1), 1));
    packets.push_back(make_packet(3, 1, 3, 3, node(0, 0, 1), 1));
    packets.push_back(make_packet(4, 6, 1, 2, node(1, 0, 0), 0));
    packets.push_back(make_packet(5, 0, 1, 3, node(0, 0, 0), 0));
    packets.push_back(make_packet(6, 3, 4, 1, node(0, 1, 0), 0));

    // Expected order per output follows the order packets are sent, one packet per output at a time
    foreach (packets[k]) queue_expected(packets[k]);

    fork
      monitor();
      link_model();
    join_none

    // Phase 1, all links awake: senders on every input at once
    for (int f = 0; f < 3; f++) begin
      rx_flit = '0;
      foreach (packets[k]) begin
        if (f < packets[k].flits.size() && k != 4) begin
          rx_flit[packets[k].in_port] = packets[k].flits[f];
          if (f == 0) sent_cycle[packets[k].out_port].push_back($time / 10);
        end
      end
      @(negedge clk);
    end
    rx_flit = '0;

    // The second packet for output 0 comes once the first is well under way
    repeat (2) @(negedge clk);
    send_packet(packets[4]);
    repeat (40) @(negedge clk);
    check_quiet("awake traffic");

    // Phase 2, every output asleep, then one packet wakes output 0
    cfg.idle_time = 16'd6;
    repeat (40) @(negedge clk);
    if (sleep_ack !== '1 || sleep_req !== '1) begin
      $error("outputs not asleep: req %b ack %b", sleep_req, sleep_ack);
      errors++;
    end
    if (gate_enable !== '0) begin
      $error("router clock gates enabled while asleep: %b", gate_enable);
      errors++;
    end
    latency_bound = (7 + WakeLatency > 9) ? 7 + WakeLatency : 9;
    packets.push_back(make_packet(2, 0, 0, 3, node(0, 0, 0), 0));
    queue_expected(packets[$]);
    send_packet(packets[$]);
    repeat (40) @(negedge clk);
    check_quiet("wake from sleep");
    if (sleeps_seen < NumPorts || wakes_seen != 1) begin
      $error("%0d sleep entries and %0d wakes, expected %0d and 1", sleeps_seen, wakes_seen,
             NumPorts);
      errors++;
    end
    cfg.idle_time = 16'd0;
    repeat (10) @(negedge clk);

    // Phase 3, output 1 link down: the packet is dropped whole at receive, counted and credited
    link_up[1] = 1'b0;
    repeat (3) @(negedge clk);
    packets.push_back(make_packet(3, 1, 3, 3, node(0, 0, 1), 1));
    credits_owed[3] += 3;
    send_packet(packets[$]);
    repeat (30) @(negedge clk);
    check_quiet("link down");
    if (drops_seen != 1) begin
      $error("%0d drops for one packet sent toward a link that is down", drops_seen);
      errors++;
    end
    link_up[1] = 1'b1;
    repeat (5) @(negedge clk);

    // Phase 4, packets cut by a link restart are discarded whole on that output
    begin
      packet_t cut;
      packet_t late;
      cut = make_packet(4, 3, 0, 3, node(0, 1, 0), 0);
      expected[3].push_back(cut.flits[0]);
      credits_owed[4] += 3;
      rx_flit[4] = cut.flits[0];
      sent_cycle[3].push_back($time / 10);
      @(negedge clk);
      rx_flit[4] = '0;
      repeat (12) @(negedge clk);
      link_up[3] = 1'b0;
      repeat (6) @(negedge clk);
      link_up[3] = 1'b1;
      repeat (2) @(negedge clk);
      for (int f = 1; f < 3; f++) begin
        rx_flit[4] = cut.flits[f];
        @(negedge clk);
      end
      rx_flit[4] = '0;
      repeat (20) @(negedge clk);
      if (drops_seen != 2) begin
        $error("%0d drops after the packet cut on output 3, expected 2", drops_seen);
        errors++;
      end

      late = make_packet(5, 2, 1, 3, node(0, 1, 1), 1);
      credits_owed[5] += 3;
      link_up[2] = 1'b0;
      repeat (3) @(negedge clk);
      rx_flit[5] = late.flits[0];
      @(negedge clk);
      rx_flit[5] = '0;

      // The head reaches its input while output 2 is down, and its body after the link is back
      repeat (4) @(negedge clk);
      link_up[2] = 1'b1;
      for (int f = 1; f < 3; f++) begin
        rx_flit[5] = late.flits[f];
        @(negedge clk);
      end
      rx_flit[5] = '0;
      repeat (30) @(negedge clk);
      check_quiet("cut packets");
      void'(expected_vc[3].pop_front());
      void'(expected_next[3].pop_front());

      // Both outputs carry fresh packets afterwards
      packets.push_back(make_packet(4, 3, 0, 3, node(0, 1, 0), 0));
      queue_expected(packets[$]);
      send_packet(packets[$]);
      packets.push_back(make_packet(5, 2, 1, 2, node(0, 1, 1), 1));
      queue_expected(packets[$]);
      send_packet(packets[$]);
      repeat (30) @(negedge clk);
      check_quiet("after restart");

      if (drops_seen != 3) begin
        $error("%0d drops after the late head for output 2, expected 3", drops_seen);
        errors++;
      end
    end

    // Phase 5, input 2 goes down after a head: output 3 gets the packet completed with fillers
    begin
      packet_t cut;
      flit_t   filler;
      cut = make_packet(2, 3, 1, 3, node(0, 1, 0), 0);
      queue_expected(cut);
      credits_owed[2] -= 2;
      for (int f = 1; f < 3; f++) begin
        filler = '0;
        filler.valid = 1'b1;
        filler.poison = 1'b1;
        filler.tail = f == 2;
        filler.vc = cut.flits[f].vc;
        expected[3][expected[3].size()-3+f] = filler;
      end
      rx_flit[2] = cut.flits[0];
      sent_cycle[3].push_back($time / 10);
      @(negedge clk);
      rx_flit[2] = '0;
      repeat (14) @(negedge clk);
      link_up[2] = 1'b0;
      repeat (6) @(negedge clk);
      link_up[2] = 1'b1;
      repeat (30) @(negedge clk);
      check_quiet("filler flits");
      if (tx_filled[3] != 1) begin
        $error("output 3 link check saw %0d packets completed with fillers, expected 1",
               tx_filled[3]);
        errors++;
      end
    end

    // Phase 6, IDLE_TIME written while the idle timers run: kept, lowered below the count,
    // lowered just above it, and raised
    idle_write_trial(40, 0, 40);
    idle_write_trial(40, 10, 5);
    idle_write_trial(40, 10, 12);
    idle_write_trial(20, 10, 30);

    check_quiet("end");
    $display("%0d flits out, worst head latency %0d cycles", flits_out, worst_latency);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (5000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
