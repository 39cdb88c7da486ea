// Request ages across waits of more than 65,535 cycles in the endpoint network interface
module tb;
  import cj_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int TermIndex = 2;
  localparam int NumVcs = 6;
  localparam int HereGroup = 2;
  localparam int HereRouter = 1;
  localparam int NumGroups = 9;
  localparam int InjectCap = 34;
  localparam int MaxAge = 65535;
  localparam int InjectSlack = 4;
  localparam int EjectSlack = 8;
  localparam longint Watchdog = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  router_cfg_t cfg;
  flit_t inject_req_flit;
  logic inject_req_ready;
  flit_t target_rsp_flit;
  logic target_rsp_ready;
  flit_t eject_req_flit;
  logic eject_req_ready;
  logic target_ready;
  flit_t eject_rsp_flit;
  flit_t tx_flit;
  credit_t tx_credit;
  flit_t rx_flit;
  credit_t rx_credit;
  axi_req_t mst_req;
  axi_resp_t mst_resp;
  logic target_drop;
  logic target_idle;
  logic netif_idle;
  bit hold_eject = 0;

  cj_ep_netif #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) u_netif (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .inject_req_flit_i (inject_req_flit),
      .inject_req_ready_o(inject_req_ready),
      .inject_rsp_flit_i (target_rsp_flit),
      .inject_rsp_ready_o(target_rsp_ready),
      .eject_req_flit_o  (eject_req_flit),
      .eject_req_ready_i (eject_req_ready),
      .eject_rsp_flit_o  (eject_rsp_flit),
      .eject_rsp_ready_i (1'b1),
      .tx_flit_o         (tx_flit),
      .tx_credit_i       (tx_credit),
      .rx_flit_i         (rx_flit),
      .rx_credit_o       (rx_credit),
      .route_drop_o      (),
      .cut_o             (),
      .idle_o            (netif_idle),
      .rsp_route_drop_o  (),
      .estimate_i        ('0),
      .nonminimal_o      ()
  );

  // The testbench holds requests in the interface by keeping the target from taking them
  flit_t target_in_flit;

  always_comb begin
    target_in_flit = eject_req_flit;
    target_in_flit.valid = eject_req_flit.valid && !hold_eject;
  end

  assign eject_req_ready = target_ready && !hold_eject;

  cj_ep_target #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) u_target (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .req_flit_i (target_in_flit),
      .req_ready_o(target_ready),
      .rsp_flit_o (target_rsp_flit),
      .rsp_ready_i(target_rsp_ready),
      .mst_req_o  (mst_req),
      .mst_resp_i (mst_resp),
      .drop_o     (target_drop),
      .idle_o     (target_idle)
  );

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  bit quiet = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  function automatic void fail(string text);
    $display("ERROR [%0d] %s", cycle, text);
    errors++;
  endfunction

  // Reference age: the sent age plus every cycle of the wait, saturating, less the fixed
  // pipeline cycles that the specification leaves uncounted
  function automatic void check_age(string where, int sent, longint waited, int slack, int seen);
    longint high;
    longint low;
    high = longint'(sent) + waited;
    low  = high - slack;
    if (high > MaxAge) high = MaxAge;
    if (low > MaxAge) low = MaxAge;
    checks++;
    if (seen < low || seen > high)
      fail($sformatf("%s: age %0d after a wait of %0d from %0d, expected %0d..%0d", where, seen, waited,
                     sent, low, high));
    else if (!quiet) $display("%s: age %0d after a wait of %0d from %0d", where, seen, waited, sent);
  endfunction

  function automatic void build_cfg();
    cfg = cj_test_cfg_pkg::group_router_cfg(HereGroup, HereRouter, NumGroups, InjectCap, MaxAge);
  endfunction

  function automatic logic [FlitWidth-1:0] random_data();
    logic [FlitWidth-1:0] data;
    for (int i = 0; i < FlitWidth / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  // Injection side: request heads handed to the interface, and the router input that takes them

  typedef struct {
    int     id;
    int     age;
    longint taken;
  } sent_t;

  sent_t inject_wait[$];
  flit_t inject_next[$];
  bit hold_credits = 0;
  int tx_owed[NumVcs];
  int inject_id = 0;

  function automatic void queue_inject(int age);
    head_t head;
    flit_t flit;
    head = '0;
    head.dst = '{group: GroupWidth'(5), router: RouterWidth'(0), term: TermWidth'(1)};
    head.src = '{group: GroupWidth'(HereGroup), router: RouterWidth'(HereRouter), term: TermWidth'(TermIndex)};
    head.kind = KindReadReq;
    head.length = 2'd1;
    head.age = AgeWidth'(age);
    head.line = LineAddrWidth'(inject_id);
    head.tag.incarnation = cfg.incarnation;
    flit = '0;
    flit.valid = 1'b1;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.data = FlitWidth'(head);
    inject_next.push_back(flit);
    inject_id++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_req_flit <= '0;
    end else begin
      if (inject_req_flit.valid && inject_req_ready) begin
        head_t head;
        head = head_t'(inject_req_flit.data);
        inject_wait.push_back('{id: int'(head.line), age: int'(head.age), taken: cycle});
        void'(inject_next.pop_front());
      end
      inject_req_flit <= inject_next.size() != 0 ? inject_next[0] : '0;
    end
  end

  int inject_seen = 0;
  int response_flits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_credit <= '0;
      for (int v = 0; v < NumVcs; v++) tx_owed[v] = 0;
    end else begin
      int pick;
      if (tx_flit.valid) begin
        tx_owed[tx_flit.vc]++;
        if (tx_flit.vc == 0) begin
          head_t head;
          sent_t want;
          head = head_t'(tx_flit.data);
          if (inject_wait.size() == 0) fail("request on VC 0 that was never injected");
          else begin
            want = inject_wait.pop_front();
            if (int'(head.line) != want.id) fail($sformatf("request %0d out of order", head.line));
            check_age($sformatf("injected request %0d", want.id), want.age, cycle - want.taken, InjectSlack,
                      int'(head.age));
            inject_seen++;
          end
        end else begin
          response_flits++;
        end
      end
      pick = -1;
      for (int v = 0; v < NumVcs; v++) if (pick < 0 && tx_owed[v] > 0 && !(v == 0 && hold_credits)) pick = v;
      if (pick >= 0) begin
        tx_owed[pick]--;
        tx_credit <= '{valid: 1'b1, vc: VcWidth'(pick)};
      end else begin
        tx_credit <= '0;
      end
    end
  end

  // Ejection side: request packets from the router output, whose ages are checked where the
  // target takes them and whose fate is checked at the memory port and the drop output

  typedef struct {
    int     id;
    int     age;
    longint arrived;
  } arrival_t;

  flit_t rx_next[$];
  arrival_t eject_wait[$];
  bit hold_body = 0;
  int rx_owed[NumVcs];
  int eject_id = 1000;
  int expected_drops = 0;
  int expected_accesses = 0;
  int drops_seen = 0;
  int accesses_seen = 0;

  function automatic void queue_request(int age, int vc, bit write);
    head_t head;
    flit_t flit;
    head = '0;
    head.dst = '{group: GroupWidth'(HereGroup), router: RouterWidth'(HereRouter), term: TermWidth'(TermIndex)};
    head.src = '{group: GroupWidth'(6), router: RouterWidth'(2), term: TermWidth'(3)};
    head.kind = write ? KindWriteReq : KindReadReq;
    head.length = write ? 2'd3 : 2'd1;
    head.lookahead = PortWidth'(TermIndex);
    head.age = AgeWidth'(age);
    head.tag.incarnation = 8'h33;
    head.tag.index = TagIndexWidth'(eject_id);
    head.line = LineAddrWidth'(eject_id);
    head.mask = '1;
    for (int f = 0; f < int'(head.length); f++) begin
      flit = '0;
      flit.valid = 1'b1;
      flit.head = f == 0;
      flit.tail = f == int'(head.length) - 1;
      flit.vc = VcWidth'(vc);
      flit.data = f == 0 ? FlitWidth'(head) : random_data();
      rx_next.push_back(flit);
    end
    eject_id++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_flit <= '0;
      for (int v = 0; v < NumVcs; v++) rx_owed[v] = 0;
    end else begin
      if (rx_credit.valid) rx_owed[rx_credit.vc]--;
      if (rx_next.size() != 0 && !(hold_body && !rx_next[0].head)) begin
        flit_t flit;
        flit = rx_next.pop_front();
        rx_owed[flit.vc]++;
        if (flit.head) begin
          head_t head;
          head = head_t'(flit.data);
          eject_wait.push_back('{id: int'(head.line), age: int'(head.age), arrived: cycle});
        end
        rx_flit <= flit;
      end else begin
        rx_flit <= '0;
      end
    end
  end

  // Ages where the target takes a request; a request that reaches the lifetime must be dropped
  always @(posedge clk) begin
    if (rst_n && target_in_flit.valid && eject_req_ready && target_in_flit.head) begin
      head_t head;
      arrival_t want;
      longint high;
      head = head_t'(target_in_flit.data);
      if (eject_wait.size() == 0) fail("request to the target that never arrived");
      else begin
        want = eject_wait.pop_front();
        if (int'(head.line) != want.id) fail($sformatf("request %0d out of order", head.line));
        check_age($sformatf("ejected request %0d", want.id), want.age, cycle - want.arrived, EjectSlack,
                  int'(head.age));
        high = longint'(want.age) + (cycle - want.arrived);
        if (high - EjectSlack >= MaxAge) expected_drops++;
        else if (high < MaxAge) expected_accesses++;
        else fail("a wait this close to the lifetime leaves the outcome open, pick another");
      end
    end
    if (rst_n && target_drop) drops_seen++;
  end

  // Memory that answers every access at once
  int read_ids[$];
  int write_ids[$];
  int b_ids[$];
  int read_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mst_resp <= '0;
      read_ids.delete();
      write_ids.delete();
      b_ids.delete();
      read_beat = 0;
    end else begin
      axi_resp_t next;
      next = mst_resp;
      next.ar_ready = 1'b1;
      next.aw_ready = 1'b1;
      next.w_ready = 1'b1;
      if (mst_req.ar_valid && mst_resp.ar_ready) begin
        read_ids.push_back(int'(mst_req.ar.id));
        accesses_seen++;
      end
      if (mst_req.aw_valid && mst_resp.aw_ready) begin
        write_ids.push_back(int'(mst_req.aw.id));
        accesses_seen++;
      end
      if (mst_req.w_valid && mst_resp.w_ready && mst_req.w.last) begin
        if (write_ids.size() == 0) fail("W beat before its AW");
        else b_ids.push_back(write_ids.pop_front());
      end
      if (mst_resp.b_valid && mst_req.b_ready) void'(b_ids.pop_front());
      if (mst_resp.r_valid && mst_req.r_ready) begin
        read_beat++;
        if (read_beat == 2) begin
          void'(read_ids.pop_front());
          read_beat = 0;
        end
      end
      next.r_valid = read_ids.size() != 0;
      if (read_ids.size() != 0) begin
        next.r.id = AxiIdWidth'(read_ids[0]);
        next.r.data = random_data();
        next.r.resp = RespOkay;
        next.r.last = read_beat == 1;
      end
      next.b_valid = b_ids.size() != 0;
      if (b_ids.size() != 0) begin
        next.b.id = AxiIdWidth'(b_ids[0]);
        next.b.resp = RespOkay;
      end
      mst_resp <= next;
    end
  end

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // Holds change between edges, because hold_eject reaches the design through logic
  task automatic set_hold(ref bit hold, input bit value);
    @(negedge clk);
    hold = value;
  endtask

  task automatic settle();
    int waited;
    waited = 0;
    while (waited < 20000 && (inject_next.size() != 0 || inject_wait.size() != 0 || rx_next.size() != 0
           || eject_wait.size() != 0 || !netif_idle || !target_idle)) begin
      wait_cycles(1);
      waited++;
    end
    if (waited == 20000) fail("interface did not drain");
    wait_cycles(20);
  endtask

  // Requests that wait for injection credits, one per epoch phase. A head goes only while a
  // 3-flit packet would fit, so after 35 one-flit requests (3 reserved flits and 32 of the 34 in
  // the class share) the next ones wait in staging.
  task automatic inject_hold(longint hold, int spacing, int count, int age);
    set_hold(hold_credits, 1);
    for (int i = 0; i < 1 + InjectCap; i++) queue_inject(0);
    while (inject_next.size() != 0 || inject_wait.size() != 0) wait_cycles(1);
    for (int i = 0; i < count; i++) begin
      queue_inject(age);
      wait_cycles(spacing);
    end
    wait_cycles(hold - longint'(count) * spacing);
    set_hold(hold_credits, 0);
    settle();
  endtask

  // Requests that wait for the target, one every spacing cycles
  task automatic eject_hold(longint hold, int spacing, int count, int age);
    set_hold(hold_eject, 1);
    for (int i = 0; i < count; i++) begin
      queue_request(age, i % 3, 0);
      wait_cycles(spacing);
    end
    wait_cycles(hold - longint'(count) * spacing);
    set_hold(hold_eject, 0);
    settle();
  endtask

  // A write whose head arrives long before its body flits
  task automatic body_hold(longint hold, int age);
    set_hold(hold_body, 1);
    queue_request(age, 1, 1);
    wait_cycles(hold);
    set_hold(hold_body, 0);
    settle();
  endtask

  // Back-to-back requests while one request is held toward the target. The wait clock then runs
  // without a gap through a wrap of all its bits, with short waits in flight across it.
  task automatic stream(longint span);
    quiet = 1;
    set_hold(hold_eject, 1);
    queue_request(0, 0, 0);
    for (longint t = 0; t < span; t++) begin
      if (inject_next.size() < 4) queue_inject(0);
      wait_cycles(1);
    end
    set_hold(hold_eject, 0);
    settle();
    quiet = 0;
  endtask

  initial begin
    build_cfg();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);

    // Short waits, then waits past one and more epochs of the wait clock. Waits beyond 262,144
    // cycles would wrap even an 18-bit difference, so only the stale marking can saturate them.
    inject_hold(200, 10, 4, 100);
    inject_hold(70_000, 1, 1, 0);
    inject_hold(140_000, 30_000, 4, 0);
    inject_hold(66_000, 100, 4, 1_000);
    inject_hold(300_000, 100_000, 3, 0);
    eject_hold(300, 20, 4, 100);
    eject_hold(70_000, 1, 1, 0);
    eject_hold(200_000, 40_000, 4, 0);
    eject_hold(60_000, 5_000, 3, 0);
    eject_hold(100_000, 30_000, 3, 0);
    eject_hold(300_000, 100_000, 3, 0);
    body_hold(70_000, 0);
    body_hold(140_000, 0);
    body_hold(300_000, 0);
    body_hold(2_000, 10);
    stream(270_000);

    if (drops_seen != expected_drops)
      fail($sformatf("%0d lifetime drops, the reference expects %0d", drops_seen, expected_drops));
    if (accesses_seen != expected_accesses)
      fail($sformatf("%0d memory accesses, the reference expects %0d", accesses_seen, expected_accesses));
    if (checks == 0) fail("no age checked");
    $display("%0d ages checked, %0d lifetime drops, %0d memory accesses, %0d response flits", checks,
             drops_seen, accesses_seen, response_flits);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
