// Input port unit test on a 64-flit local port and a 512-flit global port
module tb;
  import cj_pkg::*;

  logic clk;
  int unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  input_env #(
      .Cfg      (DefaultCfg),
      .PortIndex(8)
  ) u_local (
      .clk_i(clk)
  );

  input_env #(
      .Cfg      (DefaultCfg),
      .PortIndex(23)
  ) u_global (
      .clk_i(clk)
  );

  // Watchdog
  initial begin
    #(64'd50_000_000);
    $fatal(1, "watchdog expired");
  end

  task automatic report(
      input string name, input int unsigned errors, input int unsigned checks,
      input int unsigned flits_in, input int unsigned flits_out, input int unsigned credits,
      input int unsigned drops, input int unsigned drops_down, input int unsigned fillers,
      input int unsigned cut_cases[3][2], input int unsigned conflicts, input int unsigned avoids,
      input int unsigned back_to_back, inout int unsigned failures);
    $display(
        "%s: %0d checks, %0d errors, flits in %0d out %0d, credits %0d, drops %0d (%0d for down ports), fillers %0d, cuts with 1/2 flits left %0d/%0d unbuffered %0d/%0d buffered, conflicts %0d, avoids %0d, back-to-back heads %0d",
        name, checks, errors, flits_in, flits_out, credits, drops, drops_down, fillers,
        cut_cases[1][0], cut_cases[2][0], cut_cases[1][1], cut_cases[2][1], conflicts, avoids,
        back_to_back);
    failures += errors;
    if (drops == 0 || drops_down == 0 || fillers == 0 || conflicts == 0 || back_to_back == 0
        || flits_out < 1000 || cut_cases[1][0] == 0 || cut_cases[2][0] == 0
        || cut_cases[1][1] == 0 || cut_cases[2][1] == 0) begin
      failures++;
      $display("%s: a required case was never exercised", name);
    end
  endtask

  // The same sequence on both ports
  `define CJ_SEQUENCE(env) \
    env.do_reset(3, 1'b1); \
    env.run(cycles, 70, 50, 60, -1); \
    env.run(cycles / 2, 95, 90, 95, -1); \
    env.run(cycles, 90, 50, 70, 1); \
    env.down_percent = 2; \
    env.run(cycles / 2, 60, 60, 80, -1); \
    env.run(cycles / 2, 90, 40, 90, 4); \
    env.link_cycle(150); \
    env.burst(2, 3, 1); \
    env.burst(3, 3, 3); \
    env.burst(0, 2, 2); \
    env.burst(5, 2, 3); \
    env.cut_cases_all(); \
    env.run(cycles / 4, 80, 60, 60, -1); \
    env.link_cycle(40); \
    env.link_cycle(400); \
    env.run(cycles / 4, 80, 60, 60, 0); \
    env.do_reset(2, 1'b1); \
    env.run(cycles / 2, 80, 60, 60, -1); \
    env.drain(20000);

  initial begin
    int unsigned failures;
    failures = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 3000;
    fork
      begin
        `CJ_SEQUENCE(u_local)
      end
      begin
        `CJ_SEQUENCE(u_global)
      end
    join
    report("port 8 (64 flits)", u_local.errors, u_local.checks, u_local.flits_in, u_local.flits_out,
           u_local.credits_seen, u_local.drops_seen, u_local.drops_down, u_local.fillers_out,
           u_local.cut_cases, u_local.conflicts, u_local.avoids, u_local.back_to_back, failures);
    report("port 23 (512 flits)", u_global.errors, u_global.checks, u_global.flits_in,
           u_global.flits_out, u_global.credits_seen, u_global.drops_seen, u_global.drops_down,
           u_global.fillers_out, u_global.cut_cases, u_global.conflicts, u_global.avoids,
           u_global.back_to_back, failures);
    $display("refusals %0d/%0d, cycles with two or more heads offered ahead of the switch %0d/%0d",
             u_local.refusals, u_global.refusals, u_local.deep_commits, u_global.deep_commits);
    if (u_local.refusals == 0 || u_global.refusals == 0 || u_local.deep_commits == 0
        || u_global.deep_commits == 0) begin
      failures++;
      $display("refusals or heads offered ahead of the switch never exercised");
    end
    if (failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d)", failures);
    $finish;
  end

endmodule
