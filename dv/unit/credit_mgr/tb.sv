// Credit manager unit testbench against its own model of the credit rule and the receiving buffer
module tb;
  import cj_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int NumVcs = Cfg.num_vcs;
  localparam int Reserve = MaxPacketFlits;

  logic clk;
  logic rst_n;
  link_state_e state;
  logic [CountWidth-1:0] depth;
  logic [1:0][CountWidth-1:0] class_cap;
  logic [NumVcs-1:0] draw;
  logic [1:0] draw_length;
  credit_t credit;
  logic [NumVcs-1:0] ready;
  logic [NumVcs-1:0][CountWidth-1:0] used;
  logic idle;
  logic active;
  logic gated_clk;

  // Clock gate as in the router, which also opens it for every draw, so a missing enable
  // shows up as a stale output
  cj_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (active || draw != '0 || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  cj_credit_mgr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (gated_clk),
      .rst_ni       (rst_n),
      .state_i      (state),
      .depth_i      (depth),
      .class_cap_i  (class_cap),
      .draw_i       (draw),
      .draw_length_i(draw_length),
      .credit_i     (credit),
      .ready_o      (ready),
      .used_o       (used),
      .idle_o       (idle),
      .active_o     (active)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Conservation against the far buffer as the credit proof states it. The model moves at the
  // falling edge, so the checker samples there.
  logic [NumVcs-1:0][CountWidth-1:0] flight_flits;
  logic [NumVcs-1:0][CountWidth-1:0] buffered_flits;
  logic [NumVcs-1:0][CountWidth-1:0] lane_credits;
  logic [CountWidth-1:0] depth_now;
  logic [1:0][CountWidth-1:0] cap_now;
  logic checking = 1'b0;

  cj_credit_check #(
      .NumVcs(NumVcs)
  ) u_check (
      .clk_i      (!clk),
      .rst_ni     (rst_n && checking),
      .used_i     (used),
      .flight_i   (flight_flits),
      .buffered_i (buffered_flits),
      .lane_i     (lane_credits),
      .depth_i    (depth_now),
      .class_cap_i(cap_now)
  );

  typedef struct {
    int     vc;
    int     length;
    longint due;
  } item_t;

  // Sender counts, configuration as the manager sees it, and the receiving buffer
  int     outstanding      [NumVcs];
  int     occupancy        [NumVcs];
  int     depth_seen       [     2];
  int     cap_seen         [     2] [2];
  item_t  packet_queue     [     $];
  item_t  credit_queue     [     $];
  longint cycle;
  int     errors;
  int     delay_min;
  int     delay_span;

  // Outcome counts, so that a run that misses a case fails
  int     packets_sent;
  int     length_count     [   1:3];
  int     pool_refusals;
  int     cap_refusals;
  int     restarts;
  int     flush_cycles;
  int     down_draws;
  int     reconfigurations;
  int     max_total;
  int     gated_cycles;

  function automatic int vc_class(int vc);
    return (vc >= VcsPerClass) ? 1 : 0;
  endfunction

  function automatic int excess(int count);
    return (count > Reserve) ? count - Reserve : 0;
  endfunction

  function automatic int pool_of(int buffer_depth);
    return (buffer_depth > Reserve * NumVcs) ? buffer_depth - Reserve * NumVcs : 0;
  endfunction

  // The link rule: counts with the packet added must keep the pool and the class within bounds
  function automatic bit fits(input int counts[NumVcs], input int vc, input int length,
                              input int buffer_depth, input int cap0, input int cap1,
                              output bit pool_short);
    int pool_total = 0;
    int class_total = 0;
    int caps[2];
    caps[0] = cap0;
    caps[1] = cap1;
    for (int v = 0; v < NumVcs; v++) begin
      int count = counts[v] + ((v == vc) ? length : 0);
      pool_total += excess(count);
      if (vc_class(v) == vc_class(vc)) class_total += excess(count);
    end
    pool_short = pool_total > pool_of(buffer_depth);
    return !pool_short && class_total <= caps[vc_class(vc)];
  endfunction

  // Ready bits as the credit rule gives them for the state of this cycle
  function automatic logic [NumVcs-1:0] model_ready(link_state_e link_state);
    logic [NumVcs-1:0] result;
    bit pool_short;
    if (link_state == LinkDown) return '1;
    if (link_state == LinkFlush) return '0;
    for (int v = 0; v < NumVcs; v++) begin
      result[v] =
          fits(outstanding, v, Reserve, depth_seen[1], cap_seen[1][0], cap_seen[1][1], pool_short);
    end
    return result;
  endfunction

  function automatic bit plus_arg_int(string name, output int value);
    return $value$plusargs({name, "=%d"}, value);
  endfunction

  task automatic error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_outputs();
    logic [NumVcs-1:0] expected;
    bit idle_expected = 1;
    expected = model_ready(state);
    if (ready !== expected) begin
      error($sformatf(
            "state %s ready %b, expected %b (counts %p)", state.name(), ready, expected, outstanding
            ));
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (used[v] !== CountWidth'(outstanding[v])) begin
        error($sformatf("used[%0d]=%0d, expected %0d", v, used[v], outstanding[v]));
      end
      if (int'(used[v]) > depth_seen[1] && !$isunknown(used[v])) begin
        error($sformatf("used[%0d]=%0d above the buffer size %0d", v, used[v], depth_seen[1]));
      end
      if (outstanding[v] != 0) idle_expected = 0;
    end
    if (idle !== idle_expected) error($sformatf("idle=%b", idle));

    // Refusals by cause, counted where a VC is not ready
    if (state == LinkUp) begin
      for (int v = 0; v < NumVcs; v++) begin
        bit pool_short;
        if (!expected[v]) begin
          void'(fits(
              outstanding, v, Reserve, depth_seen[1], cap_seen[1][0], cap_seen[1][1], pool_short
          ));
          if (pool_short) pool_refusals++;
          else cap_refusals++;
        end
      end
    end
    if (!active) gated_cycles++;
  endtask

  // Configuration takes two cycles to reach the ready bits
  task automatic shift_config();
    depth_seen[1] = depth_seen[0];
    depth_seen[0] = int'(depth);
    cap_seen[1] = cap_seen[0];
    cap_seen[0][0] = int'(class_cap[0]);
    cap_seen[0][1] = int'(class_cap[1]);
  endtask

  task automatic export_model();
    flight_flits = '0;
    lane_credits = '0;
    foreach (packet_queue[k]) begin
      flight_flits[packet_queue[k].vc] += CountWidth'(packet_queue[k].length);
    end
    foreach (credit_queue[k]) lane_credits[credit_queue[k].vc] += 1'b1;
    foreach (occupancy[v]) buffered_flits[v] = CountWidth'(occupancy[v]);
    depth_now  = CountWidth'(depth_seen[1]);
    cap_now[0] = CountWidth'(cap_seen[1][0]);
    cap_now[1] = CountWidth'(cap_seen[1][1]);
  endtask

  // Packets in flight, credits in flight and the far buffer are lost across a restart
  task automatic lose_link();
    packet_queue.delete();
    credit_queue.delete();
    foreach (occupancy[v]) occupancy[v] = 0;
  endtask

  // One cycle: check, then drive this cycle's inputs and move the model to the next edge
  task automatic step(input link_state_e next_state, input int draw_percent,
                      input int serve_percent, input int blocked_vc, input int force_vc,
                      input int force_length);
    logic [NumVcs-1:0] allowed;
    int candidates[$];
    int total;
    check_outputs();

    state = next_state;
    if (state == LinkFlush) flush_cycles++;
    allowed = model_ready(state);

    // At most one packet per cycle, on a VC the model allows
    draw = '0;
    draw_length = 2'($urandom_range(0, 3));
    for (int v = 0; v < NumVcs; v++) if (allowed[v]) candidates.push_back(v);
    if (force_vc >= 0) begin
      if (allowed[force_vc]) begin
        draw[force_vc] = 1'b1;
        draw_length = 2'(force_length);
      end
    end else if (candidates.size() != 0 && $urandom_range(0, 99) < draw_percent) begin
      draw[candidates[$urandom_range(0, candidates.size()-1)]] = 1'b1;
      draw_length = 2'($urandom_range(1, 3));
    end
    if (draw != '0) begin
      int vc = $clog2(draw);
      if (state == LinkUp) begin
        outstanding[vc] += int'(draw_length);
        packet_queue.push_back('{vc: vc, length: int'(draw_length),
                               due: cycle + delay_min + $urandom_range(0, delay_span)});
        packets_sent++;
        length_count[int'(draw_length)]++;
      end else begin
        down_draws++;
      end
    end

    // Credit lane, one per cycle. Anything on it while the link is not up must be ignored.
    credit = '0;
    if (state != LinkUp) begin
      credit.valid = 1'($urandom);
      credit.vc = VcWidth'($urandom_range(0, 7));
    end else if (credit_queue.size() != 0 && credit_queue[0].due <= cycle) begin
      credit.valid = 1'b1;
      credit.vc = VcWidth'(credit_queue[0].vc);
      outstanding[credit_queue[0].vc]--;
      void'(credit_queue.pop_front());
    end

    if (state != LinkUp) begin
      foreach (outstanding[v]) outstanding[v] = 0;
    end

    // Packet arrivals at the far buffer, checked against its own reservation rule
    while (packet_queue.size() != 0 && packet_queue[0].due <= cycle) begin
      item_t item = packet_queue.pop_front();
      bit pool_short;
      if (!fits(
              occupancy,
              item.vc,
              item.length,
              depth_seen[1],
              cap_seen[1][0],
              cap_seen[1][1],
              pool_short
          )) begin
        error($sformatf(
              "%0d-flit packet on VC %0d overfills the far buffer (occupancy %p)",
              item.length,
              item.vc,
              occupancy
              ));
      end
      occupancy[item.vc] += item.length;
    end
    total = 0;
    foreach (occupancy[v]) total += occupancy[v];
    if (total > depth_seen[1]) error($sformatf("far buffer holds %0d flits", total));
    if (total > max_total) max_total = total;

    // The far end forwards one flit per cycle and returns its credit after a delay
    if (state == LinkUp && $urandom_range(0, 99) < serve_percent) begin
      int first = $urandom_range(0, NumVcs - 1);
      for (int k = 0; k < NumVcs; k++) begin
        int v = (first + k) % NumVcs;
        if (v != blocked_vc && occupancy[v] != 0) begin
          occupancy[v]--;
          credit_queue.push_back('{vc: v, length: 1,
                                 due: cycle + delay_min + $urandom_range(0, delay_span)});
          break;
        end
      end
    end

    shift_config();
    export_model();
    cycle++;
    @(negedge clk);
  endtask

  task automatic drain_all();
    for (int c = 0; c < 6 * depth_seen[1] + 4 * delay_span + 200; c++) begin
      step(LinkUp, 0, 100, -1, -1, 0);
    end
  endtask

  initial begin
    int cycles;
    int buffer_depth;
    int cap[2];
    int serve_percent;
    int draw_percent;
    int blocked_vc;
    link_state_e link_state;
    int state_left;
    errors = 0;
    cycle = 0;
    packets_sent = 0;
    pool_refusals = 0;
    cap_refusals = 0;
    restarts = 0;
    flush_cycles = 0;
    down_draws = 0;
    reconfigurations = 0;
    max_total = 0;
    gated_cycles = 0;
    foreach (length_count[l]) length_count[l] = 0;
    if (!plus_arg_int("depth", buffer_depth)) buffer_depth = 64;
    if (!plus_arg_int("cap0", cap[0])) cap[0] = pool_of(buffer_depth) * 3 / 4;
    if (!plus_arg_int("cap1", cap[1])) cap[1] = pool_of(buffer_depth) * 3 / 4;
    if (!plus_arg_int("cycles", cycles)) cycles = 20000;
    if (!plus_arg_int("delay", delay_min)) delay_min = 4;
    delay_span = delay_min * 2 + 4;
    $display("depth %0d, class caps %0d and %0d, %0d cycles", buffer_depth, cap[0], cap[1], cycles);

    depth = CountWidth'(buffer_depth);
    class_cap[0] = CountWidth'(cap[0]);
    class_cap[1] = CountWidth'(cap[1]);
    draw = '0;
    draw_length = '0;
    credit = '0;
    state = LinkDown;
    foreach (outstanding[v]) outstanding[v] = 0;
    foreach (occupancy[v]) occupancy[v] = 0;
    for (int k = 0; k < 2; k++) begin
      depth_seen[k] = buffer_depth;
      cap_seen[k]   = cap;
    end
    export_model();

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;

    // Directed: fill VC 0 with 3-flit packets and then VC 1 of the same class. Every refusal
    // must come exactly where the pool or the class cap would overflow.
    for (int k = 0; k < 3; k++) step(LinkDown, 0, 0, -1, -1, 0);
    step(LinkFlush, 0, 0, -1, -1, 0);
    for (int k = 0; k < buffer_depth / 3 + 4; k++) step(LinkUp, 0, 0, -1, 0, 3);
    for (int k = 0; k < buffer_depth / 3 + 4; k++) step(LinkUp, 0, 0, -1, 1, 1 + k % 3);
    for (int k = 0; k < buffer_depth / 3 + 4; k++) step(LinkUp, 0, 0, -1, 3, 2);
    drain_all();

    serve_percent = 50;
    draw_percent = 50;
    blocked_vc = -1;
    link_state = LinkUp;
    state_left = 0;
    for (int c = 0; c < cycles; c++) begin
      // New traffic mix now and then
      if (c % 1000 == 0) begin
        serve_percent = $urandom_range(0, 3) == 0 ? $urandom_range(0, 10) : $urandom_range(20, 100);
        draw_percent = $urandom_range(10, 100);
        blocked_vc = $urandom_range(0, 1) == 0 ? $urandom_range(0, NumVcs - 1) : -1;
      end

      // Link restarts: down for a while, a flush, then up again
      if (link_state == LinkUp && $urandom_range(0, 2999) == 0) begin
        link_state = LinkDown;
        state_left = $urandom_range(3, 40);
        restarts++;
        lose_link();
      end else if (state_left > 0) begin
        state_left--;
        if (state_left == 0) begin
          if (link_state == LinkDown && $urandom_range(0, 3) != 0) begin
            link_state = LinkFlush;
            state_left = $urandom_range(1, 10);
          end else begin
            link_state = LinkUp;
          end
        end
      end

      // A new buffer size or caps now and then, on a drained port as in the router. The
      // last change goes back to the size of the run.
      if (c % 4000 == 2000 && link_state == LinkUp) begin
        int new_depth;
        drain_all();
        new_depth = (c + 4000 >= cycles) ? buffer_depth : $urandom_range(18, buffer_depth);
        depth = CountWidth'(new_depth);
        class_cap[0] =
            CountWidth'((c + 4000 >= cycles) ? cap[0] : $urandom_range(0, pool_of(new_depth) + 4));
        class_cap[1] =
            CountWidth'((c + 4000 >= cycles) ? cap[1] : $urandom_range(0, pool_of(new_depth) + 4));
        reconfigurations++;
      end

      step(link_state, draw_percent, serve_percent, blocked_vc, -1, 0);
    end

    // Everything comes home
    drain_all();
    check_outputs();
    if (!idle) error("credits did not all come home");

    $display("%0d packets (%0d, %0d and %0d flits), peak far occupancy %0d", packets_sent,
             length_count[1], length_count[2], length_count[3], max_total);
    $display("%0d VC-cycles refused by the pool, %0d by a class cap", pool_refusals, cap_refusals);
    $display("%0d restarts, %0d flush cycles, %0d draws while down, %0d reconfigurations",
             restarts, flush_cycles, down_draws, reconfigurations);
    $display("%0d cycles with the clock gate closed", gated_cycles);
    if (restarts == 0 || flush_cycles == 0 || down_draws == 0)
      error("link restart cases not reached");
    if (length_count[1] == 0 || length_count[2] == 0 || length_count[3] == 0) begin
      error("not every packet length was drawn");
    end
    if (pool_refusals + cap_refusals == 0) error("no VC was ever refused");
    if (gated_cycles == 0) error("the clock gate never closed");
    if (reconfigurations == 0) error("the buffer size never changed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
