// Credit conservation on one port with two VCs, against a receiving buffer that reserves 3 flits
// per VC and shares a capped pool
module credit_conservation (
    input logic                      clk,
    input cj_pkg::link_state_e       state,
    input logic                [1:0] draw,
    input logic                [1:0] draw_length,
    input logic                      serve,
    input logic                      serve_vc,
    input logic                      credit_take,
    input logic                      credit_vc,
    input cj_pkg::credit_t           garbage
);

  import cj_pkg::*;

  localparam cfg_t Cfg = cj_formal_cfg_pkg::CreditCfg;
  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned Reserve = MaxPacketFlits;
  localparam int unsigned MinDepth = Reserve * NumVcs;
  localparam int unsigned MaxDepth = MinDepth + 8;
  localparam int unsigned Width = 5;

  typedef logic [Width-1:0] small_t;

  // Reset in the first cycle, then a buffer size and caps chosen freely and held
  logic                                  rst_n = 1'b0;
  logic [CountWidth-1:0]                 depth_q;
  logic [           1:0][CountWidth-1:0] cap_q;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    depth_q <= depth_q;
    cap_q   <= cap_q;
  end

  logic    [NumVcs-1:0]                 ready;
  logic    [NumVcs-1:0][CountWidth-1:0] used;
  credit_t                              credit;

  cj_credit_mgr #(
      .Cfg(Cfg)
  ) u_credit_mgr (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .state_i      (state),
      .depth_i      (depth_q),
      .class_cap_i  (cap_q),
      .draw_i       (draw),
      .draw_length_i(draw_length),
      .credit_i     (credit),
      .ready_o      (ready),
      .used_o       (used),
      .idle_o       (),
      .active_o     ()
  );

  // Receiving buffer and credit lane. A packet lands in the buffer whole at its head, the buffer
  // forwards one flit per cycle from any VC, and each forwarded flit's credit waits in the lane
  // for as long as it likes. The lane returns one credit per cycle, of either VC.
  small_t [NumVcs-1:0] buffered_q;
  small_t [NumVcs-1:0] lane_q;
  logic                live;
  logic                drawing;
  logic                drawn_vc;
  logic                serving;
  logic                returning;

  assign live = state == LinkUp;
  assign drawing = live && draw != '0;
  assign drawn_vc = draw[1];
  assign serving = live && serve && buffered_q[serve_vc] != '0;
  assign returning = live && credit_take && lane_q[credit_vc] != '0;

  always_comb begin
    credit = garbage;
    if (live) begin
      credit.valid = returning;
      credit.vc = VcWidth'(credit_vc);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !live) begin
      buffered_q <= '0;
      lane_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        buffered_q[v] <= buffered_q[v] + ((drawing && drawn_vc == 1'(v)) ? small_t'(draw_length) : '0)
            - small_t'(serving && serve_vc == 1'(v));
        lane_q[v] <= lane_q[v] + small_t'(serving && serve_vc == 1'(v))
            - small_t'(returning && credit_vc == 1'(v));
      end
    end
  end

  // Pool flits and class use of the buffer. Both VCs are request VCs, so one class cap applies.
  logic [Width:0] pool_used;
  logic [Width:0] buffered_total;
  logic [CountWidth-1:0] pool_size;

  always_comb begin
    pool_used = '0;
    buffered_total = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (buffered_q[v] > small_t'(Reserve))
        pool_used = pool_used + (Width + 1)'(buffered_q[v] - Reserve);
      buffered_total = buffered_total + (Width + 1)'(buffered_q[v]);
    end
    pool_size = depth_q - CountWidth'(Reserve * NumVcs);
  end

  // The sender keeps the link rule: a head only on a ready VC, one per cycle, of 1 to 3 flits,
  // with the configuration inside the range the harness counts in
  always_comb begin
    assume (state inside {LinkDown, LinkFlush, LinkUp});
    assume (draw != 2'b11);
    if (draw != '0) assume (draw_length != 2'd0);
    assume ((draw & ~ready) == '0);
    assume (depth_q >= CountWidth'(MinDepth) && depth_q <= CountWidth'(MaxDepth));
    assume (cap_q[0] <= pool_size + CountWidth'(1));
    assume (cap_q[1] <= pool_size + CountWidth'(1));
  end

  // Conservation, count bounds and the receiver rule
  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < NumVcs; v++) begin
        assert (used[v] == CountWidth'(buffered_q[v]) + CountWidth'(lane_q[v]));
        assert (used[v] <= depth_q);
      end
      assert (CountWidth'(buffered_total) <= depth_q);
      assert (CountWidth'(pool_used) <= pool_size);
      assert (CountWidth'(pool_used) <= cap_q[0]);
    end
  end

endmodule
