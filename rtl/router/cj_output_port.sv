// Transmit register, head age update and the idle timer of one output.
// The idle timer keeps the time base value at which the port last became idle
// and compares the difference with the programmed idle time, so it holds still
// while the port sleeps. Sleep request falls as soon as the port is busy. While
// the link is up, the crossbar is drained only with request and acknowledge low.
module cj_output_port #(
    // verilator lint_off UNUSEDPARAM
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,  // kept so every router unit takes the same parameter
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned StampWidth = cj_pkg::StampWidth,
    localparam int unsigned IdleWidth = 16
) (
    input  logic                           clk_i,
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
    output logic                           wake_event_o,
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
  logic                   timer_clear;
  logic                   armed_d;
  logic                   armed_q;
  logic  [StampWidth-1:0] idle_start_q;
  logic  [StampWidth-1:0] idle_elapsed;
  logic                   expired;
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

  // Idle timer
  assign busy         = busy_i || flit_i.valid || tx_valid_q;
  assign timer_clear  = busy || !link_up_i || idle_time_i == '0 || sleep_req_q || sleep_ack_i;
  assign idle_elapsed = armed_q ? time_i - idle_start_q : '0;
  assign expired      = {1'b0, idle_elapsed} + 1'b1 >= (StampWidth + 1)'(idle_time_i);

  // The timer disarms in the same cycle as the request rises, so raising it costs one clock edge
  assign armed_d      = !timer_clear && !(sleep_req_d && !sleep_req_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (armed_q != armed_d) begin
      armed_q <= armed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!armed_q && armed_d) begin
      idle_start_q <= time_i;
    end
  end

  // Sleep handshake
  always_comb begin
    sleep_req_d = sleep_req_q;
    if (busy || !link_up_i || idle_time_i == '0) begin
      sleep_req_d = 1'b0;
    end else if (!sleep_req_q && !sleep_ack_i && expired) begin
      sleep_req_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_req_q <= 1'b0;
      sleep_ack_q <= 1'b0;
    end else begin
      sleep_req_q <= sleep_req_d;
      sleep_ack_q <= sleep_ack_i;
    end
  end

  // The events are decoded in the cycle of the change rather than registered, because a
  // registered pulse needs one more clock edge to clear, which would open the gate in a
  // cycle with no event once the link sleeps.
  assign sleep_req_o = sleep_req_q;
  assign wake_event_o = sleep_req_q && !sleep_req_d && sleep_ack_i;
  assign sleep_event_o = sleep_ack_i && !sleep_ack_q && link_up_i;

  // Clock enable, low once the port sleeps or waits with its timer armed
  assign active_o = send || tx_valid_q || (armed_q != armed_d) || (sleep_req_d != sleep_req_q)
      || (sleep_ack_i != sleep_ack_q);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshake and head checks
  a_send_when_awake :
  assert property (send |-> !sleep_req_q && !sleep_ack_i);
  a_busy_cancels_sleep :
  assert property (busy_i |=> !sleep_req_o);
  a_quiet_while_down :
  assert property (!link_up_i |=> !tx_flit_o.valid);
  a_stamp_cleared :
  assert property (tx_flit_o.valid && tx_flit_o.head |-> tx_flit_o.data[HeadUsedWidth-1-:StampWidth] == '0);

  // A port that holds its sleep request with nothing to send keeps its gate closed, whether the
  // link sleeps or never acknowledges
  a_asleep_unclocked :
  assert property (link_up_i && sleep_req_q && sleep_req_d && sleep_ack_i == sleep_ack_q |-> !active_o);
`endif

endmodule
