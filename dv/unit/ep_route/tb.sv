// Source route decisions as they leave the endpoint's network interface: every injected head must
// carry a port and route state that the routing rules allow, and NONMINIMAL must count exactly the
// heads sent with an intermediate group
module tb;
  import cj_pkg::*;
  import cj_route_model_pkg::*;
  import cj_ugal_ref_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int TermIndex = 5;
  localparam int CreditDelay = 6;

  logic clk;
  logic rst_n;
  router_cfg_t cfg;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  flit_t [1:0] inject_flit;
  logic [1:0] inject_ready;
  flit_t eject_req_flit;
  flit_t eject_rsp_flit;
  flit_t tx_flit;
  credit_t tx_credit;
  logic route_drop;
  logic idle;
  estimate_t estimate;
  logic nonminimal;

  cj_ep_netif #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .inject_req_flit_i (inject_flit[0]),
      .inject_req_ready_o(inject_ready[0]),
      .inject_rsp_flit_i (inject_flit[1]),
      .inject_rsp_ready_o(inject_ready[1]),
      .eject_req_flit_o  (eject_req_flit),
      .eject_req_ready_i (1'b1),
      .eject_rsp_flit_o  (eject_rsp_flit),
      .eject_rsp_ready_i (1'b1),
      .tx_flit_o         (tx_flit),
      .tx_credit_i       (tx_credit),
      .rx_flit_i         ('0),
      .rx_credit_o       (),
      .route_drop_o      (route_drop),
      .idle_o            (idle),
      .estimate_i        (estimate),
      .nonminimal_o      (nonminimal)
  );

  cj_route_model model;
  cj_decision_ref decision_ref;
  int errors;
  longint cycle;
  int num_groups;
  int num_routers;
  int next_tag;
  bit sending;
  node_id_t sent_dst[int];
  int expected_drops;
  int drops;
  int nonminimal_heads;
  int nonminimal_events;
  int outcomes[string];
  int credit_due[$];
  int credit_vc[$];

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors == 20) $fatal(1, "too many errors");
  endfunction

  function automatic node_id_t random_dst();
    node_id_t dst;
    dst.group  = GroupWidth'($urandom % num_groups);
    dst.router = RouterWidth'($urandom % num_routers);
    dst.term   = TermWidth'($urandom % 8);
    case ($urandom % 16)
      0: dst.term = TermWidth'(8 + $urandom % 7);
      1, 2: dst.group = cfg.group_id;
      default: ;
    endcase
    return dst;
  endfunction

  // One-flit packets, a read request or a write response, tagged in the line field
  function automatic flit_t make_head(int msg_class);
    flit_t flit;
    head_t head;
    route_result_t route;
    head = '0;
    head.dst = random_dst();
    head.src = '{group: cfg.group_id, router: cfg.router_id, term: TermWidth'(TermIndex)};
    head.kind = msg_class == 0 ? KindReadReq : KindWriteResp;
    head.length = 2'd1;
    head.line = LineAddrWidth'(next_tag);
    sent_dst[next_tag] = head.dst;
    route = model.here(head.dst, '0);
    if (route.drop) expected_drops++;
    next_tag++;
    flit = '0;
    flit.valid = 1'b1;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.data = FlitWidth'(head);
    return flit;
  endfunction

  // The rules of the source decision that the pins show
  task automatic check_tx();
    head_t head;
    int tag;
    int msg_class;
    string fault;
    string outcome;
    head = head_t'(tx_flit.data);
    if (nonminimal != (tx_flit.valid && tx_flit.head && head.route.nonminimal))
      error("NONMINIMAL event does not match the head on the pins");
    if (nonminimal) nonminimal_events++;
    if (!tx_flit.valid) return;
    credit_due.push_back(int'(cycle) + CreditDelay);
    credit_vc.push_back(int'(tx_flit.vc));
    tag = int'(head.line);
    if (!sent_dst.exists(tag)) begin
      error($sformatf("unknown head %0d", tag));
      return;
    end
    msg_class = int'(class_of_kind(head.kind));
    if (head.route.nonminimal) nonminimal_heads++;
    fault = decision_ref.check(sent_dst[tag], msg_class, cfg.mode[msg_class], int'(head.lookahead), head.route, 0,
                               estimate, outcome);
    if (fault != "") error($sformatf("head %0d: %s", tag, fault));
    outcomes[outcome]++;
    sent_dst.delete(tag);
  endtask

  function automatic void configure();
    cfg = product_cfg(num_groups, num_routers, $urandom % num_groups, $urandom % num_routers, Cfg.loop_port);
    cfg.mode[0] = mode_e'($urandom % 4);
    cfg.mode[1] = mode_e'($urandom % 4);
    cfg.ugal_threshold = 8'($urandom % 16);
    model = new(cfg, Cfg.loop_port);
    decision_ref = new(cfg, Cfg.loop_port);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  logic [1:0] accepted;

  always @(posedge clk) begin
    if (route_drop) drops++;
    for (int c = 0; c < 2; c++) accepted[c] <= inject_flit[c].valid && inject_ready[c];
  end

  // A presented flit stays until it is taken
  task automatic step_cycle();
    @(negedge clk);
    check_tx();
    for (int c = 0; c < 2; c++)
      if (!inject_flit[c].valid || accepted[c]) inject_flit[c] = (sending && $urandom % 3 != 0) ? make_head(c) : '0;
    for (int p = 0; p < Cfg.num_ports; p++)
      for (int c = 0; c < 2; c++) estimate[p][c] = EstimateWidth'($urandom % 48);
    tx_credit = '0;
    if (credit_due.size() > 0 && credit_due[0] <= int'(cycle)) begin
      tx_credit.valid = 1'b1;
      tx_credit.vc = VcWidth'(credit_vc.pop_front());
      void'(credit_due.pop_front());
    end
  endtask

  initial begin
    int phases;
    num_groups = 9;
    num_routers = 4;
    phases = 6;
    void'($value$plusargs("groups=%d", num_groups));
    void'($value$plusargs("routers=%d", num_routers));
    void'($value$plusargs("phases=%d", phases));
    errors = 0;
    next_tag = 1;
    drops = 0;
    inject_flit = '0;
    tx_credit = '0;
    estimate = '0;
    configure();
    // Reset falls after time zero, because cj_rf_1r1w's assertions have no reset of their own
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < phases; phase++) begin
      if (phase > 0) configure();
      $display("phase: group %0d of %0d, modes %s %s", cfg.group_id, num_groups, cfg.mode[0].name(),
               cfg.mode[1].name());
      sending = 1;
      for (int step = 0; step < 3000; step++) step_cycle();

      // Quiet before the mode changes
      sending = 0;
      for (int step = 0; step < 400 && (inject_flit != '0 || !idle || credit_due.size() > 0); step++) step_cycle();
      if (inject_flit != '0 || !idle) error("interface not idle after the phase");
    end

    foreach (outcomes[key]) $display("%-20s %0d", key, outcomes[key]);
    $display("%0d heads sent with an intermediate group, %0d NONMINIMAL events, %0d drops of %0d expected",
             nonminimal_heads, nonminimal_events, drops, expected_drops);
    foreach (sent_dst[tag]) begin
      route_result_t route;
      route = model.here(sent_dst[tag], '0);
      if (!route.drop) error($sformatf("head %0d never left", tag));
    end
    // Two classes dropping in one cycle raise the one-bit drop event once
    if (drops > expected_drops || drops == 0 && expected_drops > 0)
      error("route drops differ from the invalid destinations sent");
    if (nonminimal_events != nonminimal_heads) error("NONMINIMAL count differs from the heads sent");
    if (num_groups >= 3 && nonminimal_heads == 0) error("no head took a detour");
    if (errors > 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
