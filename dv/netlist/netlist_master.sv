// Cluster initiator for the gate-level test: one burst at a time, each response checked
module netlist_master
  import netlist_pkg::*;
#(
    parameter int Cluster = 0
) (
    input  logic      clk_i,
    output axi_req_t  req_o,
    input  axi_resp_t resp_i
);

  localparam int ResponseCycles = 2000;

  int errors = 0;

  initial req_o = '0;

  // Inputs change on the falling edge, and a handshake seen there takes place at the next rising edge
  task automatic send_ax(input logic write, input axi_ax_t ax);
    @(negedge clk_i);
    if (write) begin
      req_o.aw = ax;
      req_o.aw_valid = 1'b1;
      while (resp_i.aw_ready !== 1'b1) @(negedge clk_i);
      @(negedge clk_i);
      req_o.aw_valid = 1'b0;
    end else begin
      req_o.ar = ax;
      req_o.ar_valid = 1'b1;
      while (resp_i.ar_ready !== 1'b1) @(negedge clk_i);
      @(negedge clk_i);
      req_o.ar_valid = 1'b0;
    end
  endtask

  function automatic axi_ax_t line_burst(input logic [47:0] address, input logic [7:0] id);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = address;
    ax.len = 8'd1;
    ax.size = 3'd5;
    ax.burst = BurstIncr;
    return ax;
  endfunction

  // One INCR burst of two 32-byte beats
  task automatic write_line(input logic [47:0] address, input logic [7:0] id,
                            input logic [511:0] data, input logic [1:0] expected);
    int waited;
    req_o.b_ready = 1'b1;
    send_ax(1'b1, line_burst(address, id));
    for (int b = 0; b < 2; b++) begin
      req_o.w.data  = data[256*b+:256];
      req_o.w.strb  = '1;
      req_o.w.last  = (b == 1);
      req_o.w_valid = 1'b1;
      while (resp_i.w_ready !== 1'b1) @(negedge clk_i);
      @(negedge clk_i);
    end
    req_o.w_valid = 1'b0;

    waited = 0;
    while (resp_i.b_valid !== 1'b1 && waited < ResponseCycles) begin
      @(negedge clk_i);
      waited = waited + 1;
    end
    if (resp_i.b_valid !== 1'b1 || resp_i.b.id !== id || resp_i.b.resp !== expected) begin
      errors = errors + 1;
      $display("ERROR: cluster %0d: write to %h: B valid %b ID %h resp %b, expected ID %h resp %b",
               Cluster, address, resp_i.b_valid, resp_i.b.id, resp_i.b.resp, id, expected);
    end else begin
      $display("cluster %0d: write to %h answered after %0d cycles", Cluster, address, waited);
    end
    @(negedge clk_i);
  endtask

  task automatic read_line(input logic [47:0] address, input logic [7:0] id,
                           input logic [511:0] expected_data, input logic [1:0] expected);
    int waited;
    req_o.r_ready = 1'b1;
    send_ax(1'b0, line_burst(address, id));
    waited = 0;
    for (int b = 0; b < 2; b++) begin
      while (resp_i.r_valid !== 1'b1 && waited < ResponseCycles) begin
        @(negedge clk_i);
        waited = waited + 1;
      end
      if (resp_i.r_valid !== 1'b1 || resp_i.r.id !== id || resp_i.r.resp !== expected ||
          resp_i.r.last !== (b == 1) ||
          (expected == RespOkay && resp_i.r.data !== expected_data[256*b+:256])) begin
        errors = errors + 1;
        $display("ERROR: cluster %0d: read of %h beat %0d: valid %b ID %h resp %b last %b data %h",
                 Cluster, address, b, resp_i.r_valid, resp_i.r.id, resp_i.r.resp, resp_i.r.last,
                 resp_i.r.data);
        $display("       expected ID %h resp %b data %h", id, expected, expected_data[256*b+:256]);
      end
      @(negedge clk_i);
    end
    $display("cluster %0d: read of %h answered after %0d cycles", Cluster, address, waited);
  endtask

endmodule
