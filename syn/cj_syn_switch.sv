// Timing slice of cj_router: both allocators between one row of real input ports and one real
// output (crossbar column, credit manager, link guard and output port), with the clock gates of
// the router. The row's bank-avoid flags start at the receive pins, so the path from the pins
// through the switch grant back into the input ports is timed whole. Every other input and
// output of the allocators is a flop, which is what drives or samples it in the router.
module cj_syn_switch #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned FirstPort = 8,
    parameter int unsigned Output = 8,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned RowPorts = Cfg.subswitch,
    localparam int unsigned NumRows = NumPorts / RowPorts,
    localparam int unsigned CountWidth = cj_pkg::CountWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input cj_pkg::router_cfg_t cfg_i,
    input logic [RowPorts-1:0] link_up_i,
    input cj_pkg::flit_t [RowPorts-1:0] rx_flit_i,
    output cj_pkg::credit_t [RowPorts-1:0] rx_credit_o,
    output logic [RowPorts-1:0] drop_o,
    output logic [RowPorts-1:0] conflict_o,
    output logic [RowPorts-1:0] empty_o,
    output logic [RowPorts-1:0] progressive_o,
    input cj_pkg::ugal_table_t reeval_i,
    input logic [NumPorts-1:0] port_down_i,
    input cj_pkg::vc_cand_t [NumPorts-1:0][NumVcs-1:0] cand_i,
    input cj_pkg::vc_cand_t [NumPorts-1:0][NumVcs-1:0] next_i,
    input cj_pkg::vc_cand_t [NumPorts-1:0][NumVcs-1:0][1:0] va_cand_i,
    input cj_pkg::send_t [NumPorts-1:0] send_i,
    input logic [NumPorts-1:0] avoid_valid_i,
    input logic [NumPorts-1:0] avoid_bank_i,
    input logic [NumPorts-1:0][NumPorts-1:0] rx_head_ports_i,
    input logic [NumPorts-1:0][NumVcs-1:0] ready_i,
    input logic [NumRows-1:0][NumPorts-1:0] col_free_i,
    input cj_pkg::flit_t [NumPorts-1:0] row_flit_i,
    input logic output_link_up_i,
    input cj_pkg::credit_t tx_credit_i,
    input logic tx_sleep_ack_i,
    output cj_pkg::flit_t tx_flit_o,
    output logic tx_sleep_req_o,
    output cj_pkg::in_grant_t [NumPorts-1:0] va_grant_o,
    output cj_pkg::in_grant_t [NumPorts-1:0] sa_grant_o,
    output cj_pkg::xbar_grant_t [NumRows-1:0][NumPorts-1:0] xbar_grant_o,
    output logic [NumPorts-1:0][NumVcs-1:0] draw_o
);

  import cj_pkg::*;

  localparam int unsigned Row = FirstPort / RowPorts;

  // Flops standing in for the rest of the router
  logic        [StampWidth-1:0]                    time_q;
  ugal_table_t                                     reeval_q;
  logic        [  NumPorts-1:0]                    port_down_q;
  vc_cand_t    [  NumPorts-1:0][  NumVcs-1:0]      cand_q;
  vc_cand_t    [  NumPorts-1:0][  NumVcs-1:0]      next_q;
  vc_cand_t    [  NumPorts-1:0][  NumVcs-1:0][1:0] va_cand_q;
  send_t       [  NumPorts-1:0]                    send_q;
  logic        [  NumPorts-1:0]                    avoid_valid_q;
  logic        [  NumPorts-1:0]                    avoid_bank_q;
  logic        [  NumPorts-1:0][NumPorts-1:0]      rx_head_ports_q;
  logic        [  NumPorts-1:0][  NumVcs-1:0]      ready_q;
  logic        [   NumRows-1:0][NumPorts-1:0]      col_free_q;
  flit_t       [  NumPorts-1:0]                    row_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q          <= '0;
      reeval_q        <= '0;
      port_down_q     <= '0;
      cand_q          <= '0;
      next_q          <= '0;
      va_cand_q       <= '0;
      send_q          <= '0;
      avoid_valid_q   <= '0;
      avoid_bank_q    <= '0;
      rx_head_ports_q <= '0;
      ready_q         <= '0;
      col_free_q      <= '0;
      row_flit_q      <= '0;
    end else begin
      time_q          <= time_q + 1'b1;
      reeval_q        <= reeval_i;
      port_down_q     <= port_down_i;
      cand_q          <= cand_i;
      next_q          <= next_i;
      va_cand_q       <= va_cand_i;
      send_q          <= send_i;
      avoid_valid_q   <= avoid_valid_i;
      avoid_bank_q    <= avoid_bank_i;
      rx_head_ports_q <= rx_head_ports_i;
      ready_q         <= ready_i;
      col_free_q      <= col_free_i;
      row_flit_q      <= row_flit_i;
    end
  end

  // Router signals, real for the row and the output, flops elsewhere
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0]      cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0]      sa_cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0]      next;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0]      sa_next;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0][1:0] va_cand;
  in_grant_t   [NumPorts-1:0]                    va_refuse;
  send_t       [NumPorts-1:0]                    send;
  logic        [NumPorts-1:0]                    avoid_valid;
  logic        [NumPorts-1:0]                    avoid_bank;
  logic        [NumPorts-1:0][NumPorts-1:0]      rx_head_ports;
  logic        [NumPorts-1:0][  NumVcs-1:0]      ready;
  logic        [ NumRows-1:0][NumPorts-1:0]      col_free;
  flit_t       [NumPorts-1:0]                    row_flit;
  in_grant_t   [NumPorts-1:0]                    va_offer;
  in_grant_t   [NumPorts-1:0]                    va_grant;
  in_grant_t   [NumPorts-1:0]                    sa_grant;
  xbar_grant_t [ NumRows-1:0][NumPorts-1:0]      xbar_grant;
  logic        [NumPorts-1:0][  NumVcs-1:0]      draw;
  logic        [NumPorts-1:0][         1:0]      draw_length;
  logic        [NumPorts-1:0]                    draw_valid;
  logic        [NumPorts-1:0]                    alloc_clk;
  logic        [NumPorts-1:0]                    va_active;
  logic        [NumPorts-1:0]                    sa_active;
  logic        [ NumRows-1:0]                    column_free;
  logic        [  NumVcs-1:0]                    output_ready;

  vc_cand_t    [RowPorts-1:0][  NumVcs-1:0]      port_cand;
  vc_cand_t    [RowPorts-1:0][  NumVcs-1:0]      port_next;
  logic        [RowPorts-1:0][NumPorts-1:0]      port_buffered;
  vc_cand_t    [RowPorts-1:0][  NumVcs-1:0][1:0] port_va_cand;
  send_t       [RowPorts-1:0]                    port_send;
  logic        [RowPorts-1:0]                    port_avoid_valid;
  logic        [RowPorts-1:0]                    port_avoid_bank;
  logic        [RowPorts-1:0][NumPorts-1:0]      port_head_ports;
  flit_t       [RowPorts-1:0]                    port_flit;
  logic        [RowPorts-1:0]                    input_active;

  always_comb begin
    cand          = cand_q;
    next          = next_q;
    va_cand       = va_cand_q;
    send          = send_q;
    avoid_valid   = avoid_valid_q;
    avoid_bank    = avoid_bank_q;
    rx_head_ports = rx_head_ports_q;
    ready         = ready_q;
    col_free      = col_free_q;
    row_flit      = row_flit_q;
    for (int k = 0; k < RowPorts; k++) begin
      cand[FirstPort+k]          = port_cand[k];
      next[FirstPort+k]          = port_next[k];
      va_cand[FirstPort+k]       = port_va_cand[k];
      send[FirstPort+k]          = port_send[k];
      avoid_valid[FirstPort+k]   = port_avoid_valid[k];
      avoid_bank[FirstPort+k]    = port_avoid_bank[k];
      rx_head_ports[FirstPort+k] = port_head_ports[k];
      row_flit[FirstPort+k]      = port_flit[k];
    end
    ready[Output] = output_ready;
    for (int r = 0; r < NumRows; r++) begin
      col_free[r][Output] = column_free[r];
    end
  end

  // Input ports of the row
  for (genvar k = 0; k < RowPorts; k++) begin : g_input
    logic input_clk;

    cj_clock_gate u_input_gate (
        .clk_i    (clk_i),
        .en_i     ((rx_flit_i[k].valid && link_up_i[k]) || input_active[k] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (input_clk)
    );

    cj_input_port #(
        .Cfg      (Cfg),
        .PortIndex(FirstPort + k)
    ) u_input_port (
        .clk_i          (input_clk),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_i),
        .link_up_i      (link_up_i[k]),
        .port_down_i    (port_down_q),
        .time_i         (time_q),
        .rx_flit_i      (rx_flit_i[k]),
        .rx_credit_o    (rx_credit_o[k]),
        .cand_o         (port_cand[k]),
        .next_o         (port_next[k]),
        .va_cand_o      (port_va_cand[k]),
        .head_ports_o   (port_buffered[k]),
        .va_offer_i     (va_offer[FirstPort+k]),
        .va_refuse_i    (va_refuse[FirstPort+k]),
        .send_o         (port_send[k]),
        .avoid_valid_o  (port_avoid_valid[k]),
        .avoid_bank_o   (port_avoid_bank[k]),
        .va_grant_i     (va_grant[FirstPort+k]),
        .sa_grant_i     (sa_grant[FirstPort+k]),
        .xbar_flit_o    (port_flit[k]),
        .rx_head_ports_o(port_head_ports[k]),
        .drop_o         (drop_o[k]),
        .conflict_o     (conflict_o[k]),
        .empty_o        (empty_o[k]),
        .reeval_i       (reeval_q),
        .progressive_o  (progressive_o[k]),
        .active_o       (input_active[k])
    );
  end

  // Allocators
  for (genvar p = 0; p < NumPorts; p++) begin : g_alloc_gate
    cj_clock_gate u_alloc_gate (
        .clk_i    (clk_i),
        .en_i     (va_active[p] || sa_active[p] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (alloc_clk[p])
    );
  end

  cj_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (va_cand),
      .ready_i       (ready),
      .va_offer_o    (va_offer),
      .va_grant_o    (va_grant),
      .va_refuse_o   (va_refuse),
      .draw_o        (draw),
      .draw_length_o (draw_length),
      .draw_valid_o  (draw_valid),
      .slice_clk_i   (alloc_clk),
      .slice_active_o(va_active)
  );

  always_comb begin
    sa_cand = cand;
    sa_next = next;
    for (int i = 0; i < NumPorts; i++) begin
      if (va_grant[i].valid) begin
        if (!cand[i][va_grant[i].vc].allocated) begin
          sa_cand[i][va_grant[i].vc].allocated = 1'b1;
        end else begin
          sa_next[i][va_grant[i].vc].allocated = 1'b1;
        end
      end
    end
  end

  cj_switch_alloc #(
      .Cfg(Cfg)
  ) u_switch_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (sa_cand),
      .next_i        (sa_next),
      .send_i        (send),
      .avoid_valid_i (avoid_valid),
      .avoid_bank_i  (avoid_bank),
      .col_free_i    (col_free),
      .va_offer_i    (va_offer),
      .va_grant_i    (va_grant),
      .sa_grant_o    (sa_grant),
      .xbar_grant_o  (xbar_grant),
      .slice_clk_i   (alloc_clk),
      .slice_active_o(sa_active)
  );

  // The output, with its crossbar column
  flit_t                                                column_flit;
  flit_t                                                guard_flit;
  logic                                                 column_ready;
  logic                                                 port_ready;
  logic                                                 pending;
  logic                                                 committed;
  link_state_e                                          link_state;
  logic                                                 head_waiting;
  logic                                                 busy;
  logic                                                 column_active;
  logic                                                 guard_active;
  logic                                                 credit_active;
  logic                                                 port_active;
  logic                                                 column_clk;
  logic                                                 output_clk;
  cj_pkg::xbar_grant_t [   NumRows-1:0]                 column_grant;
  logic                [CountWidth-1:0]                 depth;
  logic                [           1:0][CountWidth-1:0] class_cap;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [    NumVcs-1:0][CountWidth-1:0] used;
  logic                                                 credit_idle;
  logic                                                 guard_drop;
  logic                [           1:0]                 port_events;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < NumRows; r++) begin : g_column
    assign column_grant[r] = xbar_grant[r][Output];
  end

  cj_clock_gate u_column_gate (
      .clk_i    (clk_i),
      .en_i     (column_active || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (column_clk)
  );

  cj_clock_gate u_output_gate (
      .clk_i    (clk_i),
      .en_i     (guard_active || credit_active || draw_valid[Output] || port_active || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (output_clk)
  );

  cj_xbar_output #(
      .Cfg(Cfg)
  ) u_xbar_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .grant_i     (column_grant),
      .row_flit_i  (row_flit),
      .col_free_o  (column_free),
      .out_flit_o  (column_flit),
      .out_ready_i (column_ready),
      .pending_o   (pending),
      .column_clk_i(column_clk),
      .active_o    (column_active)
  );

  cj_link_guard #(
      .Cfg(Cfg)
  ) u_link_guard (
      .clk_i       (output_clk),
      .rst_ni      (rst_ni),
      .link_up_i   (output_link_up_i),
      .draw_valid_i(draw_valid[Output]),
      .flit_i      (column_flit),
      .ready_o     (column_ready),
      .flit_o      (guard_flit),
      .port_ready_i(port_ready),
      .state_o     (link_state),
      .committed_o (committed),
      .drop_o      (guard_drop),
      .active_o    (guard_active)
  );

  assign depth     = CountWidth'(Cfg.shallow_depth);
  assign class_cap = cfg_i.class_cap_local;

  cj_credit_mgr #(
      .Cfg(Cfg)
  ) u_credit_mgr (
      .clk_i        (output_clk),
      .rst_ni       (rst_ni),
      .state_i      (link_state),
      .depth_i      (depth),
      .class_cap_i  (class_cap),
      .draw_i       (draw[Output]),
      .draw_length_i(draw_length[Output]),
      .credit_i     (tx_credit_i),
      .ready_o      (output_ready),
      .used_o       (used),
      .idle_o       (credit_idle),
      .active_o     (credit_active)
  );

  always_comb begin
    head_waiting = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      head_waiting = head_waiting | rx_head_ports[i][Output];
    end
    for (int k = 0; k < RowPorts; k++) begin
      head_waiting = head_waiting | port_buffered[k][Output];
    end
  end

  assign busy = committed || pending || head_waiting;

  cj_output_port #(
      .Cfg(Cfg)
  ) u_output_port (
      .clk_i        (output_clk),
      .timer_clk_i  (clk_i),
      .rst_ni       (rst_ni),
      .idle_time_i  (cfg_i.idle_time),
      .time_i       (time_q),
      .flit_i       (guard_flit),
      .ready_o      (port_ready),
      .tx_flit_o    (tx_flit_o),
      .busy_i       (busy),
      .sleep_req_o  (tx_sleep_req_o),
      .sleep_ack_i  (tx_sleep_ack_i),
      .link_up_i    (output_link_up_i),
      .flit_event_o (port_events[0]),
      .sleep_event_o(port_events[1]),
      .active_o     (port_active)
  );

  // Everything else the allocators drive ends in a flop, as in the router
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      va_grant_o   <= '0;
      sa_grant_o   <= '0;
      xbar_grant_o <= '0;
      draw_o       <= '0;
    end else begin
      va_grant_o   <= va_grant;
      sa_grant_o   <= sa_grant;
      xbar_grant_o <= xbar_grant;
      draw_o       <= draw;
    end
  end

endmodule
