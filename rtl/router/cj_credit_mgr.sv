// Credit counts of one output port against the downstream shared buffer.
// A VC with nothing outstanding owns one reserved slot, and beyond that it
// draws from the pool of depth - NumVcs slots, limited per class by its cap.
// We share pool slots out by a prefix count over the VCs that need one, from a
// rotating start, so all VCs flagged in can_send_o can draw in one cycle. With
// CheckAhead set the flags are read a cycle before the draw, so every VC flagged
// in the previous cycle is counted as drawing in this one.
module cj_credit_mgr #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter bit CheckAhead = 1'b0,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned CountWidth = cj_pkg::CountWidth
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             link_up_i,
    input  logic            [CountWidth-1:0]                 depth_i,
    input  logic            [           1:0][CountWidth-1:0] class_cap_i,
    input  logic            [    NumVcs-1:0]                 draw_i,
    input  cj_pkg::credit_t                                  credit_i,
    output logic            [    NumVcs-1:0]                 can_send_o,
    output logic            [    NumVcs-1:0][CountWidth-1:0] used_o,
    output logic                                             idle_o,
    output logic                                             active_o
);

  import cj_pkg::*;

  localparam int unsigned VcIndexWidth = (NumVcs > 1) ? $clog2(NumVcs) : 1;
  localparam int unsigned RankCountWidth = $clog2(NumVcs + 1);

  logic [      NumVcs-1:0][    CountWidth-1:0] used_q;
  logic [             1:0][    CountWidth-1:0] pool_used_q;
  logic [VcIndexWidth-1:0]                     start_q;
  logic [      NumVcs-1:0]                     vc_class;
  logic [      NumVcs-1:0]                     credit_hit;
  logic [      NumVcs-1:0]                     want_pool;
  logic [      NumVcs-1:0]                     in_flight;
  logic [             1:0][RankCountWidth-1:0] flight_pool;
  logic [      NumVcs-1:0]                     pool_ok;
  logic [  CountWidth-1:0]                     pool_free;
  logic [             1:0][    CountWidth-1:0] class_free;
  logic [      NumVcs-1:0][RankCountWidth-1:0] ahead_total;
  logic [      NumVcs-1:0][RankCountWidth-1:0] ahead_class;
  logic [             1:0][RankCountWidth-1:0] pool_take;
  logic [             1:0][RankCountWidth-1:0] pool_give;
  logic                                        contention;
  logic                                        change;

  for (genvar v = 0; v < NumVcs; v++) begin : g_class
    assign vc_class[v] = class_of_vc(VcWidth'(v));
  end

  // Draws in flight
  if (CheckAhead) begin : g_ahead
    logic [NumVcs-1:0] can_send_q;

    // Reset to all ones, the value it settles to when every credit is home, so an idle
    // port keeps its clock gate closed.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        can_send_q <= '1;
      end else begin
        can_send_q <= can_send_o;
      end
    end

    assign in_flight = can_send_q;
  end else begin : g_now
    assign in_flight = '0;
  end

  // Pool room, less the slots of draws in flight
  always_comb begin
    logic [CountWidth-1:0] pool_size;
    logic [CountWidth-1:0] pool_used;
    logic [1:0][CountWidth-1:0] class_used;
    flight_pool = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (in_flight[v] && used_q[v] != '0) begin
        flight_pool[vc_class[v]] = flight_pool[vc_class[v]] + 1'b1;
      end
    end
    for (int c = 0; c < 2; c++) begin
      class_used[c] = pool_used_q[c] + CountWidth'(flight_pool[c]);
      class_free[c] = (class_cap_i[c] > class_used[c]) ? class_cap_i[c] - class_used[c] : '0;
    end
    pool_size = depth_i - CountWidth'(NumVcs);
    pool_used = class_used[0] + class_used[1];
    pool_free = (pool_size > pool_used) ? pool_size - pool_used : '0;
  end

  // Rotating prefix count over VCs that need a pool slot
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      want_pool[v] = link_up_i && (used_q[v] != '0 || in_flight[v]);
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      ahead_total[v] = '0;
      ahead_class[v] = '0;
      for (int w = 0; w < NumVcs; w++) begin
        logic w_first;
        // w is ahead of v when it comes earlier in the order that starts at start_q
        w_first = (w >= 32'(start_q)) ? (v < 32'(start_q) || w < v) : (v < 32'(start_q) && w < v);
        if (w != v && want_pool[w] && w_first) begin
          ahead_total[v] = ahead_total[v] + 1'b1;
          if (vc_class[w] == vc_class[v]) begin
            ahead_class[v] = ahead_class[v] + 1'b1;
          end
        end
      end
      pool_ok[v] = CountWidth'(ahead_total[v]) < pool_free
          && CountWidth'(ahead_class[v]) < class_free[vc_class[v]];
    end
  end

  assign can_send_o = ~want_pool | pool_ok;
  assign contention = |(want_pool & ~pool_ok);

  // Count changes
  always_comb begin
    pool_take = '0;
    pool_give = '0;
    for (int v = 0; v < NumVcs; v++) begin
      credit_hit[v] = link_up_i && credit_i.valid && 32'(credit_i.vc) == v;
      if (draw_i[v] && !credit_hit[v] && used_q[v] != '0) begin
        pool_take[vc_class[v]] = pool_take[vc_class[v]] + 1'b1;
      end
      if (credit_hit[v] && !draw_i[v] && used_q[v] > CountWidth'(1)) begin
        pool_give[vc_class[v]] = pool_give[vc_class[v]] + 1'b1;
      end
    end
  end

  assign change = link_up_i ? (|draw_i || |credit_hit) : (|used_q);

  // Counters, held at zero while the link is down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      pool_used_q <= '0;
    end else if (change) begin
      if (!link_up_i) begin
        used_q      <= '0;
        pool_used_q <= '0;
      end else begin
        for (int v = 0; v < NumVcs; v++) begin
          if (draw_i[v] && !credit_hit[v]) begin
            used_q[v] <= used_q[v] + 1'b1;
          end else if (credit_hit[v] && !draw_i[v]) begin
            used_q[v] <= used_q[v] - 1'b1;
          end
        end
        for (int c = 0; c < 2; c++) begin
          pool_used_q[c] <= pool_used_q[c] + CountWidth'(pool_take[c]) - CountWidth'(pool_give[c]);
        end
      end
    end
  end

  // Rotation moves only while VCs are turned away
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (contention) begin
      start_q <= (32'(start_q) == NumVcs - 1) ? '0 : start_q + 1'b1;
    end
  end

  assign used_o   = used_q;
  assign idle_o   = ~|used_q;

  // Without contention every flag is set, so the in-flight copy needs a clock edge only
  // until it has caught up with all ones.
  assign active_o = change || contention || (CheckAhead && in_flight != '1);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [1:0][CountWidth-1:0] pool_check;
  always_comb begin
    pool_check = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (used_q[v] != '0) begin
        pool_check[vc_class[v]] = pool_check[vc_class[v]] + used_q[v] - 1'b1;
      end
    end
  end

  a_draw_allowed :
  assert property (link_up_i |-> (draw_i & ~(CheckAhead ? in_flight : can_send_o)) == '0);
  a_credit_owed :
  assert property (link_up_i && credit_i.valid |-> 32'(credit_i.vc) < NumVcs && used_q[credit_i.vc] != '0);
  a_pool_tracks :
  assert property (pool_used_q == pool_check);
  a_pool_bound :
  assert property (pool_used_q[0] + pool_used_q[1] <= depth_i - CountWidth'(NumVcs));
  for (genvar c = 0; c < 2; c++) begin : g_check_class
    a_class_bound :
    assert property (pool_take[c] != '0 |=> pool_used_q[c] <= class_cap_i[c]);
  end
  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_used_bound :
    assert property (used_q[v] <= depth_i);
  end
  a_zero_while_down :
  assert property (!link_up_i |=> used_q == '0);
`endif

endmodule
