// Whole-packet discard toward an output across a link restart.
// Flits granted while the link is down hold no counted credit, and a packet cut
// by the link going down must not continue on the restarted link. We track each
// output VC twice, at the credit draw and at the crossbar drain, and both views
// agree on which packets are cut, because the crossbar drains in grant order.
module cj_link_guard #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       link_up_i,
    input  logic          [NumVcs-1:0] draw_i,
    input  logic          [NumVcs-1:0] draw_head_i,
    input  logic          [NumVcs-1:0] draw_tail_i,
    output logic          [NumVcs-1:0] draw_o,
    input  cj_pkg::flit_t              flit_i,
    output logic                       ready_o,
    output cj_pkg::flit_t              flit_o,
    input  logic                       port_ready_i,
    output logic                       active_o
);

  import cj_pkg::*;

  localparam int unsigned InFlight = (Cfg.num_ports / Cfg.subswitch) * Cfg.column_depth;
  localparam int unsigned FlightWidth = $clog2(InFlight + 1);

  logic [FlightWidth-1:0] in_xbar_q;
  logic [FlightWidth-1:0] in_xbar_d;
  logic [FlightWidth-1:0] stale_q;
  logic [     NumVcs-1:0] draw_open_q;
  logic [     NumVcs-1:0] doomed_q;
  logic [     NumVcs-1:0] drain_open_q;
  logic [     NumVcs-1:0] dropping_q;
  logic [     NumVcs-1:0] drain_open_d;
  logic [     NumVcs-1:0] dropping_d;
  logic                   discard;
  logic                   drain;
  logic                   dropped;

  // Drain side
  assign discard = flit_i.valid && (stale_q != '0 || dropping_q[flit_i.vc]);
  assign ready_o = port_ready_i || discard;
  assign drain   = flit_i.valid && ready_o;
  assign dropped = discard || !link_up_i;

  always_comb begin
    flit_o = flit_i;
    if (discard) begin
      flit_o.valid = 1'b0;
    end
  end

  // Flits in the crossbar, and those left from the link-down period
  always_comb begin
    in_xbar_d = in_xbar_q - FlightWidth'(drain);
    for (int v = 0; v < NumVcs; v++) begin
      in_xbar_d = in_xbar_d + FlightWidth'(draw_i[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_xbar_q <= '0;
      stale_q   <= '0;
    end else begin
      if (drain || draw_i != '0) begin
        in_xbar_q <= in_xbar_d;
      end
      if (!link_up_i) begin
        stale_q <= in_xbar_d;
      end else if (drain && stale_q != '0) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // Packet state per output VC at the drain
  always_comb begin
    drain_open_d = drain_open_q;
    dropping_d   = dropping_q;
    if (drain) begin
      if (flit_i.tail) begin
        drain_open_d[flit_i.vc] = 1'b0;
        dropping_d[flit_i.vc]   = 1'b0;
      end else if (flit_i.head) begin
        drain_open_d[flit_i.vc] = 1'b1;
        dropping_d[flit_i.vc]   = dropped;
      end
    end
    if (!link_up_i) begin
      dropping_d = dropping_d | drain_open_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_open_q <= '0;
      dropping_q   <= '0;
    end else if (drain || !link_up_i) begin
      drain_open_q <= drain_open_d;
      dropping_q   <= dropping_d;
    end
  end

  // Packet state per output VC at the credit draw
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_open_q <= '0;
      doomed_q    <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (draw_i[v] && draw_tail_i[v]) begin
          draw_open_q[v] <= 1'b0;
          doomed_q[v]    <= 1'b0;
        end else if (draw_i[v] && draw_head_i[v]) begin
          draw_open_q[v] <= 1'b1;
          doomed_q[v]    <= !link_up_i;
        end else if (!link_up_i && draw_open_q[v]) begin
          doomed_q[v] <= 1'b1;
        end
      end
    end
  end

  // Flits of a cut packet never reach the link, so they take no credit
  assign draw_o = draw_i & ~doomed_q;

  // Clock enable. While the link is down the counts settle in a cycle unless flits drain.
  assign active_o = drain || (draw_i != '0) || (!link_up_i && (stale_q != in_xbar_d
      || (drain_open_q & ~dropping_q) != '0 || (draw_open_q & ~doomed_q) != '0));

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Packet and count invariants
  a_no_headless_flit :
  assert property (drain && !flit_i.head |-> drain_open_q[flit_i.vc]);
  a_count_in_range :
  assert property (32'(in_xbar_q) <= InFlight && stale_q <= in_xbar_q);
  a_drain_counted :
  assert property (drain |-> in_xbar_q != '0);
`endif

endmodule
