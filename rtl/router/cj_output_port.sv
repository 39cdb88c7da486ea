// Transmit register, head age update and the idle timer of one output.
// The idle timer keeps the time base value at which the port last became idle, so it holds still
// while the port sleeps. Whether the timer expires is decided one cycle ahead into a flag on the
// free-running clock, which keeps the time base out of the clock-gate enable. Sleep request falls
// as soon as the port is busy, and while the link is up the crossbar is drained only with request
// and acknowledge low.
module cj_output_port #(
    // verilator lint_off UNUSEDPARAM
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,  // kept so every router unit takes the same parameter
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned StampWidth = cj_pkg::StampWidth,
    localparam int unsigned IdleWidth = 16
) (
    input  logic                           clk_i,
    input  logic                           timer_clk_i,
    input  logic                           rst_ni,
    input  logic          [ IdleWidth-1:0] idle_time_i,
    input  logic          [StampWidth-1:0] time_i,
    input  cj_pkg::flit_t                  flit_i,
    output logic                           ready_o,
    output cj_pkg::flit_t                  tx_flit_o,
    input  logic                           busy_i,
    output logic                           sleep_req_o,
    input  logic                           sleep_ack_i,
    input  logic                           link_up_i,
    output logic                           flit_event_o,
    output logic                           sleep_event_o,
    output logic                           active_o
);

  import cj_pkg::*;

  logic                   tx_valid_q;
  flit_t                  tx_flit_q;
  flit_t                  out_flit;
  head_t                  head;
  logic                   take;
  logic                   send;
  logic                   busy;
  logic                   idle_off;
  logic                   hold_awake;
  logic                   timer_clear;
  logic                   armed_d;
  logic                   armed_q;
  logic  [StampWidth-1:0] idle_start_q;
  logic  [StampWidth-1:0] idle_elapsed;
  logic  [  StampWidth:0] idle_cycles;
  logic  [ IdleWidth-1:0] idle_seen_q;
  logic                   idle_changed;
  logic                   expired_now;
  logic                   expired_next;
  logic                   expired_q;
  logic                   expired;
  logic                   rise;
  logic                   gate_hold;
  logic                   gate_clear;
  logic                   sleep_req_q;
  logic                   sleep_req_d;
  logic                   sleep_ack_q;

  // Drain and send
  assign ready_o = !link_up_i || (!sleep_req_q && !sleep_ack_i);
  assign take    = flit_i.valid && ready_o;
  assign send    = take && link_up_i;

  // Age on heads
  always_comb begin
    head     = head_t'(flit_i.data);
    out_flit = flit_i;
    if (flit_i.head) begin
      head.age      = aged(head.age, time_i, head.stamp);
      head.stamp    = '0;
      out_flit.data = FlitWidth'(head);
    end
  end

  // Transmit register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
    end else if (send || tx_valid_q) begin
      tx_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      tx_flit_q <= out_flit;
    end
  end

  // A flit loaded in the last cycle before link-up falls is not sent, because nothing may leave
  // while the link is down
  always_comb begin
    tx_flit_o       = tx_flit_q;
    tx_flit_o.valid = tx_valid_q && link_up_i;
  end

  assign flit_event_o = tx_flit_o.valid;

  // Idle timer. A flit on flit_i belongs to a committed packet, which busy_i covers, so the flit
  // itself stays out of the timer and the clock enable.
  assign busy = busy_i || tx_valid_q;
  assign idle_off = idle_time_i == '0;
  assign hold_awake = busy || !link_up_i || idle_off;
  assign timer_clear = hold_awake || sleep_req_q || sleep_ack_i;
  assign idle_elapsed = armed_q ? time_i - idle_start_q : '0;

  // Expiry in this cycle, and in the next one if the port stays idle
  assign idle_cycles = {1'b0, idle_elapsed} + 1'b1;
  assign expired_now = idle_cycles >= (StampWidth + 1)'(idle_time_i);
  assign expired_next = timer_clear ? idle_time_i <= IdleWidth'(1)
                                    : idle_cycles + 1'b1 >= (StampWidth + 1)'(idle_time_i);

  // The flag runs on the free clock, because the gate stays closed while the timer waits. It
  // was decided with last cycle's IDLE_TIME, so in the cycle after a write the live compare
  // decides instead.
  always_ff @(posedge timer_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= 1'b0;
    end else if (expired_q != expired_next) begin
      expired_q <= expired_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= '0;
    end else if (idle_changed) begin
      idle_seen_q <= idle_time_i;
    end
  end

  assign idle_changed = idle_time_i != idle_seen_q;
  assign expired      = idle_changed ? expired_now : expired_q;
  assign rise         = !timer_clear && expired;

  // The timer disarms in the same cycle as the request rises, so raising it costs one clock edge
  assign armed_d      = !timer_clear && !rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (armed_q != armed_d) begin
      armed_q <= armed_d;
    end
  end

  // The start is also taken in a cycle where the request rises at once, which keeps the compare
  // off the load enable and is harmless, because the timer stays disarmed
  always_ff @(posedge clk_i) begin
    if (!armed_q && !timer_clear) begin
      idle_start_q <= time_i;
    end
  end

  // Sleep handshake
  assign sleep_req_d = (sleep_req_q && !hold_awake) || rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_req_q <= 1'b0;
      sleep_ack_q <= 1'b0;
    end else begin
      sleep_req_q <= sleep_req_d;
      sleep_ack_q <= sleep_ack_i;
    end
  end

  // The sleep event is decoded in the cycle of the change rather than registered, because a
  // registered pulse needs one more clock edge to clear, which would open the gate in a
  // cycle with no event once the link sleeps.
  assign sleep_req_o = sleep_req_q;
  assign sleep_event_o = sleep_ack_i && !sleep_ack_q && link_up_i;

  // Clock enable, low once the port sleeps or waits with its timer armed. We form it from the
  // registered expiry flag and the registered copy of IDLE_TIME, which are exact except in the
  // cycle after a write, and open the gate in that cycle.
  assign gate_hold = busy || !link_up_i || idle_seen_q == '0;
  assign gate_clear = gate_hold || sleep_req_q || sleep_ack_i;
  assign active_o   = send || tx_valid_q || idle_changed || armed_q == gate_clear
      || (!gate_clear && expired_q) || (sleep_req_q && gate_hold) || sleep_ack_i != sleep_ack_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshake and head checks
  a_send_when_awake :
  assert property (send |-> !sleep_req_q && !sleep_ack_i);
  a_busy_cancels_sleep :
  assert property (busy_i |=> !sleep_req_o);
  a_flit_means_busy :
  assert property (flit_i.valid |-> busy_i);
  a_quiet_while_down :
  assert property (!link_up_i |=> !tx_flit_o.valid);
  a_stamp_cleared :
  assert property (tx_flit_o.valid && tx_flit_o.head |-> tx_flit_o.data[HeadUsedWidth-1-:StampWidth] == '0);

  // A port that holds its sleep request with nothing to send keeps its gate closed, whether the
  // link sleeps or never acknowledges. An IDLE_TIME write opens it once.
  a_asleep_unclocked :
  assert property (link_up_i && sleep_req_q && sleep_req_d && sleep_ack_i == sleep_ack_q && !idle_changed
      |-> !active_o);

  // Expiry flag against the live compare, and the gate open for every register change, both
  // sampled on the free clock
  a_expiry_flag :
  assert property (@(posedge timer_clk_i) !timer_clear && !idle_changed |-> expired_q == expired_now);
  a_gate_open_on_change :
  assert property (@(posedge timer_clk_i) send || tx_valid_q || armed_d != armed_q || (!armed_q && !timer_clear)
      || sleep_req_d != sleep_req_q || sleep_ack_i != sleep_ack_q || idle_changed |-> active_o);
`endif

endmodule
