// One group of four cj_dfr nodes, configured over APB, with eight remote groups
module tb;
  import cj_pkg::*;
  import group_pkg::*;
  import group_route_pkg::*;

  localparam int NumLocalLinks = NumRouters * (NumRouters - 1) / 2;
  localparam int UsedPorts[5] = '{8, 9, 10, 23, 24};

  // Clock gates of the router (input, allocator slice, column group and output per port, status, 256 column
  // buffers) and of eight endpoints with five sections each, and the payload and reorder SRAM banks
  localparam int QuietGates = 4 * 32 + 1 + 256 + 8 * 5;
  localparam int QuietSrams = 2 * 32 + 2 * 8;

  // Load probes of the registers outside every gate: cj_dfr 1, eight endpoints 2 each, 148 event counters 2
  // each, loopback 2, cj_regs 8, cj_regs_counters 1 and 4 for each of the 32 ports, cj_ugal 4
  localparam int QuietLoads = 1 + 8 * 2 + 148 * 2 + 2 + 8 + 1 + 32 * 4 + 4;

  // Defined from time zero, so that no clock, reset or quiet-window edge reaches the nodes before the first reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic quiet_watch = 1'b0;
  logic quiet_settled = 1'b0;
  int quiet_scope[NumRouters] = '{default: 0};
  longint cycle;
  longint max_cycles;
  string scenario;
  int bursts;

  apb_req_t apb_req[NumRouters];
  apb_resp_t apb_resp[NumRouters];
  logic irq[NumRouters];
  axi_req_t cl_req[NumRouters][8];
  axi_resp_t cl_resp[NumRouters][8];
  axi_req_t mem_req[NumRouters][8];
  axi_resp_t mem_resp[NumRouters][8];
  flit_t [30:8] rx_flit[NumRouters];
  credit_t [30:8] rx_credit[NumRouters];
  flit_t [30:8] tx_flit[NumRouters];
  credit_t [30:8] tx_credit[NumRouters];
  logic [30:8] sleep_req[NumRouters];
  logic [30:8] sleep_ack[NumRouters];
  logic [30:8] link_up[NumRouters];
  logic [30:8] link_ready[NumRouters];
  int quiet_gate_probes[NumRouters];
  int quiet_sram_probes[NumRouters];
  int quiet_file_probes[NumRouters];
  int quiet_enables[NumRouters];
  logic [31:0] quiet_sleep_req[NumRouters];
  int quiet_load_probes[NumRouters];
  logic [7:0] quiet_credits_out[NumRouters];
  int quiet_netif_probes[NumRouters];
  int rule_packets[NumRouters];

  for (genvar r = 0; r < NumRouters; r++) begin : g_node
    group_node u_node (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .apb_req_i       (apb_req[r]),
        .apb_resp_o      (apb_resp[r]),
        .irq_o           (irq[r]),
        .cl_req_i        (cl_req[r]),
        .cl_resp_o       (cl_resp[r]),
        .mem_req_o       (mem_req[r]),
        .mem_resp_i      (mem_resp[r]),
        .link_rx_flit_i  (rx_flit[r]),
        .link_rx_credit_o(rx_credit[r]),
        .link_tx_flit_o  (tx_flit[r]),
        .link_tx_credit_i(tx_credit[r]),
        .link_sleep_req_o(sleep_req[r]),
        .link_sleep_ack_i(sleep_ack[r]),
        .link_up_i       (link_up[r]),
        .link_ready_o    (link_ready[r]),
        .quiet_watch_i      (quiet_watch),
        .quiet_settled_i    (quiet_settled),
        .quiet_scope_i      (quiet_scope[r]),
        .quiet_credits_out_o(quiet_credits_out[r]),
        .quiet_netif_probes_o(quiet_netif_probes[r]),
        .quiet_gate_probes_o(quiet_gate_probes[r]),
        .quiet_sram_probes_o(quiet_sram_probes[r]),
        .quiet_file_probes_o(quiet_file_probes[r]),
        .quiet_enables_o    (quiet_enables[r]),
        .quiet_sleep_req_o  (quiet_sleep_req[r]),
        .quiet_load_probes_o(quiet_load_probes[r]),
        .rule_packets_o     (rule_packets[r])
    );
  end

  // Link rule at the pins of every link port, both directions, against the buffer at the far end
  logic [1:0][CountWidth-1:0] check_cap[NumRouters][30:8];
  int unsigned check_packets[NumRouters][30:8][2];
  int unsigned check_filled[NumRouters][30:8][2];

  for (genvar r = 0; r < NumRouters; r++) begin : g_rule
    for (genvar i = 0; i < 5; i++) begin : g_port
      localparam int Port = UsedPorts[i];
      localparam logic [CountWidth-1:0] Depth = CountWidth'((Port >= FirstGlobal) ? GlobalDepth : LocalDepth);

      cj_link_check #(
          .Name($sformatf("router %0d port %0d out", r, Port))
      ) u_out (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .link_up_i  (link_up[r][Port]),
          .flit_i     (tx_flit[r][Port]),
          .credit_i   (tx_credit[r][Port]),
          .depth_i    (Depth),
          .class_cap_i(check_cap[r][Port]),
          .packets_o  (check_packets[r][Port][0]),
          .filled_o   (check_filled[r][Port][0])
      );

      cj_link_check #(
          .Name($sformatf("router %0d port %0d in", r, Port))
      ) u_in (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .link_up_i  (link_up[r][Port]),
          .flit_i     (rx_flit[r][Port]),
          .credit_i   (rx_credit[r][Port]),
          .depth_i    (Depth),
          .class_cap_i(check_cap[r][Port]),
          .packets_o  (check_packets[r][Port][1]),
          .filled_o   (check_filled[r][Port][1])
      );
    end
  end


  group_master master[NumRouters][TermsUsed];
  group_memory memory[NumRouters][TermsUsed];
  group_link link[NumLocalLinks];
  group_remote remote[NumLinks];
  group_apb apb[NumRouters];
  bit enabled[NumRouters];
  longint enable_setup[NumRouters];
  longint enable_done[NumRouters];
  bit running;
  int cycles_out_of_reset;

  // Hop latency at transit routers
  longint rx_seen[longint];
  int hop_latency[$];
  bit record_hops;

  // Class caps follow the link models, which the scenarios set with the registers
  always @(posedge clk) begin
    if (running) begin
      foreach (link[l])
      for (int e = 0; e < 2; e++)
      check_cap[link[l].router[e]][link[l].port[e]] <= {CountWidth'(link[l].cap[1]), CountWidth'(link[l].cap[0])};
      foreach (remote[j])
      check_cap[remote[j].router][remote[j].port] <= {CountWidth'(remote[j].cap[1]), CountWidth'(remote[j].cap[0])};
    end
  end

