// Replays a port record of router_level on the cj_syn_router8 netlist and dumps its window
`timescale 1ps / 1ps
module cj_replay_tb;

  localparam integer Ports = 8;
  localparam integer FlitBits = 263;
  localparam integer CreditBits = 4;
  localparam integer HalfPeriod = 1302;

  reg clk = 1'b0;
  always #HalfPeriod clk = !clk;

  // Recorded inputs and outputs
  reg                          window;
  reg                          rst_n;
  reg  [         `CFG_BITS-1:0] cfg;
  reg  [  Ports*FlitBits-1:0] rx_flit;
  reg  [Ports*CreditBits-1:0] tx_credit;
  reg  [           Ports-1:0] tx_sleep_ack;
  reg  [           Ports-1:0] link_up;
  reg  [Ports*CreditBits-1:0] want_rx_credit;
  reg  [  Ports*FlitBits-1:0] want_tx_flit;
  reg  [           Ports-1:0] want_sleep_req;
  reg  [           Ports-1:0] want_link_ready;
  reg                          want_drained;

  wire [Ports*CreditBits-1:0] rx_credit;
  wire [  Ports*FlitBits-1:0] tx_flit;
  wire [           Ports-1:0] tx_sleep_req;
  wire [           Ports-1:0] link_ready;
  wire                         drained;

  cj_syn_router8 dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .rx_flit_i     (rx_flit),
      .rx_credit_o   (rx_credit),
      .tx_flit_o     (tx_flit),
      .tx_credit_i   (tx_credit),
      .tx_sleep_req_o(tx_sleep_req),
      .tx_sleep_ack_i(tx_sleep_ack),
      .link_up_i     (link_up),
      .link_ready_o  (link_ready),
      .drained_o     (drained)
  );

  integer fd;
  integer code;
  integer cycle;
  integer errors;
  integer window_cycles;
  integer released;
  integer p;
  reg     dumping;
  reg     [8*512-1:0] record_name;
  reg     [8*512-1:0] vcd_name;

  task check(input [8*24-1:0] name, input integer port, input [FlitBits-1:0] seen, input [FlitBits-1:0] want);
    begin
      if (seen !== want) begin
        errors = errors + 1;
        if (errors <= 10) $display("cycle %0d: %0s of port %0d is %h, record has %h", cycle, name, port, seen, want);
      end
    end
  endtask

  // Outputs are compared from the second cycle after reset: control outputs must be known and equal,
  // flit and credit fields only while valid
  task compare;
    begin
      for (p = 0; p < Ports; p = p + 1) begin
        check("transmit valid", p, tx_flit[p*FlitBits+FlitBits-1], want_tx_flit[p*FlitBits+FlitBits-1]);
        if (want_tx_flit[p*FlitBits+FlitBits-1])
          check("transmit flit", p, tx_flit[p*FlitBits+:FlitBits], want_tx_flit[p*FlitBits+:FlitBits]);
        check("credit valid", p, rx_credit[p*CreditBits+CreditBits-1], want_rx_credit[p*CreditBits+CreditBits-1]);
        if (want_rx_credit[p*CreditBits+CreditBits-1])
          check("credit", p, rx_credit[p*CreditBits+:CreditBits], want_rx_credit[p*CreditBits+:CreditBits]);
      end
      check("sleep request", 0, tx_sleep_req, want_sleep_req);
      check("link ready", 0, link_ready, want_link_ready);
      check("drained", 0, drained, want_drained);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    window_cycles = 0;
    released = 0;
    dumping = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("record=%s", record_name) || !$value$plusargs("vcd=%s", vcd_name)) begin
      $display("FAIL: +record and +vcd are needed");
      $finish;
    end
    fd = $fopen(record_name, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %0s", record_name);
      $finish;
    end
    forever begin
      @(negedge clk);
      code = $fscanf(fd, "%b %b %h %h %h %h %h %h %h %h %h %b\n", window, rst_n, cfg, rx_flit, tx_credit,
                     tx_sleep_ack, link_up, want_rx_credit, want_tx_flit, want_sleep_req, want_link_ready,
                     want_drained);
      // The idle run ends inside its window, so the end of the record closes the window too
      if (code != 12 && window_cycles == 0) begin
        $display("FAIL: the record ends at cycle %0d before its window", cycle);
        $finish;
      end
      if (code != 12) window = 1'b0;

      if (window && !dumping) begin
        $dumpfile(vcd_name);
        $dumpvars(0, dut);
        dumping = 1'b1;
      end
      if (!window && dumping) begin
        $dumpoff;
        if (errors == 0) $display("PASS: %0d cycles replayed, window of %0d cycles dumped", cycle, window_cycles);
        else $display("FAIL: %0d mismatches in %0d cycles", errors, cycle);
        $finish;
      end
      if (window) window_cycles = window_cycles + 1;

      #1;
      if (rst_n) released = released + 1;
      if (released > 1) compare;
      cycle = cycle + 1;
    end
  end

endmodule
