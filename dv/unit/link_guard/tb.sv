// Link guard unit testbench: link restarts against committed packets on their way to the link
module tb;
  import cj_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;

  logic clk;
  logic rst_n;
  logic link_up;
  logic draw_valid;
  flit_t drain_flit;
  logic drain_ready;
  flit_t port_flit;
  logic port_ready;
  link_state_e state;
  logic committed;
  logic drop;
  logic active;
  logic gated_clk;

  // Clock gate as in the router, so a missing enable shows up as a stale state
  cj_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (active || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  cj_link_guard #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (gated_clk),
      .rst_ni      (rst_n),
      .link_up_i   (link_up),
      .draw_valid_i(draw_valid),
      .flit_i      (drain_flit),
      .ready_o     (drain_ready),
      .flit_o      (port_flit),
      .port_ready_i(port_ready),
      .state_o     (state),
      .committed_o (committed),
      .drop_o      (drop),
      .active_o    (active)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A committed packet on its way through the crossbar. It belongs to the current up period
  // only if it was drawn while the link was up and the link has not fallen since.
  typedef struct {
    int     id;
    int     length;
    int     drained;
    longint ready_cycle[$];
    bit     current;
    bit     head_sent;
    bit     counted;
  } packet_t;

  packet_t     queue           [$];
  link_state_e model_state;
  int          model_committed;
  longint      cycle;
  int          errors;
  int          latency;
  int          down_max;
  int          next_id;
  int          packet_length;

  // The output port's transmit register: a flit handed over in the cycle before the pin falls
  // never leaves
  bit          model_sent;
  bit          model_sent_tail;

  // Outcome counts
  int          packets_sent;
  int          packets_dropped;
  int          packets_cut;
  int          flush_cycles;
  int          down_draws;
  int          falls;
  int          gated_cycles;
  int          sent_losses;

  task automatic error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // The drain offers the next flit of the oldest packet once it has reached its column
  task automatic drive_drain();
    drain_flit = '0;
    drain_flit.head = 1'($urandom);
    drain_flit.vc = VcWidth'($urandom);
    if (queue.size() != 0 && queue[0].ready_cycle.size() > queue[0].drained
        && queue[0].ready_cycle[queue[0].drained] <= cycle) begin
      drain_flit.valid = 1'b1;
      drain_flit.head = queue[0].drained == 0;
      drain_flit.tail = queue[0].drained == queue[0].length - 1;
      drain_flit.vc = VcWidth'(queue[0].id % 6);
      drain_flit.data = FlitWidth'({queue[0].id, queue[0].drained});
    end
  endtask

  task automatic check_and_advance(input bit new_link_up, input bit new_draw);
    bit discard;
    bit hold;
    bit take;
    bit sent_lost;
    int committed_start = model_committed;

    // Registered outputs
    if (state !== model_state)
      error($sformatf("state %s, expected %s", state.name(), model_state.name()));
    if (committed !== (model_committed != 0)) begin
      error($sformatf("committed=%b with %0d packets committed", committed, model_committed));
    end
    if (state == LinkFlush) flush_cycles++;
    if (!active) gated_cycles++;

    // This cycle's inputs
    link_up = new_link_up;
    draw_valid = new_draw;
    port_ready = 1'($urandom_range(0, 3) != 0);
    drive_drain();
    #1;

    // Drain: flits go on only while the link is up, everything else is discarded. In the cycle
    // the pin falls, before the state follows, the drain holds.
    discard = drain_flit.valid && model_state != LinkUp;
    hold = !link_up && model_state == LinkUp;
    if (drain_ready !== (discard || (port_ready && !hold))) error($sformatf("ready=%b", drain_ready));
    if (port_flit.valid !== (drain_flit.valid && !discard && !hold)) begin
      error($sformatf("flit valid=%b toward the port", port_flit.valid));
    end
    if (port_flit.valid && port_flit.data !== drain_flit.data) error("flit changed on its way");
    take = drain_flit.valid && (discard || (port_ready && !hold));

    // Every packet that loses a flit counts once, at the first one it loses: the flit left in the
    // transmit register as the pin falls, or the first one discarded
    sent_lost = model_sent && !link_up;
    if (sent_lost && take) error("a flit taken while the transmit register loses one");
    if (drop !== (sent_lost || (take && discard && !queue[0].counted))) error($sformatf("drop=%b", drop));
    if (sent_lost) begin
      packets_dropped++;
      sent_losses++;
      if (!model_sent_tail) queue[0].counted = 1;
    end
    model_sent = port_flit.valid && port_ready;
    model_sent_tail = drain_flit.tail;
    if (port_flit.valid && !queue[0].current) begin
      error($sformatf("packet %0d, committed before the link came up, reaches the link", queue[0].id
            ));
    end
    if (take) begin
      if (discard && !queue[0].counted) begin
        packets_dropped++;
        queue[0].counted = 1;
      end
      if (discard && !drain_flit.head && queue[0].head_sent) begin
        packets_cut++;
        queue[0].head_sent = 0;
      end
      if (!discard && queue[0].current && drain_flit.head) queue[0].head_sent = 1;
      if (!discard && drain_flit.tail) packets_sent++;
      if (!discard && !queue[0].current) error("stale flit sent");
      queue[0].drained++;
      if (drain_flit.tail) begin
        void'(queue.pop_front());
        model_committed--;
      end
    end

    // A packet drawn in this cycle, with its flits reaching the column later, possibly with
    // gaps between them
    if (new_draw) begin
      packet_t packet;
      longint  at;
      packet.id = next_id++;
      packet.length = (packet_length != 0) ? packet_length : $urandom_range(1, 3);
      packet.drained = 0;
      packet.current = model_state == LinkUp;
      packet.head_sent = 0;
      packet.counted = 0;
      at = cycle + 2 + $urandom_range(0, latency);
      for (int f = 0; f < packet.length; f++) begin
        packet.ready_cycle.push_back(at);
        at += 1 + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0);
      end
      queue.push_back(packet);
      model_committed++;
      if (model_state == LinkDown) down_draws++;
    end

    // Link state at the next edge: down follows link-up at once, and up comes back only once
    // no packet was committed at the start of the cycle and none is committed in it
    if (!new_link_up) begin
      if (model_state == LinkUp) falls++;
      model_state = LinkDown;
      foreach (queue[k]) queue[k].current = 0;
    end else if (model_state != LinkUp) begin
      model_state = (committed_start == 0 && !new_draw) ? LinkUp : LinkFlush;
    end
    cycle++;
    @(negedge clk);
  endtask

  initial begin
    int cycles;
    bit up;
    int down_left;
    int committed_before;
    errors = 0;
    cycle = 0;
    next_id = 0;
    packet_length = 0;
    packets_sent = 0;
    packets_dropped = 0;
    packets_cut = 0;
    flush_cycles = 0;
    down_draws = 0;
    falls = 0;
    gated_cycles = 0;
    sent_losses = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("latency=%d", latency)) latency = 6;
    if (!$value$plusargs("down=%d", down_max)) down_max = 20;

    link_up = 1'b0;
    draw_valid = 1'b0;
    port_ready = 1'b0;
    drain_flit = '0;
    model_sent = 0;
    model_sent_tail = 0;
    model_state = LinkDown;
    model_committed = 0;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Directed: a 3-flit packet whose head has left when the link falls loses its body, and
    // packets committed while the link is down keep it in flush after the rise
    packet_length = 3;
    for (int k = 0; k < 4; k++) check_and_advance(1, 0);
    check_and_advance(1, 1);
    while (!(queue.size() != 0 && queue[0].drained == 1)) check_and_advance(1, 0);
    check_and_advance(0, 1);
    check_and_advance(0, 1);
    check_and_advance(1, 0);
    if (model_state != LinkFlush) error("no flush after the rise with packets committed");
    while (queue.size() != 0) check_and_advance(1, 0);
    check_and_advance(1, 0);
    if (packets_cut == 0) error("the directed cut did not happen");
    packet_length = 0;

    // Random traffic and restarts
    up = 1;
    down_left = 0;
    for (int c = 0; c < cycles; c++) begin
      bit draw;
      if (up && $urandom_range(0, 299) == 0) begin
        up = 0;
        down_left = $urandom_range(1, down_max);
      end else if (!up) begin
        down_left--;
        if (down_left == 0) up = 1;
      end

      // The allocator commits nothing while the guard flushes, because no VC is ready then
      draw = model_state != LinkFlush && $urandom_range(0, 99) < 30;
      check_and_advance(up, draw);
    end

    // Drain
    while (queue.size() != 0 && cycle < 400000) check_and_advance(1, 0);
    for (int k = 0; k < 4; k++) check_and_advance(1, 0);
    committed_before = model_committed;
    if (committed_before != 0 || committed) error("packets left committed after the drain");
    if (state != LinkUp) error("link not up after the drain");

    $display("%0d packets sent, %0d dropped, %0d cut on the link", packets_sent, packets_dropped,
             packets_cut);
    $display("%0d falls, %0d flush cycles, %0d draws while down, %0d gated cycles", falls,
             flush_cycles, down_draws, gated_cycles);
    $display("%0d packets lost in the transmit register", sent_losses);
    if (falls == 0 || flush_cycles == 0 || down_draws == 0 || packets_dropped == 0
        || sent_losses == 0) begin
      error("restart cases not reached");
    end
    if (gated_cycles == 0) error("the clock gate never closed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 600000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
