// Cluster memory for the gate-level test: 4 KB, one transaction at a time, each checked as a line access
module netlist_memory
  import netlist_pkg::*;
#(
    parameter int Cluster = 0
) (
    input  logic      clk_i,
    input  axi_req_t  req_i,
    output axi_resp_t resp_o
);

  logic [ 7:0] bytes        [4096];
  int          reads = 0;
  int          writes = 0;
  int          errors = 0;
  logic [47:0] last_address;

  initial begin
    resp_o = '0;
    for (int i = 0; i < 4096; i++) bytes[i] = 8'(i * 7 + Cluster);
  end

  // AR is a two-beat INCR of 32 bytes at a line address, and AW the same or one beat at a half line
  task automatic check_access(input logic write, input axi_ax_t ax);
    logic good;
    good = ax.burst == BurstIncr && ax.size == 3'd5 && ax.lock == 1'b0 && ax.region == 4'd0 &&
        ax.user == 1'b0 && ax.id < 64;
    if (write)
      good = good && (ax.len == 8'd1 && ax.addr[5:0] == 6'd0 ||
                               ax.len == 8'd0 && ax.addr[4:0] == 5'd0);
    else good = good && ax.len == 8'd1 && ax.addr[5:0] == 6'd0;
    if (!good || $isunknown(ax)) begin
      errors = errors + 1;
      $display("ERROR: memory %0d: %s is not a line access: %h", Cluster, write ? "AW" : "AR", ax);
    end
  endtask

  // Inputs change on the falling edge, and a handshake seen there takes place at the next rising edge
  task automatic serve_read(input axi_ax_t ax);
    int           offset;
    logic [255:0] data;
    repeat (3) @(negedge clk_i);
    for (int b = 0; b < 2; b++) begin
      offset = int'(ax.addr[11:0]) + 32 * b;
      resp_o.r = '0;
      resp_o.r.id = ax.id;
      resp_o.r.resp = RespOkay;
      resp_o.r.last = (b == 1);
      for (int i = 0; i < 32; i++) data[8*i+:8] = bytes[offset+i];
      resp_o.r.data  = data;
      resp_o.r_valid = 1'b1;
      while (req_i.r_ready !== 1'b1) @(negedge clk_i);
      @(negedge clk_i);
    end
    resp_o.r_valid = 1'b0;
  endtask

  task automatic serve_write(input axi_ax_t ax);
    int             beats;
    int             offset;
    axi_w_t         beat;
    logic   [ 31:0] strb;
    logic   [255:0] data;
    beats = 0;
    resp_o.w_ready = 1'b1;
    while (beats <= int'(ax.len)) begin
      if (req_i.w_valid === 1'b1) begin
        beat   = req_i.w;
        strb   = beat.strb;
        data   = beat.data;
        offset = int'(ax.addr[11:0]) + 32 * beats;
        for (int i = 0; i < 32; i++) begin
          if (strb[i]) bytes[offset+i] = data[8*i+:8];
        end
        if (beat.last !== (beats == int'(ax.len))) begin
          errors = errors + 1;
          $display("ERROR: memory %0d: WLAST %b on beat %0d of %0d", Cluster, beat.last, beats,
                   ax.len + 1);
        end
        beats = beats + 1;
      end
      @(negedge clk_i);
    end
    resp_o.w_ready = 1'b0;

    repeat (2) @(negedge clk_i);
    resp_o.b = '0;
    resp_o.b.id = ax.id;
    resp_o.b.resp = RespOkay;
    resp_o.b_valid = 1'b1;
    while (req_i.b_ready !== 1'b1) @(negedge clk_i);
    @(negedge clk_i);
    resp_o.b_valid = 1'b0;
  endtask

  initial begin
    axi_ax_t ax;
    forever begin
      @(negedge clk_i);
      if (req_i.ar_valid === 1'b1) begin
        ax = req_i.ar;
        resp_o.ar_ready = 1'b1;
        @(negedge clk_i);
        resp_o.ar_ready = 1'b0;
        reads = reads + 1;
        last_address = ax.addr;
        check_access(1'b0, ax);
        serve_read(ax);
      end else if (req_i.aw_valid === 1'b1) begin
        ax = req_i.aw;
        resp_o.aw_ready = 1'b1;
        @(negedge clk_i);
        resp_o.aw_ready = 1'b0;
        writes = writes + 1;
        last_address = ax.addr;
        check_access(1'b1, ax);
        serve_write(ax);
      end
    end
  end

endmodule
