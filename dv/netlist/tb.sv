// Gate-level test of the synthesized eight-port node in Icarus Verilog
`timescale 1ns / 1ps

module tb;
  import netlist_pkg::*;

  localparam int Links = 5;
  localparam int FlitBits = 263;
  localparam int CreditBits = 4;
  localparam int MaxCycles = 20000;

  // Registers
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegIds = 12'h008;
  localparam logic [11:0] RegGroupCount = 12'h00C;
  localparam logic [11:0] RegRouterCount = 12'h010;
  localparam logic [11:0] RegIncarnation = 12'h014;
  localparam logic [11:0] RegPortCfg = 12'h080;
  localparam logic [11:0] RegUnmapped = 12'h044;
  localparam int RoleTerminal = 1;
  localparam int RoleLoopback = 4;
  localparam int LoopPort = 7;

  // Clock and reset
  // One 384 MHz clock. Inputs change on the falling edge, away from the edges the netlist samples.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic released = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   x_cycles = 0;

  always #1.302 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) released <= 1'b1;
    if (cycle > MaxCycles) begin
      $display("ERROR: watchdog, the test did not finish in %0d cycles", MaxCycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Node
  apb_req_t                         apb_req;
  apb_resp_t                        apb_resp;
  logic                             irq;
  axi_req_t                         cl_req0;
  axi_req_t                         cl_req1;
  axi_resp_t                        cl_resp0;
  axi_resp_t                        cl_resp1;
  axi_req_t                         mem_req0;
  axi_req_t                         mem_req1;
  axi_resp_t                        mem_resp0;
  axi_resp_t                        mem_resp1;
  logic      [  Links*FlitBits-1:0] rx_flit;
  logic      [Links*CreditBits-1:0] rx_credit;
  logic      [  Links*FlitBits-1:0] tx_flit;
  logic      [Links*CreditBits-1:0] tx_credit;
  logic      [           Links-1:0] sleep_req;
  logic      [           Links-1:0] link_ready;

  netlist_node dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req),
      .apb_resp_o      (apb_resp),
      .irq_o           (irq),
      .cl_req_i        ({cl_req1, cl_req0}),
      .cl_resp_o       ({cl_resp1, cl_resp0}),
      .mem_req_o       ({mem_req1, mem_req0}),
      .mem_resp_i      ({mem_resp1, mem_resp0}),
      .link_rx_flit_i  (rx_flit),
      .link_rx_credit_o(rx_credit),
      .link_tx_flit_o  (tx_flit),
      .link_tx_credit_i(tx_credit),
      .link_sleep_req_o(sleep_req),
      .link_sleep_ack_i({Links{1'b0}}),
      .link_up_i       ({Links{1'b0}}),
      .link_ready_o    (link_ready)
  );

  netlist_master #(
      .Cluster(0)
  ) master0 (
      .clk_i (clk),
      .req_o (cl_req0),
      .resp_i(cl_resp0)
  );

  netlist_master #(
      .Cluster(1)
  ) master1 (
      .clk_i (clk),
      .req_o (cl_req1),
      .resp_i(cl_resp1)
  );

  netlist_memory #(
      .Cluster(0)
  ) memory0 (
      .clk_i (clk),
      .req_i (mem_req0),
      .resp_o(mem_resp0)
  );

  netlist_memory #(
      .Cluster(1)
  ) memory1 (
      .clk_i (clk),
      .req_i (mem_req1),
      .resp_o(mem_resp1)
  );

  // Control outputs known
  // From the first edge with rst_ni high (E1) every control output must be 0 or 1, and it must be 0 up
  // to E3.
  logic [41:0] controls;
  int          edges_high = 0;

  always @(negedge clk) begin
    controls[0] = apb_resp.pready;
    controls[1] = irq;
    controls[6:2] = {
      cl_resp0.aw_ready, cl_resp0.w_ready, cl_resp0.b_valid, cl_resp0.ar_ready, cl_resp0.r_valid
    };
    controls[11:7] = {
      cl_resp1.aw_ready, cl_resp1.w_ready, cl_resp1.b_valid, cl_resp1.ar_ready, cl_resp1.r_valid
    };
    controls[16:12] = {
      mem_req0.aw_valid, mem_req0.w_valid, mem_req0.b_ready, mem_req0.ar_valid, mem_req0.r_ready
    };
    controls[21:17] = {
      mem_req1.aw_valid, mem_req1.w_valid, mem_req1.b_ready, mem_req1.ar_valid, mem_req1.r_ready
    };
    for (int p = 0; p < Links; p++) begin
      controls[22+p] = rx_credit[p*CreditBits+CreditBits-1];
      controls[27+p] = tx_flit[p*FlitBits+FlitBits-1];
    end
    controls[36:32] = sleep_req;
    controls[41:37] = link_ready;
    if (released) begin
      edges_high = edges_high + 1;
      if ($isunknown(controls)) begin
        x_cycles = x_cycles + 1;
        errors   = errors + 1;
        if (x_cycles <= 10)
          $display("ERROR: cycle %0d: control output unknown: %b", cycle, controls);
      end else if (edges_high <= 2 && controls != 0) begin
        errors = errors + 1;
        $display("ERROR: cycle %0d: control output high before E3: %b", cycle, controls);
      end
    end
  end

  // APB
  // An access that starts in the first cycle after reset may take a third wait state
  logic first_access = 1'b1;

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int wait_states;
    @(negedge clk);
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hf;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    wait_states = 0;
    while (apb_resp.pready !== 1'b1 && wait_states <= 3) begin
      @(negedge clk);
      wait_states = wait_states + 1;
    end
    if (wait_states > (first_access ? 3 : 2)) begin
      errors = errors + 1;
      $display("ERROR: APB access to 0x%03h: %0d wait states", address, wait_states);
    end
    first_access = 1'b0;
    read_data = apb_resp.prdata;
    error = apb_resp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic        error;
    apb_access(1'b1, address, data, unused, error);
    if (error !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR: APB write of 0x%08h to 0x%03h: PSLVERR %b", data, address, error);
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, 32'h0, data, error);
    if (error !== 1'b0 || $isunknown(data)) begin
      errors = errors + 1;
      $display("ERROR: APB read of 0x%03h: PSLVERR %b, data %h", address, error, data);
    end
  endtask

  function automatic logic [511:0] pattern(input int seed);
    logic [511:0] line;
    for (int i = 0; i < 16; i++) line[32*i+:32] = 32'h9e37_79b9 * (seed * 16 + i + 1);
    return line;
  endfunction

  // Group 0, router 0, terminal in bits 35:32
  function automatic logic [47:0] address_of(input int terminal, input int offset);
    return {8'd0, 4'd0, 4'(terminal), 32'(offset)};
  endfunction

  // Test
  initial begin
    logic [ 31:0] value;
    logic         error;
    logic [511:0] line_a;
    logic [511:0] line_b;

    apb_req   = '0;
    rx_flit   = '0;
    tx_credit = '0;

    // Reset from X
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // One router in one group with terminals 0 and 1 and the loopback. The access in the first
    // cycle after reset is held until the node is out of reset.
    apb_write(RegIds, 32'h0);
    apb_write(RegGroupCount, 32'd1);
    apb_write(RegRouterCount, 32'd1);
    apb_write(RegIncarnation, 32'h5a);
    apb_write(RegPortCfg + 4 * 0, RoleTerminal);
    apb_write(RegPortCfg + 4 * 1, RoleTerminal);
    apb_write(RegPortCfg + 4 * LoopPort, RoleLoopback);
    apb_read(RegIncarnation, value);
    if (value !== 32'h5a) begin
      errors = errors + 1;
      $display("ERROR: INCARNATION reads %h", value);
    end
    apb_access(1'b1, RegUnmapped, 32'h1, value, error);
    if (error !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR: write to unmapped 0x%03h without PSLVERR", RegUnmapped);
    end
    apb_write(RegCtrl, 32'h1);
    apb_read(RegStatus, value);
    if (value[1:0] !== 2'b11 || value[9:8] !== 2'b11) begin
      errors = errors + 1;
      $display("ERROR: STATUS reads %h in a drained node", value);
    end

    // Cluster 0 to its own memory through the loopback
    line_a = pattern(1);
    line_b = pattern(2);
    master0.write_line(address_of(15, 'h100), 8'h03, line_a, RespOkay);
    master0.read_line(address_of(15, 'h100), 8'h05, line_a, RespOkay);
    if (memory0.writes != 1 || memory0.reads != 1 || memory1.writes + memory1.reads != 0) begin
      errors = errors + 1;
      $display("ERROR: loopback accesses: memory 0 %0d writes and %0d reads, memory 1 %0d accesses",
               memory0.writes, memory0.reads, memory1.writes + memory1.reads);
    end
    if (memory0.last_address !== address_of(15, 'h100)) begin
      errors = errors + 1;
      $display("ERROR: memory 0 saw address %h", memory0.last_address);
    end

    // Cluster 1 to the memory of cluster 0 through terminal 0, read back from both sides
    master1.write_line(address_of(0, 'h240), 8'h11, line_b, RespOkay);
    master1.read_line(address_of(0, 'h240), 8'h12, line_b, RespOkay);
    master0.read_line(address_of(15, 'h240), 8'h13, line_b, RespOkay);
    if (memory0.writes != 2 || memory0.reads != 3 || memory1.writes + memory1.reads != 0) begin
      errors = errors + 1;
      $display("ERROR: memory 0 saw %0d writes and %0d reads, memory 1 %0d accesses",
               memory0.writes, memory0.reads, memory1.writes + memory1.reads);
    end

    // Terminal 9 is invalid and answered DECERR without network traffic
    master1.read_line(address_of(9, 'h0), 8'h21, '0, RespDecerr);
    repeat (20) @(negedge clk);
    if (memory0.reads != 3 || memory1.writes + memory1.reads != 0) begin
      errors = errors + 1;
      $display("ERROR: the decode error reached a memory");
    end

    errors = errors + master0.errors + master1.errors + memory0.errors + memory1.errors;
    $display("%0d cycles, %0d with an unknown control output", cycle, x_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
