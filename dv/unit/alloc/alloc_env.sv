// Allocator pair with a behavioural model of the input ports and a checker
module alloc_env #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o
);
  import cj_pkg::*;

  localparam int NumPorts = Cfg.num_ports;
  localparam int NumVcs = Cfg.num_vcs;
  localparam int Subswitch = Cfg.subswitch;
  localparam int NumRows = NumPorts / Subswitch;

  // Ready cycles after which an allocated VC must have been granted
  localparam int LivenessBound = 64;

  // Cycles the DR9 body flits may wait once visible
  localparam int Dr9Bound = 6;

  // Flits queued per VC at most
  localparam int QueueCap = 7;

  typedef struct {
    int packet;
    bit head;
    bit tail;
    int port;
    int out_vc;
    int rank;
    bit bank;
    int arrive;
  } flit_s;

  // DUT connections
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] sa_cand;
  logic        [NumPorts-1:0]               avoid_valid;
  logic        [NumPorts-1:0]               avoid_bank;
  logic        [NumPorts-1:0][  NumVcs-1:0] can_send;
  logic        [NumPorts-1:0][  NumVcs-1:0] can_send_last;
  logic        [ NumRows-1:0][NumPorts-1:0] col_free;
  in_grant_t   [NumPorts-1:0]               va_grant;
  in_grant_t   [NumPorts-1:0]               sa_grant;
  xbar_grant_t [ NumRows-1:0][NumPorts-1:0] xbar_grant;
  logic        [NumPorts-1:0][  NumVcs-1:0] draw;
  logic        [NumPorts-1:0][  NumVcs-1:0] held;
  logic        [NumPorts-1:0]               request_port;
  logic        [NumPorts-1:0][  NumVcs-1:0] release_vc;
  in_grant_t   [NumPorts-1:0]               va_offer;
  logic                                     dut_rst_n;
  logic        [NumPorts-1:0]               slice_clk;
  logic        [NumPorts-1:0]               va_active;
  logic        [NumPorts-1:0]               sa_active;

  assign dut_rst_n = rst_ni && start_i;

  // Slice clocks gated as in the router, so a missing enable loses state here
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice_gate
    cj_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (va_active[p] || sa_active[p] || !dut_rst_n),
        .test_en_i(1'b0),
        .clk_o    (slice_clk[p])
    );
  end

  cj_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i         (clk_i),
      .rst_ni        (dut_rst_n),
      .cand_i        (cand),
      .release_i     (release_vc),
      .va_offer_o    (va_offer),
      .va_grant_o    (va_grant),
      .held_o        (held),
      .request_port_o(request_port),
      .slice_clk_i   (slice_clk),
      .slice_active_o(va_active)
  );

  // As in the router, the switch allocator sees a head as allocated from its registered VC grant on
  always_comb begin
    sa_cand = cand;
    for (int i = 0; i < NumPorts; i++) begin
      if (va_grant[i].valid) sa_cand[i][va_grant[i].vc].allocated = 1'b1;
    end
  end

  cj_switch_alloc #(
      .Cfg(Cfg)
  ) u_switch_alloc (
      .clk_i        (clk_i),
      .rst_ni       (dut_rst_n),
      .cand_i       (sa_cand),
      .avoid_valid_i(avoid_valid),
      .avoid_bank_i (avoid_bank),
      .can_send_i   (can_send),
      .col_free_i   (col_free),
      .held_i       (held),
      .va_offer_i   (va_offer),
      .va_grant_i   (va_grant),
      .sa_grant_o   (sa_grant),
      .xbar_grant_o (xbar_grant),
      .draw_o       (draw),
      .release_o    (release_vc),
      .slice_clk_i   (slice_clk),
      .slice_active_o(sa_active)
  );

  // Model state
  flit_s queue             [NumPorts][NumVcs] [$];
  bit    allocated         [NumPorts][NumVcs];
  int    owner             [NumPorts][NumVcs];
  bit    next_bank         [NumPorts][NumVcs];
  int    ready_wait        [NumPorts][NumVcs];
  int    cycle;
  int    next_packet;
  int    errors;
  int    flits_made;
  int    flits_granted;
  int    spec_grants;
  int    worst_wait;

  // Stimulus knobs, in percent
  int    new_rate;
  int    credit_rate;
  int    column_rate;
  int    avoid_rate;
  int    hot_ports;

  // Directed-case bookkeeping
  int    dr9_body_packet;
  int    dr9_head_packet;
  int    dr9_tail_cycle;
  int    dr9_head_va_cycle;

  function automatic int pct(int rate);
    return ($urandom_range(99) < rate) ? 1 : 0;
  endfunction

  function automatic int out_vc_for(int vc, int port);
    // Ports in the upper quarter stand for global ports, which step the VC
    if (port >= NumPorts - NumPorts / 4 && port != NumPorts - 1 && (vc % 3) != 2) return vc + 1;
    return vc;
  endfunction

  task automatic add_packet(int input_port, int vc, int length, int port, int out_vc, int rank,
                            int first_arrive, int gap);
    int arrive;
    arrive = first_arrive;
    for (int k = 0; k < length; k++) begin
      flit_s flit;
      flit.packet = next_packet;
      flit.head = (k == 0);
      flit.tail = (k == length - 1);
      flit.port = port;
      flit.out_vc = out_vc;
      flit.rank = rank;
      flit.bank = next_bank[input_port][vc];
      flit.arrive = arrive;
      next_bank[input_port][vc] = pct(85) ? !next_bank[input_port][vc] : next_bank[input_port][vc];
      queue[input_port][vc].push_back(flit);
      arrive += (gap > 0) ? gap : 1 + ((pct(30) != 0) ? $urandom_range(3) : 0);
      flits_made++;
    end
    next_packet++;
  endtask

  task automatic make_traffic();
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        int length;
        int port;
        int start;
        if (queue[i][v].size() + 3 > QueueCap || pct(new_rate) == 0) continue;
        length = 1 + $urandom_range(2);
        port   = (hot_ports > 0) ? $urandom_range(hot_ports - 1) : $urandom_range(NumPorts - 1);
        start  = (queue[i][v].size() == 0) ? cycle + 1 : queue[i][v][$].arrive + 1;
        add_packet(i, v, length, port, out_vc_for(v, port), $urandom_range(15), start, 0);
      end
    end
  endtask

  function automatic bit visible(int input_port, int vc, int index);
    return queue[input_port][vc].size() > index && queue[input_port][vc][index].arrive <= cycle;
  endfunction

  // Candidates as an input port shows them in this cycle
  task automatic drive();
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_cand_t c;
        c = '0;
        c.allocated = allocated[i][v];
        if (visible(i, v, 0)) begin
          flit_s front;
          front = queue[i][v][0];
          c.valid = 1'b1;
          c.head = front.head;
          c.tail = front.tail;
          c.port = PortWidth'(front.port);
          c.out_vc = VcWidth'(front.out_vc);
          c.rank = RankWidth'(front.rank);
          c.bank = front.bank;
          if (!front.tail && visible(i, v, 1)) begin
            c.second_valid = 1'b1;
            c.second_tail  = queue[i][v][1].tail;
            c.second_bank  = queue[i][v][1].bank;
          end
        end else begin
          // Idle fields carry noise to catch a read of an invalid candidate
          c.port   = PortWidth'($urandom);
          c.out_vc = VcWidth'($urandom);
          c.rank   = RankWidth'($urandom);
        end
        cand[i][v] = c;
      end
      avoid_valid[i] = pct(avoid_rate) != 0;
      avoid_bank[i]  = $urandom_range(1) != 0;
    end
    // A credit flag is read at the input pick and stands for the draw a cycle later
    can_send_last = can_send;
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) can_send[o][v] = pct(credit_rate) != 0;
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) col_free[r][o] = pct(column_rate) != 0;
    end
  endtask

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Check this cycle's outputs against the model, then advance the model
  task automatic check();
    bit          va_to        [NumPorts] [  NumVcs];
    int          va_per_output[NumPorts];
    xbar_grant_t expect_xbar  [ NumRows] [NumPorts];
    int          expect_draw  [NumPorts] [  NumVcs];
    bit          sa_to        [NumPorts] [  NumVcs];
    bit          acquired     [NumPorts] [  NumVcs];

    foreach (va_per_output[o]) va_per_output[o] = 0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) begin
        expect_draw[o][v] = 0;
        acquired[o][v] = 0;
      end
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) expect_xbar[r][o] = '0;
    end

    // Output requests
    for (int o = 0; o < NumPorts; o++) begin
      bit named;
      named = 0;
      for (int i = 0; i < NumPorts; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (visible(i, v, 0) && queue[i][v][0].port == o) named = 1;
        end
      end
      if (request_port[o] !== named)
        fail($sformatf("request_port[%0d] is %0b", o, request_port[o]));
    end

    // VC grants
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) va_to[i][v] = 0;
      if (va_grant[i].valid) begin
        int v;
        v = int'(va_grant[i].vc);
        if (v >= NumVcs || !visible(i, v, 0)) begin
          fail($sformatf("VA grant to input %0d VC %0d without a flit", i, v));
          continue;
        end
        if (!queue[i][v][0].head || allocated[i][v]) begin
          fail($sformatf("VA grant to input %0d VC %0d that is no free head", i, v));
          continue;
        end
        begin
          flit_s front;
          front = queue[i][v][0];
          if (owner[front.port][front.out_vc] >= 0) begin
            fail($sformatf(
                 "VA grant of held output VC (%0d,%0d) to input %0d", front.port, front.out_vc, i));
          end
          va_per_output[front.port]++;
          if (va_per_output[front.port] > 1)
            fail($sformatf("two VA grants for output %0d", front.port));
          va_to[i][v] = 1;
          acquired[front.port][front.out_vc] = 1;
          if (front.packet == dr9_head_packet) dr9_head_va_cycle = cycle;
        end
      end
    end

    // The VC grant is registered, so the output VC shows as held in the cycle it is reported
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (held[o][v] !== (owner[o][v] >= 0 || acquired[o][v]))
          fail($sformatf("held (%0d,%0d) is %0b", o, v, held[o][v]));
      end
    end

    // Switch grants
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) sa_to[i][v] = 0;
      if (sa_grant[i].valid) begin
        int v;
        int row;
        flit_s front;
        v   = int'(sa_grant[i].vc);
        row = i / Subswitch;
        if (v >= NumVcs || !visible(i, v, 0)) begin
          fail($sformatf("SA grant to input %0d VC %0d without a flit", i, v));
          continue;
        end
        front = queue[i][v][0];
        if (!allocated[i][v]) begin
          if (!front.head || !va_to[i][v])
            fail($sformatf("speculative SA grant to input %0d VC %0d without VA", i, v));
          spec_grants++;
        end else if (owner[front.port][front.out_vc] != front.packet) begin
          fail($sformatf(
               "SA grant to input %0d VC %0d whose packet does not own its output VC", i, v));
        end
        if (!can_send_last[front.port][front.out_vc])
          fail($sformatf("SA grant to input %0d without credit", i));
        if (!col_free[row][front.port])
          fail($sformatf("SA grant to input %0d without column slot", i));
        if (avoid_valid[i] && avoid_bank[i] == front.bank)
          fail($sformatf("SA grant to input %0d in avoided bank", i));
        if (expect_xbar[row][front.port].valid)
          fail($sformatf("two row grants for (%0d,%0d)", row, front.port));
        expect_xbar[row][front.port].valid  = 1'b1;
        expect_xbar[row][front.port].offset = 2'(i % Subswitch);
        expect_draw[front.port][front.out_vc]++;
        sa_to[i][v] = 1;
      end
    end

    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (xbar_grant[r][o].valid !== expect_xbar[r][o].valid
            || (xbar_grant[r][o].valid && xbar_grant[r][o].offset !== expect_xbar[r][o].offset)) begin
          fail($sformatf("crossbar grant (%0d,%0d) mismatch", r, o));
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (expect_draw[o][v] > 1) fail($sformatf("two flits on output VC (%0d,%0d)", o, v));
        if (draw[o][v] !== (expect_draw[o][v] > 0))
          fail($sformatf("draw (%0d,%0d) mismatch", o, v));
      end
    end

    // Liveness of allocated VCs
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        bit ready;
        ready = 0;
        if (allocated[i][v] && visible(i, v, 0)) begin
          flit_s front;
          front = queue[i][v][0];
          ready = can_send_last[front.port][front.out_vc] && col_free[i / Subswitch][front.port]
              && !(avoid_valid[i] && avoid_bank[i] == front.bank);
        end
        if (!ready || sa_to[i][v]) begin
          ready_wait[i][v] = 0;
        end else begin
          ready_wait[i][v]++;
          if (ready_wait[i][v] > worst_wait) worst_wait = ready_wait[i][v];
          if (ready_wait[i][v] == LivenessBound)
            fail($sformatf("input %0d VC %0d ready and not granted", i, v));
        end
      end
    end

    // Advance the model
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        flit_s front;
        if (!va_to[i][v] && !sa_to[i][v]) continue;
        front = queue[i][v][0];
        if (va_to[i][v]) begin
          allocated[i][v] = 1;
          owner[front.port][front.out_vc] = front.packet;
        end
        if (sa_to[i][v]) begin
          void'(queue[i][v].pop_front());
          flits_granted++;
          if (front.packet == dr9_body_packet && !front.head) begin
            if (cycle - front.arrive > Dr9Bound)
              fail($sformatf("DR9 body flit waited %0d cycles", cycle - front.arrive));
            if (front.tail) dr9_tail_cycle = cycle;
          end
          if (front.tail) begin
            allocated[i][v] = 0;
            owner[front.port][front.out_vc] = -1;
          end
        end
      end
    end
  endtask

  function automatic bit empty();
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) if (queue[i][v].size() != 0) return 0;
    end
    return 1;
  endfunction

  // One cycle: drive at the falling edge, check just before the rising edge
  task automatic step(bit generate_traffic);
    @(negedge clk_i);
    if (generate_traffic) make_traffic();
    drive();
    #1;
    check();
    cycle++;
  endtask

  task automatic set_knobs(int new_pct, int credit_pct, int column_pct, int avoid_pct, int hot);
    new_rate = new_pct;
    credit_rate = credit_pct;
    column_rate = column_pct;
    avoid_rate = avoid_pct;
    hot_ports = hot;
  endtask

  // DR9: inputs 0 and 1 share row 0. Input 1 holds output VC (2, 0) while its
  // body is late, and input 0 brings an older head for the same output VC.
  task automatic run_dr9();
    int body_packet;
    set_knobs(0, 100, 100, 0, 0);
    body_packet = next_packet;
    add_packet(1, 0, 3, 2, 0, 0, cycle + 1, 12);
    dr9_body_packet = body_packet;
    dr9_head_packet = next_packet;
    add_packet(0, 0, 1, 2, 0, 15, cycle + 4, 0);
    // Traffic of input 0 on another VC to the same output keeps the row busy
    add_packet(0, 1, 3, 2, 1, 15, cycle + 12, 1);
    repeat (60) step(0);
    if (dr9_tail_cycle < 0) fail("DR9 body packet never finished");
    if (dr9_head_va_cycle >= 0 && dr9_head_va_cycle <= dr9_tail_cycle)
      fail("DR9 head allocated before the tail left");
    if (dr9_head_va_cycle < 0) fail("DR9 head never allocated");
    if (!empty()) fail("DR9 case did not drain");
  endtask

  initial begin
    int cycles;
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    next_packet = 0;
    flits_made = 0;
    flits_granted = 0;
    spec_grants = 0;
    worst_wait = 0;
    dr9_body_packet = -1;
    dr9_head_packet = -1;
    dr9_tail_cycle = -1;
    dr9_head_va_cycle = -1;
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        allocated[i][v] = 0;
        owner[i][v] = -1;
        next_bank[i][v] = 0;
        ready_wait[i][v] = 0;
      end
    end
    set_knobs(0, 100, 100, 0, 0);
    cand = '0;
    avoid_valid = '0;
    avoid_bank = '0;
    can_send = '0;
    can_send_last = '0;
    col_free = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;

    wait (start_i);
    repeat (2) @(negedge clk_i);

    run_dr9();

    // Random phases: open, credit and column pressure, hot spot, bank pressure
    for (int phase = 0; cycle < cycles; phase++) begin
      case (phase % 5)
        0: set_knobs(20, 100, 100, 0, 0);
        1: set_knobs(30, 70, 80, 20, 0);
        2: set_knobs(40, 100, 100, 0, 2);
        3: set_knobs(40, 60, 90, 10, 3);
        default: set_knobs(30, 90, 90, 60, 0);
      endcase
      repeat (400) step(1);
    end

    // Drain with every resource free
    set_knobs(0, 100, 100, 0, 0);
    for (int k = 0; k < 2000 && !empty(); k++) step(0);
    repeat (4) step(0);
    if (!empty()) fail("flits left after the drain");
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++)
      if (owner[o][v] >= 0) fail($sformatf("output VC (%0d,%0d) still owned", o, v));
    end
    if (flits_granted != flits_made)
      fail($sformatf("%0d flits made, %0d granted", flits_made, flits_granted));
    if (spec_grants == 0) fail("no speculative grant seen");

    $display("alloc %0d ports: %0d flits, %0d speculative grants, worst ready wait %0d, %0d errors",
             NumPorts, flits_granted, spec_grants, worst_wait, errors);
    if (errors == 0) $display("TEST PASSED");
    done_o = 1'b1;
  end

endmodule
