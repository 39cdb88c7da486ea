// Crossbar unit testbench, eight ports unless CJ_XBAR_FULL selects the product size
module tb;
  import cj_pkg::*;

  localparam cfg_t SmallCfg = cj_test_cfg_pkg::EightPortCfg;

`ifdef CJ_XBAR_FULL
  localparam cfg_t TestCfg = DefaultCfg;
`else
  localparam cfg_t TestCfg = SmallCfg;
`endif

  logic clk;
  logic rst_n;
  logic start;
  logic done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  xbar_env #(
      .Cfg(TestCfg)
  ) u_env (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .done_o (done)
  );

  initial begin
    start = 1'b0;
    // Make a falling edge whatever the initial value was
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    start = 1'b1;
    wait (done);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 200000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
