// Congestion estimator, progressive re-evaluation and endpoint source decision against the
// rules of the interface specification
module tb;
  import cj_pkg::*;
  import cj_route_model_pkg::*;
  import cj_ugal_ref_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int NumPorts = Cfg.num_ports;
  localparam int NumVcs = Cfg.num_vcs;
  localparam int History = 4;

  logic clk;
  logic rst_n;
  router_cfg_t cfg;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Estimator and one re-evaluating input
  logic [NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] credit_used;
  logic [NumPorts-1:0] sleep_req;
  logic [NumPorts-1:0] sleep_ack;
  link_state_e [NumPorts-1:0] link_state;
  estimate_t estimate;
  ugal_table_t reeval_table;
  logic [GroupWidth-1:0] head_src_group;
  logic [GroupWidth-1:0] head_dst_group;
  logic head_class;
  logic [PortWidth-1:0] head_port;
  logic divert;
  logic [LastGlobal-FirstGlobal:0] divert_choice;
  logic [PortWidth-1:0] divert_port;
  logic [GroupWidth-1:0] divert_group;

  cj_ugal #(
      .Cfg(Cfg)
  ) u_ugal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .credit_used_i(credit_used),
      .sleep_req_i  (sleep_req),
      .sleep_ack_i  (sleep_ack),
      .link_state_i (link_state),
      .estimate_o   (estimate),
      .table_o      (reeval_table)
  );

  cj_progressive #(
      .Cfg(Cfg)
  ) u_progressive (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .table_i       (reeval_table),
      .src_group_i   (head_src_group),
      .dst_group_i   (head_dst_group),
      .msg_class_i   (head_class),
      .minimal_port_i(head_port),
      .divert_o      (divert),
      .choice_o      (divert_choice),
      .port_o        (divert_port),
      .far_group_o   (divert_group)
  );

  // Source decision of one endpoint
  estimate_t route_estimate;
  logic [1:0] route_valid_in;
  node_id_t [1:0] route_dst;
  logic [1:0] route_valid_out;
  logic [1:0][PortWidth-1:0] route_port;
  route_state_t [1:0] route_state;
  logic [1:0] route_drop;

  cj_ep_route #(
      .Cfg      (Cfg),
      .TermIndex(3)
  ) u_ep_route (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .estimate_i(route_estimate),
      .valid_i   (route_valid_in),
      .dst_i     (route_dst),
      .valid_o   (route_valid_out),
      .port_o    (route_port),
      .route_o   (route_state),
      .drop_o    (route_drop)
  );

  // Reference state
  cj_route_model model;
  cj_decision_ref decision_ref;
  int errors;
  longint cycle;
  int num_groups;
  int num_routers;
  bit tight;
  int settle;
  int expected_estimate[History][NumPorts][2];
  bit port_up[History][NumPorts];

  typedef struct {
    longint   due;
    node_id_t dst;
    mode_e    mode;
  } pending_t;

  pending_t pending[2][$];

  // Outcome counts, so that a run that never reaches a case fails
  int estimates_checked;
  int saturated;
  int penalised;
  int diverted;
  int kept_minimal;
  int no_candidate;
  int tied;
  int link_down_seen;
  int down_passed_over;
  int decisions[string];
  int drawn[int];

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors == 20) $fatal(1, "too many errors");
  endfunction

  // Estimate from one cycle's counts and handshake levels
  function automatic int spec_estimate(int port, int msg_class);
    int sum;
    if (link_state[port] != LinkUp) return 2047;
    sum = 0;
    for (int v = 3 * msg_class; v < 3 * msg_class + 3; v++) sum += int'(credit_used[port][v]);
    return estimate_of(sum, sleep_req[port] || sleep_ack[port], int'(cfg.sleep_penalty));
  endfunction

  function automatic int far_group(int port);
    return (int'(cfg.group_id) + int'(cfg.port[port].neighbour) + 1) % num_groups;
  endfunction

  // Stimulus for the estimator: a few ports change each cycle
  task automatic drive_counts();
    int changes;
    changes = $urandom % 6;
    for (int i = 0; i < changes; i++) begin
      int port;
      int vc;
      port = $urandom % NumPorts;
      vc = $urandom % NumVcs;
      case ($urandom % 20)
        0: credit_used[port][vc] = CountWidth'(512);
        1: credit_used[port][vc] = CountWidth'(1023 - $urandom % 4);
        2, 3, 4: credit_used[port][vc] = '0;
        default: credit_used[port][vc] = CountWidth'(tight ? $urandom % 4 : $urandom % 40);
      endcase
    end
    if ($urandom % 4 == 0) begin
      int port;
      port = $urandom % NumPorts;
      case ($urandom % 4)
        0: sleep_req[port] = !sleep_req[port];
        1: sleep_ack[port] = !sleep_ack[port];
        default: begin
          sleep_req[port] = 1'b0;
          sleep_ack[port] = 1'b0;
        end
      endcase
    end

    // Links fall and come back, mostly on the global ports
    if ($urandom % 8 == 0) begin
      int port;
      port = ($urandom % 2 == 0) ? Cfg.deep_first + $urandom % (Cfg.deep_last - Cfg.deep_first + 1)
          : $urandom % NumPorts;
      case ($urandom % 4)
        0: link_state[port] = LinkDown;
        1: link_state[port] = LinkFlush;
        default: link_state[port] = LinkUp;
      endcase
    end
  endtask

  task automatic drive_head();
    head_src_group = GroupWidth'($urandom % num_groups);
    head_dst_group = GroupWidth'($urandom % num_groups);
    if ($urandom % 4 == 0) head_src_group = cfg.group_id;
    head_class = 1'($urandom);
    head_port = PortWidth'($urandom % NumPorts);
  endtask

  // Re-evaluation rule of the specification
  task automatic check_reeval(int history_index);
    int best;
    int best_estimate;
    int ties;
    int best_any;
    int best_any_sum;
    bit expect_divert;
    best = -1;
    best_estimate = 0;
    best_any = -1;
    best_any_sum = 0;
    ties = 0;
    for (int p = 0; p < NumPorts; p++) begin
      int e;
      int sum;
      if (cfg.port[p].role != RoleGlobal) continue;
      if (far_group(p) == int'(head_src_group) || far_group(p) == int'(head_dst_group)) continue;

      // A port whose link is not up is no candidate, even where its counts would win
      sum = 0;
      for (int v = 3 * head_class; v < 3 * head_class + 3; v++) sum += int'(credit_used[p][v]);
      if (best_any < 0 || sum < best_any_sum) begin
        best_any = p;
        best_any_sum = sum;
      end
      if (!port_up[history_index][p]) continue;
      e = expected_estimate[history_index][p][head_class];
      if (best >= 0 && e == best_estimate) ties++;
      if (best < 0 || e < best_estimate) begin
        best = p;
        best_estimate = e;
      end
    end
    expect_divert = best >= 0
        && ugal_detour(expected_estimate[history_index][head_port][head_class], best_estimate,
                       int'(cfg.ugal_threshold));
    if (best < 0) no_candidate++;
    else if (expect_divert) diverted++;
    else kept_minimal++;
    if (ties > 0) tied++;
    if (best_any >= 0 && !port_up[history_index][best_any]) down_passed_over++;
    if (divert != expect_divert) begin
      error($sformatf("re-evaluation of src %0d dst %0d class %0d port %0d: divert %0d, expected %0d (candidate %0d)",
                      head_src_group, head_dst_group, head_class, head_port, divert, expect_divert, best));
    end else if (divert && (int'(divert_port) != best || int'(divert_group) != far_group(best))) begin
      error($sformatf("diverted to port %0d group %0d, expected port %0d group %0d", divert_port, divert_group,
                      best, far_group(best)));
    end
    if (divert_choice != ((best < 0) ? '0 : (LastGlobal - FirstGlobal + 1)'(1) << (best - FirstGlobal))) begin
      error($sformatf("candidate %b, expected port %0d", divert_choice, best));
    end
  endtask

  // Source decision of the specification
  task automatic drive_routes(bit histogram_phase, node_id_t histogram_dst);
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < 2; c++) begin
        int e;
        case ($urandom % 16)
          0: e = 2047;
          1: e = 200 + $urandom % 800;
          default: e = tight ? $urandom % 6 : $urandom % 64;
        endcase
        route_estimate[p][c] = EstimateWidth'(e);
      end
    end
    for (int c = 0; c < 2; c++) begin
      node_id_t dst;
      route_valid_in[c] = settle == 0 && $urandom % 3 != 0;
      dst.group  = GroupWidth'($urandom % num_groups);
      dst.router = RouterWidth'($urandom % num_routers);
      dst.term   = TermWidth'($urandom % 8);
      case ($urandom % 20)
        0: dst.term = TermWidth'(8 + $urandom % 7);
        1: dst.group = GroupWidth'(num_groups + $urandom % 4);
        2, 3: dst.group = cfg.group_id;
        4: dst.term = LoopTerm;
        default: ;
      endcase
      if (histogram_phase) dst = histogram_dst;
      route_dst[c] = dst;
      if (route_valid_in[c]) begin
        pending_t item;
        item.due  = cycle + 2;
        item.dst  = dst;
        item.mode = cfg.mode[c];
        pending[c].push_back(item);
      end
    end
  endtask

  task automatic check_route(int c);
    pending_t item;
    route_result_t minimal;
    string fault;
    string outcome;
    if (!route_valid_out[c]) begin
      if (pending[c].size() > 0 && pending[c][0].due <= cycle) error($sformatf("class %0d: decision missing", c));
      return;
    end
    if (pending[c].size() == 0 || pending[c][0].due != cycle) begin
      error($sformatf("class %0d: decision out of turn", c));
      return;
    end
    item = pending[c].pop_front();
    minimal = model.here(item.dst, '0);
    if (route_drop[c] != minimal.drop) begin
      error($sformatf("class %0d to %p: drop %0d, expected %0d", c, item.dst, route_drop[c], minimal.drop));
      return;
    end
    if (minimal.drop) return;
    if (route_state[c].nonminimal) drawn[int'(route_state[c].intermediate)]++;
    fault = decision_ref.check(item.dst, c, item.mode, int'(route_port[c]), route_state[c], 1, route_estimate,
                               outcome);
    if (fault != "") error($sformatf("class %0d to %p: %s", c, item.dst, fault));
    decisions[outcome]++;
  endtask

  // Configuration of one phase
  function automatic void configure();
    cfg = product_cfg(num_groups, num_routers, $urandom % num_groups, $urandom % num_routers, Cfg.loop_port);
    cfg.mode[0] = mode_e'($urandom % 4);
    cfg.mode[1] = mode_e'($urandom % 4);
    cfg.ugal_threshold = ($urandom % 3 == 0) ? 8'($urandom) : 8'($urandom % 8);
    cfg.sleep_penalty = ($urandom % 4 == 0) ? CountWidth'($urandom) : CountWidth'($urandom % 64);
    if (tight) cfg.sleep_penalty = CountWidth'($urandom % 3);
    model = new(cfg, Cfg.loop_port);
    decision_ref = new(cfg, Cfg.loop_port);
    $display("phase: group %0d router %0d of %0d x %0d, modes %s %s, threshold %0d, penalty %0d", cfg.group_id,
             cfg.router_id, num_groups, num_routers, cfg.mode[0].name(), cfg.mode[1].name(), cfg.ugal_threshold,
             cfg.sleep_penalty);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    int phases;
    num_groups = 9;
    num_routers = 4;
    phases = 8;
    void'($value$plusargs("groups=%d", num_groups));
    void'($value$plusargs("routers=%d", num_routers));
    void'($value$plusargs("phases=%d", phases));
    tight = $test$plusargs("tight");
    errors = 0;
    credit_used = '0;
    sleep_req = '0;
    sleep_ack = '0;
    link_state = {NumPorts{LinkUp}};
    link_down_seen = 0;
    down_passed_over = 0;
    route_valid_in = '0;
    route_dst = '0;
    route_estimate = '0;
    head_src_group = '0;
    head_dst_group = '0;
    head_class = 1'b0;
    head_port = '0;
    configure();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase <= phases; phase++) begin
      bit histogram_phase;
      node_id_t histogram_dst;
      int length;
      histogram_phase = phase == phases;
      if (phase > 0) configure();
      if (histogram_phase) begin
        cfg.mode[0] = ModeValiant;
        cfg.mode[1] = ModeValiant;
        histogram_dst.group = GroupWidth'((int'(cfg.group_id) + 1 + $urandom % (num_groups - 1)) % num_groups);
        histogram_dst.router = '0;
        histogram_dst.term = '0;
        drawn.delete();
      end
      settle = 4;
      length = histogram_phase ? 3000 : 1500;
      for (int step = 0; step < length; step++) begin
        @(negedge clk);
        drive_counts();
        drive_head();
        drive_routes(histogram_phase, histogram_dst);
        for (int p = 0; p < NumPorts; p++)
          for (int c = 0; c < 2; c++) expected_estimate[int'(cycle % History)][p][c] = spec_estimate(p, c);
        for (int p = 0; p < NumPorts; p++) begin
          port_up[int'(cycle % History)][p] = link_state[p] == LinkUp;
          if (link_state[p] != LinkUp && cfg.port[p].role == RoleGlobal) link_down_seen++;
        end
        #1;

        // Estimates lag two cycles, and the table needs those cycles after a configuration change
        if (settle == 0) begin
          int history_index;
          history_index = int'((cycle + History - 2) % History);
          for (int p = 0; p < NumPorts; p++) begin
            for (int c = 0; c < 2; c++) begin
              int e;
              e = expected_estimate[history_index][p][c];
              estimates_checked++;
              if (e == 2047) saturated++;
              if (sleep_req[p] || sleep_ack[p]) penalised++;
              if (int'(estimate[p][c]) != e)
                error($sformatf("estimate of port %0d class %0d is %0d, expected %0d", p, c, estimate[p][c], e));
            end
          end
          check_reeval(history_index);
        end
        for (int c = 0; c < 2; c++) check_route(c);
        if (settle > 0) settle--;
      end

      // Let the last decisions come out before the configuration changes
      @(negedge clk);
      route_valid_in = '0;
      for (int i = 0; i < 3; i++) begin
        #1;
        for (int c = 0; c < 2; c++) check_route(c);
        @(negedge clk);
      end

      if (histogram_phase && num_groups >= 3) begin
        int eligible;
        int total;
        eligible = num_groups - 2;
        total = 0;
        foreach (drawn[g]) total += drawn[g];
        for (int g = 0; g < num_groups; g++) begin
          int count;
          if (g == int'(cfg.group_id) || g == int'(histogram_dst.group)) continue;
          count = drawn.exists(g) ? drawn[g] : 0;
          if (eligible <= 16 && (count * eligible * 2 < total || count * eligible > total * 2))
            error($sformatf("group %0d drawn %0d times of %0d over %0d eligible groups", g, count, total, eligible));
          if (count == 0 && eligible <= 64) error($sformatf("group %0d never drawn in %0d draws", g, count));
        end
        $display("Valiant draws: %0d over %0d eligible groups", total, eligible);
      end
    end

    foreach (decisions[key]) $display("%-20s %0d", key, decisions[key]);
    $display("%0d estimates checked, %0d saturated, %0d charged the penalty", estimates_checked, saturated,
             penalised);
    $display("re-evaluations: %0d diverted, %0d kept minimal, %0d without a candidate, %0d with tied estimates",
             diverted, kept_minimal, no_candidate, tied);
    $display("%0d global port cycles with the link not up, %0d re-evaluations passing over a port not up",
             link_down_seen, down_passed_over);
    if (estimates_checked == 0 || saturated == 0 || penalised == 0) error("estimate cases not reached");
    if (link_down_seen == 0) error("no global link went down");
    if (num_groups >= 3) begin
      if (diverted == 0 || kept_minimal == 0) error("re-evaluation outcomes not reached");
      if (down_passed_over == 0) error("no re-evaluation passed over a port whose link was not up");
      if (decisions.num() < 3) error("too few source decision outcomes reached");
    end
    if (errors > 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
