// Bellow memory unit test: random traffic, same-bank conflicts and a streaming VC
// beside a blocked one, at 16 and 512 slots
module tb;

  logic clk;
  int unsigned cycles;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bellow_env #(
      .Depth(16),
      .Width(64)
  ) u_small (
      .clk_i(clk)
  );

  bellow_env #(
      .Depth(512),
      .Width(64)
  ) u_large (
      .clk_i(clk)
  );

  // Watchdog
  initial begin
    #(64'd20_000_000);
    $fatal(1, "watchdog expired");
  end

  task automatic expect_rate(input string what, input real rate, input real floor);
    $display("bellow %s: read rate %0.3f per cycle", what, rate);
    if (rate < floor) begin
      errors++;
      $display("bellow %s: read rate %0.3f below %0.2f", what, rate, floor);
    end
  endtask

  initial begin
    real rate;
    errors = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;

    // Small memory: heavy slot reuse, reset in mid-traffic
    u_small.do_reset(3);
    u_small.run(u_small.TrafficRandom, cycles, 0, 0, rate);
    u_small.do_reset(2);
    u_small.run(u_small.TrafficRandom, cycles, 0, 0, rate);
    u_small.run(u_small.TrafficSameBank, cycles, 0, 0, rate);
    u_small.run(u_small.TrafficInPhase, cycles, 0, 0, rate);
    expect_rate("16 slots, same bank every cycle", rate, 0.99);
    u_small.run(u_small.TrafficRandom, cycles, 0, 0, rate);

    // Large memory: a blocked VC holds most slots while another streams
    u_large.do_reset(3);
    u_large.run(u_large.TrafficInPhase, cycles, 0, 0, rate);
    expect_rate("512 slots, same bank every cycle", rate, 0.99);
    u_large.do_reset(2);
    u_large.run(u_large.TrafficStream, cycles + 450, 440, 4, rate);
    expect_rate("512 slots, stream beside 440 blocked flits, read 4 cycles after write", rate,
                0.99);
    u_large.do_reset(2);
    u_large.run(u_large.TrafficStream, cycles + 450, 440, 3, rate);
    expect_rate("512 slots, stream beside 440 blocked flits, read 3 cycles after write", rate,
                0.99);
    u_large.do_reset(2);
    u_large.run(u_large.TrafficRandom, cycles, 0, 0, rate);

    repeat (4) @(negedge clk);
    errors += u_small.errors + u_large.errors;
    $display("bellow checks %0d, conflicts %0d/%0d, avoids %0d/%0d",
             u_small.checks + u_large.checks, u_small.conflicts, u_large.conflicts, u_small.avoids,
             u_large.avoids);
    if (u_small.conflicts == 0 || u_large.conflicts == 0 || u_small.avoids == 0) begin
      errors++;
      $error("bellow: conflict or avoid never exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
