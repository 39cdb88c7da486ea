// Skid buffer unit test against a two-entry queue model
module tb;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Capacity = 2;

  typedef struct packed {
    logic [3:0]  tag;
    logic [27:0] payload;
  } item_t;

  logic        clk = 1'b0;
  logic        rst_ni;
  logic        in_valid;
  logic        in_ready;
  item_t       in_data;
  logic        out_valid;
  logic        out_ready;
  item_t       out_data;
  int unsigned cycle_count = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  cj_skid #(
      .T(item_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  item_t model[$];

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("skid: %s (model size %0d)", what, model.size());
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > 2 * Cycles) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", 2 * Cycles);
    end
  end

  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    int unsigned reset_cycles;
    int unsigned resets;
    int unsigned streak;
    int unsigned longest_streak;
    logic        held_in_ready;
    logic        held_out_valid;
    item_t       held_out_data;
    logic        in_fire;
    logic        out_fire;
    logic        running;
    int unsigned first_cycle_offers;

    rst_ni = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    reset_cycles = 3;
    resets = 0;
    in_percent = 50;
    out_percent = 50;
    streak = 0;
    longest_streak = 0;
    running = 1'b0;
    first_cycle_offers = 0;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Outputs must not follow the inputs inside a cycle
      held_in_ready  = in_ready;
      held_out_valid = out_valid;
      held_out_data  = out_data;

      // Full-rate phases as well as random mixes
      if (cycle % 128 == 0) begin
        if ($urandom_range(3) == 0) begin
          in_percent  = 100;
          out_percent = 100;
        end else begin
          in_percent  = $urandom_range(100);
          out_percent = $urandom_range(100);
        end
      end

      // Reset in mid-traffic
      if (reset_cycles == 0 && cycle > 20 && $urandom_range(999) == 0) begin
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

      // Offered in reset too, and always in the first cycle after it
      in_valid  = !running || ($urandom_range(99) < in_percent);
      in_data   = item_t'($urandom);
      out_ready = $urandom_range(99) < out_percent;
      #1;

      if (rst_ni) begin
        check(in_ready == held_in_ready, "in_ready_o not registered");
        check(out_valid == held_out_valid, "out_valid_o not registered");
        check(out_data == held_out_data || !out_valid, "out_data_o not registered");
      end
      check(in_ready == (running && rst_ni && model.size() < Capacity), "in_ready_o");
      check(out_valid == (model.size() > 0), "out_valid_o");
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], "out_data_o order");
      end

      in_fire  = in_valid && running && rst_ni && model.size() < Capacity;
      out_fire = out_valid && out_ready && rst_ni;
      if (rst_ni && !running && in_valid) first_cycle_offers++;
      running = rst_ni;
      if (out_fire && model.size() > 0) begin
        void'(model.pop_front());
      end
      if (in_fire) begin
        model.push_back(in_data);
      end

      // Longest run of back-to-back transfers
      if (in_fire && out_fire) begin
        streak++;
        if (streak > longest_streak) begin
          longest_streak = streak;
        end
      end else begin
        streak = 0;
      end
    end

    check(resets > 0, "no reset in mid-traffic");
    check(first_cycle_offers > 0, "no transfer offered in the first cycle after reset");
    check(longest_streak >= 100, "full throughput never sustained");
    if (errors == 0) begin
      $display("TEST PASSED (%0d checks, longest full-rate run %0d)", checks, longest_streak);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
