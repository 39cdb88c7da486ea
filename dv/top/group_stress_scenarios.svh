// Link reset, stalled memory and full table scenarios of the group test, included in tb

  function automatic void stress_masters(int weight[5], int write_percent);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].weight = weight;
      master[r][t].write_percent = write_percent;
      master[r][t].full_lines = 1;
      master[r][t].max_len = 1;
      master[r][t].valid_percent = 100;
      master[r][t].bursts_left = 0;
    end
  endfunction

  task automatic read_sum(logic [11:0] base, int stride, int count, output int total);
    group_apb_op ops[NumRouters][$];
    for (int r = 0; r < NumRouters; r++)
    for (int k = 0; k < count; k++) ops[r].push_back(apb[r].push(0, base + 12'(stride * k), 0, 0));
    wait_apb();
    total = 0;
    for (int r = 0; r < NumRouters; r++) foreach (ops[r][k]) total += int'(ops[r][k].read_data);
  endtask

  // A 3-flit packet half received at both ends of a router link
  function automatic bit link_mid_packet(int l);
    return link[l].arriving[0] && link[l].arriving[1];
  endfunction

  // The same on a remote link: the node receiving one and the remote group receiving one
  function automatic bit remote_mid_packet(int j);
    return remote[j].arriving && remote[j].checker_out.open_vc >= 0 && remote[j].checker_out.length == 3;
  endfunction

  function automatic void mark_all_caught();
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].mark_caught();
  endfunction

  // A router link and a remote link retrained under traffic, each taken down while 3-flit packets are
  // half across it both ways. Lines caught by a link going down may end OKAY or SLVERR, every lost packet
  // is counted once and costs its line one timeout, and lines taken after both links are back must end OKAY.
  task automatic run_link_reset();
    int rounds, timeout, caught_router, caught_remote, cut_total, poisoned;
    rounds = 3;
    timeout = 4000;
    write_all(12'h030, timeout);
    counts.flits_known = 0;
    counts.timeouts_known = 0;
    counts.losses_known = 0;
    stress_masters('{1, 2, 0, 0, 0}, 60);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].num_ids = 4;
      master[r][t].max_outstanding = 16;
      master[r][t].timeouts_allowed = 1;
      master[r][t].caught_only = 1;
      master[r][t].bursts_left = bursts;
    end
    caught_router = 0;
    caught_remote = 0;

    for (int round = 0; round < rounds; round++) begin
      int l, j, tries;
      bit router_done, remote_done;
      l = pick(0, NumLocalLinks - 1);
      do j = pick(0, NumLinks - 1); while (remote[j].link >= group_count - 1);

      // Remote traffic of the round goes over the link to be cut
      for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].fixed_group = remote[j].group;
      repeat (pick(300, 800)) @(negedge clk);

      // Wait for packets half across, and take each link down alone
      router_done = 0;
      remote_done = 0;
      for (tries = 0; tries < 6000 && !(router_done && remote_done); tries++) begin
        @(negedge clk);
        if (!router_done && (link_mid_packet(l) || tries == 5999)) begin
          if (link_mid_packet(l)) caught_router++;
          mark_all_caught();
          links_down++;
          link[l].link_down(pick(50, 200));
          router_done = 1;
          $display("link reset %0d: %s down at cycle %0d", round, link[l].name, now);
        end
        if (!remote_done && (remote_mid_packet(j) || tries == 5999)) begin
          if (remote_mid_packet(j)) caught_remote++;
          mark_all_caught();
          links_down++;
          remote[j].link_down(pick(50, 200));
          remote_done = 1;
          $display("link reset %0d: global link to group %0d down at cycle %0d", round, remote[j].group, now);
        end
      end
      while (!link[l].up || !remote[j].up) @(negedge clk);
      links_down = 0;
      $display("link reset %0d: both links up again at cycle %0d", round, now);
    end

    wait_traffic();
    wait_remotes();

    // A packet that one of our outputs was sending as its link fell counts in that router's ROUTE_DROPS,
    // and again where its first part ends (filler flits, a head lost on the lanes or a remote group), so it
    // is taken off the packets lost outside the nodes
    counts.lost_outside = 0;
    poisoned = 0;
    foreach (link[l]) counts.lost_outside += link[l].lost_heads - link[l].cut_sending;
    foreach (remote[j]) begin
      counts.lost_outside += remote[j].lost_packets + remote[j].lost_heads + remote[j].poisoned_packets -
          remote[j].cut_by_node;
      poisoned += remote[j].poisoned_packets;
    end
    read_sum(12'h514, 32, 8, cut_total);
    $display("link reset: %0d router links and %0d remote links cut in the middle of 3-flit packets both ways",
             caught_router, caught_remote);
    $display("link reset: %0d cut packets dropped by our endpoints, %0d by remote groups", cut_total, poisoned);
    begin
      int cut_sending;
      cut_sending = 0;
      foreach (link[l]) cut_sending += link[l].cut_sending;
      foreach (remote[j]) cut_sending += remote[j].cut_by_node;
      $display("link reset: %0d packets of our nodes were being sent as their link went down", cut_sending);
    end
    begin
      int late_flits;
      late_flits = 0;
      foreach (link[l]) late_flits += link[l].late_flits;
      foreach (remote[j]) late_flits += remote[j].late_flits;
      if (late_flits != 0) fail($sformatf("link reset: %0d flits sent with link-up low", late_flits));
      else pass_check();
    end
    if (caught_router == 0 || caught_remote == 0)
      fail("no link went down with 3-flit packets half across it in both directions");
    else pass_check();
    if (cut_total + poisoned == 0) fail("no packet completed with filler flits reached its destination");
    else pass_check();

    // Lines taken now must all end OKAY
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].timeouts_allowed = 0;
      master[r][t].bursts_left = bursts / 4;
    end
    wait_traffic();
  endtask

  // Responses delivered to the masters of one set, in bursts
  function automatic int bursts_done_by(int routers[$], int terms[$]);
    int total;
    total = 0;
    foreach (routers[i]) total += master[routers[i]][terms[i]].bursts_done;
    return total;
  endfunction

  // Cluster (1,0) is the hot spot and its memory stops taking requests. Its ejection buffer must hold to
  // the link rule (terminal link checker), and the responses to other clusters and to cluster (1,0) itself
  // must flow during the stall at no less than half their rate before it.
  task automatic run_hot_stall();
    int flow_routers[$] = '{1, 1, 3, 3};
    int flow_terms[$] = '{0, 1, 0, 1};
    int flow_targets[4][2] = '{'{2, 1}, '{3, 0}, '{1, 1}, '{0, 1}};
    int window, rate_before, rate_during, start;
    window = 3000;
    stress_masters('{0, 0, 0, 1, 0}, 60);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].hot_router = 1;
      master[r][t].hot_term = 0;
      master[r][t].max_outstanding = 16;
      master[r][t].bursts_left = 100000;
    end
    foreach (flow_routers[i]) begin
      group_master flow;
      flow = master[flow_routers[i]][flow_terms[i]];
      flow.hot_router = flow_targets[i][0];
      flow.hot_term = flow_targets[i][1];
      flow.write_percent = 30;
      flow.ready_percent = 100;
    end
    foreach (remote[j]) begin
      remote[j].source_router = 1;
      remote[j].source_term = 0;
      remote[j].source_left = bursts;
    end

    repeat (1000) @(negedge clk);
    start = bursts_done_by(flow_routers, flow_terms);
    repeat (window) @(negedge clk);
    rate_before = bursts_done_by(flow_routers, flow_terms) - start;

    memory[1][0].hold_ready_percent = 0;
    memory[1][0].hold_until = now + 2 * window + 1000;
    repeat (window) @(negedge clk);
    start = bursts_done_by(flow_routers, flow_terms);
    repeat (window) @(negedge clk);
    rate_during = bursts_done_by(flow_routers, flow_terms) - start;
    $display("hot stall: other traffic completed %0d bursts in %0d cycles before the stall and %0d during it", rate_before,
             window, rate_during);
    if (rate_before == 0 || 2 * rate_during < rate_before)
      fail($sformatf("hot stall: responses fell from %0d to %0d bursts per %0d cycles", rate_before, rate_during, window));
    else pass_check();

    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].bursts_left = 0;
    wait_traffic();
    wait_remotes();
  endtask

  // Clusters (0,0) and (1,0) read each other while both memories take requests and answer none, until both
  // target tables are full and responses queue behind requests at both terminal inputs. Every round starts
  // from a drained group with a new supply of bursts, so that each one fills both tables. The run must
  // finish under the cycle watchdog.
  // Reads only, because a held same-line write takes a target entry without reaching the memory port,
  // where the table is observed
  task automatic run_two_stall();
    int fill_limit, full_hold;
    fill_limit = 3000;
    full_hold = 1000;
    stress_masters('{0, 0, 0, 1, 0}, 0);
    for (int r = 0; r < 2; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].window = 'h40_0000;
      master[r][t].hot_router = 1 - r;
      master[r][t].hot_term = 0;
      master[r][t].num_ids = 8;
      master[r][t].max_len = 5;
      master[r][t].max_outstanding = 64;
    end

    for (int round = 0; round < 3; round++) begin
      longint start;
      int filled[2];

      // Stall both memories and feed their requesters
      start = now;
      for (int r = 0; r < 2; r++) begin
        memory[r][0].hold_ready_percent = 100;
        memory[r][0].hold_until = now + fill_limit + full_hold;
        filled[r] = -1;
      end
      for (int r = 0; r < 2; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].bursts_left = bursts;

      // Wait for both tables
      while (now - start < fill_limit && (filled[0] < 0 || filled[1] < 0)) begin
        @(negedge clk);
        for (int r = 0; r < 2; r++)
        if (filled[r] < 0 && memory[r][0].outstanding >= int'(DefaultCfg.target_entries)) filled[r] = int'(now - start);
      end
      $display("two stall %0d: memory (0,0) took %0d transactions%s, memory (1,0) %0d%s", round,
               memory[0][0].outstanding, (filled[0] < 0) ? "" : $sformatf(", full after %0d cycles", filled[0]),
               memory[1][0].outstanding, (filled[1] < 0) ? "" : $sformatf(", full after %0d cycles", filled[1]));
      if (filled[0] < 0 || filled[1] < 0) begin
        fail($sformatf("two stall %0d: a target table did not fill in %0d cycles while its memory stalled", round,
                       fill_limit));
        break;
      end
      pass_check();

      // Both full, then release
      for (int r = 0; r < 2; r++) memory[r][0].hold_until = now + full_hold;
      repeat (full_hold) @(negedge clk);
      $display("two stall %0d: memories hold %0d and %0d transactions after %0d cycles full, %0d and %0d bursts left",
               round, memory[0][0].outstanding, memory[1][0].outstanding, full_hold,
               master[0][0].bursts_left + master[0][1].bursts_left, master[1][0].bursts_left + master[1][1].bursts_left);
      wait_traffic();
    end
    wait_traffic();
  endtask

  // Endpoints write to each other at full rate, with memory backpressure and the class caps at their
  // smallest value, so every VC lives on its reserved packet
  task automatic run_storm();
    int cap;
    if (!$value$plusargs("cap=%d", cap)) cap = 3;
    set_enable(0);
    for (int r = 0; r < NumRouters; r++) begin
      void'(apb[r].push(1, 12'h034, 32'(cap) | (32'(cap) << 16), 0));
      void'(apb[r].push(1, 12'h038, 32'(cap) | (32'(cap) << 16), 0));
    end
    wait_apb();
    foreach (link[l]) link[l].cap = '{cap, cap};
    foreach (remote[j]) remote[j].cap = '{cap, cap};
    set_enable(1);
    stress_masters('{3, 1, 0, 0, 0}, 90);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].max_len = 5;
      master[r][t].max_outstanding = 32;
      master[r][t].bursts_left = bursts;
      memory[r][t].ready_percent = 25;
    end
    wait_traffic();
  endtask

  // Cluster (0,0) keeps more than 512 line requests of one ID outstanding to a remote group whose memory
  // answers after up to 3,000 cycles and out of order. A node of our group cannot be the target, because
  // its 64-entry target table and the buffers on the way hold fewer than 512 requests. The table takes 512,
  // one line waits for its entry after the split, and each of AR and AW holds one more burst with one in its
  // split, so no more than 517 single-line bursts may be taken and unanswered.
  task automatic run_table_full();
    group_master single;
    int peak, ready_low;
    single = master[0][0];
    stress_masters('{0, 1, 0, 0, 0}, 20);
    single.fixed_group = remote[0].group;
    single.num_ids = 1;
    single.max_outstanding = 600;
    single.ready_percent = 100;
    single.bursts_left = 3 * bursts;
    remote[0].latency_max = 3000;
    peak = 0;
    ready_low = 0;
    while (!traffic_idle()) begin
      int taken;
      @(posedge clk);
      taken = single.lines_out();
      if (taken > peak) peak = taken;
      if (taken >= 512 && (single.req.ar_valid || single.req.aw_valid) && !cl_resp[0][0].ar_ready &&
          !cl_resp[0][0].aw_ready)
        ready_low++;
      if (taken > 517) begin
        fail($sformatf("table full: %0d lines taken and unanswered with one ID", taken));
        break;
      end
    end
    wait_traffic();
    wait_remotes();
    $display("table full: peak of %0d lines outstanding with one ID, %0d cycles with AR and AW held off", peak,
             ready_low);
    if (peak < 512) fail($sformatf("table full: only %0d lines outstanding at the peak", peak));
    else if (ready_low == 0) fail("table full: the initiator port never held a request off");
    else pass_check();
  endtask

  // Memory (1,0) takes requests but holds its responses past the timeout, so its initiators see SLVERR
  // and the responses that come later are dropped as late
  task automatic run_late();
    int late_total, timeouts_total;
    lifetime = 1000;
    write_all(12'h02C, lifetime);
    write_all(12'h030, 2500);
    counts.timeouts_known = 0;
    counts.flits_known = 0;
    stress_masters('{0, 0, 0, 1, 0}, 50);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].hot_router = 1;
      master[r][t].hot_term = 0;
      master[r][t].num_ids = 4;
      master[r][t].max_outstanding = 8;
      master[r][t].timeouts_allowed = 1;
      master[r][t].bursts_left = bursts;
    end
    repeat (500) @(negedge clk);
    memory[1][0].hold_ready_percent = 50;
    memory[1][0].hold_until = now + 5000;
    wait_traffic();
    read_sum(12'h508, 32, 8, late_total);
    read_sum(12'h504, 32, 8, timeouts_total);
    $display("late: %0d timeouts, %0d late responses dropped", timeouts_total, late_total);
    if (late_total == 0 || timeouts_total == 0) fail("late: no response arrived after its timeout");
    else pass_check();
  endtask
