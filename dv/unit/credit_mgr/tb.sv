// Credit manager unit testbench against a model of the downstream shared buffer
module tb;
  import cj_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int NumVcs = Cfg.num_vcs;

  // In the router the flags are read a cycle before the draw
`ifdef CJ_CHECK_AHEAD
  localparam bit CheckAhead = 1'b1;
`else
  localparam bit CheckAhead = 1'b0;
`endif

  logic clk;
  logic rst_n;
  logic link_up;
  logic [CountWidth-1:0] depth;
  logic [1:0][CountWidth-1:0] class_cap;
  logic [NumVcs-1:0] draw;
  credit_t credit;
  logic [NumVcs-1:0] can_send;
  logic [NumVcs-1:0] flags_last;
  logic [NumVcs-1:0][CountWidth-1:0] used;
  logic idle;

  cj_credit_mgr #(
      .Cfg       (Cfg),
      .CheckAhead(CheckAhead)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .link_up_i  (link_up),
      .depth_i    (depth),
      .class_cap_i(class_cap),
      .draw_i     (draw),
      .credit_i   (credit),
      .can_send_o (can_send),
      .used_o     (used),
      .idle_o     (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    int     vc;
    longint due;
  } item_t;

  // Sender view and downstream buffer
  int     outstanding       [NumVcs];
  int     occupancy         [NumVcs];
  item_t  flit_queue        [     $];
  item_t  credit_queue      [     $];
  longint cycle;
  int     errors;
  int     buffer_depth;
  int     cap               [     2];
  int     flits_sent;
  int     multi_draw_cycles;
  int     pool_turned_away;
  int     cap_turned_away;
  int     max_total;
  int     restarts;

  function automatic int vc_class(int vc);
    return (vc >= VcsPerClass) ? 1 : 0;
  endfunction

  function automatic int pool_use(int count);
    return (count > 0) ? count - 1 : 0;
  endfunction

  // Arrival rule of the downstream buffer
  function automatic bit arrival_ok(int vc);
    int total = 0;
    int same_class = 0;
    if (occupancy[vc] == 0) return 1;
    for (int v = 0; v < NumVcs; v++) begin
      total += pool_use(occupancy[v]);
      if (vc_class(v) == vc_class(vc)) same_class += pool_use(occupancy[v]);
    end
    return total < buffer_depth - NumVcs && same_class < cap[vc_class(vc)];
  endfunction

  function automatic bit plus_arg_int(string name, output int value);
    return $value$plusargs({name, "=%d"}, value);
  endfunction

  task automatic check_outputs();
    int pool_total = 0;
    int class_total[2] = '{0, 0};
    int wanting_total = 0;
    int wanting_class[2] = '{0, 0};
    bit all_fit;
    bit idle_expected = 1;
    int counted[NumVcs];

    // With the check ahead, a VC flagged in the last cycle may draw in this one, so it
    // counts as one more flit outstanding
    for (int v = 0; v < NumVcs; v++) begin
      counted[v] = outstanding[v] + ((CheckAhead && link_up && flags_last[v]) ? 1 : 0);
    end

    for (int v = 0; v < NumVcs; v++) begin
      if (used[v] !== CountWidth'(outstanding[v])) begin
        $error("cycle %0d used[%0d]=%0d, expected %0d", cycle, v, used[v], outstanding[v]);
        errors++;
      end
      if (outstanding[v] > buffer_depth || outstanding[v] < 0) begin
        $error("cycle %0d VC %0d has %0d outstanding, depth %0d", cycle, v, outstanding[v],
               buffer_depth);
        errors++;
      end
      if (outstanding[v] != 0) idle_expected = 0;
      pool_total += pool_use(counted[v]);
      class_total[vc_class(v)] += pool_use(counted[v]);
      if (counted[v] != 0) begin
        wanting_total++;
        wanting_class[vc_class(v)]++;
      end
    end
    if (idle !== idle_expected) begin
      $error("cycle %0d idle=%b", cycle, idle);
      errors++;
    end
    if (!link_up && can_send !== '1) begin
      $error("cycle %0d can_send=%b while the link is down", cycle, can_send);
      errors++;
    end

    // A VC with nothing outstanding owns its reserved slot
    for (int v = 0; v < NumVcs; v++) begin
      if (counted[v] == 0 && !can_send[v]) begin
        $error("cycle %0d VC %0d refused with its reserved slot free", cycle, v);
        errors++;
      end
    end

    // When every VC that needs the pool fits at once, none may be refused
    all_fit = pool_total + wanting_total <= buffer_depth - NumVcs;
    for (int c = 0; c < 2; c++) begin
      if (class_total[c] + wanting_class[c] > cap[c]) all_fit = 0;
    end
    if (all_fit && can_send !== '1) begin
      $error("cycle %0d can_send=%b although every VC fits", cycle, can_send);
      errors++;
    end
    if (link_up && can_send != '1) begin
      if (pool_total + wanting_total > buffer_depth - NumVcs) pool_turned_away++;
      else cap_turned_away++;
    end
  endtask

  initial begin
    int cycles;
    int serve_percent;
    int draw_percent;
    int blocked_vc;
    int link_down_left;
    int delay_min;
    int delay_span;
    int total;
    errors = 0;
    flits_sent = 0;
    multi_draw_cycles = 0;
    pool_turned_away = 0;
    cap_turned_away = 0;
    max_total = 0;
    restarts = 0;
    cycle = 0;
    if (!plus_arg_int("depth", buffer_depth)) buffer_depth = 64;
    if (!plus_arg_int("cap0", cap[0])) cap[0] = (buffer_depth - NumVcs) * 3 / 4;
    if (!plus_arg_int("cap1", cap[1])) cap[1] = (buffer_depth - NumVcs) * 3 / 4;
    if (!plus_arg_int("cycles", cycles)) cycles = 20000;
    if (!plus_arg_int("delay", delay_min)) delay_min = 4;
    delay_span = delay_min * 2 + 4;
    $display("depth %0d, class caps %0d and %0d, %0d cycles", buffer_depth, cap[0], cap[1], cycles);

    depth = CountWidth'(buffer_depth);
    class_cap[0] = CountWidth'(cap[0]);
    class_cap[1] = CountWidth'(cap[1]);
    draw = '0;
    credit = '0;
    link_up = 1'b0;
    flags_last = '0;
    foreach (outstanding[v]) outstanding[v] = 0;
    foreach (occupancy[v]) occupancy[v] = 0;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    link_up = 1'b1;
    #1 flags_last = can_send;

    serve_percent = 50;
    draw_percent = 50;
    blocked_vc = -1;
    link_down_left = 0;
    for (int c = 0; c < cycles; c++) begin
      int draws;
      @(negedge clk);

      // New traffic mix now and then
      if (c % 1000 == 0) begin
        serve_percent = $urandom_range(0, 3) == 0 ? $urandom_range(0, 10) : $urandom_range(20, 100);
        draw_percent = $urandom_range(10, 100);
        blocked_vc = $urandom_range(0, 1) == 0 ? $urandom_range(0, NumVcs - 1) : -1;
      end

      check_outputs();

      // Link restart flushes both directions
      if (link_down_left == 0 && link_up && $urandom_range(0, 2999) == 0) begin
        link_down_left = $urandom_range(3, 40);
        restarts++;
        link_up = 1'b0;
        flit_queue.delete();
        credit_queue.delete();
        foreach (outstanding[v]) outstanding[v] = 0;
        foreach (occupancy[v]) occupancy[v] = 0;
      end else if (link_down_left > 0) begin
        link_down_left--;
        if (link_down_left == 0) link_up = 1'b1;
      end

      // Draws from the VCs flagged together
      draws = 0;
      for (int v = 0; v < NumVcs; v++) begin
        draw[v] = (CheckAhead ? flags_last[v] : can_send[v]) && $urandom_range(0, 99) < draw_percent;
        if (draw[v]) begin
          draws++;
          if (link_up) begin
            outstanding[v]++;
            flit_queue.push_back('{vc: v, due: cycle + delay_min + $urandom_range(0, delay_span)
                                 });
            flits_sent++;
          end
        end
      end
      if (draws > 1) multi_draw_cycles++;

      // Credit lane, one per cycle; garbage while the link is down must be ignored
      credit = '0;
      if (!link_up) begin
        credit.valid = 1'($urandom);
        credit.vc = VcWidth'($urandom_range(0, NumVcs - 1));
      end else if (credit_queue.size() != 0 && credit_queue[0].due <= cycle) begin
        credit.valid = 1'b1;
        credit.vc = VcWidth'(credit_queue[0].vc);
        outstanding[credit_queue[0].vc]--;
        void'(credit_queue.pop_front());
      end

      // Link delivers one flit per cycle in order
      if (flit_queue.size() != 0 && flit_queue[0].due <= cycle) begin
        int vc;
        vc = flit_queue[0].vc;
        if (!arrival_ok(vc)) begin
          $error(
              "cycle %0d flit on VC %0d overdraws the downstream buffer (occupancy %p, outstanding %p)",
              cycle, vc, occupancy, outstanding);
          errors++;
        end
        occupancy[vc]++;
        void'(flit_queue.pop_front());
      end
      total = 0;
      foreach (occupancy[v]) total += occupancy[v];
      if (total > buffer_depth) begin
        $error("cycle %0d downstream holds %0d flits", cycle, total);
        errors++;
      end
      if (total > max_total) max_total = total;

      // Downstream sends one flit on per cycle and returns its credit
      if (link_up && $urandom_range(0, 99) < serve_percent) begin
        int first;
        first = $urandom_range(0, NumVcs - 1);
        for (int k = 0; k < NumVcs; k++) begin
          int v;
          v = (first + k) % NumVcs;
          if (v != blocked_vc && occupancy[v] != 0) begin
            occupancy[v]--;
            credit_queue.push_back('{vc: v, due: cycle + delay_min + $urandom_range(0, delay_span)
                                   });
            break;
          end
        end
      end
      cycle++;
      #1 flags_last = can_send;
    end

    // Everything comes home
    @(negedge clk);
    draw = '0;
    link_up = 1'b1;
    for (int c = 0; c < 4 * buffer_depth + 200; c++) begin
      check_outputs();
      credit = '0;
      if (credit_queue.size() != 0 && credit_queue[0].due <= cycle) begin
        credit.valid = 1'b1;
        credit.vc = VcWidth'(credit_queue[0].vc);
        outstanding[credit_queue[0].vc]--;
        void'(credit_queue.pop_front());
      end
      if (flit_queue.size() != 0 && flit_queue[0].due <= cycle) begin
        occupancy[flit_queue[0].vc]++;
        void'(flit_queue.pop_front());
      end
      for (int v = 0; v < NumVcs; v++) begin
        if (occupancy[v] != 0) begin
          occupancy[v]--;
          credit_queue.push_back('{vc: v, due: cycle + delay_min});
          break;
        end
      end
      cycle++;
      #1 flags_last = can_send;
      @(negedge clk);
    end
    credit = '0;
    @(negedge clk);
    check_outputs();
    if (!idle) begin
      $error("credits did not all come home");
      errors++;
    end

    $display(
        "%0d flits, %0d multi-draw cycles, %0d cycles pool full, %0d cycles class cap, peak %0d",
        flits_sent, multi_draw_cycles, pool_turned_away, cap_turned_away, max_total);
    $display("%0d link restarts", restarts);
    if (restarts == 0) begin
      $error("the link never restarted");
      errors++;
    end
    if (multi_draw_cycles == 0 || pool_turned_away == 0) begin
      $error("the run did not reach several draws per cycle and a full pool");
      errors++;
    end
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
