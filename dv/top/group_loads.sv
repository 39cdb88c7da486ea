// Load enables of the registers outside every clock gate, watched in the quiet window

// Top level
bind cj_dfr group_quiet_probe #(
    .Kind("register load")
) u_load_internal_up (
    .clk_i   (clk_i),
    .enable_i(!internal_up_q)
);

// Endpoint event flops and start-up flag
bind cj_endpoint group_quiet_probe #(
    .Kind("register load")
) u_load_events (
    .clk_i   (clk_i),
    .enable_i(events != events_q)
);

bind cj_endpoint group_quiet_probe #(
    .Kind("register load")
) u_load_started (
    .clk_i   (clk_i),
    .enable_i(!started_q)
);

// Event counters
bind cj_event_counter group_quiet_probe #(
    .Kind("register load")
) u_load_count (
    .clk_i   (clk_i),
    .enable_i(add_valid)
);

bind cj_event_counter group_quiet_probe #(
    .Kind("register load")
) u_load_stage (
    .clk_i   (clk_i),
    .enable_i(|events_i)
);

// Loopback stages
bind cj_loopback group_quiet_probe #(
    .Kind("register load")
) u_load_flit (
    .clk_i   (clk_i),
    .enable_i(flit_valid_q || tx_flit_i.valid)
);

bind cj_loopback group_quiet_probe #(
    .Kind("register load")
) u_load_credit (
    .clk_i   (clk_i),
    .enable_i(credit_valid_q || rx_credit_i.valid)
);

// Register block
bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_state (
    .clk_i   (clk_i),
    .enable_i(apb_req_i.psel || state_q != StateIdle)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_access (
    .clk_i   (clk_i),
    .enable_i(apb_req_i.psel && state_q == StateIdle)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_config (
    .clk_i   (clk_i),
    .enable_i(write_ok)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_write_ok (
    .clk_i   (clk_i),
    .enable_i(write_ok_load)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_pready (
    .clk_i   (clk_i),
    .enable_i(pready_load)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_response (
    .clk_i   (clk_i),
    .enable_i(state_q == StateAccess)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_int_status (
    .clk_i   (clk_i),
    .enable_i(int_status_load)
);

bind cj_regs group_quiet_probe #(
    .Kind("register load")
) u_load_irq (
    .clk_i   (clk_i),
    .enable_i(irq_load)
);

// Route drop flag of the counters
bind cj_regs_counters group_quiet_probe #(
    .Kind("register load")
) u_load_route_drop (
    .clk_i   (clk_i),
    .enable_i(route_drop_counted || |{ep_route_drop_i, route_drop_i})
);

// Congestion estimator, watched once the handshake levels have settled
bind cj_ugal group_quiet_probe #(
    .Kind    ("register load"),
    .Settling(1)
) u_load_estimate (
    .clk_i   (clk_i),
    .enable_i(estimate_load != '0)
);

bind cj_ugal group_quiet_probe #(
    .Kind    ("register load"),
    .Settling(1)
) u_load_estimate_loaded (
    .clk_i   (clk_i),
    .enable_i(estimate_loaded_q != '0 || estimate_load != '0)
);

bind cj_ugal group_quiet_probe #(
    .Kind    ("register load"),
    .Settling(1)
) u_load_broadcast (
    .clk_i   (clk_i),
    .enable_i(estimate_loaded_q != '0)
);

bind cj_ugal group_quiet_probe #(
    .Kind    ("register load"),
    .Settling(1)
) u_load_table (
    .clk_i   (clk_i),
    .enable_i(table_load)
);

// Sleep stamps and handshake copies of each port
`define GROUP_SLEEP_LOADS(port) \
  bind cj_regs_counters group_quiet_probe #( \
      .Kind("register load") \
  ) u_load_sleep_req_``port ( \
      .clk_i   (clk_i), \
      .enable_i(g_port_count[port].g_used.sleep_req_q != sleep_req_i[port]) \
  ); \
  bind cj_regs_counters group_quiet_probe #( \
      .Kind("register load") \
  ) u_load_sleep_ack_``port ( \
      .clk_i   (clk_i), \
      .enable_i(g_port_count[port].g_used.sleep_ack_q != sleep_ack_i[port]) \
  ); \
  bind cj_regs_counters group_quiet_probe #( \
      .Kind("register load") \
  ) u_load_sleep_start_``port ( \
      .clk_i   (clk_i), \
      .enable_i(g_port_count[port].g_used.sleep_start) \
  ); \
  bind cj_regs_counters group_quiet_probe #( \
      .Kind("register load") \
  ) u_load_sleep_end_``port ( \
      .clk_i   (clk_i), \
      .enable_i(g_port_count[port].g_used.sleep_end) \
  );

`GROUP_SLEEP_LOADS(0)
`GROUP_SLEEP_LOADS(1)
`GROUP_SLEEP_LOADS(2)
`GROUP_SLEEP_LOADS(3)
`GROUP_SLEEP_LOADS(4)
`GROUP_SLEEP_LOADS(5)
`GROUP_SLEEP_LOADS(6)
`GROUP_SLEEP_LOADS(7)
`GROUP_SLEEP_LOADS(8)
`GROUP_SLEEP_LOADS(9)
`GROUP_SLEEP_LOADS(10)
`GROUP_SLEEP_LOADS(11)
`GROUP_SLEEP_LOADS(12)
`GROUP_SLEEP_LOADS(13)
`GROUP_SLEEP_LOADS(14)
`GROUP_SLEEP_LOADS(15)
`GROUP_SLEEP_LOADS(16)
`GROUP_SLEEP_LOADS(17)
`GROUP_SLEEP_LOADS(18)
`GROUP_SLEEP_LOADS(19)
`GROUP_SLEEP_LOADS(20)
`GROUP_SLEEP_LOADS(21)
`GROUP_SLEEP_LOADS(22)
`GROUP_SLEEP_LOADS(23)
`GROUP_SLEEP_LOADS(24)
`GROUP_SLEEP_LOADS(25)
`GROUP_SLEEP_LOADS(26)
`GROUP_SLEEP_LOADS(27)
`GROUP_SLEEP_LOADS(28)
`GROUP_SLEEP_LOADS(29)
`GROUP_SLEEP_LOADS(30)
`GROUP_SLEEP_LOADS(31)

`undef GROUP_SLEEP_LOADS
