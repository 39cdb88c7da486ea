// Endpoint clock gating test: gated endpoints in lockstep with ungated twins, quiet windows between traffic
`timescale 1ns / 1ps

module tb;
  import cj_pkg::*;
  import ep_ref_pkg::*;
  import ep_bfm_pkg::*;
  import ep_bench_pkg::*;
  import ep_power_pkg::*;

  localparam int NumGates = 5;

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

  // Twin outputs
  axi_resp_t twin_slv_resp[NumEndpoints];
  axi_req_t twin_mst_req[NumEndpoints];
  flit_t twin_tx_flit[NumEndpoints];
  credit_t twin_rx_credit[NumEndpoints];
  logic twin_drained[NumEndpoints];
  logic [NumEventPins-1:0] twin_events[NumEndpoints];

  // Gate enables of the gated endpoints: request, track, reorder, target, network interface
  logic [NumGates-1:0] gate_enable[NumEndpoints];

  bind cj_clock_gate ep_gate_probe u_gate_probe (
      .clk_i(clk_i),
      .en_i(en_i),
      .test_en_i(test_en_i)
  );
  bind cj_sram_sp ep_memory_probe u_memory_probe (
      .free_clk_i(tb.clk),
      .clk_i(clk_i),
      .enable_i({ce_i, 1'b0})
  );
  bind cj_rf_1r1w ep_memory_probe u_memory_probe (
      .free_clk_i(tb.clk),
      .clk_i(clk_i),
      .enable_i({we_i, re_i})
  );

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

    assign gate_enable[e] = {
      u_endpoint.u_netif_gate.en_i,
      u_endpoint.u_target_gate.en_i,
      u_endpoint.u_initiator.u_reorder_gate.en_i,
      u_endpoint.u_initiator.u_track_gate.en_i,
      u_endpoint.u_initiator.u_request_gate.en_i
    };
  end

  // The twins see the same inputs with every gate held open
  for (genvar e = 0; e < NumEndpoints; e++) begin : g_twin
    cj_endpoint #(
        .TermIndex(term_of(e))
    ) u_endpoint (
        .clk_i(clk),
        .rst_ni(rst_ni),
        .cfg_i(cfg),
        .slv_req_i(slv_req[e]),
        .slv_resp_o(twin_slv_resp[e]),
        .mst_req_o(twin_mst_req[e]),
        .mst_resp_i(mst_resp[e]),
        .tx_flit_o(twin_tx_flit[e]),
        .tx_credit_i(tx_credit[e]),
        .rx_flit_i(rx_flit[e]),
        .rx_credit_o(twin_rx_credit[e]),
        .event_request_o(twin_events[e][0]),
        .event_timeout_o(twin_events[e][1]),
        .event_late_o(twin_events[e][2]),
        .event_decerr_o(twin_events[e][3]),
        .event_lifetime_drop_o(twin_events[e][4]),
        .event_route_drop_o(twin_events[e][5]),
        .drained_o(twin_drained[e]),
        .event_rsp_route_drop_o(twin_events[e][6]),
        .cut_event_o(twin_events[e][7])
    );

    initial begin
      force u_endpoint.u_netif_gate.test_en_i = 1'b1;
      force u_endpoint.u_target_gate.test_en_i = 1'b1;
      force u_endpoint.u_initiator.u_reorder_gate.test_en_i = 1'b1;
      force u_endpoint.u_initiator.u_track_gate.test_en_i = 1'b1;
      force u_endpoint.u_initiator.u_request_gate.test_en_i = 1'b1;
    end
  end

  ep_bench bench;
  ep_network net;
  ep_master masters[NumEndpoints];
  ep_memory memories[NumEndpoints];
  longint now;
  longint max_cycles;
  bit models_ready;
  int mismatches;
  int quiet_windows;
  longint quiet_cycles_checked;

  // Arrivals while the section that takes them was gated in the cycle before
  int wake_axi;
  int wake_request;
  int wake_response;
  int wake_memory;
  int wake_all_closed;
  int wake_credit;
  logic [NumGates-1:0] gate_enable_q[NumEndpoints];

  // Injection credits that the network holds back, in order, one queue per endpoint
  bit credit_hold;
  credit_t held_credit[NumEndpoints][$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Payload bits that no byte mask or valid flag covers may hold old data, and those differ
  // between the copies because their flops start from different random values
  function automatic bit same_flit(flit_t a, flit_t b);
    if (a.valid !== b.valid) return 0;
    if (!a.valid) return 1;
    if (a.head !== b.head || a.tail !== b.tail || a.vc !== b.vc || a.poison !== b.poison) return 0;
    return !a.head || a.data === b.data;
  endfunction

  function automatic bit same_w(axi_w_t a, axi_w_t b);
    if (a.strb !== b.strb || a.last !== b.last) return 0;
    for (int i = 0; i < AxiStrbWidth; i++) if (a.strb[i] && a.data[i*8+:8] !== b.data[i*8+:8]) return 0;
    return 1;
  endfunction

  // Every output of a gated endpoint must match its twin in every cycle
  function automatic void compare_twins();
    for (int e = 0; e < NumEndpoints; e++) begin
      string where;
      where = "";
      if (slv_resp[e].aw_ready !== twin_slv_resp[e].aw_ready) where = {where, " AWREADY"};
      if (slv_resp[e].ar_ready !== twin_slv_resp[e].ar_ready) where = {where, " ARREADY"};
      if (slv_resp[e].w_ready !== twin_slv_resp[e].w_ready) where = {where, " WREADY"};
      if (slv_resp[e].r_valid !== twin_slv_resp[e].r_valid ||
          (slv_resp[e].r_valid && (slv_resp[e].r.id !== twin_slv_resp[e].r.id ||
                                   slv_resp[e].r.resp !== twin_slv_resp[e].r.resp ||
                                   slv_resp[e].r.last !== twin_slv_resp[e].r.last ||
                                   (slv_resp[e].r.resp == RespOkay && slv_resp[e].r.data !== twin_slv_resp[e].r.data))))
        where = {where, " R"};
      if (slv_resp[e].b_valid !== twin_slv_resp[e].b_valid ||
          (slv_resp[e].b_valid && slv_resp[e].b !== twin_slv_resp[e].b))
        where = {where, " B"};
      if (mst_req[e].ar_valid !== twin_mst_req[e].ar_valid ||
          (mst_req[e].ar_valid && mst_req[e].ar !== twin_mst_req[e].ar))
        where = {where, " memory AR"};
      if (mst_req[e].aw_valid !== twin_mst_req[e].aw_valid ||
          (mst_req[e].aw_valid && mst_req[e].aw !== twin_mst_req[e].aw))
        where = {where, " memory AW"};
      if (mst_req[e].w_valid !== twin_mst_req[e].w_valid ||
          (mst_req[e].w_valid && !same_w(mst_req[e].w, twin_mst_req[e].w)))
        where = {where, " memory W"};
      if (mst_req[e].b_ready !== twin_mst_req[e].b_ready || mst_req[e].r_ready !== twin_mst_req[e].r_ready)
        where = {where, " memory BREADY/RREADY"};
      if (!same_flit(tx_flit[e], twin_tx_flit[e])) where = {where, " flit"};
      if (rx_credit[e].valid !== twin_rx_credit[e].valid ||
          (rx_credit[e].valid && rx_credit[e] !== twin_rx_credit[e]))
        where = {where, " credit"};
      if (events[e] !== twin_events[e]) where = {where, " events"};
      if (drained[e] !== twin_drained[e]) where = {where, " drained"};
      if (where != "") begin
        mismatches++;
        fail($sformatf("endpoint %0d differs from its ungated twin at cycle %0d:%s", e, now, where));
        if (mismatches <= 3 && !same_flit(tx_flit[e], twin_tx_flit[e]))
          $display("  gated %p\n  twin  %p", tx_flit[e], twin_tx_flit[e]);
      end
    end
  endfunction

  // Count arrivals that found their section gated
  function automatic void note_wakes();
    for (int e = 0; e < NumEndpoints; e++) begin
      if ((slv_req[e].aw_valid || slv_req[e].ar_valid) && !gate_enable_q[e][0]) wake_axi++;
      if (rx_flit[e].valid && !gate_enable_q[e][4]) begin
        if (rx_flit[e].vc < 3) wake_request++;
        else wake_response++;
        if (gate_enable_q[e] == '0) wake_all_closed++;
      end
      if ((mst_resp[e].b_valid || mst_resp[e].r_valid) && !gate_enable_q[e][3]) wake_memory++;
      if (tx_credit[e].valid && !gate_enable_q[e][4]) wake_credit++;
      if (tx_credit[e].valid && gate_enable[e][4] !== 1'b1)
        fail($sformatf("endpoint %0d: credit on the port with the network interface gate closed", e));
    end
  endfunction

  always @(posedge clk) begin
    now = now + 1;
    if (models_ready) begin
      bench.set_time(now, cfg);
      if (rst_ni) begin
        compare_twins();
        note_wakes();
        bench.count_events(events);
        bench.step(slv_resp, tx_flit, mst_req, rx_credit);
      end
      for (int e = 0; e < NumEndpoints; e++) begin
        gate_enable_q[e] <= gate_enable[e];
        slv_req[e]   <= masters[e].req;
        mst_resp[e]  <= memories[e].rsp;
        rx_flit[e]   <= net.rx_flit[e];
        if (net.tx_credit[e].valid) held_credit[e].push_back(net.tx_credit[e]);
        if (!credit_hold && held_credit[e].size() != 0) tx_credit[e] <= held_credit[e].pop_front();
        else tx_credit[e] <= '0;
      end
    end
    if (now > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", now));
      $fatal(1, "watchdog expired after %0d cycles", now);
    end
  end

  function automatic bit all_drained();
    for (int e = 0; e < NumEndpoints; e++) if (drained[e] !== 1'b1) return 0;
    return 1;
  endfunction

  task automatic wait_idle();
    while (!bench.all_idle()) @(posedge clk);
  endtask

  // After the models drain, every gate and memory enable of the gated endpoints stays low
  task automatic quiet_window(int cycles);
    int settle;
    settle = 0;
    while (settle < 200) begin
      @(posedge clk);
      settle++;
      if (all_drained() && net.credits_home()) break;
    end
    for (int e = 0; e < NumEndpoints; e++)
    if (drained[e] !== 1'b1) fail($sformatf("endpoint %0d not drained %0d cycles after the models went idle", e, settle));
    @(posedge clk);
    quiet = 1;
    repeat (cycles) @(posedge clk);
    quiet = 0;
    quiet_windows++;
    quiet_cycles_checked += cycles;
    pass_check();
  endtask

  function automatic int credits_held();
    int total;
    total = 0;
    for (int e = 0; e < NumEndpoints; e++) total += held_credit[e].size();
    return total;
  endfunction

  // Endpoint 0 writes and reads endpoint 1 while the network keeps their injection credits. Once
  // the models are idle every gate must stay closed with those credits outstanding, and each credit
  // then opens the network interface's gate as it returns.
  task automatic held_credit_window(int bursts, int cycles);
    int held;
    credit_hold = 1;
    masters[0].bursts_left = bursts;
    wait_idle();
    repeat (200) @(posedge clk);
    held = credits_held();
    $display("%0d injection credits held back at cycle %0d", held, now);
    if (held == 0) fail("no injection credit was held back");
    quiet = 1;
    repeat (cycles) @(posedge clk);
    quiet = 0;
    quiet_windows++;
    quiet_cycles_checked += cycles;
    credit_hold = 0;
    while (credits_held() != 0) @(posedge clk);
    pass_check();
  endtask

  task automatic setup_round(int round, int bursts);
    bit slow;
    slow = round % 2 == 1;
    for (int e = 0; e < NumEndpoints; e++) begin
      masters[e].bursts_left = bursts;
      masters[e].max_outstanding = slow ? 6 : 24;
      masters[e].num_ids = 8;
      masters[e].max_len = 15;
      masters[e].window = 2048;
      masters[e].decerr_percent = 4;
      masters[e].shared_percent = 5;
      masters[e].error_percent = 5;
      masters[e].valid_percent = (round % 3 == 0) ? 100 : 80;
      memories[e].latency_min = slow ? 100 : 1;
      memories[e].latency_max = slow ? 500 : 40;
      memories[e].ready_percent = 70;
    end
    net.delay_max = slow ? 600 : 30;
    net.credit_delay_max = 4;
    net.send_percent = 80;
    net.body_gap_max = slow ? 20 : 2;
  endtask

  // Only endpoint 0 issues, to endpoint 1, so endpoint 1 is fully gated when each request lands
  task automatic setup_one_way(int bursts);
    masters[0].bursts_left = bursts;
    masters[0].target_mask = 1 << 1;
    masters[0].max_outstanding = 2;
    masters[0].max_len = 3;
    memories[1].latency_min = 200;
    memories[1].latency_max = 400;
    net.delay_max = 400;
    net.body_gap_max = 30;
  endtask

  task automatic run_scenario(string scenario);
    int bursts, rounds, window;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 30;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    if (!$value$plusargs("quiet=%d", window)) window = 4096;
    case (scenario)
      // Traffic in rounds, each started straight after a quiet window
      "gaps": begin
        quiet_window(window);
        for (int r = 0; r < rounds; r++) begin
          setup_round(r, bursts);
          wait_idle();
          quiet_window(window);
        end
        setup_one_way(bursts);
        wait_idle();
        quiet_window(window);
        held_credit_window(4, window);
        quiet_window(window);
      end

      // Late and lost responses: the table empties by timeout and late responses land on a quiet endpoint
      "late": begin
        cfg.timeout = 20'd2000;
        for (int r = 0; r < rounds; r++) begin
          for (int e = 0; e < NumEndpoints; e++) begin
            masters[e].bursts_left = bursts / 3;
            masters[e].max_outstanding = 3;
            masters[e].action_percent = 50;
            masters[e].action_choices = '{ActDrop, ActLate};
            masters[e].max_len = 3;
          end
          net.delay_max = 20;
          wait_idle();
          quiet_window(window);
        end
      end

      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
  endtask

  initial begin
    string scenario;
    int total_bursts;
    longint gate_open_total;
    rst_ni = 1'b1;
    now = 0;
    models_ready = 0;
    mismatches = 0;
    quiet_windows = 0;
    quiet_cycles_checked = 0;
    wake_axi = 0;
    wake_request = 0;
    wake_response = 0;
    wake_memory = 0;
    wake_all_closed = 0;
    wake_credit = 0;
    credit_hold = 0;
    cfg = bench_cfg();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 600000;
    void'($value$plusargs("print_limit=%d", print_limit));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "gaps";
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

    bench.check_leftovers();
    bench.check_events(1'b0, 1'b0);

    // The gated cases must have happened, or the run proves nothing
    if (wake_axi == 0) fail("no AXI request found its request side gated");
    if (wake_request == 0) fail("no request flit found the network interface gated");
    if (wake_response == 0) fail("no response flit found the network interface gated");
    if (wake_all_closed == 0) fail("no flit arrived at a fully gated endpoint");
    if (scenario == "gaps" && wake_memory == 0) fail("no memory answer found the target side gated");
    if (scenario == "gaps" && wake_credit == 0) fail("no returning credit found the network interface gated");
    if (quiet_windows == 0 || probed_gates() != NumGates * NumEndpoints)
      fail($sformatf("%0d quiet windows, %0d gates probed", quiet_windows, probed_gates()));

    total_bursts = 0;
    for (int e = 0; e < NumEndpoints; e++) total_bursts += masters[e].bursts_done;
    gate_open_total = 0;
    foreach (open_cycles[path]) gate_open_total += open_cycles[path];
    $display("scenario %s: %0d bursts in %0d cycles, %0d checks, %0d forged, %0d dropped, %0d late", scenario,
             total_bursts, now, check_count, net.forged_count, net.dropped_count, net.late_count);
    $display("quiet windows %0d (%0d cycles), twin mismatches %0d, quiet faults %0d, gated memory accesses %0d",
             quiet_windows, quiet_cycles_checked, mismatches, quiet_faults, gated_accesses);
    $display("arrivals at a gated section: AXI %0d, request flits %0d, response flits %0d, memory %0d, credits %0d, fully gated %0d",
             wake_axi, wake_request, wake_response, wake_memory, wake_credit, wake_all_closed);
    foreach (open_cycles[path]) $display("  %s open %0d of %0d cycles", path, open_cycles[path], now);
    if (error_count == 0 && check_count > 0 && total_bursts > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", error_count);
    $finish;
  end

  // Gates of the gated endpoints that the probes saw open at least once (all open in reset)
  function automatic int probed_gates();
    int count;
    count = 0;
    foreach (open_cycles[path]) if (!in_twin(path)) count++;
    return count;
  endfunction

endmodule
