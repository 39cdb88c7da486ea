// Endpoint-level test: three endpoints of one router joined by a router model
`timescale 1ns / 1ps

module tb;
  import cj_pkg::*;
  import ep_ref_pkg::*;
  import ep_bfm_pkg::*;
  import ep_bench_pkg::*;

  logic clk;
  logic rst_ni;
  router_cfg_t cfg;
  axi_req_t slv_req[NumEndpoints];
  axi_resp_t slv_resp[NumEndpoints];
  axi_req_t mst_req[NumEndpoints];
  axi_resp_t mst_resp[NumEndpoints];
  flit_t tx_flit[NumEndpoints];
  credit_t tx_credit[NumEndpoints];
  flit_t rx_flit[NumEndpoints];
  credit_t rx_credit[NumEndpoints];
  logic drained[NumEndpoints];
  logic [NumEventPins-1:0] events[NumEndpoints];

  for (genvar e = 0; e < NumEndpoints; e++) begin : g_endpoint
    cj_endpoint #(
        .TermIndex(term_of(e))
    ) u_endpoint (
        .clk_i(clk),
        .rst_ni(rst_ni),
        .cfg_i(cfg),
        .slv_req_i(slv_req[e]),
        .slv_resp_o(slv_resp[e]),
        .mst_req_o(mst_req[e]),
        .mst_resp_i(mst_resp[e]),
        .tx_flit_o(tx_flit[e]),
        .tx_credit_i(tx_credit[e]),
        .rx_flit_i(rx_flit[e]),
        .rx_credit_o(rx_credit[e]),
        .event_request_o(events[e][0]),
        .event_timeout_o(events[e][1]),
        .event_late_o(events[e][2]),
        .event_decerr_o(events[e][3]),
        .event_lifetime_drop_o(events[e][4]),
        .event_route_drop_o(events[e][5]),
        .drained_o(drained[e]),
        .event_rsp_route_drop_o(events[e][6]),
        .cut_event_o(events[e][7])
    );
  end

  ep_bench bench;
  ep_network net;
  ep_master masters[NumEndpoints];
  ep_memory memories[NumEndpoints];
  longint now;
  longint max_cycles;
  bit models_ready;
  bit was_in_reset;
  int enable_low_cycles;
  int reset_count;
  int paired_decerr;
  longint timeout_times[NumEndpoints][$];
  longint drop_times[NumEndpoints][$];

  // IDs and lines of the directed scenarios
  localparam logic [7:0] IdA = 8'h21;
  localparam logic [7:0] IdB = 8'h42;
  localparam logic [7:0] IdC = 8'h63;
  localparam logic [7:0] IdD = 8'h84;
  localparam logic [7:0] Ids[4] = '{IdA, IdB, IdC, IdD};

  // The timeout pin may trail the completion it reports, so a release may be seen a few cycles early
  localparam int EventSlack = 4;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Outputs that must be low while in reset
  function automatic void check_reset_outputs();
    for (int e = 0; e < NumEndpoints; e++) begin
      if (slv_resp[e].aw_ready || slv_resp[e].w_ready || slv_resp[e].ar_ready || slv_resp[e].b_valid ||
          slv_resp[e].r_valid)
        fail($sformatf("endpoint %0d: initiator ready or valid high in reset", e));
      if (mst_req[e].aw_valid || mst_req[e].w_valid || mst_req[e].ar_valid || mst_req[e].b_ready || mst_req[e].r_ready)
        fail($sformatf("endpoint %0d: memory port ready or valid high in reset", e));
      if (tx_flit[e].valid || rx_credit[e].valid) fail($sformatf("endpoint %0d: flit or credit sent in reset", e));
    end
    pass_check();
  endfunction

  // Models step once per edge on the values sampled before it
  always @(posedge clk) begin
    now = now + 1;
    if (models_ready) begin
      bench.set_time(now, cfg);
      if (!rst_ni) begin
        check_reset_outputs();
        if (!was_in_reset) bench.reset();
        was_in_reset = 1;
      end else begin
        was_in_reset = 0;
        bench.count_events(events);
        for (int e = 0; e < NumEndpoints; e++) begin
          if (events[e][EventTimeout] === 1'b1) timeout_times[e].push_back(now);
          if (events[e][EventLifetimeDrop] === 1'b1) drop_times[e].push_back(now);
        end

        // AW and AR of one initiator port both waiting with a decode error
        for (int e = 0; e < NumEndpoints; e++)
        if (slv_req[e].aw_valid && slv_req[e].ar_valid && decode_error(slv_req[e].aw.addr)
            && decode_error(slv_req[e].ar.addr))
          paired_decerr++;

        // Initiator ports stop taking requests while ENABLE is low
        if (!cfg.enable) enable_low_cycles++;
        else enable_low_cycles = 0;
        for (int e = 0; e < NumEndpoints; e++)
        if (enable_low_cycles > 1 && ((slv_req[e].aw_valid && slv_resp[e].aw_ready) ||
                                        (slv_req[e].ar_valid && slv_resp[e].ar_ready)))
          fail($sformatf("endpoint %0d accepted a request with ENABLE low", e));

        bench.step(slv_resp, tx_flit, mst_req, rx_credit);
      end
      for (int e = 0; e < NumEndpoints; e++) begin
        slv_req[e]   <= masters[e].req;
        mst_resp[e]  <= memories[e].rsp;
        rx_flit[e]   <= net.rx_flit[e];
        tx_credit[e] <= net.tx_credit[e];
      end
    end
    if (now > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", now));
      dump_state();
      $fatal(1, "watchdog expired after %0d cycles", now);
    end
  end

  // Where a hang sits
  function automatic void dump_state();
    for (int e = 0; e < NumEndpoints; e++) begin
      int reads, writes;
      reads  = 0;
      writes = 0;
      for (int id = 0; id < 256; id++) begin
        reads += masters[e].read_out[id].size();
        writes += masters[e].write_out[id].size();
      end
      $display("master %0d: %0d to generate, %0d in flight, %0d reads and %0d writes issued, AR %0d AW %0d W %0d", e,
               masters[e].bursts_left, masters[e].in_flight, reads, writes, masters[e].ar_current != null,
               masters[e].aw_current != null, masters[e].w_order.size());
      $display("memory %0d: %0d outstanding; network: %0d waiting, %0d credits queued, in %p out %p", e,
               memories[e].outstanding, net.waiting[e].size(), net.credit_vc[e].size(), net.in_used[e],
               net.out_used[e]);
    end
    $display("network: %0d held, %0d requests in flight", net.held.size(), net.inflight.size());
  endfunction

  function automatic string line_states(ep_burst burst);
    string text;
    text = "";
    foreach (burst.lines[l])
    text = {
      text,
      $sformatf(
          " [line %h sent %0d@%0d seen %0d dropped %0d delivered %0d@%0d]",
          burst.lines[l].line,
          burst.lines[l].sent,
          burst.lines[l].sent_time,
          burst.lines[l].response_seen,
          burst.lines[l].dropped,
          burst.lines[l].delivered,
          burst.lines[l].delivered_time
      )
    };
    return text;
  endfunction

  // A burst waiting far beyond TIMEOUT means a lost response
  function automatic void check_progress(longint limit);
    for (int e = 0; e < NumEndpoints; e++)
    for (int id = 0; id < 256; id++) begin
      if (masters[e].read_out[id].size() != 0 && now - masters[e].read_out[id][0].issue_time > limit)
        fail($sformatf(
             "master %0d: read ID %0d outstanding for %0d cycles:%s",
             e,
             id,
             now - masters[e].read_out[id][0].issue_time,
             line_states(
                 masters[e].read_out[id][0]
             )
             ));
      if (masters[e].write_out[id].size() != 0 && now - masters[e].write_out[id][0].issue_time > limit)
        fail($sformatf(
             "master %0d: write ID %0d outstanding for %0d cycles:%s",
             e,
             id,
             now - masters[e].write_out[id][0].issue_time,
             line_states(
                 masters[e].write_out[id][0]
             )
             ));
    end
  endfunction

  task automatic wait_idle(longint limit);
    while (!bench.all_idle()) begin
      @(posedge clk);
      if (limit > 0 && now % 256 == 0) check_progress(limit);
    end
  endtask

  task automatic apply_reset(int cycles, bit probe);
    ep_burst read_probe, write_probe;
    @(posedge clk);
    rst_ni <= 1'b0;
    repeat (cycles) @(posedge clk);
    cfg.incarnation = cfg.incarnation + 8'd1;
    for (int e = 0; e < NumEndpoints; e++) masters[e].epoch++;

    // Requests presented before the release must wait for it
    if (probe) begin
      read_probe = masters[0].make_burst(0);
      masters[0].in_flight++;
      masters[0].ar_current = read_probe;
      masters[0].req.ar_valid = 1'b1;
      masters[0].req.ar = read_probe.ax;
      write_probe = masters[1].make_burst(1);
      masters[1].in_flight++;
      masters[1].aw_current = write_probe;
      masters[1].w_order.push_back(write_probe);
      masters[1].req.aw_valid = 1'b1;
      masters[1].req.aw = write_probe.ax;
      masters[1].req.w_valid = 1'b1;
      masters[1].req.w.data = write_probe.wdata[0];
      masters[1].req.w.strb = write_probe.wstrb[0];
      masters[1].req.w.last = (write_probe.beats() == 1);
      @(posedge clk);
    end
    rst_ni <= 1'b1;
    reset_count++;
  endtask

  // Plusarg knobs shared by the scenarios
  task automatic setup_random(int bursts);
    int value;
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].bursts_left = bursts;
      masters[e].max_outstanding = 24;
      masters[e].num_ids = 8;
      masters[e].max_len = 15;
      masters[e].window = 2048;
      masters[e].decerr_percent = 4;
      masters[e].shared_percent = 5;
      masters[e].error_percent = 5;
      memories[e].latency_max = 40;
      memories[e].ready_percent = 70;
      if ($test$plusargs("mem_interleave")) memories[e].interleave = 1;
      if ($value$plusargs("len=%d", value)) masters[e].max_len = value;
      if ($value$plusargs("ids=%d", value)) masters[e].num_ids = value;
      if ($value$plusargs("outstanding=%d", value)) masters[e].max_outstanding = value;
      if ($value$plusargs("mem_latency=%d", value)) memories[e].latency_max = value;
      if ($test$plusargs("full_lines")) masters[e].full_lines = 1;
    end
    if ($value$plusargs("credit_delay=%d", value)) net.credit_delay_max = value;
    net.delay_max = 30;
    net.credit_delay_max = 4;
    net.send_percent = 80;
    net.body_gap_max = 2;
    if ($value$plusargs("timeout=%d", value)) cfg.timeout = 20'(value);
    if ($value$plusargs("cap_local=%d", value)) begin
      cfg.class_cap_local[0] = CountWidth'(value);
      cfg.class_cap_local[1] = CountWidth'(value);
    end
  endtask

  // ENABLE changes between edges, because the initiator readies follow it without a register
  task automatic toggle_enable();
    repeat (20) begin
      repeat (pick(200, 600)) @(posedge clk);
      @(negedge clk) cfg.enable = 1'b0;
      repeat (pick(20, 120)) @(posedge clk);
      @(negedge clk) cfg.enable = 1'b1;
    end
  endtask

  // Full offered load of one-line bursts with a long response path. The run must keep its busiest
  // terminal link 80% busy. With +absolute every master must also carry 0.8 lines per cycle, which
  // is above what one terminal link can carry for this traffic.
  task automatic run_throughput(int bursts, bit absolute);
    int warmup, span, delay, lines, busiest, link_in[NumEndpoints], link_out[NumEndpoints];
    int flits, conflicts, overtaken, open_peak;
    longint open_sum, latency_sum, cycles;
    real rate, bound;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
    if (!$value$plusargs("span=%d", span)) span = 6000;
    if (!$value$plusargs("response_delay=%d", delay)) delay = 400;
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].bursts_left = bursts;
      masters[e].num_ids = 16;
      masters[e].write_percent = 50;
      masters[e].full_lines = 1;
      masters[e].max_len = 1;
      masters[e].window = 16384;
      masters[e].max_outstanding = 640;
      masters[e].valid_percent = 100;
      masters[e].ready_percent = 100;
      memories[e].latency_min = 1;
      memories[e].latency_max = 4;
      memories[e].ready_percent = 100;
    end
    net.response_delay = delay;
    net.delay_max = 0;
    net.credit_delay_max = 0;
    net.send_percent = 100;
    net.body_gap_max = 0;

    repeat (warmup) @(posedge clk);
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].start_window();
      link_in[e]  = net.link_in[e];
      link_out[e] = net.link_out[e];
    end
    repeat (span) @(posedge clk);
    busiest = 0;
    flits = 0;
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].measuring = 0;
      if (masters[e].bursts_left == 0) fail($sformatf("master %0d ran out of bursts inside the window", e));
      masters[e].stop_offering();
      link_in[e]  = net.link_in[e] - link_in[e];
      link_out[e] = net.link_out[e] - link_out[e];
      flits += link_in[e];
      if (link_in[e] > busiest) busiest = link_in[e];
      if (link_out[e] > busiest) busiest = link_out[e];
    end
    wait_idle(0);

    // Rates and the bound of the busiest terminal link at one flit per cycle
    lines = 0;
    conflicts = 0;
    overtaken = 0;
    open_sum = 0;
    open_peak = 0;
    latency_sum = 0;
    cycles = masters[0].window_cycles;
    $display("throughput: %0d cycles measured after %0d of warm-up, responses delayed %0d cycles", cycles, warmup,
             delay);
    for (int e = 0; e < NumEndpoints; e++) begin
      lines += masters[e].window_lines;
      conflicts += masters[e].conflict_writes;
      overtaken += net.overtaken_writes[e];
      open_sum += masters[e].open_sum;
      if (masters[e].open_peak > open_peak) open_peak = masters[e].open_peak;
      latency_sum += masters[e].latency_sum;
      $display("master %0d: %0d lines, %.3f per cycle, in flight mean %.1f max %0d, mean latency %.1f cycles", e,
               masters[e].window_lines, real'(masters[e].window_lines) / real'(cycles),
               real'(masters[e].open_sum) / real'(cycles), masters[e].open_peak,
               real'(masters[e].latency_sum) / real'((masters[e].window_lines > 0) ? masters[e].window_lines : 1));
      $display("link %0d: %.3f flits per cycle in, %.3f out", e, real'(link_in[e]) / real'(cycles),
               real'(link_out[e]) / real'(cycles));
      if (absolute && real'(masters[e].window_lines) < 0.8 * real'(cycles))
        fail($sformatf("master %0d: %.3f lines per cycle, at least 0.8 required", e,
                       real'(masters[e].window_lines) / real'(cycles)));
    end
    rate  = real'(lines) / real'(cycles);
    bound = real'(lines) / real'((busiest > 0) ? busiest : 1);
    $display("all masters: %.3f lines per cycle (%.3f per master), link bound %.3f (%.3f per master) at %.2f flits per line, %.1f%% of the bound",
             rate, rate / NumEndpoints, bound, bound / NumEndpoints, real'(flits) / real'((lines > 0) ? lines : 1),
             100.0 * rate / bound);
    $display("in flight mean %.1f per master, max %0d, mean latency %.1f cycles",
             real'(open_sum) / real'(cycles * NumEndpoints), open_peak,
             real'(latency_sum) / real'((lines > 0) ? lines : 1));
    $display("writes: %0d issued behind an open write of their ID to their line, %0d sent behind a younger write",
             conflicts, overtaken);
    if (lines == 0 || rate < 0.8 * bound)
      fail($sformatf("%.3f lines per cycle, at least 0.8 of the link bound %.3f required", rate, bound));
    else pass_check();
  endtask

  // One-beat bursts of the directed scenarios
  function automatic ep_burst make_directed(int master, bit write, logic [7:0] id, int target, logic [31:0] offset,
                                            bit upper);
    return masters[master].make_single(write, int'(id), target, offset, upper);
  endfunction

  function automatic ep_burst send_single(int master, bit write, logic [7:0] id, int target, logic [31:0] offset,
                                          bit upper);
    ep_burst burst;
    burst = make_directed(master, write, id, target, offset, upper);
    masters[master].push_burst(burst);
    return burst;
  endfunction

  task automatic wait_executed(ep_burst bursts[$], longint limit);
    bit all_done;
    limit = now + limit;
    do begin
      @(posedge clk);
      all_done = 1;
      foreach (bursts[i]) if (!bursts[i].lines[0].executed) all_done = 0;
    end while (!all_done && now < limit);
  endtask

  task automatic wait_done(ep_burst burst, longint limit, string what);
    limit = now + limit;
    while (!burst.done && now < limit) @(posedge clk);
    if (!burst.done) fail($sformatf("%s not answered by cycle %0d", what, now));
  endtask

  function automatic void set_directed_knobs();
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].valid_percent = 100;
      masters[e].ready_percent = 100;
      memories[e].latency_min = 2;
      memories[e].latency_max = 6;
      memories[e].ready_percent = 100;
    end
    net.delay_max = 4;
    net.credit_delay_max = 2;
  endfunction

  // Reads and writes of four IDs to other lines, with two same-line requests the hold must not stop
  function automatic void stream_behind(int master, int count, logic [31:0] base, logic [31:0] held_line,
                                        ref ep_burst passing[$]);
    for (int i = 0; i < count; i++) begin
      ep_burst burst;
      logic [31:0] offset;
      logic [7:0] id;
      int target;
      bit write;
      offset = base + 32'(64 * i);
      id = Ids[(i / 2) % 4];
      write = i % 2;
      target = 1 + i % 2;
      // A write of the held write's ID that the memory answers SLVERR, so its B cannot pass unseen
      if (i == 1) offset = base | 32'hE000_0000;
      if (i == 6 || i == 13) begin
        offset = held_line;
        target = 1;
        id = (i == 6) ? IdA : IdB;
      end
      burst = send_single(master, write, id, target, offset, (i / 4) % 2);
      passing.push_back(burst);
    end
  endfunction

  // Requests behind a held write must reach the memory before a given cycle
  function automatic void check_passed(ep_burst passing[$], longint limit, string what);
    int late;
    late = 0;
    foreach (passing[i]) if (!passing[i].lines[0].executed || passing[i].lines[0].executed_time > limit) late++;
    if (late != 0)
      fail($sformatf("%0d of %0d requests behind the held write reached the memory after %s at %0d, or never", late,
                     passing.size(), what, limit));
    else pass_check();
  endfunction

  function automatic string times(longint list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", list[i])};
    return (list.size() == 0) ? "none" : text;
  endfunction

  function automatic void check_code(ep_burst burst, string what);
    int expected;
    expected = int'(burst.lines[0].memory_resp(burst.write));
    if (burst.lines[0].observed_resp != expected)
      fail($sformatf("%s answered %0d, expected %0d", what, burst.lines[0].observed_resp, expected));
    else pass_check();
  endfunction

  // A write held behind an open write of its ID to its line, passed by everything else
  task automatic run_pass();
    ep_burst first, second, third, passing[$], slow, waiting, late, target_passing[$];
    logic [31:0] held_line, slow_line;
    longint deadline;
    int ahead, behind_target, missing;
    held_line = 32'h0000_4000;
    slow_line = 32'h0080_4000;
    set_directed_knobs();

    // First write answered by the memory, its response kept in the network
    first = send_single(0, 1, IdA, 1, held_line, 0);
    net.hold_lines.push_back(first.lines[0]);
    deadline = now + 2000;
    while (!first.lines[0].response_seen && now < deadline) @(posedge clk);
    if (!first.lines[0].response_seen) fail("first write never answered by its target");

    // Second write to the other half
    second = send_single(0, 1, IdA, 1, held_line, 1);
    deadline = now + 1000;
    while (!(second.issued && second.w_beats_done == 1) && now < deadline) @(posedge clk);

    // Everything behind it, and a third write to the line at position 24
    stream_behind(0, 24, 32'h0040_0000, held_line, passing);
    third = send_single(0, 1, IdA, 1, held_line, 0);
    stream_behind(0, 24, 32'h0040_1000, held_line, passing);
    wait_executed(passing, 3000);
    net.release_held(first.lines[0], 0);
    wait_done(third, 3000, "third write");
    wait_idle(0);

    // Initiator side
    ahead = 0;
    missing = 0;
    foreach (passing[i]) begin
      ep_line line;
      line = passing[i].lines[0];
      if (line.sent && second.lines[0].sent && line.sent_time < second.lines[0].sent_time) ahead++;
      if (!line.executed || !second.lines[0].executed || line.executed_time > second.lines[0].executed_time)
        missing++;
    end
    $display("pass: %0d of %0d lines behind the held write sent before it, second write sent at %0d, first response back at %0d",
             ahead, passing.size(), second.lines[0].sent_time, first.lines[0].delivered_time);
    if (missing != 0)
      fail($sformatf("%0d of %0d requests behind the held write reached the memory after it", missing, passing.size()));
    else pass_check();
    if (!first.lines[0].delivered || !second.lines[0].sent || second.lines[0].sent_time <= first.lines[0].delivered_time
        || second.lines[0].executed_time <= first.lines[0].delivered_time)
      fail($sformatf("second write sent at %0d and written at %0d, first response back at %0d",
                     second.lines[0].sent_time, second.lines[0].executed_time, first.lines[0].delivered_time));
    else pass_check();
    if (!second.lines[0].delivered || !third.lines[0].sent || third.lines[0].sent_time <= second.lines[0].delivered_time
        || third.lines[0].executed_time <= second.lines[0].executed_time)
      fail($sformatf("third write sent at %0d and written at %0d, second response back at %0d and written at %0d",
                     third.lines[0].sent_time, third.lines[0].executed_time, second.lines[0].delivered_time,
                     second.lines[0].executed_time));
    else pass_check();
    check_code(first, "first write");
    check_code(second, "second write");
    check_code(third, "third write");

    // Target side: a write held behind a slow write to its line from another initiator
    memories[1].slow_lines[longint'({node_of(1), slow_line[31:6]})] = 1500;
    slow = send_single(0, 1, IdB, 1, slow_line, 0);
    deadline = now + 2000;
    while (!slow.lines[0].executed && now < deadline) @(posedge clk);
    waiting = send_single(2, 1, IdC, 1, slow_line, 1);
    deadline = now + 1000;
    while (waiting.lines[0].arrived_time < 0 && now < deadline) @(posedge clk);
    for (int i = 0; i < 32; i++) begin
      int master;
      master = (i % 2) * 2;
      if (i == 10) late = send_single(0, 1, IdD, 1, slow_line, 0);
      else
        target_passing.push_back(send_single(master, i % 3 != 0, Ids[i % 4], 1,
                                             (i == 3) ? slow_line : 32'h0090_0000 + 32'(64 * i), i % 2));
    end
    wait_executed(target_passing, 1200);
    wait_idle(0);

    missing = 0;
    behind_target = 0;
    foreach (target_passing[i]) begin
      ep_line line;
      line = target_passing[i].lines[0];
      if (line.arrived_time <= waiting.lines[0].arrived_time) continue;
      behind_target++;
      if (!line.executed || line.executed_time > waiting.lines[0].executed_time) missing++;
    end
    $display("pass: %0d requests reached the target behind its held write, slow write %0d to %0d, held write at %0d",
             behind_target, slow.lines[0].executed_time, slow.done_time, waiting.lines[0].executed_time);
    if (behind_target == 0) fail("no request reached the target behind its held write");
    else if (missing != 0)
      fail($sformatf("%0d of %0d requests behind the write held at the target reached the memory after it", missing,
                     behind_target));
    else pass_check();
    if (!late.lines[0].executed || late.lines[0].executed_time <= waiting.lines[0].executed_time)
      fail($sformatf("later write to the held line written at %0d, held write at %0d", late.lines[0].executed_time,
                     waiting.lines[0].executed_time));
    else pass_check();
  endtask

  // A write held longer than TIMEOUT behind a first write that never completes normally. Its own
  // timeout and age start when it leaves the set-aside FIFO, after the first write's timeout.
  // Mode 0: the first response comes back late, 1: it is lost, 2: the first request is kept in the
  // network past TIMEOUT and must be dropped for age at the target.
  task automatic run_held_timeout(int mode);
    ep_burst first, second, after, reread, passing[$];
    logic [31:0] held_line;
    longint bound, deadline;
    held_line = 32'h0050_4000;
    cfg.timeout = 20'd3000;
    cfg.lifetime = 16'd2000;
    set_directed_knobs();

    first = make_directed(0, 1, IdA, 1, held_line, 0);
    if (mode == 2) begin
      net.slow_requests.push_back(first.lines[0]);
      net.request_delay = 3000 + 1536 + 300;
    end else begin
      net.hold_lines.push_back(first.lines[0]);
    end
    masters[0].push_burst(first);
    deadline = now + 2000;
    while (!(mode == 2 ? first.lines[0].sent : first.lines[0].response_seen) && now < deadline) @(posedge clk);
    second = send_single(0, 1, IdA, 1, held_line, 1);
    deadline = now + 1000;
    while (!(second.issued && second.w_beats_done == 1) && now < deadline) @(posedge clk);
    stream_behind(0, 24, 32'h0040_0000, held_line, passing);
    wait_executed(passing, 2000);

    // Lost, or released well after the latest timeout of its entry
    bound = first.lines[0].sent_time + 3000 + 1536;
    if (mode == 1) begin
      wait_done(first, bound + 2000 - now, "first write");
      net.release_held(first.lines[0], 1);
    end else if (mode == 0) begin
      while (now < bound + 200) @(posedge clk);
      net.release_held(first.lines[0], 0);
    end
    wait_done(second, 2 * (3000 + 1536), "second write");

    // The line works normally afterwards
    after = send_single(0, 1, IdA, 1, held_line, 0);
    wait_done(after, 2000, "write after the timeout");
    reread = send_single(0, 0, IdA, 1, held_line, 0);
    wait_idle(0);

    $display("heldtimeout: issued at %0d and %0d, timeouts at %s, first written at %0d, second write sent at %0d with age %0d, written at %0d",
             first.issue_time, second.issue_time, times(timeout_times[0]), first.lines[0].executed_time,
             second.lines[0].sent_time, second.lines[0].sent_age, second.lines[0].executed_time);
    if (timeout_times[0].size() != 1)
      fail($sformatf("%0d timeouts at the initiator, expected the first write's alone", timeout_times[0].size()));
    else if (!second.lines[0].sent || second.lines[0].sent_time + EventSlack <= timeout_times[0][0]
             || !second.lines[0].executed)
      fail($sformatf("second write sent at %0d and written at %0d, first timeout at %0d", second.lines[0].sent_time,
                     second.lines[0].executed_time, timeout_times[0][0]));
    else if (longint'(second.lines[0].sent_age) > second.lines[0].sent_time - timeout_times[0][0] + EventSlack)
      fail($sformatf("second write sent with age %0d, %0d cycles after the first timeout", second.lines[0].sent_age,
                     second.lines[0].sent_time - timeout_times[0][0]));
    else pass_check();
    if (timeout_times[0].size() != 0) check_passed(passing, timeout_times[0][0], "the first timeout");
    if (first.lines[0].observed_resp != int'(RespSlverr)) fail("first write not answered SLVERR");
    else pass_check();
    check_code(second, "second write");
    check_code(after, "write after the timeout");
  endtask

  // A write held at the target behind a write that the memory keeps for 1,500 cycles reaches
  // LIFETIME while it waits. It is dropped without a memory access, and its initiator times out.
  task automatic run_target_age();
    ep_burst slow, dropped, passing[$];
    logic [31:0] slow_line;
    longint deadline, due;
    slow_line = 32'h0060_8000;
    cfg.timeout = 20'd3000;
    cfg.lifetime = 16'd1000;
    set_directed_knobs();
    memories[1].slow_lines[longint'({node_of(1), slow_line[31:6]})] = 1500;

    slow = send_single(0, 1, IdB, 1, slow_line, 0);
    deadline = now + 2000;
    while (!slow.lines[0].executed && now < deadline) @(posedge clk);
    dropped = send_single(2, 1, IdC, 1, slow_line, 1);
    net.expect_drop.push_back(dropped.lines[0]);
    for (int i = 0; i < 16; i++)
    passing.push_back(send_single((i % 2) * 2, i % 3 != 0, Ids[i % 4], 1, 32'h0070_0000 + 32'(64 * i), i % 2));
    wait_executed(passing, 1200);
    wait_idle(0);

    // Its age reaches LIFETIME at this cycle, and the endpoint may leave 8 cycles uncounted
    due = dropped.lines[0].arrival_head_time + longint'(cfg.lifetime) - longint'(dropped.lines[0].arrival_age);
    $display("targetage: slow write at the memory from %0d to %0d, held write at the target at %0d with age %0d, due at %0d, dropped at %s, answered %0d at %0d",
             slow.lines[0].executed_time, slow.lines[0].answered_time, dropped.lines[0].arrival_head_time,
             dropped.lines[0].arrival_age, due, times(drop_times[1]), dropped.lines[0].observed_resp,
             dropped.done_time);
    if (drop_times[1].size() != 1 || drop_times[1][0] < due || drop_times[1][0] > due + 8 + EventSlack)
      fail($sformatf("held write dropped at %s, its age reached LIFETIME at %0d", times(drop_times[1]), due));
    else pass_check();
    if (dropped.lines[0].observed_resp != int'(RespSlverr)) fail("write held past LIFETIME not answered SLVERR");
    else pass_check();
    if (drop_times[1].size() != 0) check_passed(passing, drop_times[1][0], "the held write's drop");
    check_code(slow, "slow write");
  endtask

  // Set-aside FIFO limits: a write of another line whose fold matches is held, one that differs
  // passes, and with 8 writes set aside the ninth stops the write stream
  task automatic run_set_aside();
    ep_burst first, twin, other, foreign, blockers[$], held[$], stuck;
    longint deadline;
    set_directed_knobs();

    // Lines 0x00001 and 0x10000 of one node have equal folds
    first = send_single(0, 1, IdA, 1, 32'h0000_0040, 0);
    net.hold_lines.push_back(first.lines[0]);
    deadline = now + 2000;
    while (!first.lines[0].response_seen && now < deadline) @(posedge clk);
    twin = send_single(0, 1, IdA, 1, 32'h0040_0000, 0);
    other = send_single(0, 1, IdA, 1, 32'h0040_0040, 0);
    foreign = send_single(0, 1, IdB, 1, 32'h0040_0000, 1);
    wait_executed('{other, foreign}, 1500);
    repeat (200) @(posedge clk);
    if (twin.lines[0].sent || !other.lines[0].executed || !foreign.lines[0].executed)
      fail($sformatf("write with the same fold sent at %0d, others written at %0d and %0d",
                     twin.lines[0].sent ? twin.lines[0].sent_time : -1, other.lines[0].executed_time,
                     foreign.lines[0].executed_time));
    else pass_check();
    net.release_held(first.lines[0], 0);
    wait_done(twin, 2000, "write with the same fold");
    if (!twin.lines[0].sent || twin.lines[0].sent_time <= first.lines[0].delivered_time)
      fail($sformatf("write with the same fold sent at %0d, first response back at %0d", twin.lines[0].sent_time,
                     first.lines[0].delivered_time));
    else pass_check();

    // Nine IDs with an open write each, then a second write of each to its line
    for (int k = 0; k < 9; k++) begin
      blockers.push_back(send_single(0, 1, 8'h10 + 8'(k), 1, 32'h0030_0000 + 32'(64 * k), 0));
      net.hold_lines.push_back(blockers[k].lines[0]);
    end
    deadline = now + 2000;
    foreach (blockers[k]) while (!blockers[k].lines[0].response_seen && now < deadline) @(posedge clk);
    for (int k = 0; k < 9; k++) held.push_back(send_single(0, 1, 8'h10 + 8'(k), 1, 32'h0030_0000 + 32'(64 * k), 1));
    stuck = send_single(0, 1, 8'h77, 1, 32'h0031_0000, 0);
    repeat (800) @(posedge clk);
    if (stuck.lines[0].sent)
      fail($sformatf("write behind a full set-aside FIFO sent at %0d", stuck.lines[0].sent_time));
    else pass_check();

    // The oldest blocker completes, so the FIFO drains by one and the stream moves
    net.release_held(blockers[0].lines[0], 0);
    deadline = now + 1000;
    while (!stuck.lines[0].sent && now < deadline) @(posedge clk);
    if (!stuck.lines[0].sent || !held[0].lines[0].sent || stuck.lines[0].sent_time <= blockers[0].lines[0].delivered_time)
      fail($sformatf("write behind the full FIFO sent at %0d, first set-aside write at %0d, its blocker answered at %0d",
                     stuck.lines[0].sent_time, held[0].lines[0].sent_time, blockers[0].lines[0].delivered_time));
    else pass_check();
    for (int k = 1; k < 9; k++) net.release_held(blockers[k].lines[0], 0);
    wait_idle(0);
    foreach (held[k])
    if (!held[k].lines[0].sent || held[k].lines[0].sent_time <= blockers[k].lines[0].delivered_time)
      fail($sformatf("second write of ID %h sent at %0d, its first answered at %0d", held[k].ax.id,
                     held[k].lines[0].sent_time, blockers[k].lines[0].delivered_time));
  endtask

  task automatic run_scenario(string scenario);
    int bursts;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 300;
    case (scenario)
      "random": begin
        setup_random(bursts);
        if ($test$plusargs("enable_toggle"))
          fork
            toggle_enable();
          join_none
        wait_idle(0);
      end

      // Both endpoints write to each other behind stalled memories and slow credits
      "storm": begin
        for (int e = 0; e < 2; e++) begin
          masters[e].bursts_left = bursts;
          masters[e].target_mask = 1 << (1 - e);
          masters[e].write_percent = 85;
          masters[e].full_lines = 1;
          masters[e].max_len = 15;
          masters[e].max_outstanding = 64;
          masters[e].num_ids = 16;
          masters[e].window = 8192;
          masters[e].ready_percent = 60;
          memories[e].ready_percent = 25;
          memories[e].latency_min = 20;
          memories[e].latency_max = 300;
          memories[e].stall_percent = 1;
          memories[e].stall_max = 400;
        end
        net.credit_delay_max = 60;
        net.send_percent = 70;
        net.delay_max = 10;
        wait_idle(0);
        $display("storm: responses sent while a request could not go: %0d toward the endpoints, %0d from them",
                 net.responses_at_cap_out, net.responses_at_cap_in);
        if (net.responses_at_cap_out == 0) fail("requests never reached their class cap at an ejection buffer");
        else pass_check();
      end

      // Writes for one cluster from two initiators, whole packets alternating between VCs
      "dr7": begin
        for (int e = 0; e < 2; e++) begin
          masters[e].bursts_left = bursts;
          masters[e].target_mask = 1 << 2;
          masters[e].write_percent = 70;
          masters[e].max_outstanding = 32;
          masters[e].window = 1024;
        end
        net.vc_mix = 1;
        net.rotate_vcs = 1;
        net.body_gap_max = 0;
        net.delay_max = 6;
        wait_idle(0);
      end

      // One ID fills the table while responses are held, then they race the timeout
      "tablefull": begin
        longint stall_start;
        cfg.timeout = 20'd6000;
        masters[0].bursts_left = 700;
        masters[0].fixed_id = 8'h42;
        masters[0].write_percent = 0;
        masters[0].target_mask = 1 << 1;
        masters[0].max_len = 1;
        masters[0].max_outstanding = 1000;
        masters[0].valid_percent = 100;
        masters[0].window = 16384;
        net.hold_for[0] = 1;
        net.body_gap_max = 8;
        stall_start = now;
        while (net.requests_sent[0] < TrackEntries) begin
          int last_count;
          last_count = net.requests_sent[0];
          @(posedge clk);
          if (now % 2000 == 0)
            $display(
                "tablefull: cycle %0d, %0d line requests sent, %0d responses handed",
                now,
                net.requests_sent[0],
                net.responses_handed[0]
            );
          if (net.requests_sent[0] != last_count) stall_start = now;
          else if (now - stall_start > 1000) begin
            fail($sformatf("initiator stalled with %0d line requests in use", net.requests_sent[0]));
            break;
          end
          if (net.requests_sent[0] - net.responses_handed[0] > TrackEntries)
            fail($sformatf("%0d line requests outstanding", net.requests_sent[0] - net.responses_handed[0]));
        end
        $display("tablefull: %0d line requests sent by cycle %0d", net.requests_sent[0], now);
        stall_start = now;
        repeat (400) @(posedge clk);
        if (net.requests_sent[0] != TrackEntries)
          fail($sformatf("%0d line requests with %0d entries", net.requests_sent[0], TrackEntries));
        else if (masters[0].ar_current == null) fail("AR not stalled with the table full");
        else pass_check();

        // Release each response at a spread of offsets around its timeout
        net.hold_for[0] = 0;
        while (net.held.size() != 0) begin
          ep_packet packet;
          packet = net.held.pop_front();
          packet.ready_time = packet.line.sent_time + 6000 + pick(-700, 1500);
          if (packet.ready_time < now) packet.ready_time = now + pick(0, 50);
          net.waiting[packet.dest].push_back(packet);
        end
        wait_idle(6000 + 1024 + 3000);
        $display("tablefull: stalled at %0d, %0d lines timed out", stall_start, masters[0].slverr_lines);
      end

      // Dropped and late responses time out into SLVERR
      "timeout": begin
        cfg.timeout = 20'd3000;
        for (int e = 0; e < NumEndpoints; e++) begin
          masters[e].bursts_left = bursts / 3;
          masters[e].max_outstanding = 6;
          masters[e].action_percent = 30;
          masters[e].action_choices = '{ActDrop, ActLate};
          masters[e].max_len = 3;
        end
        net.delay_max = 20;

        // Same-line writes of one ID time out one after the other
        wait_idle(4 * (3000 + 1024) + 2000);
      end

      // Request class at its cap in the router input with slow memories everywhere, while the
      // same endpoints keep injecting responses
      "classcap": begin
        setup_random(bursts);
        cfg.class_cap_local[0] = CountWidth'(6);
        for (int e = 0; e < NumEndpoints; e++) begin
          masters[e].max_outstanding = 48;
          masters[e].write_percent = 70;
          masters[e].full_lines = 1;
          memories[e].ready_percent = 30;
          memories[e].latency_max = 200;
        end
        net.credit_delay_max = 20;
        wait_idle(0);
        $display("classcap: responses injected while a request could not go: %0d", net.responses_at_cap_in);
        if (net.responses_at_cap_in == 0) fail("requests never reached their class cap at injection");
        else pass_check();
      end

      // Packets cut by a link going down end in poisoned fillers and are dropped at ejection
      "cut": begin
        int cut_total;
        setup_random(bursts);
        cfg.timeout = 20'd3000;
        for (int e = 0; e < NumEndpoints; e++) begin
          masters[e].max_outstanding = 12;
          masters[e].max_len = 7;
        end
        net.cut_percent = 8;
        wait_idle(4 * (3000 + 1024) + 2000);
        cut_total = 0;
        for (int e = 0; e < NumEndpoints; e++) cut_total += net.cut_sent[e];
        $display("cut: %0d packets cut", cut_total);
        if (cut_total == 0) fail("no packet was cut");
        else pass_check();
      end

      // Responses with a stale incarnation or generation are dropped
      "stale": begin
        setup_random(bursts / 2);
        for (int e = 0; e < NumEndpoints; e++) begin
          masters[e].action_percent = 40;
          masters[e].action_choices = '{ActStale};
          masters[e].decerr_percent = 0;
        end
        wait_idle(0);
      end

      "decerr": begin
        for (int e = 0; e < NumEndpoints; e++) begin
          masters[e].bursts_left = bursts / 3;
          masters[e].decerr_percent = 100;
          masters[e].max_len = 31;
        end
        wait_idle(0);
        if (net.flits_in != 0) fail($sformatf("%0d flits injected for decode errors", net.flits_in));
        else pass_check();
        if (paired_decerr == 0) fail("AW and AR never waited together with decode errors");
        else pass_check();
      end

      // Reset under traffic, a request waiting at the release, and replayed stale responses
      "reset": begin
        int resets;
        if (!$value$plusargs("resets=%d", resets)) resets = 2;
        setup_random(bursts);
        for (int r = 0; r < resets; r++) begin
          repeat (pick(1500, 4000)) @(posedge clk);
          apply_reset(pick(2, 9), 1);
          setup_random(bursts);
          repeat (100) @(posedge clk);
          net.replay_stale();
        end
        wait_idle(0);
      end

      "throughput": run_throughput(bursts, $test$plusargs("absolute"));
      "pass": run_pass();
      "heldtimeout": run_held_timeout($test$plusargs("never") ? 1 : ($test$plusargs("lost") ? 2 : 0));
      "targetage": run_target_age();
      "setaside": run_set_aside();

      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
  endtask

  initial begin
    string scenario;
    int total_bursts, total_beats, total_decerr, quiet_cycles;
    rst_ni = 1'b1;
    now = 0;
    models_ready = 0;
    was_in_reset = 0;
    enable_low_cycles = 0;
    reset_count = 0;
    paired_decerr = 0;
    cfg = bench_cfg();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($value$plusargs("print_limit=%d", print_limit));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    bench = new();
    net = bench.net;
    masters = bench.masters;
    memories = bench.memories;
    for (int e = 0; e < NumEndpoints; e++) begin
      slv_req[e]   = '0;
      mst_resp[e]  = '0;
      rx_flit[e]   = '0;
      tx_credit[e] = '0;
    end
    models_ready = 1;
    #1 rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);

    run_scenario(scenario);

    // Everything returns home once idle
    quiet_cycles = 0;
    while (quiet_cycles < 300) begin
      @(posedge clk);
      quiet_cycles++;
    end
    bench.check_leftovers();
    for (int e = 0; e < NumEndpoints; e++)
    if (drained[e] !== 1'b1) fail($sformatf("endpoint %0d: drained_o low when idle", e));
    bench.check_events(reset_count != 0, cfg.timeout == 0);

    total_bursts = 0;
    total_beats  = 0;
    total_decerr = 0;
    for (int e = 0; e < NumEndpoints; e++) begin
      total_bursts += masters[e].bursts_done;
      total_beats += masters[e].beats_checked;
      total_decerr += masters[e].decerr_done;
    end
    $display("scenario %s: %0d bursts, %0d R beats, %0d DECERR bursts, %0d checks, %0d forged, %0d dropped, %0d late",
             scenario, total_bursts, total_beats, total_decerr, check_count, net.forged_count, net.dropped_count,
             net.late_count);
    for (int e = 0; e < NumEndpoints; e++)
    $display(
        "endpoint %0d events: requests %0d timeouts %0d late %0d decerr %0d",
        e,
        bench.event_count[e][EventRequest],
        bench.event_count[e][EventTimeout],
        bench.event_count[e][EventLate],
        bench.event_count[e][EventDecerr]
    );
    if (paired_decerr != 0) $display("cycles with AW and AR both waiting on a decode error: %0d", paired_decerr);
    $display("cycles %0d, flits in %0d out %0d, memory peak outstanding %0d/%0d/%0d", now, net.flits_in, net.flits_out,
             memories[0].peak_outstanding, memories[1].peak_outstanding, memories[2].peak_outstanding);
    if (error_count == 0 && check_count > 0 && total_bursts > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", error_count);
    $finish;
  end

endmodule
