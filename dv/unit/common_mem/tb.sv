// SRAM and register file wrappers against an array model
module sram_harness #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input logic clk_i,
    input int unsigned cycles,
    output int unsigned checks,
    output int unsigned errors,
    output int unsigned collisions,
    output logic done
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  cj_sram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk_i),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model  [Depth];
  logic             written[Depth];

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("sram %0dx%0d: %s", Depth, Width, what);
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    logic        [Width-1:0] expected;
    logic                    expected_known;
    int unsigned             hot            [4];
    int unsigned             ce_percent;

    checks = 0;
    errors = 0;
    collisions = 0;
    done = 1'b0;
    expected = '0;
    expected_known = 1'b0;
    ce_percent = 50;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;
    for (int i = 0; i < 4; i++) hot[i] = $urandom_range(Depth - 1);

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle % 50 == 0) begin
        ce_percent = $urandom_range(100);
      end

      // Half the accesses go to a few hot words, so reads follow writes to the same word
      ce = $urandom_range(99) < ce_percent;
      we = $urandom_range(1);
      addr =
          AddrWidth'(($urandom_range(1) != 0) ? hot[$urandom_range(3)] : $urandom_range(Depth - 1));
      wdata = random_word();
      #1;

      // Read data holds from one read to the next, across writes and idle cycles
      if (expected_known) begin
        check(rdata == expected, "read data");
      end

      if (ce && we) begin
        if (expected_known && model[addr] != wdata && expected == model[addr]) collisions++;
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (ce) begin
        expected       = model[addr];
        expected_known = written[addr];
      end
    end
    done = 1'b1;
  end

endmodule

module rf_harness #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    parameter int unsigned MacroBits = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    input int unsigned cycles,
    output int unsigned checks,
    output int unsigned errors,
    output int unsigned collisions,
    output logic done
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;

  cj_rf_1r1w #(
      .Depth    (Depth),
      .Width    (Width),
      .MacroBits(MacroBits)
  ) dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .rst_ni (rst_ni)
  );

  logic [Width-1:0] model  [Depth];
  logic             written[Depth];

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("rf %0dx%0d: %s", Depth, Width, what);
    end
  endtask

  initial begin
    logic [Width-1:0] expected;
    logic             expected_valid;

    checks = 0;
    errors = 0;
    collisions = 0;
    done = 1'b0;
    expected = '0;
    expected_valid = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;

    // Users drive unreset state into the ports while reset is held from time zero, so the
    // enables and addresses are garbage until it ends
    while (!rst_ni) begin
      we    = 1'b1;
      re    = 1'b1;
      waddr = '1;
      raddr = '1;
      wdata = Width'($urandom);
      @(negedge clk_i);
    end
    we = 1'b0;
    re = 1'b0;
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_i);
      we    = $urandom_range(99) < 60;
      re    = $urandom_range(99) < 60;
      waddr = AddrWidth'($urandom_range(Depth - 1));
      wdata = Width'($urandom);
      raddr = ($urandom_range(2) == 0) ? waddr : AddrWidth'($urandom_range(Depth - 1));
      #1;

      // Data is checked only in the cycle after a read
      if (expected_valid) begin
        check(rdata == expected, "read data");
      end

      // A read and a write of one word in one cycle return the old word
      expected_valid = re && written[raddr];
      expected = model[raddr];
      if (we && re && waddr == raddr && written[raddr] && model[raddr] != wdata) collisions++;
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Harnesses = 8;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  int unsigned                 checks          [Harnesses];
  int unsigned                 errors          [Harnesses];
  int unsigned                 collisions      [Harnesses];
  logic        [Harnesses-1:0] done;
  int unsigned                 cycle_count = 0;

  always #5 clk = ~clk;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  sram_harness #(
      .Depth(64),
      .Width(32)
  ) h_sram64x32 (
      .clk_i     (clk),
      .cycles    (Cycles),
      .checks    (checks[0]),
      .errors    (errors[0]),
      .collisions(collisions[0]),
      .done      (done[0])
  );

  sram_harness #(
      .Depth(32),
      .Width(256)
  ) h_sram32x256 (
      .clk_i     (clk),
      .cycles    (Cycles),
      .checks    (checks[1]),
      .errors    (errors[1]),
      .collisions(collisions[1]),
      .done      (done[1])
  );

  sram_harness #(
      .Depth(256),
      .Width(256)
  ) h_sram256x256 (
      .clk_i     (clk),
      .cycles    (Cycles),
      .checks    (checks[2]),
      .errors    (errors[2]),
      .collisions(collisions[2]),
      .done      (done[2])
  );

  rf_harness #(
      .Depth(16),
      .Width(8)
  ) h_rf16x8 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycles    (Cycles),
      .checks    (checks[3]),
      .errors    (errors[3]),
      .collisions(collisions[3]),
      .done      (done[3])
  );

  rf_harness #(
      .Depth(20),
      .Width(12)
  ) h_rf20x12 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycles    (Cycles),
      .checks    (checks[4]),
      .errors    (errors[4]),
      .collisions(collisions[4]),
      .done      (done[4])
  );

  // Banked register files, the second with a short last bank
  rf_harness #(
      .Depth(512),
      .Width(9)
  ) h_rf512x9 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycles    (Cycles),
      .checks    (checks[5]),
      .errors    (errors[5]),
      .collisions(collisions[5]),
      .done      (done[5])
  );

  rf_harness #(
      .Depth(100),
      .Width(16),
      .MacroBits(512)
  ) h_rf100x16 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycles    (Cycles),
      .checks    (checks[6]),
      .errors    (errors[6]),
      .collisions(collisions[6]),
      .done      (done[6])
  );

  // Two tile columns of 64 words in the macro variant, the upper one half used
  rf_harness #(
      .Depth(64),
      .Width(80)
  ) h_rf64x80 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycles    (Cycles),
      .checks    (checks[7]),
      .errors    (errors[7]),
      .collisions(collisions[7]),
      .done      (done[7])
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
      if (checks[i] < Cycles / 10 || collisions[i] < 100) begin
        total_errors++;
        $error("harness %0d: %0d checks and %0d same-word cases are too few", i, checks[i],
               collisions[i]);
      end
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED (%0d checks)", total_checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", total_errors, total_checks);
    end
    $finish;
  end

endmodule
