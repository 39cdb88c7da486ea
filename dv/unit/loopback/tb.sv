// Loopback testbench: turned-round heads, VCs and credits one cycle later
module tb;
  import cj_pkg::*;

  localparam int unsigned Cycles = 20_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  flit_t   tx_flit;
  credit_t tx_credit;
  flit_t   rx_flit;
  credit_t rx_credit;

  cj_loopback dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tx_flit_i  (tx_flit),
      .tx_credit_o(tx_credit),
      .rx_flit_o  (rx_flit),
      .rx_credit_i(rx_credit)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned heads_seen = 0;
  int unsigned responses_seen = 0;
  int unsigned credits_seen = 0;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%0t: %s", $time, what);
    end
  endtask

  // Head fields at the bit positions of the specification
  function automatic logic [255:0] random_head(int unsigned msg_class);
    logic [255:0] data;
    for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom;
    data[3:0] = 4'hF;  // destination is the loopback terminal
    data[19:16] = 4'($urandom % 8);  // source is one of the clusters
    data[33:32] = {1'(msg_class), 1'($urandom)};
    data[35:34] = 2'(1 + $urandom % 3);
    data[40:36] = 5'd31;  // lookahead of a head entering the loop port
    data[255:227] = '0;
    return data;
  endfunction

  function automatic flit_t expected_flit(flit_t sent);
    flit_t turned = sent;
    if (sent.head) begin
      turned.data[15:0]  = sent.data[31:16];
      turned.data[31:16] = sent.data[15:0];
      turned.data[40:36] = 5'(sent.data[19:16]);
    end
    return turned;
  endfunction

  // Stimulus
  // Each VC carries whole packets, and the VCs interleave flit by flit.
  int unsigned left_in_packet[2];
  logic stimulus_on = 1'b0;

  // The stimulus changes one step after the falling edge, where the checker has already
  // sampled, and reset changes one step later still.
  always @(negedge clk) begin
    flit_t flit;
    #1;
    flit = '0;
    if (stimulus_on && $urandom % 4 != 0) begin
      int unsigned lane;
      lane = $urandom % 2;
      flit.valid = 1'b1;
      flit.vc = lane ? 3'd3 : 3'd0;
      if (left_in_packet[lane] == 0) begin
        flit.head = 1'b1;
        flit.data = random_head(lane);
        left_in_packet[lane] = 1 + $urandom % 3;
      end else begin
        for (int i = 0; i < 8; i++) flit.data[32*i+:32] = $urandom;
      end
      left_in_packet[lane]--;
      flit.tail   = left_in_packet[lane] == 0;
      flit.poison = flit.tail && $urandom % 16 == 0;
    end
    tx_flit   = flit;
    rx_credit = '0;
    if (stimulus_on && $urandom % 3 != 0) begin
      rx_credit.valid = 1'b1;
      rx_credit.vc = 3'($urandom % 6);
    end
  end

  // Checker
  // At a falling edge the inputs still hold what the register took at the rising edge before,
  // so the outputs must be that input turned round.
  logic reset_at_edge;

  always @(posedge clk) reset_at_edge = !rst_n;

  always @(negedge clk) begin
    if (reset_at_edge) begin
      check(!rx_flit.valid && !tx_credit.valid, "nothing leaves the loopback in reset");
    end else begin
      check(rx_flit.valid == tx_flit.valid, "flit valid one cycle later");
      if (tx_flit.valid) begin
        flit_t expected;
        expected = expected_flit(tx_flit);
        check(rx_flit == expected, $sformatf("flit %h, expected %h", rx_flit, expected));
        if (rx_flit.head) begin
          heads_seen++;
          check(rx_flit.data[40:36] != 5'd31, "head leaves the loopback toward the loop port");
          check(rx_flit.data[40:36] == 5'(rx_flit.data[3:0]), "lookahead is the new terminal");
          if (rx_flit.data[33]) begin
            responses_seen++;
            check(rx_flit.vc == 3'd3, "response returns on VC 3");
          end else begin
            check(rx_flit.vc == 3'd0, "request returns on VC 0");
          end
        end
      end
      check(tx_credit.valid == rx_credit.valid, "credit valid one cycle later");
      if (rx_credit.valid) begin
        credits_seen++;
        check(tx_credit.vc == rx_credit.vc, "credit VC passes through");
      end
    end
  end

  initial begin
    rst_n = 1'b1;
    tx_flit = '0;
    rx_credit = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    stimulus_on = 1'b1;
    repeat (Cycles / 2) @(negedge clk);

    // Reset in mid-stream, then start again with fresh packets
    #2 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    left_in_packet = '{0, 0};
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    stimulus_on = 1'b0;
    repeat (4) @(negedge clk);

    check(heads_seen > 1000 && responses_seen > 500 && credits_seen > 1000, "enough traffic");
    $display("loopback: %0d heads, %0d responses, %0d credits, %0d checks, %0d errors", heads_seen,
             responses_seen, credits_seen, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
