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
      input int unsigned drops, input int unsigned poisoned, input int unsigned conflicts,
      input int unsigned avoids, input int unsigned followups, inout int unsigned failures);
    $display(
        "%s: %0d checks, %0d errors, flits in %0d out %0d, credits %0d, drops %0d, poisoned tails %0d, conflicts %0d, avoids %0d, tail follow-ups %0d",
        name, checks, errors, flits_in, flits_out, credits, drops, poisoned, conflicts, avoids,
        followups);
    failures += errors;
    if (drops == 0 || poisoned == 0 || conflicts == 0 || followups == 0 || flits_out < 1000) begin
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
    env.run(cycles / 2, 60, 60, 80, -1); \
    env.run(cycles / 2, 90, 40, 90, 4); \
    env.link_cycle(150); \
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
           u_local.credits_seen, u_local.drops_seen, u_local.poisoned_out, u_local.conflicts,
           u_local.avoids, u_local.tail_followups, failures);
    report("port 23 (512 flits)", u_global.errors, u_global.checks, u_global.flits_in,
           u_global.flits_out, u_global.credits_seen, u_global.drops_seen, u_global.poisoned_out,
           u_global.conflicts, u_global.avoids, u_global.tail_followups, failures);
    if (failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d)", failures);
    $finish;
  end

endmodule
