// Round-robin and age arbiter unit test against a reference pick
module arb_harness #(
    parameter int unsigned N = 5,
    parameter int unsigned RankWidth = 4,
    parameter bit Age = 1'b0
) (
    input logic clk_i,
    input int unsigned cycles,
    output int unsigned checks,
    output int unsigned errors,
    output int unsigned priority_cases,
    output logic done
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MaxRank = (1 << RankWidth) - 1;

  logic                                 rst_ni;
  logic [         N-1:0]                req;
  logic [         N-1:0]                nonspec;
  logic [         N-1:0][RankWidth-1:0] rank;
  logic                                 advance;
  logic [         N-1:0]                grant;
  logic [IndexWidth-1:0]                grant_index;
  logic                                 valid;

  if (Age) begin : g_age
    cj_age_arb #(
        .N        (N),
        .RankWidth(RankWidth)
    ) dut (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (req),
        .nonspec_i    (nonspec),
        .rank_i       (rank),
        .advance_i    (advance),
        .grant_o      (grant),
        .grant_index_o(grant_index),
        .valid_o      (valid)
    );
  end else begin : g_rr
    cj_rr_arb #(
        .N(N)
    ) dut (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (req),
        .advance_i    (advance),
        .grant_o      (grant),
        .grant_index_o(grant_index),
        .valid_o      (valid)
    );
  end

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s arbiter N=%0d: %s (req %b nonspec %b grant %b)", Age ? "age" : "rr", N, what, req,
             nonspec, grant);
    end
  endtask

  // Reference: best key wins, ties go to the first requester at or after the pointer
  function automatic int reference_pick(int unsigned pointer);
    int unsigned best_key;
    int          winner;
    best_key = 0;
    for (int i = 0; i < N; i++) begin
      int unsigned key;
      key = Age ? ((int'(nonspec[i]) << RankWidth) | int'(rank[i])) : 0;
      if (req[i] && key > best_key) begin
        best_key = key;
      end
    end
    winner = -1;
    for (int k = 0; k < N; k++) begin
      int unsigned index;
      int unsigned key;
      index = (pointer + k) % N;
      key   = Age ? ((int'(nonspec[index]) << RankWidth) | int'(rank[index])) : 0;
      if (winner < 0 && req[index] && key == best_key) begin
        winner = index;
      end
    end
    return winner;
  endfunction

  initial begin
    int unsigned pointer;
    int unsigned waited           [N];
    int unsigned reset_cycles;
    int unsigned req_percent;
    int unsigned resets;
    int unsigned mode;
    int          expected;
    int unsigned top_spec_rank;
    int unsigned top_nonspec_rank;

    checks = 0;
    errors = 0;
    priority_cases = 0;
    done = 1'b0;
    pointer = 0;
    resets = 0;
    reset_cycles = 2;
    req_percent = 50;
    mode = 0;
    rst_ni = 1'b0;
    req = '0;
    nonspec = '0;
    rank = '0;
    advance = 1'b0;
    for (int i = 0; i < N; i++) waited[i] = 0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_i);

      // Mode 0 random keys, mode 1 equal keys (pure round robin), mode 2 speculative heads
      // carrying the top rank against old-looking non-speculative flits with rank 0
      if (cycle % 100 == 0) begin
        req_percent = $urandom_range(100);
        mode = $urandom_range(2);
      end

      // Reset in mid-traffic
      if (reset_cycles == 0 && cycle > 20 && $urandom_range(999) == 0) begin
        reset_cycles = $urandom_range(3, 1);
      end
      if (reset_cycles > 0) begin
        rst_ni = 1'b0;
        reset_cycles--;
        pointer = 0;
        resets++;
        for (int i = 0; i < N; i++) waited[i] = 0;
      end else begin
        rst_ni = 1'b1;
      end

      for (int i = 0; i < N; i++) begin
        req[i] = $urandom_range(99) < req_percent;
        case (mode)
          0: begin
            nonspec[i] = $urandom_range(1);
            rank[i] = RankWidth'($urandom);
          end
          1: begin
            nonspec[i] = 1'b1;
            rank[i] = RankWidth'(MaxRank / 2);
          end
          default: begin
            nonspec[i] = $urandom_range(1);
            rank[i] = nonspec[i] ? '0 : RankWidth'(MaxRank);
          end
        endcase
      end
      advance = $urandom_range(3) != 0;
      #1;

      expected = reference_pick(pointer);
      check(valid == (req != '0), "valid_o");
      if (expected < 0) begin
        check(grant == '0, "grant without request");
      end else begin
        check(grant == (N'(1) << expected), "grant_o");
        check(32'(grant_index) == expected, "grant_index_o");
      end

      // A speculative request with the top rank must never beat a non-speculative one
      if (Age) begin
        top_spec_rank = 0;
        top_nonspec_rank = 0;
        for (int i = 0; i < N; i++) begin
          if (req[i] && !nonspec[i] && rank[i] > top_spec_rank) top_spec_rank = rank[i];
          if (req[i] && nonspec[i] && rank[i] >= top_nonspec_rank) top_nonspec_rank = rank[i];
        end
        if ((req & nonspec) != '0 && (req & ~nonspec) != '0 && top_spec_rank > top_nonspec_rank)
        begin
          priority_cases++;
          check((grant & nonspec) != '0, "speculative request beat a non-speculative one");
        end
      end

      // Fairness: with every requester equal, nobody waits more than N-1 grants
      if (Age && mode != 1) begin
        for (int i = 0; i < N; i++) waited[i] = 0;
      end else if (rst_ni && advance && valid) begin
        for (int i = 0; i < N; i++) begin
          if (req[i] && !grant[i]) begin
            waited[i]++;
            check(waited[i] <= N - 1, "round-robin fairness bound");
          end else begin
            waited[i] = 0;
          end
        end
      end
      for (int i = 0; i < N; i++) begin
        if (!req[i]) waited[i] = 0;
      end

      if (rst_ni && advance && expected >= 0) begin
        pointer = (expected + 1) % N;
      end
    end

    check(resets > 0, "no reset in mid-traffic");
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Harnesses = 5;

  logic                        clk = 1'b0;
  int unsigned                 checks          [Harnesses];
  int unsigned                 errors          [Harnesses];
  int unsigned                 priority_cases  [Harnesses];
  logic        [Harnesses-1:0] done;
  int unsigned                 cycle_count = 0;

  always #5 clk = ~clk;

  arb_harness #(
      .N  (5),
      .Age(1'b0)
  ) h_rr5 (
      .clk_i         (clk),
      .cycles        (Cycles),
      .checks        (checks[0]),
      .errors        (errors[0]),
      .priority_cases(priority_cases[0]),
      .done          (done[0])
  );

  arb_harness #(
      .N  (8),
      .Age(1'b0)
  ) h_rr8 (
      .clk_i         (clk),
      .cycles        (Cycles),
      .checks        (checks[1]),
      .errors        (errors[1]),
      .priority_cases(priority_cases[1]),
      .done          (done[1])
  );

  arb_harness #(
      .N(6),
      .RankWidth(4),
      .Age(1'b1)
  ) h_age6 (
      .clk_i         (clk),
      .cycles        (Cycles),
      .checks        (checks[2]),
      .errors        (errors[2]),
      .priority_cases(priority_cases[2]),
      .done          (done[2])
  );

  arb_harness #(
      .N(4),
      .RankWidth(2),
      .Age(1'b1)
  ) h_age4 (
      .clk_i         (clk),
      .cycles        (Cycles),
      .checks        (checks[3]),
      .errors        (errors[3]),
      .priority_cases(priority_cases[3]),
      .done          (done[3])
  );

  arb_harness #(
      .N(32),
      .RankWidth(4),
      .Age(1'b1)
  ) h_age32 (
      .clk_i         (clk),
      .cycles        (Cycles),
      .checks        (checks[4]),
      .errors        (errors[4]),
      .priority_cases(priority_cases[4]),
      .done          (done[4])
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
    int unsigned total_priority;
    wait (&done);
    total_checks   = 0;
    total_errors   = 0;
    total_priority = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      total_priority += priority_cases[i];
    end
    if (total_priority < 1000) begin
      total_errors++;
      $error("only %0d speculative-versus-non-speculative cases were driven", total_priority);
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED (%0d checks, %0d speculative-versus-non-speculative cases)",
               total_checks, total_priority);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", total_errors, total_checks);
    end
    $finish;
  end

endmodule