`include "group_route_scenarios.svh"
`include "group_stress_scenarios.svh"

  // The clock starts after the first reset edge, so that every flop sees an asynchronous reset
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  function automatic longint hop_key(int router, head_t head);
    return (longint'(router) << 48) | (longint'(head.src) << 32) | (longint'(head.kind) << 30) |
        (longint'(head.tag.index) << 16) | (longint'(head.tag.generation) << 8) | longint'(head.tag.incarnation);
  endfunction

  // Outputs that must stay low until the third edge after reset release
  function automatic void check_quiet_outputs();
    for (int r = 0; r < NumRouters; r++) begin
      if (apb_resp[r].pready || irq[r]) fail($sformatf("router %0d: PREADY or IRQ high in reset", r));
      for (int t = 0; t < 8; t++) begin
        if (cl_resp[r][t].aw_ready || cl_resp[r][t].ar_ready || cl_resp[r][t].w_ready || cl_resp[r][t].b_valid ||
            cl_resp[r][t].r_valid)
          fail($sformatf("router %0d: initiator port %0d active in reset", r, t));
        if (mem_req[r][t].aw_valid || mem_req[r][t].ar_valid || mem_req[r][t].w_valid)
          fail($sformatf("router %0d: memory port %0d active in reset", r, t));
      end
      for (int p = 8; p <= 30; p++)
      if (tx_flit[r][p].valid || rx_credit[r][p].valid || sleep_req[r][p] || link_ready[r][p])
        fail($sformatf("router %0d: link port %0d active in reset", r, p));
    end
    pass_check();
  endfunction

  function automatic void watch_hops();
    if (!record_hops) return;
    for (int r = 0; r < NumRouters; r++)
    foreach (UsedPorts[i]) begin
      int p;
      p = UsedPorts[i];
      if (rx_flit[r][p].valid && rx_flit[r][p].head) rx_seen[hop_key(r, head_t'(rx_flit[r][p].data))] = now;
      if (tx_flit[r][p].valid && tx_flit[r][p].head) begin
        longint key;
        key = hop_key(r, head_t'(tx_flit[r][p].data));
        if (rx_seen.exists(key)) begin
          hop_latency.push_back(int'(now - rx_seen[key]) + 1);
          rx_seen.delete(key);
        end
      end
    end
  endfunction

  function automatic void step_links();
    // Sleep counters from the levels on the pins in this cycle
    if (rst_n) begin
      foreach (link[l])
      for (int e = 0; e < 2; e++)
      link[l].meter[e].sample(sleep_req[link[l].router[e]][link[l].port[e]], sleep_ack[link[l].router[e]][link[l].port[e]]);
      foreach (remote[j]) remote[j].meter.sample(sleep_req[remote[j].router][remote[j].port],
                                                 sleep_ack[remote[j].router][remote[j].port]);
    end

    foreach (link[l]) begin
      flit_t flits[2];
      credit_t credits[2];
      logic requests[2];
      logic ready[2];
      for (int e = 0; e < 2; e++) begin
        flits[e] = tx_flit[link[l].router[e]][link[l].port[e]];
        credits[e] = rx_credit[link[l].router[e]][link[l].port[e]];
        requests[e] = sleep_req[link[l].router[e]][link[l].port[e]];
        ready[e] = link_ready[link[l].router[e]][link[l].port[e]] && rst_n;
      end
      link[l].step(flits, credits, requests, ready);
      for (int e = 0; e < 2; e++) begin
        rx_flit[link[l].router[e]][link[l].port[e]] <= link[l].rx_flit[e];
        tx_credit[link[l].router[e]][link[l].port[e]] <= link[l].tx_credit[e];
        sleep_ack[link[l].router[e]][link[l].port[e]] <= link[l].sleep_ack[e];
        link_up[link[l].router[e]][link[l].port[e]] <= link[l].up;
      end
    end
    foreach (remote[j]) begin
      int r, p;
      r = remote[j].router;
      p = remote[j].port;
      remote[j].step(tx_flit[r][p], rx_credit[r][p], sleep_req[r][p], link_ready[r][p] && rst_n);
      rx_flit[r][p] <= remote[j].rx_flit;
      tx_credit[r][p] <= remote[j].tx_credit;
      sleep_ack[r][p] <= remote[j].sleep_ack;
      link_up[r][p] <= remote[j].up;
    end
  endfunction

  always @(posedge clk) begin
    now = cycle;
    if (running) begin
      if (!rst_n) cycles_out_of_reset = 0;
      else cycles_out_of_reset++;
      if (!rst_n || cycles_out_of_reset <= 2) check_quiet_outputs();
      watch_hops();
      route_watch();

      // Cluster side, reset with the group
      for (int r = 0; r < NumRouters; r++)
      for (int t = 0; t < TermsUsed; t++) begin
        if (rst_n) begin
          if (!enabled[r] && ((master[r][t].req.aw_valid && cl_resp[r][t].aw_ready) ||
                              (master[r][t].req.ar_valid && cl_resp[r][t].ar_ready)))
            fail($sformatf("router %0d: initiator port %0d took a request while ENABLE is 0 (CTRL write setup edge %0d, completion edge %0d, handshake edge %0d)",
                           r, t, enable_setup[r], enable_done[r], now));
          master[r][t].step(cl_resp[r][t]);
          memory[r][t].step(mem_req[r][t]);
        end
        cl_req[r][t] <= master[r][t].req;
        mem_resp[r][t] <= memory[r][t].rsp;
      end

      step_links();

      // Configuration
      for (int r = 0; r < NumRouters; r++) begin
        if (rst_n) begin
          if (apb[r].req.psel && !apb[r].req.penable && apb[r].req.pwrite && apb[r].req.paddr == 12'h000)
            enable_setup[r] = now;
          apb[r].step(apb_resp[r]);
          if (apb[r].finished != null && apb[r].finished.write && apb[r].finished.addr == 12'h000 &&
              !apb[r].finished.error)
          begin
            enabled[r] = apb[r].finished.data[0];
            enable_done[r] = now;
          end
        end
        apb_req[r] <= apb[r].req;
      end
    end
    cycle++;
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // Reset of the whole group, clusters and links included
  task automatic reset_group(int hold);
    ep_ref_pkg::ep_burst lost[$];
    @(negedge clk);
    lost = {};
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].lost_bursts(lost);
    memref.on_reset(lost);
    remote_expect.forget_all();
    counts.clear();
    slverr_trace.clear();
    sighting.delete();
    rst_n = 1'b0;
    for (int r = 0; r < NumRouters; r++) begin
      for (int t = 0; t < TermsUsed; t++) begin
        master[r][t].reset();
        master[r][t].hold = 1;
        memory[r][t].reset();
      end
      apb[r].reset();
      enabled[r] = 0;
      incarnation[r] = (incarnation[r] + 1) % 256;
    end
    foreach (link[l]) link[l].reset();
    foreach (remote[j]) remote[j].reset();
    remote_hold = 1;
    repeat (hold) @(negedge clk);
  endtask

  // Models step from the first edge that samples the reset high, so an access they have queued starts
  // in the first cycle after the reset ends
  task automatic release_reset(bit probe_link = 0);
    @(negedge clk);
    rst_n = 1'b1;
    if (probe_link) remote[0].probe = 1;
  endtask

  task automatic wait_apb();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int r = 0; r < NumRouters; r++) if (!apb[r].idle()) busy = 1;
    end while (busy);
  endtask

  function automatic logic [31:0] port_cfg(int router, int port);
    if (port < TermsUsed) return 32'h1;
    if (port >= FirstLocal && port < FirstLocal + NumRouters - 1) begin
      int far;
      far = port - FirstLocal;
      if (far >= router) far++;
      return 32'h2 | (32'(far) << 8);
    end
    if ((port == FirstGlobal || port == FirstGlobal + 1) && link_of(router, port) < group_count - 1)
      return 32'h3 | (32'(link_of(router, port)) << 8);
    if (port == 31) return 32'h4;
    return 32'h0;
  endfunction

  function automatic logic [31:0] localport_word(int router);
    logic [31:0] word;
    word = '0;
    for (int b = 0; b < NumRouters; b++) if (b != router) word[8*b+:5] = 5'(local_port(router, b));
    return word;
  endfunction

  // Routing state over APB, then ENABLE
  task automatic configure(bit enable);
    for (int r = 0; r < NumRouters; r++) begin
      void'(apb[r].push(1, 12'h008, 32'(own_group) | (32'(r) << 8), 0));
      void'(apb[r].push(1, 12'h00C, group_count, 0));
      void'(apb[r].push(1, 12'h010, NumRouters, 0));
      void'(apb[r].push(1, 12'h014, incarnation[r], 0));
      for (int p = 0; p < 32; p++) void'(apb[r].push(1, 12'h080 + 12'(4 * p), port_cfg(r, p), 0));
      for (int a = 0; a < NumRouters; a++) void'(apb[r].push(1, 12'h100 + 12'(16 * a), localport_word(a), 0));
      for (int j = 0; j < NumLinks; j++)
      void'(apb[r].push(1, 12'h200 + 12'(4 * j), 32'(owner_port(j)) | (32'(owner_router(j)) << 8), 0));
    end
    wait_apb();
    check_config();
    if (enable) set_enable(1);
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].hold = 0;

    // Remote groups send nothing before this point, because a flit reaching a port that has no role yet is dropped
    remote_hold = 0;
  endtask

  task automatic set_enable(bit value);
    for (int r = 0; r < NumRouters; r++) void'(apb[r].push(1, 12'h000, 32'(value), 0));
    wait_apb();
  endtask

  task automatic read_expect(int r, logic [11:0] addr, logic [31:0] expected, string what);
    group_apb_op op;
    op = apb[r].push(0, addr, 0, 0);
    wait_apb();
    if (op.read_data !== expected) fail($sformatf("router %0d: %s at %h reads %h, expected %h", r, what, addr,
                                                  op.read_data, expected));
    else pass_check();
  endtask

  task automatic check_config();
    for (int r = 0; r < NumRouters; r++) begin
      read_expect(r, 12'h008, 32'(own_group) | (32'(r) << 8), "IDS");
      read_expect(r, 12'h014, incarnation[r], "INCARNATION");
      read_expect(r, 12'h080 + 12'(4 * 23), port_cfg(r, 23), "PORT_CFG");
      read_expect(r, 12'h100 + 12'(16 * r), localport_word(r), "LOCALPORT");
      read_expect(r, 12'h204, 32'(owner_port(1)) | (32'(owner_router(1)) << 8), "OWNER");
      read_expect(r, 12'h200, 32'(owner_port(0)) | (32'(owner_router(0)) << 8), "OWNER");
      read_expect(r, 12'h00C, group_count, "GROUP_COUNT");
      read_expect(r, 12'h010, NumRouters, "ROUTER_COUNT");
      read_expect(r, 12'h080 + 12'(4 * 9), port_cfg(r, 9), "PORT_CFG");
      read_expect(r, 12'h100, localport_word(0), "LOCALPORT");
    end
  endtask

  function automatic bit traffic_idle();
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) if (!master[r][t].idle()) return 0;
    foreach (remote[j]) if (remote[j].source_left > 0 || remote[j].source_outstanding > 0) return 0;
    return 1;
  endfunction

  task automatic wait_traffic();
    while (!traffic_idle()) @(posedge clk);
  endtask

  task automatic write_all(logic [11:0] addr, logic [31:0] value);
    for (int r = 0; r < NumRouters; r++) void'(apb[r].push(1, addr, value, 0));
    wait_apb();
  endtask

  // Stop new requests and wait until none is waiting on a port, so that an ENABLE write meets no AW or AR
  task automatic quiesce_requests();
    bit waiting;
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].hold = 1;
    do begin
      @(posedge clk);
      waiting = 0;
      for (int r = 0; r < NumRouters; r++)
      for (int t = 0; t < TermsUsed; t++) if (master[r][t].req.aw_valid || master[r][t].req.ar_valid) waiting = 1;
    end while (waiting);
  endtask

  function automatic void compare(int r, logic [11:0] addr, logic [31:0] seen, longint expected, string what);
    if (seen !== 32'(expected)) fail($sformatf("router %0d: %s at %h reads %0d, expected %0d", r, what, addr, seen,
                                                expected));
    else pass_check();
  endfunction

  // A counter off by exactly its share of slverr_trace is reported in words of its own, so that make test
  // can match it to that shortfall
  function automatic void compare_traced(int r, logic [11:0] addr, logic [31:0] seen, longint expected, longint trace,
                                         string what);
    if (trace != 0 && seen === 32'(expected + trace))
      fail($sformatf("router %0d: %s at %h reads %0d, expected %0d %s %0d for the reads answered SLVERR where the reference expects OKAY",
                     r, what, addr, seen, expected, (trace > 0) ? "plus" : "less", (trace > 0) ? trace : -trace));
    else compare(r, addr, seen, expected, what);
  endfunction

  // Every event counter against the reference, and the link ports also against their pins
  task automatic check_counters();
    group_apb_op router_op[NumRouters][4];
    group_apb_op endpoint_op[NumRouters][8][6];
    group_apb_op port_op[NumRouters][32][4];
    int timeouts_read, late_read, lifetime_read, timeouts_seen, cut_read, drops_read;
    string endpoint_names[6] = '{"REQUESTS", "TIMEOUTS", "LATE_RESPONSES", "DECODE_ERRORS", "LIFETIME_DROPS",
                                 "CUT_PACKETS"};

    for (int r = 0; r < NumRouters; r++) begin
      for (int i = 0; i < 4; i++) router_op[r][i] = apb[r].push(0, 12'h400 + 12'(4 * i), 0, 0);
      for (int k = 0; k < 8; k++)
      for (int i = 0; i < 6; i++) endpoint_op[r][k][i] = apb[r].push(0, 12'h500 + 12'(32 * k + 4 * i), 0, 0);
      for (int p = 0; p < 32; p++)
      for (int i = 0; i < 4; i++) port_op[r][p][i] = apb[r].push(0, 12'h600 + 12'(16 * p + 4 * i), 0, 0);
    end
    wait_apb();

    timeouts_read = 0;
    late_read = 0;
    lifetime_read = 0;
    cut_read = 0;
    drops_read = 0;
    for (int r = 0; r < NumRouters; r++) begin
      // Minimal routing only
      if (!route_checked) begin
        compare(r, 12'h400, router_op[r][0].read_data, 0, "NONMINIMAL");
        compare(r, 12'h404, router_op[r][1].read_data, 0, "PROGRESSIVE");
      end
      drops_read += int'(router_op[r][3].read_data);
      if (counts.losses_known) compare(r, 12'h40C, router_op[r][3].read_data, counts.route_drops[r], "ROUTE_DROPS");

      for (int k = 0; k < 8; k++) begin
        int expected[6], trace[6];
        expected = '{counts.requests[r][k], counts.timeouts[r][k], counts.late[r][k], counts.decode_errors[r][k],
                     counts.lifetime_drops[r][k], counts.cut_packets[r][k]};
        trace = '{0, slverr_trace.timeouts[r][k], 0, 0, slverr_trace.lifetime_drops[r][k], 0};
        timeouts_read += int'(endpoint_op[r][k][1].read_data);
        late_read += int'(endpoint_op[r][k][2].read_data);
        lifetime_read += int'(endpoint_op[r][k][4].read_data);
        cut_read += int'(endpoint_op[r][k][5].read_data);
        for (int i = 0; i < 6; i++) begin
          if (!counts.timeouts_known && i inside {1, 2, 4}) continue;
          if (!counts.losses_known && i == 5) continue;
          compare_traced(r, 12'h500 + 12'(32 * k + 4 * i), endpoint_op[r][k][i].read_data, expected[i], trace[i],
                         $sformatf("endpoint %0d %s", k, endpoint_names[i]));
        end
      end

      for (int p = 0; p < 32; p++) begin
        int pins_in, pins_out, sleep_cycles, wakes, rising_wakes, slack;
        bit pins;
        logic [31:0] flits_in, flits_out;
        flits_in = port_op[r][p][0].read_data;
        flits_out = port_op[r][p][1].read_data;
        slack = counts.drop_slack[r][p];
        if (counts.flits_known) begin
          if (slverr_trace.flits_in[r][p] != 0 && flits_in === 32'(counts.flits_in[r][p] - slverr_trace.flits_in[r][p]))
            compare_traced(r, 12'h600 + 12'(16 * p), flits_in, counts.flits_in[r][p], -slverr_trace.flits_in[r][p],
                           $sformatf("port %0d FLITS_IN", p));
          else if (flits_in > 32'(counts.flits_in[r][p]) || flits_in < 32'(counts.flits_in[r][p] - slack))
            fail($sformatf("router %0d: port %0d FLITS_IN %0d, expected %0d (less up to %0d dropped)", r, p, flits_in,
                           counts.flits_in[r][p], slack));
          else pass_check();
          compare_traced(r, 12'h604 + 12'(16 * p), flits_out, counts.flits_out[r][p], -slverr_trace.flits_out[r][p],
                         $sformatf("port %0d FLITS_OUT", p));
        end

        // Link ports as counted on their pins
        pins = 0;
        sleep_cycles = 0;
        wakes = 0;
        rising_wakes = 0;
        foreach (link[l])
        for (int e = 0; e < 2; e++)
        if (link[l].router[e] == r && link[l].port[e] == p) begin
          pins = 1;
          pins_in = link[l].flits_in[e];
          pins_out = link[l].flits_out[e];
          sleep_cycles = link[l].meter[e].cycles;
          wakes = link[l].meter[e].wakes;
          rising_wakes = link[l].meter[e].rising_wakes;
        end
        foreach (remote[j])
        if (remote[j].router == r && remote[j].port == p) begin
          pins = 1;
          pins_in = remote[j].flits_in;
          pins_out = remote[j].flits_out;
          sleep_cycles = remote[j].meter.cycles;
          wakes = remote[j].meter.wakes;
          rising_wakes = remote[j].meter.rising_wakes;
        end
        if (pins && counts.losses_known) begin
          if (flits_in > 32'(pins_in) || flits_in < 32'(pins_in - slack))
            fail($sformatf("router %0d: port %0d FLITS_IN %0d, %0d flits arrived with the link up", r, p, flits_in,
                           pins_in));
          else pass_check();
        end
        if (pins) compare(r, 12'h604 + 12'(16 * p), flits_out, pins_out, $sformatf("port %0d FLITS_OUT (pins)", p));

        // Terminal and loopback ports never sleep, and a port without a link never sees an acknowledge
        compare(r, 12'h608 + 12'(16 * p), port_op[r][p][2].read_data, sleep_cycles, $sformatf("port %0d SLEEP_CYCLES", p));
        compare(r, 12'h60C + 12'(16 * p), port_op[r][p][3].read_data, wakes,
                $sformatf("port %0d WAKES (%0d of them with the acknowledge rising as the request fell)", p,
                          rising_wakes));
      end

      // Every write held in a bellow is a flit written into an input buffer
      begin
        longint written;
        written = 0;
        for (int p = 0; p < 32; p++) written += longint'(port_op[r][p][0].read_data);
        if (longint'(router_op[r][2].read_data) > written)
          fail($sformatf("router %0d: BELLOW_CONFLICTS %0d, but only %0d flits written into input buffers", r,
                         router_op[r][2].read_data, written));
        else pass_check();
      end
    end

    // Where only the counters know which requests timed out, every timeout is a lifetime drop or a late response
    if (!counts.timeouts_known) begin
      timeouts_seen = 0;
      for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) timeouts_seen += master[r][t].timeouts_seen;
      $display("timeouts: %0d seen on the AXI ports, %0d counted, %0d lifetime drops, %0d late responses",
               timeouts_seen, timeouts_read, lifetime_read, late_read);
      if (!counts.losses_known)
        $display("losses: %0d cut packets, %0d route drops, %0d packets lost on the pins or in remote groups",
                 cut_read, drops_read, counts.lost_outside);
      if (timeouts_read != timeouts_seen)
        fail($sformatf("TIMEOUTS add up to %0d, %0d lines answered SLVERR by timeout", timeouts_read, timeouts_seen));
      else if (counts.losses_known && timeouts_read != lifetime_read + late_read)
        fail($sformatf("%0d timeouts, but %0d lifetime drops and %0d late responses", timeouts_read, lifetime_read,
                       late_read));
      else if (!counts.losses_known &&
               timeouts_read != lifetime_read + late_read + cut_read + drops_read + counts.lost_outside)
        fail($sformatf("%0d timeouts, but %0d lifetime drops, %0d late responses and %0d lost packets", timeouts_read,
                       lifetime_read, late_read, cut_read + drops_read + counts.lost_outside));
      else pass_check();
    end
  endtask

  // INT_STATUS follows the counters, irq follows status and mask, and a write of ones clears
  task automatic check_interrupts();
    group_apb_op status_op[NumRouters];
    group_apb_op event_op[NumRouters][$];
    logic [4:0] expected[NumRouters];

    for (int r = 0; r < NumRouters; r++) begin
      status_op[r] = apb[r].push(0, 12'h03C, 0, 0);
      event_op[r].push_back(apb[r].push(0, 12'h40C, 0, 0));
      for (int k = 0; k < 8; k++)
      for (int i = 1; i < 5; i++) event_op[r].push_back(apb[r].push(0, 12'h500 + 12'(32 * k + 4 * i), 0, 0));
    end
    wait_apb();
    for (int r = 0; r < NumRouters; r++) begin
      expected[r] = '0;
      if (event_op[r][0].read_data != 0) expected[r][0] = 1'b1;
      for (int k = 0; k < 8; k++)
      for (int i = 1; i < 5; i++) if (event_op[r][1+4*k+i-1].read_data != 0) expected[r][i] = 1'b1;
      compare(r, 12'h03C, status_op[r].read_data, expected[r], "INT_STATUS");
      if (irq[r] !== 1'b0) fail($sformatf("router %0d: irq high with INT_MASK 0", r));
    end

    write_all(12'h040, 32'h1F);
    repeat (3) @(posedge clk);
    for (int r = 0; r < NumRouters; r++) begin
      read_expect(r, 12'h040, 32'h1F, "INT_MASK");
      if (irq[r] !== (expected[r] != 0)) fail($sformatf("router %0d: irq %0b with INT_STATUS %b", r, irq[r], expected[r]));
      else pass_check();
    end

    write_all(12'h03C, 32'h1F);
    repeat (3) @(posedge clk);
    for (int r = 0; r < NumRouters; r++) begin
      read_expect(r, 12'h03C, 0, "INT_STATUS after clear");
      if (irq[r] !== 1'b0) fail($sformatf("router %0d: irq still high after INT_STATUS clear", r));
    end
    write_all(12'h040, 0);
  endtask

  // Drained node, counters and interrupts, every remote request seen once
  task automatic final_checks();
    int terminal_packets, link_packets, filled;
    repeat (600) @(posedge clk);
    terminal_packets = 0;
    link_packets = 0;
    filled = 0;
    for (int r = 0; r < NumRouters; r++) begin
      terminal_packets += rule_packets[r];
      foreach (UsedPorts[i])
      for (int d = 0; d < 2; d++) begin
        link_packets += int'(check_packets[r][UsedPorts[i]][d]);
        filled += int'(check_filled[r][UsedPorts[i]][d]);
      end
    end
    $display("link rule: %0d packets checked on terminal links and %0d on link ports, %0d of them with filler flits",
             terminal_packets, link_packets, filled);
    if (terminal_packets == 0) fail("the terminal link checkers saw no packet");
    else pass_check();
    for (int r = 0; r < NumRouters; r++) read_expect(r, 12'h004, 32'h0000FF03, "STATUS");
    check_counters();
    check_interrupts();

    // A request lost as a link went down never arrives, and its line timed out
    for (int i = 0; i < remote_expect.waiting.size(); i++)
    if (remote_expect.waiting[i].observed_resp == int'(RespSlverr) && remote_expect.waiting[i].burst.epoch == 1) begin
      remote_expect.waiting.delete(i);
      i--;
    end
    if (remote_expect.waiting.size() != 0)
      fail($sformatf("%0d request lines for remote groups never arrived (first line %h)",
                     remote_expect.waiting.size(), remote_expect.waiting[0].line));
    else if (remote_expect.expected > 0) pass_check();
  endtask

  function automatic void set_masters(int weight[5], int count);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].weight = weight;
      master[r][t].bursts_left = count;
    end
  endfunction

  // Scenarios
  task automatic run_local();
    set_masters('{1, 0, 0, 0, 0}, bursts);
    wait_traffic();
  endtask

  task automatic run_remote();
    int link, far;

    // One read alone, through a transit router and back
    link = 2;
    far = far_group(own_group, link);
    master[0][0].fixed_group = far;
    master[0][0].weight = '{0, 1, 0, 0, 0};
    master[0][0].write_percent = 0;
    master[0][0].bursts_left = 1;
    master[0][0].max_len = 1;
    master[0][0].full_lines = 1;
    record_hops = 1;
    wait_traffic();
    repeat (50) @(posedge clk);
    record_hops = 0;
    foreach (hop_latency[i]) begin
      $display("zero-load hop latency at transit router %0d: %0d cycles (receive pins to transmit pins)",
               owner_router(link), hop_latency[i]);
      if (hop_latency[i] != 9) fail($sformatf("zero-load hop took %0d cycles, specified 9", hop_latency[i]));
      else pass_check();
    end
    if (hop_latency.size() != 2) fail($sformatf("%0d transit hops measured, expected 2", hop_latency.size()));
    master[0][0].fixed_group = -1;
    master[0][0].write_percent = 50;
    master[0][0].max_len = 7;
    master[0][0].full_lines = 0;

    // Links may sleep from here on
    for (int r = 0; r < NumRouters; r++) begin
      void'(apb[r].push(1, 12'h028, 16, 0));
      void'(apb[r].push(1, 12'h024, 24, 0));
    end
    wait_apb();

    // Mixed traffic, mostly remote, some errors
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].error_percent = 5;
    set_masters('{1, 3, 0, 0, 1}, bursts);
    wait_traffic();
  endtask

  task automatic run_loopback();
    int peak[NumRouters];
    for (int r = 0; r < NumRouters; r++) begin
      peak[r] = 0;
      for (int t = 0; t < TermsUsed; t++) begin
        master[r][t].full_lines = 1;
        master[r][t].max_len = 15;
        master[r][t].max_outstanding = 40;
        master[r][t].valid_percent = 100;
      end
    end
    set_masters('{0, 0, 1, 0, 0}, bursts);
    while (!traffic_idle()) begin
      repeat (20) @(posedge clk);
      for (int r = 0; r < NumRouters; r++) begin
        int flits;
        flits = 0;
        for (int t = 0; t < TermsUsed; t++)
        for (int id = 0; id < 256; id++) begin
          foreach (master[r][t].read_out[id][i]) flits += 4 * master[r][t].read_out[id][i].lines.size();
          foreach (master[r][t].write_out[id][i]) flits += 4 * master[r][t].write_out[id][i].lines.size();
        end
        if (flits > peak[r]) peak[r] = flits;
      end
    end

    // Each node must have held more loopback flits in flight than port 31 can buffer
    for (int r = 0; r < NumRouters; r++) begin
      $display("loopback: router %0d peak of %0d flits outstanding", r, peak[r]);
      if (peak[r] <= LocalDepth) fail($sformatf("router %0d: loopback load reached only %0d flits", r, peak[r]));
      else pass_check();
    end

    // Each cluster writes and reads four lines of its own memory with one ID, through terminal 15 and
    // through its node ID, so writes under both names meet on one line and must land in order
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].hot_router = r;
      master[r][t].hot_term = t;
      master[r][t].num_ids = 1;
      master[r][t].window = 'h100;
      master[r][t].max_len = 3;
      master[r][t].max_outstanding = 8;
      master[r][t].write_percent = 60;
    end
    set_masters('{0, 0, 1, 1, 0}, bursts);
    wait_traffic();
    $display("loopback: %0d writes met an older write of their ID to the line under its other name",
             memref.cross_name_writes);
    if (memref.cross_name_writes == 0) fail("loopback: no write met one of its ID under the other name of the line");
    else pass_check();
  endtask

  task automatic run_hot_cluster();
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].hot_router = 1;
      master[r][t].hot_term = 0;
      master[r][t].write_percent = 60;
    end
    foreach (remote[j]) begin
      remote[j].source_router = 1;
      remote[j].source_term = 0;
      remote[j].source_left = bursts;
    end
    set_masters('{0, 0, 0, 1, 0}, bursts);
    wait_traffic();
    foreach (remote[j])
    if (remote[j].source_done != bursts)
      fail($sformatf("remote group %0d: %0d of %0d requests answered", remote[j].group, remote[j].source_done,
                     bursts));
  endtask

  task automatic run_apb();
    group_apb_op write, status;
    logic [31:0] garbage;

    // Routing state is refused while ENABLE is 1
    set_masters('{1, 1, 0, 0, 0}, bursts);
    repeat (300) @(posedge clk);
    garbage = 32'h0000_0A05;
    for (int r = 0; r < NumRouters; r++) begin
      void'(apb[r].push(1, 12'h008, garbage, 1));
      void'(apb[r].push(1, 12'h00C, 5, 1));
      void'(apb[r].push(1, 12'h080 + 12'(4 * 9), 0, 1));
      void'(apb[r].push(1, 12'h200, 32'h0000_031E, 1));
      void'(apb[r].push(1, 12'h01C, 32'h11, 0));
      void'(apb[r].push(0, 12'h044, 0, 1));
      void'(apb[r].push(1, 12'h004, 0, 1));
      void'(apb[r].push(1, 12'h400, 0, 1));
      void'(apb[r].push(0, 12'h001, 0, 1));
      void'(apb[r].push(0, 12'hFFC, 0, 1));
    end
    wait_apb();
    check_config();
    for (int r = 0; r < NumRouters; r++) read_expect(r, 12'h01C, 32'h11, "UGAL_THRESHOLD");

    // With ENABLE 0 and traffic in flight, a STATUS read after the write tells whether the node was drained
    quiesce_requests();
    set_enable(0);
    for (int r = 0; r < NumRouters; r++) begin
      write = apb[r].push(1, 12'h100, 32'h1F1F1F1F, -1);
      status = apb[r].push(0, 12'h004, 0, 0);
      wait_apb();
      if (status.read_data[0] == 0 && !write.error)
        fail($sformatf("router %0d: LOCALPORT write taken while not drained", r));
      else if (status.read_data[0] == 0) pass_check();
      else $display("router %0d: drained before the LOCALPORT write, PSLVERR not checked", r);
      if (!write.error) begin
        void'(apb[r].push(1, 12'h100, localport_word(0), 0));
        wait_apb();
      end
    end
    check_config();
    set_enable(1);
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].hold = 0;
    wait_traffic();
  endtask

  // Group reset under traffic with long cables, then an APB access and a flit on a link in the first
  // cycle after the reset ends
  task automatic run_reset();
    group_apb_op first[NumRouters];
    foreach (link[l]) begin
      link[l].cable_delay = 200;
      link[l].credit_delay = 200;
    end
    foreach (remote[j]) begin
      remote[j].latency_max = 400;
      remote[j].cable_delay = 150;
    end
    for (int round = 0; round < 2; round++) begin
      int stale;
      set_masters('{1, 2, 0, 0, 0}, bursts);
      repeat (pick(1500, 3000)) @(posedge clk);
      reset_group(10);
      for (int r = 0; r < NumRouters; r++) begin
        apb[r].first_after_reset = 1;
        first[r] = apb[r].push(0, 12'h004, 0, 0);
      end
      release_reset(1);
      wait_apb();
      for (int r = 0; r < NumRouters; r++)
      if (first[r].read_data !== 32'h0000FF03)
        fail($sformatf("router %0d: STATUS read in the first cycle after reset returned %h", r, first[r].read_data));
      else pass_check();
      configure(1);
      stale = 0;
      foreach (link[l]) stale += link[l].stale_flits;
      foreach (remote[j]) stale += remote[j].stale_flits;
      $display("reset %0d: %0d flits reached a node with its link down", round, stale);
    end
    set_masters('{1, 2, 0, 0, 0}, bursts);
    wait_traffic();
    wait_remotes();
    begin
      int stale;
      stale = 0;
      foreach (remote[j]) stale += remote[j].stale_heads;
      $display("reset: %0d responses were owed by remote groups at the last reset", stale);
    end
  endtask

  // Nothing on the lanes and every credit home
  function automatic bit links_idle();
    foreach (link[l]) begin
      if (!link[l].flushed()) return 0;
      for (int e = 0; e < 2; e++) for (int v = 0; v < NumVcs; v++) if (link[l].used[e][v] != 0) return 0;
    end
    foreach (remote[j])
    if (!remote[j].output_idle() || remote[j].cable_flit.size() != 0 || remote[j].credit_cable.size() != 0 ||
        remote[j].credits_owed.size() != 0)
      return 0;
    foreach (remote[j]) for (int v = 0; v < NumVcs; v++) if (remote[j].used[v] != 0 || remote[j].out_used[v] != 0) return 0;
    return 1;
  endfunction

  // Probes bound in every node, at least the clock gates and SRAMs that the microarchitecture lists
  function automatic void check_quiet_probes();
    for (int r = 0; r < NumRouters; r++) begin
      $display("quiet: router %0d has %0d clock gate, %0d SRAM and %0d register file probes", r, quiet_gate_probes[r],
               quiet_sram_probes[r], quiet_file_probes[r]);
      if (quiet_gate_probes[r] < QuietGates || quiet_sram_probes[r] < QuietSrams || quiet_file_probes[r] == 0)
        fail($sformatf("router %0d: probes missing, %0d clock gates (at least %0d), %0d SRAMs (at least %0d), %0d register files",
                       r, quiet_gate_probes[r], QuietGates, quiet_sram_probes[r], QuietSrams, quiet_file_probes[r]));
      else if (quiet_gate_probes[r] != quiet_gate_probes[0] || quiet_sram_probes[r] != quiet_sram_probes[0] ||
               quiet_file_probes[r] != quiet_file_probes[0])
        fail($sformatf("router %0d: probe counts differ from router 0", r));
      else pass_check();
    end
  endfunction

  // Events that end a quiet window, as the nodes sample them at this edge
  bit quiet_event;
  logic [30:8] event_ack[NumRouters];
  logic [30:8] event_up[NumRouters];

  always @(posedge clk) begin
    for (int r = 0; r < NumRouters; r++) begin
      if (apb_req[r].psel) quiet_event = 1;
      for (int t = 0; t < 8; t++) if (cl_req[r][t].aw_valid || cl_req[r][t].ar_valid || cl_req[r][t].w_valid) quiet_event = 1;
      for (int p = 8; p <= 30; p++) if (rx_flit[r][p].valid || tx_credit[r][p].valid) quiet_event = 1;
      if (sleep_ack[r] !== event_ack[r] || link_up[r] !== event_up[r]) quiet_event = 1;
      event_ack[r] = sleep_ack[r];
      event_up[r] = link_up[r];
    end
  end

  // Pin history of each node in the quiet scenario, printed when an enable rises in a window
  localparam int TraceDepth = 48;
  bit quiet_trace;
  string pin_history[NumRouters][$];
  time last_traffic[NumRouters];
  logic [30:8] trace_req[NumRouters];
  logic [30:8] trace_ack[NumRouters];
  logic [30:8] trace_up[NumRouters];
  logic [31:0] trace_node_req[NumRouters];

  function automatic string flit_text(string side, int port, flit_t flit);
    return $sformatf(" %s flit %0d vc %0d%s%s", side, port, flit.vc, flit.head ? " head" : "", flit.tail ? " tail" : "");
  endfunction

  function automatic string level_text(string name, logic [30:8] bits, logic [30:8] previous);
    string text;
    text = "";
    for (int p = 8; p <= 30; p++) if (bits[p] !== previous[p]) text = {text, $sformatf(" %s %0d=%0b", name, p, bits[p])};
    return text;
  endfunction

  always @(posedge clk) begin
    if (quiet_trace)
      for (int r = 0; r < NumRouters; r++) begin
        string line;
        line = "";

        // Traffic on the pins
        for (int p = 8; p <= 30; p++) begin
          if (rx_flit[r][p].valid) line = {line, flit_text("rx", p, rx_flit[r][p])};
          if (tx_flit[r][p].valid) line = {line, flit_text("tx", p, tx_flit[r][p])};
          if (rx_credit[r][p].valid) line = {line, $sformatf(" credit out %0d vc %0d", p, rx_credit[r][p].vc)};
          if (tx_credit[r][p].valid) line = {line, $sformatf(" credit in %0d vc %0d", p, tx_credit[r][p].vc)};
        end
        for (int t = 0; t < 8; t++) begin
          if (cl_req[r][t].aw_valid || cl_req[r][t].ar_valid || cl_req[r][t].w_valid || cl_resp[r][t].r_valid ||
              cl_resp[r][t].b_valid)
            line = {line, $sformatf(" initiator %0d", t)};
          if (mem_req[r][t].aw_valid || mem_req[r][t].ar_valid || mem_req[r][t].w_valid || mem_resp[r][t].r_valid ||
              mem_resp[r][t].b_valid)
            line = {line, $sformatf(" memory %0d", t)};
        end
        if (apb_req[r].psel) line = {line, " apb"};
        if (line != "") last_traffic[r] = $time;

        // Handshake levels, and the terminal and loopback sleep requests inside the node
        line = {line, level_text("req", sleep_req[r], trace_req[r]), level_text("ack", sleep_ack[r], trace_ack[r]),
                level_text("up", link_up[r], trace_up[r])};
        for (int p = 0; p < 32; p++)
        if ((p < 8 || p == 31) && quiet_sleep_req[r][p] !== trace_node_req[r][p])
          line = {line, $sformatf(" node req %0d=%0b", p, quiet_sleep_req[r][p])};
        trace_req[r] = sleep_req[r];
        trace_ack[r] = sleep_ack[r];
        trace_up[r] = link_up[r];
        trace_node_req[r] = quiet_sleep_req[r];

        if (line != "") begin
          pin_history[r].push_back($sformatf("time %0t:%s", $time, line));
          if (pin_history[r].size() > TraceDepth) void'(pin_history[r].pop_front());
        end
      end
  end

  // Called at the falling edge after the rising edge that sampled the enable. The clock period is 2.
  function automatic void print_pin_history(int r);
    time edge_time;
    edge_time = $time - 1;
    $display("quiet: router %0d, enable high at the edge of time %0t, %0d cycles after the last traffic on its pins",
             r, edge_time, (edge_time - last_traffic[r]) / 2);
    foreach (pin_history[r][i]) $display("quiet:   router %0d at %s", r, pin_history[r][i]);
  endfunction

  // The estimates follow the handshake levels two cycles late, so the estimator loads until the edge after
  // the one that first samples a change. Its probes watch from the edge after that. Edges are numbered as
  // cycle numbers them, and at a falling edge cycle already holds the number of the next rising one.
  localparam int EstimateLag = 2;
  longint handshake_edge = 0;
  logic [30:8] seen_ack[NumRouters];
  logic [31:0] seen_req[NumRouters];

  always @(negedge clk) begin
    for (int r = 0; r < NumRouters; r++)
    if (sleep_ack[r] !== seen_ack[r] || quiet_sleep_req[r] !== seen_req[r]) begin
      handshake_edge = cycle;
      seen_ack[r] = sleep_ack[r];
      seen_req[r] = quiet_sleep_req[r];
    end
    quiet_settled = cycle >= handshake_edge + EstimateLag;
  end

  // Traffic stopped, every link port asleep and every terminal and loopback output with its sleep request
  // high, as sampled at this edge
  function automatic bit node_quiet();
    if (!links_idle()) return 0;
    for (int r = 0; r < NumRouters; r++) begin
      foreach (UsedPorts[i]) if (!sleep_ack[r][UsedPorts[i]]) return 0;
      if (quiet_sleep_req[r][7:0] !== '1 || quiet_sleep_req[r][31] !== 1'b1) return 0;
    end
    return 1;
  endfunction

  // A bind that matches nothing leaves its registers unwatched, so the count must be exact
  function automatic void check_load_probes();
    for (int r = 0; r < NumRouters; r++) begin
      $display("quiet: router %0d has %0d register load probes", r, quiet_load_probes[r]);
      if (quiet_load_probes[r] != QuietLoads)
        fail($sformatf("router %0d: %0d register load probes, expected %0d", r, quiet_load_probes[r], QuietLoads));
      else pass_check();
    end
  endfunction

  // Traffic, then the nodes quiet, then a window in which no enable may rise. An event ends the window, and
  // a new one opens once the nodes are quiet again. Enables in the cycle of the event itself are allowed.
  task automatic run_quiet();
    int window, loud, cycles, openings;
    int start_count[NumRouters];
    int last_count[NumRouters];
    window = 5000;
    void'($value$plusargs("quiet_window=%d", window));
    check_quiet_probes();
    check_load_probes();
    quiet_trace = 1;
    for (int r = 0; r < NumRouters; r++) void'(apb[r].push(1, 12'h024, 24, 0));
    wait_apb();
    set_masters('{1, 3, 0, 0, 1}, bursts);
    wait_traffic();

    openings = 0;
    do begin
      do @(posedge clk); while (!node_quiet());

      // The probes sample at the rising edges between these falling edges
      @(negedge clk);
      for (int r = 0; r < NumRouters; r++) start_count[r] = quiet_enables[r];
      last_count = start_count;
      quiet_event = 0;
      quiet_watch = 1'b1;
      cycles = 0;
      openings++;
      $display("quiet: window %0d opens at edge %0d, %0d edges after the last handshake change", openings, cycle,
               cycle - handshake_edge);
      while (cycles < window) begin
        @(negedge clk);
        if (quiet_event) break;
        for (int r = 0; r < NumRouters; r++) if (quiet_enables[r] != last_count[r]) print_pin_history(r);
        last_count = quiet_enables;
        cycles++;
      end
      quiet_watch = 1'b0;
      @(negedge clk);
      if (cycles < window) $display("quiet: an event ended window %0d after %0d cycles", openings, cycles);
    end while (cycles < window && openings < 4);

    loud = 0;
    for (int r = 0; r < NumRouters; r++) begin
      $display("quiet: router %0d, %0d enable samples high in %0d cycles", r, last_count[r] - start_count[r], cycles);
      loud += last_count[r] - start_count[r];
    end
    if (cycles < window) fail($sformatf("no quiet window of %0d cycles without an event in %0d tries", window, openings));
    else if (loud != 0) fail("enables rose with traffic stopped and links asleep");
    else pass_check();

    run_held_credits();
  endtask

  // Cluster (0,0) reads cluster (0,1) while that memory takes nothing. The target table and the
  // ejection buffer fill, and the last requests wait in the router's terminal input with endpoint 0's
  // injection credits outstanding. Nothing else reaches endpoint 0's network interface, so its gate must
  // stay closed until the memory takes requests again. 110 one-flit reads leave between 1 and 27 of them
  // in the terminal input, whose request VCs take 37, so none is left behind in the endpoint.
  task automatic run_held_credits();
    group_master source;
    int window, enables_before, credits_out;
    window = 2000;
    stress_masters('{0, 0, 0, 1, 0}, 0);
    source = master[0][0];
    source.hot_router = 0;
    source.hot_term = 1;
    source.max_outstanding = 110;
    source.bursts_left = 110;
    memory[0][1].hold_ready_percent = 0;
    memory[0][1].hold_until = now + 1000000;
    while (source.bursts_left > 0 || source.ar_pending.size() > 0 || source.aw_pending.size() > 0) @(posedge clk);
    repeat (300) @(negedge clk);

    if (quiet_netif_probes[0] != 8) fail($sformatf("held credits: %0d network interface gate probes in router 0, expected 8",
                                                   quiet_netif_probes[0]));
    for (int r = 0; r < NumRouters; r++) quiet_scope[r] = (r == 0) ? 1 : 99;
    enables_before = quiet_enables[0];
    credits_out = 0;
    quiet_watch = 1'b1;
    for (int c = 0; c < window; c++) begin
      @(negedge clk);
      if (quiet_credits_out[0][0]) credits_out++;
    end
    quiet_watch = 1'b0;
    @(negedge clk);
    for (int r = 0; r < NumRouters; r++) quiet_scope[r] = 0;
    $display("held credits: endpoint 0 had injection credits outstanding in %0d of %0d cycles, its gate %0d enables high",
             credits_out, window, quiet_enables[0] - enables_before);
    if (credits_out != window) fail("held credits: endpoint 0 did not keep its injection credits outstanding");
    else if (quiet_enables[0] != enables_before)
      fail("held credits: the network interface gate opened with only credits outstanding");
    else pass_check();

    memory[0][1].hold_until = now;
    wait_traffic();
  endtask

  function automatic bit remotes_idle();
    foreach (remote[j])
    if (!remote[j].output_idle() || remote[j].cable_flit.size() != 0 || remote[j].aged_left != 0 ||
        remote[j].misrouted_left != 0)
      return 0;
    return 1;
  endfunction

  task automatic wait_remotes();
    while (!remotes_idle()) @(posedge clk);
  endtask

  // A request waiting from the first cycle after reset is taken only once the CTRL write has completed,
  // and ENABLE toggled under traffic never lets a request in early
  task automatic run_enable();
    reset_group(8);
    for (int r = 0; r < NumRouters; r++) begin
      master[r][0].hold = 0;
      master[r][0].valid_percent = 100;
      master[r][0].weight = '{1, 1, 0, 0, 0};
      master[r][0].bursts_left = 4;
    end
    release_reset();
    repeat (40) @(posedge clk);
    for (int r = 0; r < NumRouters; r++)
    if (!master[r][0].req.aw_valid && !master[r][0].req.ar_valid)
      fail($sformatf("router %0d: no request waiting before ENABLE", r));
    configure(1);
    wait_traffic();

    set_masters('{1, 1, 0, 0, 0}, bursts);
    for (int round = 0; round < 4; round++) begin
      repeat (pick(100, 400)) @(posedge clk);
      set_enable(0);
      repeat (pick(10, 100)) @(posedge clk);
      set_enable(1);
    end
    wait_traffic();
  endtask

  // Timeouts, late responses, lifetime and route drops, with the interrupts they raise
  task automatic run_errors();
    int timeout;
    lifetime = 1000;
    timeout = 3000;
    late_delay = timeout + 1536 + 1500;
    write_all(12'h02C, lifetime);
    write_all(12'h030, timeout);
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].drop_percent = 10;
      master[r][t].late_percent = 10;
      master[r][t].error_percent = 5;
    end
    foreach (remote[j]) begin
      remote[j].source_router = j % NumRouters;
      remote[j].source_term = j % TermsUsed;
      remote[j].aged_left = 2;
      remote[j].misrouted_left = 2;
    end
    set_masters('{1, 3, 0, 0, 1}, bursts);
    wait_traffic();
    wait_remotes();
  endtask

  // Writes of a few IDs to a few lines of one cluster while its memory stalls past the timeout. A write
  // that timed out must never land after a newer write of its ID to the same line.
  task automatic run_overwrite();
    int timeout;
    lifetime = 600;
    timeout = 1200;
    write_all(12'h02C, lifetime);
    write_all(12'h030, timeout);
    write_all(12'h028, 16);
    write_all(12'h024, 8);
    counts.flits_known = 0;
    counts.timeouts_known = 0;
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      master[r][t].hot_router = 1;
      master[r][t].hot_term = 0;
      master[r][t].full_lines = 1;
      master[r][t].max_len = 1;
      master[r][t].window = 'h200;
      master[r][t].num_ids = 2;
      master[r][t].write_percent = 70;
      master[r][t].max_outstanding = 8;
      master[r][t].timeouts_allowed = 1;
    end
    set_masters('{0, 0, 0, 1, 0}, bursts);
    for (int round = 0; round < 3; round++) begin
      repeat (pick(300, 800)) @(posedge clk);
      memory[1][0].hold_until = now + 3000;
      repeat (3000) @(posedge clk);
    end
    wait_traffic();

    // Read every line back with nothing stalled
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) master[r][t].timeouts_allowed = 0;
    master[0][0].write_percent = 0;
    master[0][0].bursts_left = 32;
    wait_traffic();
  endtask

  // Read data of different IDs interleaved by the memories
  task automatic run_interleave();
    int beats;
    for (int r = 0; r < NumRouters; r++)
    for (int t = 0; t < TermsUsed; t++) begin
      memory[r][t].interleave = 1;
      master[r][t].write_percent = 30;
      master[r][t].full_lines = 1;
      master[r][t].max_len = 7;
    end
    set_masters('{1, 0, 1, 0, 0}, bursts);
    wait_traffic();
    beats = 0;
    for (int r = 0; r < NumRouters; r++) for (int t = 0; t < TermsUsed; t++) beats += memory[r][t].interleaved_beats;
    $display("interleave: %0d read beats given between the beats of another burst", beats);
    if (beats == 0) fail("memories never interleaved read data");
  endtask

  initial begin
    // Node assertions are held off at time zero, before the reset is applied. Each node's clock input
    // starts from its own random value in the hierarchical build, so a clock gate whose latch starts
    // open can give an edge at time zero that checks random state out of reset. +assert_in_reset turns
    // them on as rst_n falls, otherwise they stay off until the first reset has ended.
    $assertoff;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if ($test$plusargs("assert_in_reset")) $asserton;
    running = 0;
    quiet_watch = 1'b0;
    record_hops = 0;
    cycle = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "local";
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 100;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    route_setup();
    store = new();
    memref = new();
    counts = new();
    slverr_trace = new();
    remote_expect = new();
    for (int r = 0; r < NumRouters; r++) begin
      incarnation[r] = 16 * r;
      apb[r] = new(r);
      apb_req[r] = '0;
      for (int t = 0; t < 8; t++) begin
        cl_req[r][t] = '0;
        mem_resp[r][t] = '0;
      end
      for (int t = 0; t < TermsUsed; t++) begin
        master[r][t] = new(r, t);
        memory[r][t] = new(r, t);
      end
      rx_flit[r] = '0;
      tx_credit[r] = '0;
      sleep_ack[r] = '0;
      link_up[r] = '0;
    end
    begin
      int l;
      l = 0;
      for (int a = 0; a < NumRouters; a++)
      for (int b = a + 1; b < NumRouters; b++) begin
        link[l] = new(a, local_port(a, b), b, local_port(b, a));
        l++;
      end
    end
    for (int j = 0; j < NumLinks; j++) remote[j] = new(j);
    route_attach();

    running = 1;
    reset_group(5);
    $asserton;
    release_reset();
    configure(1);

    case (scenario)
      "local": run_local();
      "remote": run_remote();
      "loopback": run_loopback();
      "hot": run_hot_cluster();
      "apb": run_apb();
      "reset": run_reset();
      "quiet": run_quiet();
      "enable": run_enable();
      "errors": run_errors();
      "overwrite": run_overwrite();
      "interleave": run_interleave();
      "linkreset": run_link_reset();
      "hotstall": run_hot_stall();
      "twostall": run_two_stall();
      "storm": run_storm();
      "tablefull": run_table_full();
      "late": run_late();
      default: run_route_scenario(scenario);
    endcase
    final_checks();

    begin
      int done, beats;
      done = 0;
      beats = 0;
      for (int r = 0; r < NumRouters; r++)
      for (int t = 0; t < TermsUsed; t++) begin
        done += master[r][t].bursts_done;
        beats += master[r][t].beats_checked;
      end
      $display("scenario %s: %0d bursts, %0d read beats, %0d remote lines, %0d checks, %0d errors, %0d cycles",
               scenario, done, beats, remote_expect.received, check_count, error_count, cycle);
      if (error_count == 0 && check_count > 0 && done > 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
