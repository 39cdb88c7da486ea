// Output side of one link across a restart.
// While link-up is low every packet committed to this output is discarded at the crossbar drain,
// the rest of one already on the link included, and after link-up rises we keep discarding until
// no packet committed before is left. Only then do the credit counts go live again, so nothing
// that was drawn against the old far-end buffer reaches the new one.
module cj_link_guard #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                link_up_i,
    input  logic                draw_valid_i,
    input  cj_pkg::flit_t       flit_i,
    output logic                ready_o,
    output cj_pkg::flit_t       flit_o,
    input  logic                port_ready_i,
    output cj_pkg::link_state_e state_o,
    output logic                committed_o,
    output logic                drop_o,
    output logic                active_o
);

  import cj_pkg::*;

  // Packets allocated but not yet in a column buffer, at most one per input VC, plus packets
  // in the column buffers and the switch pipeline
  localparam int unsigned MaxCommitted = Cfg.num_ports * Cfg.num_vcs
      + (Cfg.num_ports / Cfg.subswitch) * Cfg.column_depth + 8;
  localparam int unsigned CommitWidth = $clog2(MaxCommitted + 1);

  link_state_e                   state_q;
  link_state_e                   state_d;
  logic        [CommitWidth-1:0] committed_q;
  logic                          open_q;
  logic                          discard;
  logic                          hold;
  logic                          drain;
  logic                          tail_out;
  logic                          sent_q;
  logic                          sent_lost;
  logic                          counted_q;
  logic                          state_moves;

  // Drain side. In the cycle the pin falls the state still shows the link up, and the flit
  // waits at the drain so that it is discarded in the next cycle.
  assign discard = flit_i.valid && state_q != LinkUp;
  assign hold = !link_up_i && state_q == LinkUp;
  assign ready_o = discard || (port_ready_i && !hold);
  assign drain = flit_i.valid && ready_o;
  assign tail_out = drain && flit_i.tail;

  always_comb begin
    flit_o = flit_i;
    if (discard || hold) begin
      flit_o.valid = 1'b0;
    end
  end

  // A flit handed to the output port in the last cycle before the pin falls is still in its
  // transmit register when the pin is low, and the port never sends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (sent_q || flit_o.valid) begin
      sent_q <= flit_o.valid && port_ready_i;
    end
  end

  assign sent_lost = sent_q && !link_up_i;

  // Each packet that loses a flit counts once, at its first lost flit. That is the flit in the
  // transmit register, or else the first one discarded at the drain. Both never happen in one
  // cycle, because the drain holds while the transmit register loses its flit.
  assign drop_o = sent_lost || (drain && discard && !counted_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
    end else if (sent_lost) begin
      counted_q <= open_q;
    end else if (drain) begin
      counted_q <= !flit_i.tail && (counted_q || discard);
    end
  end

  // A packet is open at the drain from its head to its tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (drain) begin
      open_q <= !flit_i.tail;
    end
  end

  // Committed packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (draw_valid_i != tail_out) begin
      committed_q <= draw_valid_i ? committed_q + 1'b1 : committed_q - 1'b1;
    end
  end

  assign committed_o = committed_q != '0;

  // Link state. A draw in this cycle is a packet committed while the link was down, so it
  // keeps the flush going as well.
  always_comb begin
    if (!link_up_i) begin
      state_d = LinkDown;
    end else if (state_q == LinkUp) begin
      state_d = LinkUp;
    end else if (committed_q == '0 && !draw_valid_i) begin
      state_d = LinkUp;
    end else begin
      state_d = LinkFlush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LinkDown;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  // Clock enable. The state change is taken as if nothing were drawn, so the draw, which comes
  // late from the VC allocator, only enters the last OR.
  assign state_moves = link_up_i ? state_q == LinkDown || (state_q == LinkFlush && committed_q == '0)
                                 : state_q != LinkDown;
  assign active_o = draw_valid_i || drain || sent_q || state_moves;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Packet framing at the drain
  a_no_headless_flit :
  assert property (flit_i.valid && !flit_i.head |-> open_q);
  a_no_head_inside_packet :
  assert property (flit_i.valid && flit_i.head |-> !open_q);

  // One lost packet a cycle at most
  a_lost_alone :
  assert property (sent_lost |-> !drain);
  a_nothing_out_while_down :
  assert property (!link_up_i |-> !flit_o.valid);
  a_drain_committed :
  assert property (tail_out |-> committed_q != '0 || draw_valid_i);
  a_count_in_range :
  assert property (32'(committed_q) <= MaxCommitted);

  // The link goes live only with nothing left to discard
  a_up_when_clear :
  assert property (state_q != LinkUp && state_d == LinkUp |-> committed_q == '0 && !open_q);
  a_state_legal :
  assert property (state_q inside {LinkDown, LinkFlush, LinkUp});
`endif

endmodule
