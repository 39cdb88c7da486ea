// Allocator unit testbench at a small and at the product size
module tb;
  import cj_pkg::*;

  localparam cfg_t SmallCfg = cj_test_cfg_pkg::EightPortCfg;

  logic clk;
  logic rst_n;
  logic start_small;
  logic start_full;
  logic done_small;
  logic done_full;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  alloc_env #(
      .Cfg(SmallCfg)
  ) u_small (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start_small),
      .done_o (done_small)
  );

  // The product size takes long to compile, so it is a separate build
`ifdef CJ_PRODUCT
  alloc_env #(
      .Cfg(DefaultCfg)
  ) u_full (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start_full),
      .done_o (done_full)
  );
`else
  assign done_full = 1'b0;
`endif

  initial begin
    start_small = 1'b0;
    start_full = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if ($test$plusargs("full")) begin
`ifndef CJ_PRODUCT
      $fatal(1, "+full needs a build with CJ_PRODUCT defined");
`endif
      start_full = 1'b1;
      wait (done_full);
    end else begin
      start_small = 1'b1;
      wait (done_small);
    end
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
