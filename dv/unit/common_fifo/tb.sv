// FIFO unit test against a queue model
module fifo_harness #(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input int unsigned cycles,
    output int unsigned checks,
    output int unsigned errors,
    output logic done
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  typedef logic [15:0] word_t;

  logic                   rst_ni;
  logic                   push_valid;
  logic                   push_ready;
  word_t                  push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  word_t                  pop_data;
  logic  [CountWidth-1:0] count;

  cj_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  word_t model[$];

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("fifo Depth=%0d: %s (model size %0d)", Depth, what, model.size());
    end
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    int unsigned reset_cycles;
    int unsigned full_seen;
    int unsigned empty_pops;
    int unsigned resets;
    logic push_fire;
    logic pop_fire;
    logic running;
    int unsigned first_cycle_pushes;

    checks = 0;
    errors = 0;
    done = 1'b0;
    full_seen = 0;
    resets = 0;
    reset_cycles = 3;
    push_percent = 50;
    pop_percent = 50;
    rst_ni = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    running = 1'b0;
    first_cycle_pushes = 0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_i);

      // Change the traffic mix now and then so the FIFO runs full and empty
      if (cycle % 64 == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end

      // Reset in mid-traffic
      if (reset_cycles == 0 && cycle > 20 && $urandom_range(499) == 0) begin
        reset_cycles = $urandom_range(3, 1);
      end
      if (reset_cycles > 0) begin
        rst_ni = 1'b0;
        reset_cycles--;
        model.delete();
        resets++;
      end else begin
        rst_ni = 1'b1;
      end

      // Pushes are offered in reset too, and always in the first cycle after it
      push_valid = !running || ($urandom_range(99) < push_percent);
      push_data  = word_t'($urandom);
      pop_ready  = $urandom_range(99) < pop_percent;
      #1;

      check(push_ready == (running && rst_ni && model.size() < Depth), "push_ready_o");
      check(pop_valid == (model.size() > 0), "pop_valid_o");
      check(32'(count) == model.size(), "count_o");
      if (pop_valid && model.size() > 0) begin
        check(pop_data == model[0], "pop_data_o order");
      end
      if (model.size() == Depth) begin
        full_seen++;
      end

      push_fire = push_valid && running && rst_ni && model.size() < Depth;
      pop_fire  = pop_valid && pop_ready && rst_ni;
      if (rst_ni && !running && push_valid) first_cycle_pushes++;
      running = rst_ni;
      if (pop_fire && model.size() > 0) begin
        void'(model.pop_front());
      end
      if (push_fire) begin
        model.push_back(push_data);
      end
    end

    check(full_seen > 0, "FIFO never ran full");
    check(resets > 0, "no reset in mid-traffic");
    check(first_cycle_pushes > 0, "no push offered in the first cycle after reset");
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Harnesses = 4;

  logic                        clk = 1'b0;
  int unsigned                 checks          [Harnesses];
  int unsigned                 errors          [Harnesses];
  logic        [Harnesses-1:0] done;
  int unsigned                 cycle_count = 0;

  always #5 clk = ~clk;

  fifo_harness #(
      .Depth(1)
  ) h_depth1 (
      .clk_i (clk),
      .cycles(Cycles),
      .checks(checks[0]),
      .errors(errors[0]),
      .done  (done[0])
  );

  fifo_harness #(
      .Depth(2)
  ) h_depth2 (
      .clk_i (clk),
      .cycles(Cycles),
      .checks(checks[1]),
      .errors(errors[1]),
      .done  (done[1])
  );

  fifo_harness #(
      .Depth(5)
  ) h_depth5 (
      .clk_i (clk),
      .cycles(Cycles),
      .checks(checks[2]),
      .errors(errors[2]),
      .done  (done[2])
  );

  fifo_harness #(
      .Depth(8)
  ) h_depth8 (
      .clk_i (clk),
      .cycles(Cycles),
      .checks(checks[3]),
      .errors(errors[3]),
      .done  (done[3])
  );

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > 2 * Cycles) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", 2 * Cycles);
    end
  end

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED (%0d checks)", total_checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", total_errors, total_checks);
    end
    $finish;
  end

endmodule
