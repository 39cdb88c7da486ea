// Routing, throughput and link power scenarios of the group test, included in tb

  route_checker route_check;
  route_transit route_traffic;
  bit route_on;

  // Ejected flits of the tested group, in half flits
  bit meter_on;
  bit meter_responses_only;
  longint meter_half_flits;

  // Where the flits wait while the meter runs
  longint probe_link_out[NumRouters][32];
  longint probe_link_in[NumRouters][32];
  longint probe_remote_queue;
  longint probe_remote_owed;
  longint probe_remote_stalls;
  longint probe_master_queue;
  longint probe_master_flight;
  longint probe_memory_flight;
  longint probe_remote_requests;
  longint probe_half_flits[4];

  // Last credit spent as the port falls asleep
  longint last_credit_time[NumRouters][32];
  int last_credit_hits;
  int credits_while_asleep;

  function automatic void route_setup();
    int groups;
    if ($value$plusargs("groups=%d", groups)) begin
      group_count = groups;
      own_group = groups - 1;
    end
    route_check = new();
    route_traffic = new();
    route_traffic.rules = route_check;
    route_on = 0;
    meter_on = 0;
    foreach (last_credit_time[r, p]) last_credit_time[r][p] = -1000;
  endfunction

  function automatic void route_attach();
    foreach (remote[j]) route_traffic.remotes.push_back(remote[j]);
    transit = route_traffic;
  endfunction

  // Pins of the four routers at this edge
  function automatic void route_watch();
    route_traffic.step();
    if (!route_on) return;
    if (!rst_n) begin
      route_check.reset();
      route_traffic.reset();
      return;
    end

    for (int r = 0; r < NumRouters; r++)
    foreach (PowerPorts[i]) begin
      int p;
      p = PowerPorts[i];
      if (sleep_req[r][p] && !route_check.power[r][p].request && now - last_credit_time[r][p] <= 3)
        last_credit_hits++;
      if (tx_credit[r][p].valid && sleep_ack[r][p]) credits_while_asleep++;
      route_check.step_power(r, p, sleep_req[r][p], sleep_ack[r][p]);
    end

    for (int r = 0; r < NumRouters; r++)
    foreach (PowerPorts[i]) begin
      int p;
      p = PowerPorts[i];
      if (rx_flit[r][p].valid && rx_flit[r][p].head && link_up[r][p])
        route_check.enter(r, p, int'(rx_flit[r][p].vc), head_t'(rx_flit[r][p].data));
      if (tx_flit[r][p].valid && tx_flit[r][p].head)
        route_check.leave(r, p, int'(tx_flit[r][p].vc), head_t'(tx_flit[r][p].data));
    end

    // A local link head after which its VC has no room for another whole packet
    foreach (link[l])
    for (int e = 0; e < 2; e++) begin
      int r, p, vc;
      int occupancy[NumVcs];
      r = link[l].router[e];
      p = link[l].port[e];
      if (!tx_flit[r][p].valid || !tx_flit[r][p].head) continue;
      vc = int'(tx_flit[r][p].vc);
      if (vc >= NumVcs) continue;
      occupancy = link[l].used[e];
      occupancy[vc] += group_rule_pkg::length_of(tx_flit[r][p]);
      if (!group_rule_pkg::vc_ready(occupancy, vc, LocalDepth, link[l].cap)) last_credit_time[r][p] = now;
    end

    if (meter_on)
      for (int r = 0; r < NumRouters; r++)
      for (int t = 0; t < TermsUsed; t++) begin
        if (meter_responses_only) begin
          if (cl_resp[r][t].r_valid && cl_req[r][t].r_ready) meter_half_flits += 3;
          if (cl_resp[r][t].b_valid && cl_req[r][t].b_ready) meter_half_flits += 2;
          continue;
        end
        if (mem_req[r][t].ar_valid && mem_resp[r][t].ar_ready) meter_half_flits += 2;
        if (mem_req[r][t].aw_valid && mem_resp[r][t].aw_ready) meter_half_flits += 2 * (2 + int'(mem_req[r][t].aw.len));
        if (cl_resp[r][t].r_valid && cl_req[r][t].r_ready) meter_half_flits += 3;
        if (cl_resp[r][t].b_valid && cl_req[r][t].b_ready) meter_half_flits += 2;
      end
    if (meter_on) probe_step();
  endfunction

  function automatic void probe_clear();
    foreach (probe_link_out[r, p]) begin
      probe_link_out[r][p] = 0;
      probe_link_in[r][p] = 0;
    end
    probe_remote_queue = 0;
    probe_remote_owed = 0;
    probe_remote_stalls = 0;
    probe_master_queue = 0;
    probe_master_flight = 0;
    probe_memory_flight = 0;
    probe_remote_requests = route_traffic.requests_sent;
    probe_half_flits = '{0, 0, 0, 0};
    foreach (master[r, t]) begin
      master[r][t].latency_sum = 0;
      master[r][t].latency_count = 0;
      master[r][t].ready_waits = 0;
    end
  endfunction

  function automatic void probe_step();
    for (int r = 0; r < NumRouters; r++)
    foreach (PowerPorts[i]) begin
      int p;
      p = PowerPorts[i];
      if (tx_flit[r][p].valid) probe_link_out[r][p]++;
      if (rx_flit[r][p].valid) probe_link_in[r][p]++;
    end

    foreach (remote[j]) begin
      if (remote[j].link >= group_count - 1) continue;
      probe_remote_queue += remote[j].queued_flits();
      probe_remote_owed += remote[j].credits_owed.size();
      if (remote[j].credit_stalled) probe_remote_stalls++;
    end

    // Deliveries split into requests at the memory ports and responses at the initiator ports
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      probe_master_queue += master[r][t].bursts_left + master[r][t].aw_pending.size() +
          master[r][t].ar_pending.size();
      probe_master_flight += master[r][t].in_flight;
      probe_memory_flight += memory[r][t].outstanding;
      if (mem_req[r][t].ar_valid && mem_resp[r][t].ar_ready) probe_half_flits[0] += 2;
      if (mem_req[r][t].aw_valid && mem_resp[r][t].aw_ready)
        probe_half_flits[1] += 2 * (2 + int'(mem_req[r][t].aw.len));
      if (cl_resp[r][t].r_valid && cl_req[r][t].r_ready) probe_half_flits[2] += 3;
      if (cl_resp[r][t].b_valid && cl_req[r][t].b_ready) probe_half_flits[3] += 2;
    end
  endfunction

  function automatic void probe_report(int window);
    string line;
    real scale, groups, half;
    scale = 1.0 / real'(window);
    groups = real'(group_count - 1);
    half = scale / 2.0 / NumMasters;
    $display("flits per terminal per cycle: %0.3f AR, %0.3f AW and W, %0.3f R, %0.3f B",
             real'(probe_half_flits[0]) * half, real'(probe_half_flits[1]) * half, real'(probe_half_flits[2]) * half,
             real'(probe_half_flits[3]) * half);
    for (int r = 0; r < NumRouters; r++) begin
      line = $sformatf("router %0d link use out/in:", r);
      foreach (PowerPorts[i])
      line = {line, $sformatf(" %0d %0.2f/%0.2f", PowerPorts[i], real'(probe_link_out[r][PowerPorts[i]]) * scale,
                              real'(probe_link_in[r][PowerPorts[i]]) * scale)};
      $display("%s", line);
    end
    $display("remote groups: %0.1f flits queued toward us, %0.1f credits owed to us, %0.3f stalled for credit",
             real'(probe_remote_queue) * scale / groups, real'(probe_remote_owed) * scale / groups,
             real'(probe_remote_stalls) * scale / groups);
    $display("remote requests sent to us: %0.3f lines per cycle",
             real'(route_traffic.requests_sent - probe_remote_requests) * scale);
    $display("masters: %0.1f bursts queued, %0.1f in flight; memories: %0.1f outstanding (means per cluster)",
             real'(probe_master_queue) * scale / NumMasters, real'(probe_master_flight) * scale / NumMasters,
             real'(probe_memory_flight) * scale / NumMasters);
    begin
      longint latency, lines, waits;
      latency = 0;
      lines = 0;
      waits = 0;
      foreach (master[r, t]) begin
        latency += master[r][t].latency_sum;
        lines += master[r][t].latency_count;
        waits += master[r][t].ready_waits;
      end
      $display("masters: %0.1f cycles mean line latency, a request waiting for ready in %0.0f%% of cycles",
               real'(latency) / real'((lines > 0) ? lines : 1), 100.0 * real'(waits) * scale / NumMasters);
    end
  endfunction

  task automatic read_reg(int r, logic [11:0] addr, output logic [31:0] data);
    group_apb_op op;
    op = apb[r].push(0, addr, 0, 0);
    wait_apb();
    data = op.read_data;
  endtask

  // The flit counts of the reference follow minimal routes, so adaptive runs leave them out
  task automatic set_mode(int mode);
    write_all(12'h018, 32'(mode) | (32'(mode) << 2));
    route_check.mode = '{mode, mode};
    if (mode != 0) counts.flits_known = 0;
  endtask

  function automatic string mode_name(int mode);
    case (mode)
      0: return "minimal";
      1: return "Valiant";
      2: return "UGAL-L";
      default: return "progressive";
    endcase
  endfunction

  function automatic bit draw(real rate);
    return real'($urandom % 1000000) < rate * 1000000.0;
  endfunction

  function automatic node_id_t random_cluster();
    return make_node(own_group, pick(0, NumRouters - 1), pick(0, TermsUsed - 1));
  endfunction

  function automatic void stream_masters(int weight[5], int group);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].weight = weight;
      master[r][t].fixed_group = group;
      master[r][t].full_lines = 1;
      master[r][t].max_len = 1;
      master[r][t].num_ids = 16;
      master[r][t].max_outstanding = 1 << 20;
      master[r][t].valid_percent = 100;
      master[r][t].ready_percent = 100;
      master[r][t].error_percent = 0;
      master[r][t].write_percent = 50;
      master[r][t].bursts_left = 0;
    end
    foreach (memory[r, t]) memory[r][t].ready_percent = 100;
    foreach (remote[j]) remote[j].credit_percent = 100;
  endfunction

  // Bursts not yet presented on AW or AR are dropped at the end of a window
  function automatic void trim_masters();
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].bursts_left = 0;
      while (master[r][t].aw_pending.size() > 1) void'(master[r][t].aw_pending.pop_back());
      while (master[r][t].ar_pending.size() > 1) void'(master[r][t].ar_pending.pop_back());
    end
  endfunction

  // Flits sent and not yet credited per class on every link port, and the remote groups' backlog toward us
  function automatic void log_occupancy();
    string line;
    for (int r = 0; r < NumRouters; r++) begin
      line = $sformatf("cycle %0d router %0d used", now, r);
      foreach (PowerPorts[i]) begin
        int p, used[2];
        p = PowerPorts[i];
        used = '{0, 0};
        foreach (link[l])
        for (int e = 0; e < 2; e++)
        if (link[l].router[e] == r && link[l].port[e] == p)
          for (int v = 0; v < NumVcs; v++) used[v/3] += link[l].used[e][v];
        foreach (remote[j])
        if (remote[j].router == r && remote[j].port == p)
          for (int v = 0; v < NumVcs; v++) used[v/3] += remote[j].out_used[v];
        line = {line, $sformatf(" %0d:%0d/%0d%s", p, used[0], used[1], route_check.power[r][p].asleep() ? "z" : "")};
      end
      $display("%s", line);
    end
    line = $sformatf("cycle %0d remote backlog", now);
    foreach (remote[j]) line = {line, $sformatf(" g%0d:%0d", remote[j].group, remote[j].queued_flits())};
    $display("%s, %0d packets between remote groups", line, route_traffic.fabric_packets());
  endfunction

  // UGAL operating point of the throughput runs
  localparam int UgalThreshold = 32;
  localparam int SleepPenalty = 32;

  // Valiant crosses two global links per packet, so uniform traffic under it is held to 75% of that bound
  // instead of the 0.75 of the other modes
  localparam real ValiantBound = 0.5;

  task automatic wait_route_traffic();
    while (!traffic_idle() || !route_traffic.idle()) @(posedge clk);
  endtask

  // Uniform random or group shift at a given offered load, accepted flits counted at the AXI ports. The remote
  // groups carry the same pattern among themselves and route all of it by the mode under test.
  task automatic run_throughput(bit shift, int mode, output real accepted, output real offered);
    int load, warmup, window, log_every, write_percent, threshold, penalty, idle_time;
    real lines, remote_lines;
    if (!$value$plusargs("load=%d", load)) load = 100;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 1500;
    if (!$value$plusargs("window=%d", window)) window = 3000;
    if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 50;
    if (!$value$plusargs("ugal_threshold=%d", threshold)) threshold = UgalThreshold;
    if (!$value$plusargs("sleep_penalty=%d", penalty)) penalty = SleepPenalty;
    set_mode(mode);

    // Operating point, in the routers and the remote groups alike
    write_all(12'h01C, threshold);
    write_all(12'h020, penalty);
    route_traffic.threshold = threshold;
    if ($value$plusargs("idle_time=%d", idle_time)) write_all(12'h024, idle_time);
    else idle_time = 0;
    $display("UGAL_THRESHOLD %0d, SLEEP_PENALTY %0d, IDLE_TIME %0d", threshold, penalty, idle_time);
    route_traffic.adaptive = 1;

    // Flits bound for one terminal per cycle: a line costs 2 flits each way on average
    offered = real'(load) / 100.0;
    if (shift) begin
      // Only responses count, because the group before ours sends no requests to our clusters
      lines = offered / 2.0;
      remote_lines = 8.0 * lines;
      meter_responses_only = 1;
      stream_masters('{0, 1, 0, 0, 0}, (own_group + 1) % group_count);
    end else begin
      // Each group has eight clusters, and each of the other groups gets 8 of the 72 clusters they draw from
      lines = offered / 4.0;
      remote_lines = 8.0 * lines / 9.0;
      meter_responses_only = 0;
      stream_masters('{1, 8, 0, 0, 0}, -1);
    end
    if (!$value$plusargs("occupancy=%d", log_every)) log_every = 0;
    foreach (master[r, t]) master[r][t].write_percent = write_percent;

    meter_half_flits = 0;
    for (int cycle_index = 0; cycle_index < warmup + window; cycle_index++) begin
      @(negedge clk);
      if (log_every > 0 && cycle_index % log_every == 0) log_occupancy();
      if (cycle_index == warmup) begin
        meter_half_flits = 0;
        meter_on = 1;
        probe_clear();
      end
      for (int r = 0; r < NumRouters; r++)
      for (int t = 0; t < TermsUsed; t++) if (draw(lines)) master[r][t].bursts_left++;
      foreach (remote[j]) begin
        int source;
        if (remote[j].link >= group_count - 1) continue;
        source = remote[j].group;
        if (shift) begin
          int target;
          target = (source + 1) % group_count;
          if (target != own_group && draw(remote_lines)) route_traffic.background(source, target, 0, chance(50) ? 3 : 1, 1);
        end else
          for (int target = 0; target < group_count; target++) begin
            if (target == source || !draw(remote_lines)) continue;
            if (target == own_group) void'(route_traffic.request(source, random_cluster(), -2));
            else route_traffic.background(source, target, 0, chance(50) ? 3 : 1, 1);
          end
      end
    end
    meter_on = 0;
    accepted = real'(meter_half_flits) / 2.0 / real'(NumMasters * window);
    probe_report(window);
    $display("remote groups: %0d packets among themselves, %0d of them through our group, %0d toward us through another group, %0d requests held back at their limit",
             route_traffic.background_sent, route_traffic.background_through, route_traffic.moved,
             route_traffic.background_skipped);
    for (int c = 0; c < 2; c++)
    if (route_traffic.decided_total[c] > 0)
      $display("remote groups, class %0d: %0d of %0d adaptive source decisions nonminimal", c,
               route_traffic.decided_nonminimal[c], route_traffic.decided_total[c]);
    trim_masters();
    wait_route_traffic();
  endtask

  task automatic report_decisions();
    logic [31:0] value;
    for (int r = 0; r < NumRouters; r++) begin
      read_reg(r, 12'h400, value);
      $display("router %0d: %0d source decisions seen, %0d nonminimal (%0.1f%%), NONMINIMAL reads %0d", r,
               route_check.decisions[r], route_check.nonminimal[r],
               100.0 * real'(route_check.nonminimal[r]) / real'((route_check.decisions[r] > 0) ? route_check.decisions[r] : 1),
               value);
      if (int'(value) != route_check.nonminimal[r])
        fail($sformatf("router %0d: NONMINIMAL reads %0d, %0d nonminimal decisions seen on the links", r, value,
                       route_check.nonminimal[r]));
      else pass_check();
      read_reg(r, 12'h404, value);
      if (int'(value) != route_check.diverted[r])
        fail($sformatf("router %0d: PROGRESSIVE reads %0d, %0d diversions seen on the links", r, value,
                       route_check.diverted[r]));
      else pass_check();
    end
  endtask

  task automatic run_uniform_or_shift(bit shift);
    int mode;
    real accepted, offered;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    run_throughput(shift, mode, accepted, offered);
    $display("%s %s: offered %0.3f, accepted %0.3f flits per terminal per cycle", shift ? "group shift" : "uniform",
             mode_name(mode), offered, accepted);
    if (!shift && mode == 1) begin
      $display("uniform Valiant: accepted %0.3f, %0.1f%% of its %0.3f bound", accepted, 100.0 * accepted / ValiantBound,
               ValiantBound);
      if (accepted < 0.75 * ValiantBound)
        fail($sformatf("uniform Valiant: accepted throughput %0.3f, below %0.3f (75%% of its bound)",
                       accepted, 0.75 * ValiantBound));
      else pass_check();
    end else if (!shift && accepted < 0.75)
      fail($sformatf("uniform %s: accepted throughput %0.3f, specified at least 0.75", mode_name(mode), accepted));
    else if (shift && mode == 2 && accepted < 0.40)
      fail($sformatf("group shift UGAL-L: accepted throughput %0.3f, specified at least 0.40", accepted));
    else if (shift && mode == 0 && accepted > 0.125 * 1.02)
      fail($sformatf("group shift minimal: accepted throughput %0.3f above its 0.125 bound", accepted));
    else pass_check();
    report_decisions();
  endtask

  // Three groups leave exactly one intermediate, two groups none
  task automatic run_groups();
    int mode;
    if (!$value$plusargs("mode=%d", mode)) mode = 1;
    set_mode(mode);
    stream_masters('{1, 4, 0, 0, 0}, -1);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) master[r][t].bursts_left = bursts;
    for (int i = 0; i < bursts; i++) begin
      repeat (4) @(negedge clk);
      foreach (remote[j]) begin
        int middle;
        if (remote[j].link >= group_count - 1) continue;
        middle = (mode == 1) ? route_traffic.random_middle(remote[j].group, own_group) : -1;
        void'(route_traffic.request(remote[j].group, random_cluster(), middle));
      end
    end
    wait_route_traffic();
    $display("%0d groups, %s: %0d packets forwarded by remote intermediates, %0d heads arrived on a second global hop",
             group_count, mode_name(mode), route_traffic.forwarded, route_check.arrivals_second_hop);
    report_decisions();
    if (mode == 1 && group_count >= 3 && route_traffic.forwarded == 0)
      fail("Valiant with an eligible intermediate forwarded nothing through a remote group");
    for (int r = 0; r < NumRouters; r++)
    if (mode == 1 && group_count >= 3 && route_check.decisions[r] > 0 && route_check.nonminimal[r] == 0)
      fail($sformatf("router %0d: no nonminimal decision in Valiant mode with three groups", r));
    for (int r = 0; r < NumRouters; r++)
    if (group_count < 3 && route_check.nonminimal[r] != 0) fail("nonminimal decision with no eligible intermediate");
  endtask

  // Progressive re-route at router 1, whose port 24 sleeps while port 23 backs up
  task automatic run_progressive();
    int minimal_link, spare_link, destination;
    int wakes_before, diverted_a, diverted_b;
    logic [31:0] value;
    minimal_link = link_of(1, 23);
    spare_link = link_of(1, 24);
    destination = far_group(own_group, minimal_link);
    set_mode(3);
    write_all(12'h024, 20);
    write_all(12'h01C, 0);
    stream_masters('{0, 1, 0, 0, 0}, destination);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].valid_percent = 60;
      master[r][t].max_outstanding = 24;
    end

    for (int phase = 0; phase < 2; phase++) begin
      write_all(12'h020, (phase == 0) ? 1023 : 0);
      repeat (200) @(negedge clk);
      if (!route_check.power[1][24].acknowledge) fail("router 1 port 24 is not asleep before the phase starts");
      wakes_before = route_check.power[1][24].wakes;
      route_check.clear_counts();
      remote[minimal_link].credit_percent = 0;
      for (int t = 0; t < TermsUsed; t++) master[0][t].bursts_left = bursts;
      repeat (1500) @(negedge clk);
      remote[minimal_link].credit_percent = 80;
      wait_route_traffic();
      $display("progressive, penalty %0d: router 1 kept %0d and diverted %0d marked packets, port 24 woke %0d times",
               (phase == 0) ? 1023 : 0, route_check.kept[1], route_check.diverted[1],
               route_check.power[1][24].wakes - wakes_before);
      if (phase == 0) begin
        diverted_a = route_check.diverted[1];
        if (diverted_a != 0) fail($sformatf("penalty 1023: %0d packets diverted onto the sleeping port", diverted_a));
        if (route_check.power[1][24].wakes != wakes_before) fail("penalty 1023: the sleeping port was woken");
        if (route_check.kept[1] == 0) fail("penalty 1023: no marked packet re-evaluated at router 1");
      end else begin
        diverted_b = route_check.diverted[1];
        if (diverted_b == 0) fail("penalty 0: no packet diverted onto the idle global port");
        if (diverted_b != 0 && route_check.power[1][24].wakes == wakes_before)
          fail("penalty 0: diverted packets left without a wake of port 24");
      end
      read_reg(1, 12'h404, value);
      $display("router 1: PROGRESSIVE reads %0d", value);
    end
  endtask

  // One burst of the light scenario's schedule
  typedef struct {
    int cycle;
    int router;
    int term;
    int group;
    int target_router;
    int target_term;
    bit write;
  } light_burst_t;

  // Light UGAL-L traffic wakes fewer links with a high penalty. Both phases replay one schedule of
  // bursts, each with its master, target and direction fixed, so that they differ only in the penalty.
  task automatic run_light();
    light_burst_t schedule[$];
    int wakes[2];
    set_mode(2);
    write_all(12'h024, 30);
    stream_masters('{0, 1, 0, 0, 0}, -1);
    for (int cycle_index = 0; cycle_index < 8000; cycle_index++)
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++)
    if (draw(0.004)) begin
      light_burst_t burst;
      burst.cycle = cycle_index;
      burst.router = r;
      burst.term = t;
      burst.group = (own_group + pick(0, group_count - 1)) % group_count;
      burst.target_router = pick(0, NumRouters - 1);
      burst.target_term = pick(0, TermsUsed - 1);
      burst.write = chance(50);
      schedule.push_back(burst);
    end

    for (int phase = 0; phase < 2; phase++) begin
      int start_wakes, next;
      write_all(12'h020, (phase == 0) ? 0 : 1023);
      repeat (300) @(negedge clk);
      start_wakes = route_check.total_wakes();
      next = 0;
      for (int cycle_index = 0; cycle_index < 8000; cycle_index++) begin
        @(negedge clk);
        while (next < schedule.size() && schedule[next].cycle == cycle_index) begin
          group_master from;
          from = master[schedule[next].router][schedule[next].term];
          from.write_percent = schedule[next].write ? 100 : 0;
          from.fixed_group = schedule[next].group;
          from.hot_router = schedule[next].target_router;
          from.hot_term = schedule[next].target_term;
          from.weight = (schedule[next].group == own_group) ? '{0, 0, 0, 1, 0} : '{0, 1, 0, 0, 0};
          from.bursts_left++;
          next++;
        end
      end
      trim_masters();
      wait_route_traffic();
      wakes[phase] = route_check.total_wakes() - start_wakes;
      $display("light UGAL-L, penalty %0d: %0d link wakes", (phase == 0) ? 0 : 1023, wakes[phase]);
      begin
        int decided, detoured;
        decided = 0;
        detoured = 0;
        for (int r = 0; r < NumRouters; r++) begin
          decided += route_check.decisions[r];
          detoured += route_check.nonminimal[r];
        end
        $display("light UGAL-L, penalty %0d: %0d source decisions, %0d nonminimal", (phase == 0) ? 0 : 1023, decided,
                 detoured);
        for (int r = 0; r < NumRouters; r++) begin
          string line;
          line = $sformatf("light UGAL-L, penalty %0d: router %0d wakes", (phase == 0) ? 0 : 1023, r);
          foreach (PowerPorts[i]) line = {line, $sformatf(" %0d:%0d", PowerPorts[i], route_check.power[r][PowerPorts[i]].wakes)};
          $display("%s", line);
        end
        route_check.clear_counts();
      end
    end
    if (wakes[1] >= wakes[0])
      fail($sformatf("penalty 1023 woke %0d links, penalty 0 woke %0d on the same traffic", wakes[1], wakes[0]));
    else pass_check();
  endtask

  // One marked packet re-evaluated at router 1
  task automatic run_zero_load();
    int destination;
    destination = far_group(own_group, link_of(1, 23));
    set_mode(3);
    stream_masters('{0, 1, 0, 0, 0}, destination);
    master[0][0].write_percent = 0;
    route_check.record_hops = 1;
    for (int i = 0; i < 4; i++) begin
      master[0][0].bursts_left = 1;
      wait_route_traffic();
      repeat (100) @(negedge clk);
    end
    route_check.record_hops = 0;
    foreach (route_check.hop_latency[i]) begin
      $display("zero-load progressive hop at router %0d: %0d cycles (%s)", route_check.hop_router[i],
               route_check.hop_latency[i], route_check.hop_diverted[i] ? "diverted" : "kept minimal");
      if (route_check.hop_latency[i] != 10)
        fail($sformatf("progressive hop took %0d cycles, specified 10", route_check.hop_latency[i]));
      else pass_check();
    end
    if (route_check.hop_latency.size() != 4)
      fail($sformatf("%0d progressive re-evaluations seen, expected 4", route_check.hop_latency.size()));
  endtask

  // SLEEP_CYCLES and WAKES of every link port against the pins
  task automatic check_power_counters();
    for (int r = 0; r < NumRouters; r++)
    foreach (PowerPorts[i]) begin
      int p;
      longint sleep_before, sleep_after;
      int wakes_before, wakes_after;
      logic [31:0] sleep_count, wake_count;
      p = PowerPorts[i];
      sleep_before = route_check.power[r][p].sleep_cycles;
      wakes_before = route_check.power[r][p].wakes;
      read_reg(r, 12'h608 + 12'(16 * p), sleep_count);
      read_reg(r, 12'h60C + 12'(16 * p), wake_count);
      sleep_after = route_check.power[r][p].sleep_cycles;
      wakes_after = route_check.power[r][p].wakes;
      if (longint'(sleep_count) < sleep_before || longint'(sleep_count) > sleep_after)
        fail($sformatf("router %0d port %0d: SLEEP_CYCLES reads %0d, pins show %0d", r, p, sleep_count, sleep_before));
      else pass_check();
      if (int'(wake_count) < wakes_before || int'(wake_count) > wakes_after)
        fail($sformatf("router %0d port %0d: WAKES reads %0d, pins show %0d (%0d cancelled sleeps)", r, p, wake_count,
                       wakes_before, route_check.power[r][p].cancels));
      else pass_check();
    end
  endtask

  function automatic int power_total(int what);
    int total;
    total = 0;
    for (int r = 0; r < NumRouters; r++)
    foreach (PowerPorts[i]) begin
      route_power_port port;
      port = route_check.power[r][PowerPorts[i]];
      total += (what == 0) ? port.wakes : (what == 1) ? port.cancels : port.sleeps;
    end
    return total;
  endfunction

  // Sparse traffic that finds its output ports asleep
  task automatic sparse_traffic(int cycles, int gap);
    for (int cycle_index = 0; cycle_index < cycles; cycle_index++) begin
      @(negedge clk);
      if (pick(1, gap) == 1) begin
        int j;
        j = pick(0, group_count - 2);
        if (chance(50)) void'(route_traffic.request(remote[j].group, random_cluster(), -1));
        else begin
          int target;
          target = remote[pick(0, group_count - 2)].group;
          if (target != remote[j].group) route_traffic.through_us(remote[j].group, target);
        end
      end
      if (pick(1, 4 * gap) == 1) master[pick(0, NumRouters - 1)][pick(0, TermsUsed - 1)].bursts_left++;
    end
    trim_masters();
    wait_route_traffic();
  endtask

  // Wake bound over several wake latencies and cable delays
  task automatic run_wake();
    int latencies[4] = '{4, 16, 40, 100};
    int cables[4] = '{1, 40, 200, 5};
    wake_worst = 1;
    route_check.check_wake_bound = 1;
    stream_masters('{1, 2, 0, 0, 0}, -1);
    write_all(12'h024, 6);
    for (int c = 0; c < 4; c++) begin
      foreach (link[l]) begin
        link[l].cable_delay = cables[c];
        link[l].credit_delay = cables[c];
        link[l].wake_max = latencies[c];
      end
      foreach (remote[j]) remote[j].wake_max = latencies[c];
      write_all(12'h028, latencies[c]);
      route_check.wake_latency = latencies[c];
      route_check.wake_hops = 0;
      route_check.wake_worst = 0;
      route_check.wake_excess_worst = 0;
      sparse_traffic(6000, 60);
      $display("wake latency %0d, cable %0d: %0d heads found their port asleep, worst %0d cycles (latency + %0d)",
               latencies[c], cables[c], route_check.wake_hops, route_check.wake_worst,
               route_check.wake_excess_worst);
      if (route_check.wake_hops == 0) fail($sformatf("wake latency %0d: no head met a sleeping port", latencies[c]));
    end
    check_power_counters();
  endtask

  // Marked heads from router 0, re-evaluated at router 1 and diverted onto its sleeping global port 24, at
  // several wake latencies. Port 23 keeps its first flits uncredited, so with no sleep penalty and no
  // threshold every later re-evaluation takes port 24. Each burst starts a swept gap after the last head
  // left port 24, so that heads meet it in every phase of its idle timer and handshake.
  // Router 0 never sleeps, because a wake of its local link would move the heads' arrival by the wake
  // latency and the sweep would skip the phases that last a cycle or two.
  task automatic run_divert();
    int latencies[3] = '{8, 30, 60};
    int minimal_link, destination, idle_time, travel_low, travel_high;
    route_power_port spare;
    minimal_link = link_of(1, 23);
    destination = far_group(own_group, minimal_link);
    if (!$value$plusargs("idle_time=%d", idle_time)) idle_time = 24;
    set_mode(3);
    write_all(12'h01C, 0);
    write_all(12'h020, 0);
    write_all(12'h024, idle_time);
    void'(apb[0].push(1, 12'h024, 0, 0));
    wait_apb();
    wake_worst = 1;
    ack_delay_max = 1;
    route_check.check_wake_bound = 1;
    stream_masters('{0, 1, 0, 0, 0}, destination);
    for (int t = 0; t < TermsUsed; t++) master[0][t].write_percent = 0;
    spare = route_check.power[1][24];

    foreach (latencies[c]) begin
      foreach (link[l]) link[l].wake_max = latencies[c];
      foreach (remote[j]) remote[j].wake_max = latencies[c];
      write_all(12'h028, latencies[c]);
      route_check.wake_latency = latencies[c];
      route_check.late_wake_hops = 0;
      route_check.late_wake_worst = 0;
      route_check.late_wake_phases = '{0, 0, 0, 0};
      route_check.clear_counts();
      spare.clear_wake_times();
      travel_low = 1 << 30;
      travel_high = 0;

      // Port 23 holds the credits of the first request
      remote[minimal_link].credit_percent = 0;
      for (int gap = -1; gap <= idle_time + 10; gap++) begin
        longint issued;
        int moved;
        moved = route_check.kept[1] + route_check.diverted[1];
        master[0][(gap + 1) % TermsUsed].bursts_left++;
        issued = now;
        while (route_check.kept[1] + route_check.diverted[1] == moved && now - issued < 5000) @(negedge clk);
        if (now - issued >= 5000) fail($sformatf("wake latency %0d: burst not re-evaluated at router 1", latencies[c]));
        if (route_check.marked_entry - issued < travel_low) travel_low = int'(route_check.marked_entry - issued);
        if (route_check.marked_entry - issued > travel_high) travel_high = int'(route_check.marked_entry - issued);
        repeat (gap + 1) @(negedge clk);
      end
      remote[minimal_link].credit_percent = 100;
      wait_route_traffic();

      $display("divert, wake latency %0d: router 1 kept %0d and diverted %0d, %0d heads met a sleeping port, worst cycle %0d, bound %0d",
               latencies[c], route_check.kept[1], route_check.diverted[1], route_check.late_wake_hops,
               route_check.late_wake_worst, (7 + latencies[c] > 10) ? 7 + latencies[c] : 10);
      $display("divert, wake latency %0d: phases %0d requested, %0d asleep, %0d request rising; %0d to %0d cycles from burst to router 1; port 24 woke %0d times in %0d to %0d cycles",
               latencies[c], route_check.late_wake_phases[1], route_check.late_wake_phases[2],
               route_check.late_wake_phases[3], travel_low, travel_high, spare.wakes_timed, spare.wake_shortest,
               spare.wake_longest);
      if (route_check.diverted[1] == 0) fail($sformatf("wake latency %0d: no head diverted", latencies[c]));
      if (route_check.late_wake_phases[2] == 0 || route_check.late_wake_phases[1] == 0)
        fail($sformatf("wake latency %0d: no re-evaluated head met port 24 asleep, or with only its request high",
                       latencies[c]));
      if (spare.wakes_timed == 0 || spare.wake_shortest != latencies[c] || spare.wake_longest != latencies[c])
        fail($sformatf("wake latency %0d: port 24 woke %0d times in %0d to %0d cycles", latencies[c],
                       spare.wakes_timed, spare.wake_shortest, spare.wake_longest));
      else pass_check();
    end
  endtask

  // Tiny class caps on local links, so the last credit is often spent as the idle timer expires
  task automatic run_last_credit();
    set_enable(0);
    write_all(12'h034, 32'h0003_0003);
    foreach (link[l]) begin
      link[l].cap = '{3, 3};
      link[l].credit_delay = 40;
    end
    set_enable(1);
    write_all(12'h024, 1);
    stream_masters('{1, 0, 0, 0, 0}, -1);
    last_credit_hits = 0;
    credits_while_asleep = 0;
    for (int round = 0; round < bursts; round++) begin
      int r, t;
      r = pick(0, NumRouters - 1);
      t = pick(0, TermsUsed - 1);
      master[r][t].bursts_left += pick(1, 4);
      repeat (pick(20, 120)) @(negedge clk);
      if (round % 10 == 9) write_all(12'h024, pick(1, 3));
    end
    wait_route_traffic();
    $display("last credit: %0d sleep requests within 3 cycles of a flit that spent its VC's last credit, %0d credits returned while asleep, %0d wakes",
             last_credit_hits, credits_while_asleep, power_total(0));
    if (last_credit_hits == 0) fail("no sleep request rose as the last credit was spent");
    if (credits_while_asleep == 0) fail("no credit came back while a port slept");
    check_power_counters();
  endtask

  // Sleep request falling before acknowledge
  task automatic run_cancel();
    ack_delay_max = 40;
    write_all(12'h024, 3);
    stream_masters('{1, 2, 0, 0, 0}, -1);
    sparse_traffic(20000, 25);
    $display("cancelled sleeps: %0d cancelled, %0d wakes, %0d sleeps", power_total(1), power_total(0), power_total(2));
    if (power_total(1) == 0) fail("no sleep request fell before its acknowledge");
    check_power_counters();
  endtask

  task automatic run_route_scenario(string name);
    route_on = 1;
    route_checked = 1;
    case (name)
      "uniform": run_uniform_or_shift(0);
      "shift": run_uniform_or_shift(1);
      "groups": run_groups();
      "progressive": run_progressive();
      "light": run_light();
      "zeroload": run_zero_load();
      "wake": run_wake();
      "divert": run_divert();
      "lastcredit": run_last_credit();
      "cancel": run_cancel();
      default: fail($sformatf("unknown scenario %s", name));
    endcase
    $display("routing checker: %0d heads, %0d transit packets sent through the group, %0d seen out",
             route_check.heads, route_traffic.transit_sent, route_traffic.transit_seen);
  endtask
