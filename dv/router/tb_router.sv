// Router-level testbench
module tb;
  import cj_pkg::*;
  import cj_link_pkg::*;
  import cj_route_model_pkg::*;
  import cj_net_builder_pkg::*;
  import cj_router_scoreboard_pkg::*;

`ifdef CJ_PRODUCT
  localparam cfg_t Cfg = DefaultCfg;
`else
  localparam cfg_t Cfg = cj_test_cfg_pkg::eight_port_cfg(5);
`endif
  localparam int NumPorts = Cfg.num_ports;
  localparam int NumVcs = Cfg.num_vcs;

  logic clk;
  logic rst_n;
  router_cfg_t cfg;
  flit_t [NumPorts-1:0] rx_flit;
  credit_t [NumPorts-1:0] rx_credit;
  flit_t [NumPorts-1:0] tx_flit;
  credit_t [NumPorts-1:0] tx_credit;
  logic [NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] credit_used;
  logic [NumPorts-1:0] tx_sleep_req;
  logic [NumPorts-1:0] tx_sleep_ack;
  logic [NumPorts-1:0] link_up;
  logic drained;
  logic [NumPorts-1:0] link_ready;
  logic [NumPorts-1:0] drop_event;
  logic [NumPorts-1:0] discard_event;
  int drop_events;

  // Scoreboard that also knows the progressive re-evaluation. With exact set it decides each
  // re-evaluation from the ports' sleep state, which is the whole estimate only while the router
  // is drained, and otherwise it accepts the minimal port or any eligible global port.
  class cj_reeval_board extends cj_router_scoreboard;
    bit exact;
    bit stable;
    bit sleeping[MaxPorts];
    int reevaluated;
    int diverts;
    int open_decisions[int];
    longint last_arrival[string];

    function new(cj_route_model model, int num_ports, int num_vcs);
      super.new(model, num_ports, num_vcs);
    endfunction

    function int far_group(int port);
      return (int'(model.cfg.group_id) + int'(model.cfg.port[port].neighbour) + 1) % model.num_groups();
    endfunction

    function bit eligible(int port, head_t head);
      return model.cfg.port[port].role == RoleGlobal && far_group(port) != int'(head.src.group) &&
          far_group(port) != int'(head.dst.group);
    endfunction

    function bit reevaluates(cj_packet packet);
      return packet.head.route.progressive && model.cfg.port[packet.in_port].role == RoleLocal
          && packet.head.dst.group != model.cfg.group_id && packet.in_vc % VcsPerClass == 0;
    endfunction

    function int estimate(int port);
      return sleeping[port] ? int'(model.cfg.sleep_penalty) : 0;
    endfunction

    function void forget_order(cj_packet_record record);
      string key;
      key = order_key(record.packet.in_port, record.packet.in_vc, record.expected_port);
      foreach (order[key][i]) begin
        if (order[key][i] == record.packet.id) begin
          order[key].delete(i);
          break;
        end
      end
    endfunction

    // Moves a packet's expectation to the port it takes
    function void settle_port(cj_packet_record record, int port, bit at_departure);
      head_t head;
      string key;
      forget_order(record);
      head = record.packet.head;
      head.route.progressive = 1'b0;
      if (port != record.expected_port) begin
        head.route.nonminimal = 1'b1;
        head.route.intermediate = GroupWidth'(far_group(port));
        record.expected_vc = record.packet.in_vc + 1;
        diverts++;
      end
      record.packet.head = head;
      record.expected_port = port;
      key = order_key(record.packet.in_port, record.packet.in_vc, port);

      // Settled at departure, so no later packet of its VC may have left that port already
      if (at_departure) begin
        if (last_arrival.exists(key) && last_arrival[key] > record.arrival[0])
          error($sformatf("packet %0d left port %0d behind a later packet from its VC", record.packet.id, port));
        order[key].push_front(record.packet.id);
      end else begin
        order[key].push_back(record.packet.id);
      end
    endfunction

    virtual function void rx_flit(int port, cj_packet packet, int index, longint now);
      cj_packet_record record;
      head_t head;
      super.rx_flit(port, packet, index, now);
      if (index != 0 || !records.exists(packet.id)) return;
      record = records[packet.id];
      if (record.drop || !packet.head.route.progressive) return;
      if (!reevaluates(packet)) begin
        head = record.packet.head;
        head.route.progressive = model.cfg.port[packet.in_port].role == RoleTerminal
            && model.cfg.port[record.expected_port].role == RoleLocal;
        record.packet.head = head;
        return;
      end
      reevaluated++;
      if (exact) begin
        int best;
        best = -1;
        if (!stable) error($sformatf("packet %0d re-evaluated outside a quiet window", packet.id));
        for (int p = 0; p < num_ports; p++)
        if (eligible(p, packet.head) && (best < 0 || estimate(p) < estimate(best))) best = p;
        if (best >= 0 && 3 * estimate(record.expected_port) > 5 * estimate(best) + int'(model.cfg.ugal_threshold))
          settle_port(record, best, 0);
        else settle_port(record, record.expected_port, 0);
      end else begin
        open_decisions[packet.id] = record.expected_port;
        forget_order(record);
      end
    endfunction

    virtual function void tx_flit(int port, flit_t flit, longint now);
      if (flit.head) begin
        head_t head;
        int id;
        head = head_t'(flit.data);
        id   = int'(head.line[31:0]);
        if (open_decisions.exists(id) && records.exists(id)) begin
          if (port != open_decisions[id] && !eligible(port, records[id].packet.head))
            error($sformatf(
                  "packet %0d left on port %0d, neither its minimal port %0d nor an eligible global port",
                  id,
                  port,
                  open_decisions[id]
                  ));
          else settle_port(records[id], port, 1);
          open_decisions.delete(id);
        end
      end
      super.tx_flit(port, flit, now);
      if (flit.head) begin
        head_t head;
        int id;
        head = head_t'(flit.data);
        id   = int'(head.line[31:0]);
        if (records.exists(id))
          last_arrival[order_key(records[id].packet.in_port, records[id].packet.in_vc, port)] = records[id].arrival[0];
      end
    endfunction
  endclass

  cj_route_model model;
  cj_reeval_board board;
  int next_id;
  string scenario;
  int packets_per_port;
  longint max_cycles;
  int terminals[$];
  int locals[$];
  int globals[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  cj_router #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .rx_flit_i(rx_flit),
      .rx_credit_o(rx_credit),
      .tx_flit_o(tx_flit),
      .tx_credit_i(tx_credit),
      .tx_sleep_req_o(tx_sleep_req),
      .tx_sleep_ack_i(tx_sleep_ack),
      .link_up_i(link_up),
      .link_ready_o(link_ready),
      .drained_o(drained),
      .drop_event_o(drop_event),
      .discard_event_o(discard_event),
      .credit_used_o(credit_used),
      .divert_event_o(divert_event)
  );

  always @(posedge clk) begin
    if (!rst_n) drop_events <= 0;
    else drop_events <= drop_events + $countones(drop_event) + $countones(discard_event);
  end

  logic [NumPorts-1:0] divert_event;
  logic [NumPorts-1:0] sleeping_last;
  int divert_events;
  int quiet_cycles;

  always @(posedge clk) begin
    if (!rst_n) divert_events <= 0;
    else divert_events <= divert_events + $countones(divert_event);
  end

  // Sleep state seen by the scoreboard, and how long it and the drained status have held
  always @(posedge clk) begin
    if (!rst_n || !drained || (tx_sleep_req | tx_sleep_ack) != sleeping_last) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    sleeping_last <= tx_sleep_req | tx_sleep_ack;
    if (board != null) begin
      for (int p = 0; p < NumPorts; p++) board.sleeping[p] = tx_sleep_req[p] || tx_sleep_ack[p];
      board.stable = quiet_cycles >= 4;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_link
    cj_link_model #(
        .PortIndex(p)
    ) link (
        .clk_i(clk),
        .rst_ni(rst_n),
        .link_up_i(link_up[p]),
        .flit_o(rx_flit[p]),
        .credit_i(rx_credit[p]),
        .flit_i(tx_flit[p]),
        .credit_o(tx_credit[p]),
        .sleep_req_i(tx_sleep_req[p]),
        .sleep_ack_o(tx_sleep_ack[p])
    );
  end

  // Receiving buffers: the router input on the receive side, the far end on the transmit side
  function automatic int in_cap(int port, int msg_class);
    return cfg.port[port].role == RoleGlobal ? int'(cfg.class_cap_global[msg_class])
                                             : int'(cfg.class_cap_local[msg_class]);
  endfunction

  function automatic int out_depth(int port);
    case (cfg.port[port].role)
      RoleGlobal: return Cfg.deep_depth;
      RoleTerminal: return Cfg.eject_depth;
      default: return Cfg.shallow_depth;
    endcase
  endfunction

  // The ejection buffer keeps a fixed pool of 16 flits per class
  localparam int EjectClassPool = 16;

  function automatic int out_cap(int port, int msg_class);
    return cfg.port[port].role == RoleTerminal ? EjectClassPool : in_cap(port, msg_class);
  endfunction

  logic [NumPorts-1:0][CountWidth-1:0] in_depth_of;
  logic [NumPorts-1:0][CountWidth-1:0] out_depth_of;
  logic [NumPorts-1:0][1:0][CountWidth-1:0] in_cap_of;
  logic [NumPorts-1:0][1:0][CountWidth-1:0] out_cap_of;
  int unsigned rx_packets[NumPorts];
  int unsigned rx_filled[NumPorts];
  int unsigned tx_packets[NumPorts];
  int unsigned tx_filled[NumPorts];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      in_depth_of[p]  <= CountWidth'(port_depth(Cfg, p));
      out_depth_of[p] <= CountWidth'(out_depth(p));
      for (int c = 0; c < 2; c++) begin
        in_cap_of[p][c]  <= CountWidth'(in_cap(p, c));
        out_cap_of[p][c] <= CountWidth'(out_cap(p, c));
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check
    cj_link_check #(
        .NumVcs(NumVcs),
        .Name  ($sformatf("input %0d", p))
    ) rx_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .link_up_i  (link_up[p]),
        .flit_i     (rx_flit[p]),
        .credit_i   (rx_credit[p]),
        .depth_i    (in_depth_of[p]),
        .class_cap_i(in_cap_of[p]),
        .packets_o  (rx_packets[p]),
        .filled_o   (rx_filled[p])
    );

    cj_link_check #(
        .NumVcs(NumVcs),
        .Name  ($sformatf("output %0d", p))
    ) tx_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .link_up_i  (link_up[p]),
        .flit_i     (tx_flit[p]),
        .credit_i   (tx_credit[p]),
        .depth_i    (out_depth_of[p]),
        .class_cap_i(out_cap_of[p]),
        .packets_o  (tx_packets[p]),
        .filled_o   (tx_filled[p])
    );
  end

  // A port holding a received flit whose credit has not come back must not report
  // link ready. Sampled on the falling edge, after the link models have counted.
  int ready_checks;
  int owed_now[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ready_check
    int owed_last;

    always @(negedge clk) begin
      int owed;
      owed = 0;
      for (int v = 0; v < NumVcs; v++) owed += gen_link[p].link.delivered[v] - gen_link[p].link.returned[v];
      if (rst_n && owed > 0 && owed_last > 0) begin
        ready_checks++;
        if (link_ready[p])
          board.error($sformatf("port %0d: link ready with %0d received flits not yet credited", p, owed));
      end
      owed_last   = rst_n ? owed : 0;
      owed_now[p] = owed_last;
    end
  end

  // Credit counts across a link fall. A request picks a VC, owed at the far end (2) or not (1),
  // checks the output's counts against what the link model owes and arms the link model, whose
  // next edge is the fall. Until link-up rises again the counts must read what was owed at the
  // fall or zero, and never anything between.
  int fall_request[NumPorts];
  int fall_vc[NumPorts];
  int fall_episodes[3];
  int fall_checks;

  function automatic string counts_text(int counts[NumVcs]);
    string text;
    text = "";
    for (int v = 0; v < NumVcs; v++) text = {text, $sformatf(" %0d", counts[v])};
    return text;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : gen_fall
    int owed  [NumVcs];
    int watch;

    always @(negedge clk) begin
      int seen[NumVcs];
      int picks[$];
      bit as_owed;
      bit as_reset;
      string seen_text;
      string owed_text;
      for (int v = 0; v < NumVcs; v++) seen[v] = int'(credit_used[p][v]);
      seen_text = counts_text(seen);

      if (fall_request[p] != 0) begin
        picks.delete();
        for (int v = 0; v < NumVcs; v++) begin
          owed[v] = gen_link[p].link.out_occupancy[v];
          if ((owed[v] > 0) == (fall_request[p] == 2)) picks.push_back(v);
        end
        owed_text = counts_text(owed);
        if (seen != owed)
          board.error($sformatf("output %0d: counts%s before the fall, far end holds%s", p, seen_text, owed_text));
        if (picks.size() == 0) begin
          board.error($sformatf("output %0d: no VC fits the fall, far end holds%s", p, owed_text));
          fall_vc[p] = 0;
        end else begin
          fall_vc[p] = picks[$urandom%picks.size()];
        end
        fall_episodes[fall_request[p]]++;
        setting[p].fall_credit_vc = fall_vc[p];
        setting[p].fall_armed = 1;
        fall_request[p] = 0;
        watch = 1;

      end else if (watch == 2 && link_up[p]) begin
        watch = 0;

      end else if (watch != 0) begin
        if (watch == 1 && (link_up[p] || !tx_credit[p].valid || int'(tx_credit[p].vc) != fall_vc[p]))
          board.error($sformatf("output %0d: the credit for VC %0d missed the fall cycle", p, fall_vc[p]));
        watch = 2;
        owed_text = counts_text(owed);
        as_owed = seen == owed;
        as_reset = 1;
        for (int v = 0; v < NumVcs; v++) if (seen[v] != 0) as_reset = 0;
        fall_checks++;
        if (!as_owed && !as_reset)
          board.error($sformatf("output %0d: counts%s while link down, owed at the fall%s", p, seen_text, owed_text));
      end
    end
  end

  // With one packet in the router at a time, a sleep request must not rise once a
  // head for that output has passed the receive register. The request seen at edge
  // E was decided from the cycle before E - 1, so it is held against the packets
  // inside after edge E - 2.
  bit check_sleep;
  int in_router[NumPorts];
  int in_router_last[NumPorts];
  int in_router_before[NumPorts];
  logic [NumPorts-1:0] sleep_req_last;
  int sleep_checks;

  always @(posedge clk) begin
    for (int o = 0; o < NumPorts; o++) begin
      if (check_sleep && tx_sleep_req[o] && !sleep_req_last[o]) begin
        sleep_checks++;
        if (in_router_before[o] > 0)
          board.error($sformatf("output %0d: sleep request rose with a packet for it inside", o));
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      head_t head;
      head = head_t'(rx_flit[p].data);
      if (rx_flit[p].valid && rx_flit[p].head && link_up[p]) in_router[head.lookahead]++;
      if (tx_flit[p].valid && tx_flit[p].tail) in_router[p]--;
    end
    in_router_before = in_router_last;
    in_router_last   = in_router;
    sleep_req_last   = tx_sleep_req;
  end

  // Wake time of every link on the pins, from the first cycle with the request low to the first
  // with the acknowledge low, and the handshake levels of one watched output in every cycle
  longint wake_began[NumPorts];
  int wake_times[NumPorts][$];
  logic [NumPorts-1:0] request_before;
  int watched_port = -1;
  logic [1:0] handshake_at[longint];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n || !link_up[p]) wake_began[p] = -1;
      else if (wake_began[p] >= 0 && !tx_sleep_ack[p]) begin
        wake_times[p].push_back(int'(cycle - wake_began[p]));
        wake_began[p] = -1;
      end else if (request_before[p] && !tx_sleep_req[p] && tx_sleep_ack[p]) wake_began[p] = cycle;
    end
    request_before <= rst_n ? tx_sleep_req : '0;
    if (watched_port >= 0) handshake_at[cycle] = {tx_sleep_req[watched_port], tx_sleep_ack[watched_port]};
  end

  // Packet generation

  function automatic logic [FlitWidth-1:0] random_data();
    logic [FlitWidth-1:0] data;
    for (int i = 0; i < FlitWidth / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  function automatic bit enabled(int port);
    return cfg.port[port].role != RoleDisabled;
  endfunction

  function automatic node_id_t random_node();
    node_id_t node;
    node.group  = GroupWidth'($urandom % model.num_groups());
    node.router = RouterWidth'($urandom % model.num_routers());

    // Favour this group and router so that every port is reachable
    if ($urandom % 4 == 0) begin
      node.group = cfg.group_id;
      if ($urandom % 3 == 0) node.router = cfg.router_id;
    end
    if ($urandom % 10 == 0) node.term = LoopTerm;
    else node.term = TermWidth'(terminals[$urandom%terminals.size()]);
    return node;
  endfunction

  // Builds a packet entering in_port; want_port < 0 takes any enabled output
  int output_mask;
  int vc_mask;
  int length_force;
  bit marks;

  function automatic cj_packet make_packet(int in_port, int want_port, bit allow_drop, int avoid_port = -1);
    cj_packet packet;
    head_t head;
    route_state_t route;
    route_result_t here;
    node_id_t dst;
    int length;
    int hops;
    bit msg_class;

    for (int attempt = 0; attempt < 20000; attempt++) begin
      dst   = random_node();
      route = '0;
      if ($urandom % 5 == 0 && model.num_groups() > 2) begin
        route.nonminimal   = 1'b1;
        route.intermediate = GroupWidth'($urandom % model.num_groups());
        if (route.intermediate == dst.group) continue;
      end
      here = model.here(dst, route);
      if (here.drop) continue;
      if (want_port >= 0 && here.port != want_port) continue;
      if (here.port == avoid_port) continue;
      if (want_port < 0 && !output_mask[here.port]) continue;
      if (here.port >= NumPorts) continue;
      if (!allow_drop && !enabled(here.port)) continue;
      if (here.port == in_port && cfg.port[in_port].role == RoleLoopback) continue;

      head = '0;
      head.dst = dst;
      head.src = random_node();
      head.kind = kind_e'($urandom % 4);
      case (head.kind)
        KindReadReq, KindWriteResp: length = 1;
        KindReadResp: length = 3;
        default: length = 2 + $urandom % 2;
      endcase
      if (length_force > 0) length = length_force;
      head.length = 2'(length);
      head.lookahead = PortWidth'(here.port);
      head.route = here.route;
      head.age = ($urandom % 20 == 0) ? AgeWidth'(16'hfff0 + $urandom % 16) : AgeWidth'($urandom % 4000);
      head.tag = tag_t'($urandom);
      head.line = {10'($urandom), 32'(next_id)};
      head.mask = {$urandom, $urandom};
      head.prot = 3'($urandom);
      head.cache = 4'($urandom);
      head.qos = 4'($urandom);
      head.resp = resp_e'($urandom % 4);

      msg_class = class_of_kind(head.kind);
      hops = $urandom % 3;
      if (model.is_global(here.port) && hops == 2) hops = $urandom % 2;
      if (!vc_mask[vc_of(msg_class, 2'(hops))]) continue;
      if (marks && !head.route.nonminimal && hops == 0 && $urandom % 3 == 0) head.route.progressive = 1'b1;

      packet = new(next_id);
      next_id++;
      packet.in_port = in_port;
      packet.in_vc = int'(vc_of(msg_class, 2'(hops)));
      packet.head = head;
      for (int i = 0; i < length; i++) begin
        flit_t flit;
        flit.valid = 1'b1;
        flit.head = (i == 0);
        flit.tail = (i == length - 1);
        flit.poison = 1'b0;
        flit.vc = VcWidth'(packet.in_vc);
        flit.data = (i == 0) ? FlitWidth'(head) : random_data();
        packet.flits.push_back(flit);
      end
      return packet;
    end
    $fatal(1, "no destination reaches port %0d from port %0d", want_port, in_port);
    return null;
  endfunction

  // Packet the upstream would send although this router must drop it
  function automatic cj_packet make_bad_packet(int in_port);
    cj_packet packet;
    head_t head;
    node_id_t dst;
    int port;
    packet = make_packet(in_port, -1, 0);
    head = packet.head;
    dst = head.dst;
    case ($urandom % 2)
      0: begin
        dst.term = TermWidth'(8 + $urandom % 7);
        dst.router = RouterWidth'((int'(cfg.router_id) + 1) % model.num_routers());
        dst.group = cfg.group_id;
        port = int'(cfg.localport[cfg.router_id][dst.router]);
      end
      default: begin
        dst.group = GroupWidth'(model.num_groups() + $urandom % 8);
        port = globals[$urandom%globals.size()];
        if (!enabled(port)) port = locals[0];
      end
    endcase
    head.dst = dst;
    head.route = '0;
    head.lookahead = PortWidth'(port);
    packet.head = head;
    packet.flits[0].data = FlitWidth'(head);
    if (model.is_global(port) && packet.in_vc % 3 == 2) begin
      packet.in_vc--;
      foreach (packet.flits[i]) packet.flits[i].vc = VcWidth'(packet.in_vc);
    end
    return packet;
  endfunction

  task automatic push(cj_packet packet);
    feed[packet.in_port][packet.in_vc].push_back(packet);
  endtask

  function automatic bit all_done();
    foreach (board.records[id]) if (!board.records[id].drop && !board.records[id].done) return 0;
    return 1;
  endfunction

  function automatic bit feeds_empty();
    for (int p = 0; p < NumPorts; p++) if (pending_flits(p) > 0) return 0;
    return 1;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Runs until every packet has left and every credit is home
  task automatic drain();
    bit home;
    forever begin
      wait_cycles(16);
      if (!feeds_empty() || !all_done()) continue;
      home = 1;
      for (int p = 0; p < NumPorts; p++) if (link_up[p] && (!rx_idle[p] || !tx_idle[p])) home = 0;
      if (home) break;
    end
    wait_cycles(50);
    for (int p = 0; p < NumPorts; p++)
      if (link_up[p] && !rx_idle[p]) board.error($sformatf("port %0d: input credits not home after drain", p));
  endtask

  // Configuration

  function automatic void configure(int num_groups, int num_routers);
    cj_net_builder builder;
    int group;
    int router;
    int local_cap;
    int global_cap;
    int idle;
    int wake;

    if (NumPorts == 32) begin
      for (int p = 0; p < 8; p++) terminals.push_back(p);
      for (int p = 8; p < 23; p++) locals.push_back(p);
      for (int p = 23; p < 31; p++) globals.push_back(p);
    end else begin
      terminals = '{0, 1};
      locals = '{2, 3, 4};
      globals = '{5, 6};
    end
    group  = $urandom % num_groups;
    router = $urandom % num_routers;
    void'($value$plusargs("group=%d", group));
    void'($value$plusargs("router=%d", router));
    builder = new(num_groups, num_routers, group, router);
    builder.set_ports(terminals, locals, globals, Cfg.loop_port);
    cfg = builder.build();

    local_cap = (Cfg.shallow_depth - MaxPacketFlits * NumVcs) * 3 / 4;
    global_cap = (Cfg.deep_depth - MaxPacketFlits * NumVcs) * 3 / 4;
    if ($test$plusargs("tight_caps")) begin
      local_cap  = 6;
      global_cap = 12;
    end
    cfg.class_cap_local = {CountWidth'(local_cap), CountWidth'(local_cap)};
    cfg.class_cap_global = {CountWidth'(global_cap), CountWidth'(global_cap)};
    idle = 0;
    wake = 20;
    void'($value$plusargs("idle=%d", idle));
    void'($value$plusargs("wake=%d", wake));
    cfg.idle_time = 16'(idle);
    cfg.wake_latency = 16'(wake);
    $display("router (%0d, %0d) of %0d groups x %0d routers, %0d ports", group, router, num_groups, num_routers,
             NumPorts);
  endfunction

  function automatic void set_links(int cable_max, int send_low, int release_low, int hold);
    void'($value$plusargs("cable=%d", cable_max));
    void'($value$plusargs("send_low=%d", send_low));
    void'($value$plusargs("release_low=%d", release_low));
    void'($value$plusargs("hold=%d", hold));
    for (int p = 0; p < NumPorts; p++) begin
      cj_link_setting s;
      s = new();
      s.num_vcs = NumVcs;
      s.depth = port_depth(Cfg, p);
      s.class_cap = '{in_cap(p, 0), in_cap(p, 1)};
      s.out_depth = out_depth(p);
      s.out_class_cap = '{out_cap(p, 0), out_cap(p, 1)};
      s.cable_delay = cable_max > 0 ? $urandom % (cable_max + 1) : 0;
      s.credit_delay = cable_max > 0 ? $urandom % (cable_max + 1) : 0;
      s.send_percent = send_low + $urandom % (101 - send_low);
      s.release_percent = release_low + $urandom % (101 - release_low);
      s.hold_cycles = hold;
      s.wake_latency = int'(cfg.wake_latency);
      setting[p] = s;
    end
  endfunction

  // No cable delay, full rate and no backpressure on every link
  function automatic void quiet_links();
    for (int p = 0; p < NumPorts; p++) begin
      setting[p].cable_delay = 0;
      setting[p].credit_delay = 0;
      setting[p].send_percent = 100;
      setting[p].release_percent = 100;
      setting[p].hold_cycles = 0;
    end
  endfunction

  // Scenarios

  task automatic run_random(bit with_drops);
    int input_mask;
    input_mask = -1;
    void'($value$plusargs("inputs=%h", input_mask));
    for (int n = 0; n < packets_per_port; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!enabled(p) || !input_mask[p]) continue;
        if (with_drops && $urandom % 8 == 0) push(make_bad_packet(p));
        else push(make_packet(p, -1, with_drops));
      end
    end
    drain();
    if (with_drops) begin
      int dropped = 0;
      foreach (board.records[id]) if (board.records[id].drop) dropped++;
      $display("%0d packets expected to be dropped, %0d drop events", dropped, drop_events);
      if (dropped == 0) board.error("no packet was meant to be dropped");
    end
  endtask

  task automatic run_hotspot();
    int target;
    int first;
    int last;
    target = locals[0];
    void'($value$plusargs("target=%d", target));
    for (int p = 0; p < NumPorts; p++) begin
      setting[p].send_percent = 100;
      if (p == target) setting[p].release_percent = 100;
    end
    setting[target].hold_cycles = 0;
    for (int n = 0; n < packets_per_port; n++)
      for (int p = 0; p < NumPorts; p++)
        if (enabled(p) && !(p == target && cfg.port[p].role == RoleLoopback)) push(make_packet(p, target, 0));
    first = int'(cycle);
    drain();
    last = int'(cycle);
    $display("hot spot on port %0d: %0d flits out in %0d cycles", target, board.flits_out, last - first);
  endtask

  function automatic bit half_sent(int port);
    for (int v = 0; v < NumVcs; v++) if (board.receiving[port][v] != null) return 1;
    return 0;
  endfunction

  task automatic run_linkdown();
    int victim;
    victim = locals[0];
    void'($value$plusargs("victim=%d", victim));
    for (int round = 0; round < 4; round++) begin
      setting[victim].send_percent = 30;
      for (int n = 0; n < packets_per_port; n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          cj_packet packet;
          if (!enabled(p) || (cfg.port[p].role == RoleLoopback && n % 4 != 0)) continue;
          do packet = make_packet(p, -1, 0, victim); while (p == victim && packet.flits.size() == 1);
          push(packet);
        end
      end

      // Cut the input while packets are half sent
      wait_cycles(20 + $urandom % 60);
      for (int attempt = 0; attempt < 100; attempt++) begin
        setting[victim].paused = 1;
        wait_cycles(4 + setting[victim].cable_delay);
        if (half_sent(victim)) break;
        setting[victim].paused = 0;
        wait_cycles(1 + $urandom % 3);
      end
      link_up[victim] <= 1'b0;
      wait_cycles(100);
      while (!link_ready[victim]) wait_cycles(1);
      link_up[victim] <= 1'b1;
      setting[victim].paused = 0;
      drain();
    end
    $display("link down on port %0d cut %0d packets", victim, board.packets_cut);
    if (board.packets_cut == 0) board.error("no packet was cut by the link going down");
  endtask

  task automatic run_latency();
    int ins[$];
    int outs[$];
    int worst;
    quiet_links();
    worst = 0;
    foreach (terminals[i]) ins.push_back(terminals[i]);
    foreach (locals[i]) if (enabled(locals[i])) ins.push_back(locals[i]);
    foreach (globals[i]) if (enabled(globals[i])) ins.push_back(globals[i]);
    ins.push_back(Cfg.loop_port);
    outs = ins;
    foreach (ins[i]) begin
      foreach (outs[o]) begin
        cj_packet packet;
        if (ins[i] == outs[o] && cfg.port[ins[i]].role == RoleLoopback) continue;
        for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
          packet = make_packet(ins[i], outs[o], 0);
          push(packet);
          while (!board.records.exists(
              packet.id
          ) || !board.records[packet.id].done) begin
            wait_cycles(1);
          end
          if (board.last_head_latency > worst) worst = int'(board.last_head_latency);
          wait_cycles(20);
        end
      end
    end
    drain();
    $display("zero-load head latency at most %0d cycles from receive pins to transmit pins", worst);
    if (worst > 8) board.error($sformatf("zero-load hop of %0d cycles after the receive cycle exceeds 8", worst));
  endtask

  // Packets from every listed input to outputs drawn uniformly from the list. The loopback never
  // sends to itself.
  task automatic push_uniform(int outs[$]);
    for (int n = 0; n < packets_per_port; n++)
      foreach (outs[i]) begin
        int out_port;
        do out_port = outs[$urandom%outs.size()]; while (out_port == outs[i] && outs[i] == Cfg.loop_port);
        push(make_packet(outs[i], out_port, 0));
      end
  endtask

  // Uniform random traffic at full rate on every input. The links send whenever they hold a
  // credit and the downstream buffers drain at once, so the router alone sets the accepted rate.
  task automatic run_throughput();
    int outs[$];
    int warmup;
    int window;
    int cable;
    int total;
    int port_flits[NumPorts];
    real accepted;
    string line;
    warmup = 500;
    window = 2000;
    cable  = 2;
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("cable=%d", cable));
    quiet_links();
    for (int p = 0; p < NumPorts; p++) begin
      setting[p].cable_delay  = cable;
      setting[p].credit_delay = cable;
      if (enabled(p)) outs.push_back(p);
    end

    push_uniform(outs);

    wait_cycles(warmup);
    for (int p = 0; p < NumPorts; p++) port_flits[p] = 0;
    for (int cycle_index = 0; cycle_index < window; cycle_index++) begin
      @(negedge clk);
      foreach (outs[i]) begin
        if (tx_flit[outs[i]].valid) port_flits[outs[i]]++;
        if (pending_flits(outs[i]) == 0) board.error($sformatf("port %0d ran out of packets in the window", outs[i]));
      end
    end
    total = 0;
    line  = "throughput per output:";
    foreach (outs[i]) begin
      total += port_flits[outs[i]];
      line = {line, $sformatf(" %0d %0.3f", outs[i], real'(port_flits[outs[i]]) / real'(window))};
    end
    accepted = real'(total) / real'(outs.size() * window);
    $display("%s", line);
    $display("uniform random, full rate on %0d inputs, cable %0d: accepted %0.3f flits per port per cycle",
             outs.size(), cable, accepted);
    drain();
  endtask

  // Latest departure of a head whose output sleeps, counted from its receive cycle. A head whose
  // route computation starts late has a zero-load hop of 9 instead of 8.
  function automatic int wake_bound(bit late);
    int bound;
    bound = int'(cfg.wake_latency) + 6;
    return (bound > 8 + int'(late)) ? bound : 8 + int'(late);
  endfunction

  task automatic run_wake();
    int wake;
    int worst;
    int asleep;
    asleep = 0;
    wake   = int'(cfg.wake_latency);
    worst  = 0;
    quiet_links();
    for (int p = 0; p < NumPorts; p++) setting[p].wake_worst = 1;
    check_sleep = 1;
    for (int n = 0; n < packets_per_port; n++) begin
      cj_packet packet;
      int in_port;
      do in_port = $urandom % NumPorts; while (!enabled(in_port));
      wait_cycles(int'(cfg.idle_time) + 20 + $urandom % 8);
      packet = make_packet(in_port, -1, 0);
      if (tx_sleep_ack[packet.head.lookahead]) asleep++;
      push(packet);
      while (!board.records.exists(packet.id) || !board.records[packet.id].done) wait_cycles(1);
      if (board.last_head_latency > worst) worst = int'(board.last_head_latency);
      if (board.last_head_latency > wake_bound(0))
        board.error($sformatf(
                    "packet %0d to sleeping port %0d took %0d cycles, wake latency %0d",
                    packet.id,
                    packet.head.lookahead,
                    board.last_head_latency,
                    wake
                    ));
    end
    drain();
    $display("wake: worst head latency %0d cycles with wake latency %0d, %0d of %0d packets found their port asleep",
             worst, wake, asleep, packets_per_port);
    if (asleep == 0) board.error("no packet met a sleeping port");
  endtask

  // A head arriving in every phase of the idle timer's expiry. Each trial makes the
  // output busy with one packet, waits a swept gap and sends the probe packet.
  task automatic run_expiry();
    int outs  [$];
    int gaps;
    int worst;
    int wake;
    wake = int'(cfg.wake_latency);
    quiet_links();
    for (int p = 0; p < NumPorts; p++) setting[p].wake_worst = 1;
    foreach (locals[i]) if (enabled(locals[i])) outs.push_back(locals[i]);
    foreach (globals[i]) if (enabled(globals[i])) outs.push_back(globals[i]);
    outs.push_back(terminals[0]);
    gaps = int'(cfg.idle_time) + 8;
    worst = 0;
    check_sleep = 1;
    foreach (outs[o]) begin
      for (int gap = 0; gap < gaps; gap++) begin
        cj_packet packet;
        int in_port;
        do in_port = $urandom % NumPorts; while (!enabled(in_port) || in_port == Cfg.loop_port);
        packet = make_packet(in_port, outs[o], 0);
        push(packet);
        while (!board.records.exists(packet.id) || !board.records[packet.id].done) wait_cycles(1);
        wait_cycles(gap);
        do in_port = $urandom % NumPorts; while (!enabled(in_port) || in_port == Cfg.loop_port);
        packet = make_packet(in_port, outs[o], 0);
        push(packet);
        while (!board.records.exists(packet.id) || !board.records[packet.id].done) wait_cycles(1);
        if (board.last_head_latency > worst) worst = int'(board.last_head_latency);
        if (board.last_head_latency > wake_bound(0))
          board.error(
              $sformatf(
              "output %0d, gap %0d: head took %0d cycles, wake latency %0d", outs[o], gap, board.last_head_latency, wake
              ));
      end
    end
    drain();
    check_sleep = 0;
    $display("expiry: %0d outputs x %0d gaps, worst head latency %0d cycles with wake latency %0d", outs.size(), gaps,
             worst, wake);
    $display("expiry: %0d sleep requests checked against the packets inside", sleep_checks);
    if (sleep_checks == 0) board.error("no sleep request rose during the sweep");
  endtask

  // Flits held in one input port behind a stalled output; link ready must stay low
  // until they have left and been credited.
  task automatic run_ready();
    int victim;
    int target;
    int held_cycles;
    victim = locals[0];
    target = locals[1];
    quiet_links();
    setting[target].release_percent = 0;
    for (int n = 0; n < packets_per_port; n++) push(make_packet(victim, target, 0));
    held_cycles = 0;
    for (int t = 0; t < 400; t++) begin
      wait_cycles(1);
      if (owed_now[victim] > 0) held_cycles++;
    end
    if (held_cycles < 300) board.error($sformatf("port %0d held flits in only %0d of 400 cycles", victim, held_cycles));
    if (link_ready[victim]) board.error($sformatf("port %0d: link ready with flits buffered", victim));
    setting[target].release_percent = 100;
    drain();
    wait_cycles(4);
    if (!link_ready[victim]) board.error($sformatf("port %0d: link ready low after the drain", victim));
    $display("ready: port %0d held flits for %0d cycles, %0d link ready checks", victim, held_cycles, ready_checks);
  endtask

  // Marked head from the source group that this router re-evaluates, minimal toward group dst_group
  function automatic cj_packet make_probe(int in_port, int minimal_port, int dst_group, int length);
    cj_packet packet;
    head_t head;
    int msg_class;
    length_force = length;
    do
    packet = make_packet(in_port, minimal_port, 0);
    while (int'(packet.head.dst.group) != dst_group || packet.head.route.nonminimal);
    length_force = 0;
    head = packet.head;
    head.route = '0;
    head.route.progressive = 1'b1;
    head.src.group = cfg.group_id;
    head.src.router = RouterWidth'((int'(cfg.router_id) + 1) % model.num_routers());
    msg_class = int'(class_of_kind(head.kind));
    packet.head = head;
    packet.in_vc = int'(vc_of(msg_class[0], 2'd0));
    foreach (packet.flits[i]) packet.flits[i].vc = VcWidth'(packet.in_vc);
    packet.flits[0].data = FlitWidth'(head);
    return packet;
  endfunction

  task automatic wait_done(cj_packet packet);
    while (!board.records.exists(packet.id) || !board.records[packet.id].done) wait_cycles(1);
  endtask

  // Re-evaluation at zero load against the sleeping ports, then a run of back-to-back heads
  task automatic run_progressive();
    int wake;
    int zero_load;
    int asleep_kept;
    int worst_asleep;
    int outcomes[string];
    wake = int'(cfg.wake_latency);
    zero_load = -1;
    worst_asleep = 0;
    asleep_kept = 0;
    quiet_links();
    board.exact = 1;
    for (int n = 0; n < packets_per_port; n++) begin
      int minimal_port;
      int other_port;
      int dst_group;
      bit minimal_awake;
      bit other_awake;
      cj_packet probe;
      cj_packet warm[$];
      cj_packet_record record;
      string outcome;

      minimal_port = globals[$urandom%globals.size()];
      other_port = globals[0] == minimal_port ? globals[1] : globals[0];
      dst_group = board.far_group(minimal_port);
      minimal_awake = 1'($urandom);
      other_awake = 1'($urandom);

      // Everything asleep, then one packet through each port that should be awake
      for (int i = 0; i < 2000 && !(tx_sleep_ack[minimal_port] && tx_sleep_ack[other_port]); i++) wait_cycles(1);
      if (minimal_awake) warm.push_back(make_packet(terminals[0], minimal_port, 0));
      if (other_awake) warm.push_back(make_packet(terminals[0], other_port, 0));
      foreach (warm[i]) push(warm[i]);
      foreach (warm[i]) wait_done(warm[i]);
      for (int i = 0; i < 200 && quiet_cycles < 6; i++) wait_cycles(1);
      if (board.sleeping[minimal_port] == minimal_awake || board.sleeping[other_port] == other_awake)
        board.error($sformatf("ports %0d and %0d not in the intended sleep state", minimal_port, other_port));

      probe = make_probe(locals[$urandom%locals.size()], minimal_port, dst_group, 1 + $urandom % 3);
      push(probe);
      wait_done(probe);
      record = board.records[probe.id];
      if (record.expected_port != minimal_port) outcome = "diverted to an awake port";
      else if (!minimal_awake) outcome = "kept on its sleeping port";
      else outcome = "kept minimal";
      outcomes[outcome]++;

      // Hop latency: the late zero-load hop, or the wake bound for a sleeping port
      if (!minimal_awake && record.expected_port == minimal_port) begin
        asleep_kept++;
        if (board.last_head_latency > worst_asleep) worst_asleep = int'(board.last_head_latency);
        if (board.last_head_latency > wake_bound(1))
          board.error($sformatf(
                      "re-evaluated head for sleeping port %0d took %0d cycles, wake latency %0d",
                      minimal_port,
                      board.last_head_latency,
                      wake
                      ));
      end else begin
        if (zero_load < 0) zero_load = int'(board.last_head_latency);
        if (board.last_head_latency != 9)
          board.error($sformatf(
                      "re-evaluated head took %0d cycles after its receive cycle, expected 9", board.last_head_latency
                      ));
      end
    end

    // Heads back to back on one input, marked and unmarked, decided under their own load
    board.exact = 0;
    for (int burst = 0; burst < 8; burst++) begin
      int in_port;
      in_port = locals[$urandom%locals.size()];
      for (int i = 0; i < 6; i++) begin
        int minimal_port;
        cj_packet packet;
        minimal_port = globals[$urandom%globals.size()];
        if ($urandom % 3 == 0) begin
          length_force = 1;
          packet = make_packet(in_port, -1, 0);
          length_force = 0;
          packet.in_vc = int'(vc_of(class_of_kind(packet.head.kind), 2'd0));
          foreach (packet.flits[f]) packet.flits[f].vc = VcWidth'(packet.in_vc);
        end else begin
          packet = make_probe(in_port, minimal_port, board.far_group(minimal_port), 1);
        end
        push(packet);
      end
      wait_cycles(40 + $urandom % 40);
    end
    drain();

    foreach (outcomes[key]) $display("progressive probe %s: %0d", key, outcomes[key]);
    $display(
        "progressive: zero-load re-evaluated hop %0d cycles after the receive cycle, worst %0d cycles to a sleeping port with wake latency %0d, %0d of %0d re-evaluations diverted",
        zero_load, worst_asleep, wake, board.diverts, board.reevaluated);
    if (!outcomes.exists(
            "kept minimal"
        ) || !outcomes.exists(
            "kept on its sleeping port"
        ) || (3 * int'(cfg.sleep_penalty) > int'(cfg.ugal_threshold)) != outcomes.exists(
            "diverted to an awake port"
        ))
      board.error("re-evaluation outcomes differ from what the penalty and threshold allow");
  endtask

  // Bank each VC of the headrun input writes next, for the log
  localparam int HeadrunPort = (NumPorts == 32) ? 8 : 2;
  logic [NumVcs-1:0] headrun_banks;
  assign headrun_banks = dut.g_input[HeadrunPort].u_input_port.u_receive.next_bank_q;

  // Runs of eight one-flit heads, one per cycle on one local input, each for an idle output. Every
  // head must keep the zero-load hop. +mixed alternates VC 0 and VC 3 and shifts the bank phase of
  // VC 3 between runs, +prog marks the heads for re-evaluation, and +rate streams one-flit packets
  // of one VC to one output instead.
  task automatic run_headrun();
    int in_port;
    int outs[$];
    int vcs[$];
    int hop;
    int worst;
    bit progressive;
    bit mixed;
    in_port = HeadrunPort;
    progressive = $test$plusargs("prog");
    mixed = $test$plusargs("mixed");
    quiet_links();
    board.exact = 0;
    if ($test$plusargs("rate")) begin
      run_head_rate(in_port);
      return;
    end
    hop = progressive ? 9 : 8;
    for (int k = 0; k < 8; k++) begin
      vcs.push_back((mixed && k % 2 == 1) ? 3 : 0);
      if (progressive) outs.push_back(globals[k%2]);
      else outs.push_back((k % 4 < 2) ? terminals[k%2] : globals[k%2]);
    end
    worst = 0;
    wait_cycles(30);
    for (int run = 0; run < 4; run++) begin
      cj_packet packets[$];
      string line;

      // One extra packet on VC 3 turns its bank phase against VC 0
      if (mixed && run % 2 == 1) begin
        cj_packet shift;
        shift = make_on_vc(in_port, terminals[0], 3, 1);
        push(shift);
        wait_done(shift);
        wait_cycles(40);
      end
      line = $sformatf("headrun %0d, next banks VC 0 %0d VC 3 %0d, hops:", run, headrun_banks[0],
                       headrun_banks[3]);

      foreach (outs[k]) begin
        cj_packet packet;
        if (progressive) begin
          do packet = make_probe(in_port, outs[k], board.far_group(outs[k]), 1);
          while (packet.in_vc != vcs[k]);
        end else begin
          packet = make_on_vc(in_port, outs[k], vcs[k], 1);
        end
        packets.push_back(packet);
        push(packet);
        wait_cycles(1);
      end
      foreach (packets[k]) wait_done(packets[k]);

      foreach (packets[k]) begin
        cj_packet_record record;
        int taken;
        record = board.records[packets[k].id];
        taken = int'(record.departure[0] - record.arrival[0]);
        line = {line, $sformatf(" %0d (port %0d)", taken, record.expected_port)};
        if (k > 0 && board.records[packets[k-1].id].arrival[0] + 1 != record.arrival[0])
          board.error($sformatf("headrun %0d: head %0d not received in the cycle after head %0d", run, k + 1, k));
        if (taken > worst) worst = taken;
        if (taken != hop)
          board.error($sformatf("headrun %0d: head %0d on VC %0d took %0d cycles, expected %0d", run, k + 1,
                                packets[k].in_vc, taken, hop));
      end
      $display("%s", line);
      wait_cycles(40);
    end
    drain();
    $display("headrun: worst hop %0d cycles, expected %0d for every head", worst, hop);
  endtask

  // One-flit packets of one VC from one input to one output, sent as fast as the link allows
  task automatic run_head_rate(int in_port);
    int out_port;
    int window;
    int flits;
    real rate;
    out_port = terminals[0];
    window = 1000;
    for (int n = 0; n < 1400; n++) push(make_on_vc(in_port, out_port, 0, 1));
    wait_cycles(100);
    flits = 0;
    for (int cycle_index = 0; cycle_index < window; cycle_index++) begin
      @(negedge clk);
      if (tx_flit[out_port].valid) flits++;
      if (pending_flits(in_port) == 0) board.error("headrun: the stream ran out of packets in the window");
    end
    rate = real'(flits) / real'(window);
    $display("headrun: one-flit stream on VC 0 from port %0d to port %0d, %0.3f flits per cycle", in_port,
             out_port, rate);
    if (rate < 0.95) board.error($sformatf("headrun: one-flit stream at %0.3f flits per cycle, below 0.95", rate));
    drain();
  endtask

  // Marked heads diverted onto a sleeping global port. The minimal port holds flits of both classes
  // whose credits are held back, so with no sleep penalty and no threshold every re-evaluation takes
  // the other global port. Each trial makes that port busy with one packet, waits a swept gap and
  // sends the probe, so that probes meet every phase of its idle timer and handshake.
  task automatic run_divert();
    int minimal_port;
    int spare_port;
    int gaps;
    int wakes_before;
    int probes;
    int ack_delay;
    int worst[string];
    int count[string];
    cj_packet fill[$];
    string line;

    minimal_port = globals[0];
    spare_port   = globals[1];
    ack_delay    = 1;
    void'($value$plusargs("ack_delay=%d", ack_delay));
    quiet_links();
    for (int p = 0; p < NumPorts; p++) begin
      setting[p].wake_worst = 1;
      setting[p].ack_delay_max = ack_delay;
    end
    board.exact = 0;

    // Minimal port loaded with 6 uncredited flits per class
    setting[minimal_port].release_percent = 0;
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < 2; i++) fill.push_back(make_on_vc(terminals[0], minimal_port, VcsPerClass * c, 3));
    foreach (fill[i]) push(fill[i]);
    foreach (fill[i]) wait_done(fill[i]);

    gaps = int'(cfg.idle_time) + 8;
    probes = 0;
    wakes_before = wake_times[spare_port].size();
    watched_port = spare_port;
    for (int sweep = 0; sweep < packets_per_port; sweep++) begin
      for (int gap = 0; gap < gaps; gap++) begin
        cj_packet warm;
        cj_packet probe;
        cj_packet_record record;
        logic [1:0] at_arrival;
        logic [1:0] after_arrival;
        int latency;
        string phase;

        warm = make_packet(random_port(minimal_port, spare_port), spare_port, 0);
        push(warm);
        wait_done(warm);
        wait_cycles(gap);
        handshake_at.delete();
        probe =
            make_probe(locals[$urandom%locals.size()], minimal_port, board.far_group(minimal_port), 1 + $urandom % 3);
        push(probe);
        wait_done(probe);
        probes++;

        record = board.records[probe.id];
        latency = int'(record.head_out - record.arrival[0]);
        at_arrival = handshake_at[record.arrival[0]];
        after_arrival = handshake_at[record.arrival[0]+1];
        if (at_arrival[0]) phase = at_arrival[1] ? "asleep" : "waking";
        else if (at_arrival[1]) phase = "requested";
        else if (after_arrival[1]) phase = "request rising";
        else phase = "awake";
        if (!count.exists(phase)) begin
          count[phase] = 0;
          worst[phase] = 0;
        end
        count[phase]++;
        if (latency > worst[phase]) worst[phase] = latency;

        if (record.expected_port != spare_port)
          board.error($sformatf("probe %0d stayed on its minimal port %0d", probe.id, minimal_port));
        if (latency > wake_bound(1))
          board.error($sformatf(
                      "diverted head %0d found port %0d %s and took %0d cycles, wake latency %0d",
                      probe.id,
                      spare_port,
                      phase,
                      latency,
                      cfg.wake_latency
                      ));
      end
    end
    watched_port = -1;

    // Every wake of the spare port must take the full wake latency, or the sweep proves little
    for (int i = wakes_before; i < wake_times[spare_port].size(); i++)
      if (wake_times[spare_port][i] != int'(cfg.wake_latency))
        board.error(
            $sformatf(
            "port %0d woke in %0d cycles, wake latency %0d", spare_port, wake_times[spare_port][i], cfg.wake_latency));

    setting[minimal_port].release_percent = 100;
    drain();

    line = $sformatf("divert: %0d probes to port %0d with wake latency %0d:", probes, spare_port, cfg.wake_latency);
    foreach (count[phase]) line = {line, $sformatf(" %s %0d (worst %0d cycles)", phase, count[phase], worst[phase])};
    $display("%s", line);
    $display("divert: bound %0d cycles after the receive cycle, %0d wakes of port %0d", wake_bound(1),
             wake_times[spare_port].size() - wakes_before, spare_port);
    if (!count.exists("asleep")) board.error("no probe found its port asleep");
    if (!count.exists("requested"))
      board.error("no probe found its port with the sleep request high and no acknowledge");
    if (wake_times[spare_port].size() == wakes_before) board.error("the spare port never woke");
  endtask

  // Random traffic, then every link asleep, then no gate, SRAM or register-file enable may rise
  task automatic run_quiet();
    int window;
    int loud;
    window = 3000;
    run_random(0);
    while (tx_sleep_ack != '1) wait_cycles(1);
    group_quiet_pkg::open_window();
    wait_cycles(window);
    loud = group_quiet_pkg::close_window(window);
    if (loud != 0) board.error($sformatf("%0d enables rose with every link asleep", loud));
  endtask

  // The downstream buffer of one output stops releasing, so its credits run out and heads for it
  // wait in the input buffers for the whole stall, across one or more epochs of the time base.
  // Heads sent later in the stall wait less and must not saturate.
  task automatic run_stall();
    int target;
    int stall;
    int spacing;
    target = locals[0];
    stall  = 70000;
    void'($value$plusargs("target=%d", target));
    void'($value$plusargs("stall=%d", stall));
    spacing = stall / (packets_per_port + 1);
    setting[target].release_percent = 0;
    setting[target].hold_cycles = 0;
    for (int n = 0; n < 40; n++) push(make_packet(ins_of(n), target, 0));
    for (int n = 0; n < packets_per_port; n++) begin
      wait_cycles(spacing);
      push(make_packet(ins_of(n), target, 0));
    end
    wait_cycles(stall - packets_per_port * spacing);
    setting[target].release_percent = 100;
    drain();
  endtask

  function automatic int ins_of(int n);
    int ins[$];
    for (int p = 0; p < NumPorts; p++) if (enabled(p) && cfg.port[p].role != RoleLoopback) ins.push_back(p);
    return ins[n%ins.size()];
  endfunction

  function automatic int row_of(int port);
    return port / Cfg.subswitch;
  endfunction

  function automatic int random_port(int avoid_first = -1, int avoid_second = -1);
    int port;
    do
    port = $urandom % NumPorts;
    while (!enabled(
        port
    ) || port == Cfg.loop_port || port == avoid_first || port == avoid_second);
    return port;
  endfunction

  function automatic cj_packet make_on_vc(int in_port, int out_port, int vc, int length);
    cj_packet packet;
    int saved_mask;
    saved_mask = vc_mask;
    vc_mask = 1 << vc;
    length_force = length;
    packet = make_packet(in_port, out_port, 0);
    vc_mask = saved_mask;
    length_force = 0;
    return packet;
  endfunction

  // Two packets for one output VC from inputs of different row groups. The body of one is held back
  // at its input, so the other can be granted while it is still open and must wait in its column
  // buffer. Their order is free, so it is only counted, and both must leave whole.
  task automatic run_overlap();
    int waited;
    int orders [string];
    quiet_links();
    waited = 0;
    for (int n = 0; n < packets_per_port; n++) begin
      cj_packet held;
      cj_packet whole;
      cj_packet_record held_record;
      cj_packet_record whole_record;
      int out_port;
      int held_in;
      int whole_in;
      int vc;
      int offset;

      out_port = random_port();
      held_in  = random_port(out_port);
      do whole_in = random_port(out_port, held_in); while (row_of(whole_in) == row_of(held_in));
      vc = VcsPerClass * ($urandom % 2) + $urandom % (model.is_global(out_port) ? 2 : 3);
      offset = $urandom % 3;

      held = make_on_vc(held_in, out_port, vc, 2 + $urandom % 2);
      held.pause[1+$urandom%(held.flits.size()-1)] = 4 + $urandom % 10;
      whole = make_on_vc(whole_in, out_port, vc, 1 + $urandom % 3);
      push(held);
      wait_cycles(offset);
      push(whole);
      wait_done(held);
      wait_done(whole);

      held_record  = board.records[held.id];
      whole_record = board.records[whole.id];
      if (held_record.head_out < whole_record.head_out) begin
        orders[$sformatf("held packet first, heads %0d cycles apart", offset)]++;
        if (whole_record.arrival[0] + 8 <= held_record.departure[$]) waited++;
      end else begin
        orders[$sformatf("whole packet first, heads %0d cycles apart", offset)]++;
      end
      wait_cycles(12);
    end
    drain();
    foreach (orders[key]) $display("overlap: %s, %0d pairs", key, orders[key]);
    $display("overlap: %0d whole packets waited behind an open packet of the same output VC", waited);
    if (waited == 0) board.error("no whole packet waited in the crossbar behind an open packet of its output VC");
  endtask

  // A body flit held back at the input leaves a gap on the output. The packet keeps its path, and the
  // delayed flit still makes the hop within 10 cycles. A rival packet for the same output, from another
  // input, must not fill the gap, which the link checker and the scoreboard see.
  task automatic run_gap();
    int outputs_gapped;
    int rivals;
    int rivals_held;
    int worst;
    quiet_links();
    outputs_gapped = 0;
    rivals = 0;
    rivals_held = 0;
    worst = 0;
    for (int n = 0; n < packets_per_port; n++) begin
      cj_packet packet;
      cj_packet rival;
      cj_packet_record record;
      int out_port;
      int in_port;
      int length;
      int idle;

      out_port = random_port();
      in_port = random_port(out_port);
      length = 2 + $urandom % 2;
      length_force = length;
      packet = make_packet(in_port, out_port, 0);
      length_force = 0;
      for (int i = 1; i < length; i++) if (i == length - 1 || $urandom % 2) packet.pause[i] = 1 + $urandom % 12;
      push(packet);
      rival = null;
      if ($urandom % 2) begin
        wait_cycles(1 + $urandom % 3);
        rival = make_packet(random_port(out_port, in_port), out_port, 0);
        push(rival);
        rivals++;
      end
      wait_done(packet);
      if (rival != null) wait_done(rival);

      record = board.records[packet.id];
      for (int i = 1; i < length; i++) begin
        if (record.departure[i] - record.arrival[i] > worst) worst = int'(record.departure[i] - record.arrival[i]);
        if (record.departure[i] - record.arrival[i] > 10)
          board.error($sformatf(
                      "packet %0d: flit %0d took %0d cycles through the router",
                      packet.id,
                      i,
                      record.departure[i] - record.arrival[i]
                      ));
      end
      idle = int'(record.departure[length-1] - record.departure[0]) + 1 - length;
      if (idle > 0) outputs_gapped++;
      if (rival != null && board.records[rival.id].head_out > record.departure[length-1]
          && board.records[rival.id].arrival[0] + 8 <= record.departure[length-1])
        rivals_held++;
      wait_cycles(12);
    end
    drain();
    $display(
        "gap: %0d of %0d packets left with idle cycles inside, %0d rivals for the output, %0d of them held back, worst body flit %0d cycles",
        outputs_gapped, packets_per_port, rivals, rivals_held, worst);
    if (outputs_gapped == 0) board.error("no packet left a gap on its output");
  endtask

  // The input link goes down in the middle of a packet. The output completes the packet with zero
  // poisoned filler flits on its VC, with the tail on the last one.
  task automatic run_filler();
    int held_inside;
    quiet_links();
    held_inside = 0;
    for (int n = 0; n < packets_per_port; n++) begin
      cj_packet packet;
      cj_packet_record record;
      int out_port;
      int in_port;
      int length;
      int sent;

      out_port = random_port();
      in_port = random_port(out_port);
      length = 2 + $urandom % 2;
      sent = 1 + $urandom % (length - 1);
      length_force = length;
      packet = make_packet(in_port, out_port, 0);
      length_force = 0;
      packet.pause[sent] = 1000000;
      push(packet);
      while (!board.records.exists(packet.id) || board.records[packet.id].received < sent) wait_cycles(1);
      wait_cycles($urandom % 12);
      if (!board.records[packet.id].started) held_inside++;

      link_up[in_port] <= 1'b0;
      wait_cycles(4);
      while (!link_ready[in_port]) wait_cycles(1);
      link_up[in_port] <= 1'b1;
      wait_done(packet);

      record = board.records[packet.id];
      if (!record.cut || record.received != sent)
        board.error($sformatf("packet %0d: %0d of %0d flits in, cut %0b", packet.id, record.received, length, record.cut
                    ));
      wait_cycles(8);
    end
    drain();
    $display("filler: %0d packets cut, %0d with the head still inside, %0d filler flits out", board.packets_cut,
             held_inside, board.filler_flits);
    if (board.filler_flits == 0) board.error("no filler flit left the router");
  endtask


  // Link-up of each port in turn falls with a credit on its credit lane in the same cycle, for a
  // VC with nothing outstanding, or with +owed for one whose flits the far end still holds. Both
  // lanes carry noise while the link is down, and after it comes back packets through the port in
  // both directions are checked like any others.
  task automatic run_fallcredit();
    bit owed;
    int rounds;
    int victims[$];
    owed   = $test$plusargs("owed");
    rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    quiet_links();
    for (int p = 0; p < NumPorts; p++) if (enabled(p) && cfg.port[p].role != RoleLoopback) victims.push_back(p);

    for (int round = 0; round < rounds; round++) begin
      foreach (victims[i]) begin
        int victim;
        cj_packet sent[$];
        victim = victims[i];

        // Traffic through the port, then quiet, with the far end holding its flits if owed
        setting[victim].release_percent = owed ? 0 : 100;
        for (int n = 0; n < packets_per_port; n++) begin
          sent.push_back(make_packet(random_port(victim), victim, 0));
          sent.push_back(make_packet(victim, -1, 0, victim));
        end
        foreach (sent[j]) push(sent[j]);
        foreach (sent[j]) wait_done(sent[j]);
        while (!rx_idle[victim] || (!owed && !tx_idle[victim])) wait_cycles(1);
        wait_cycles(4);

        // Fall with the credit, noise while down
        setting[victim].noise_cycles = 9;
        fall_request[victim] = owed ? 2 : 1;
        @(posedge clk);
        link_up[victim] <= 1'b0;
        wait_cycles(12);
        setting[victim].release_percent = 100;
        while (!link_ready[victim]) wait_cycles(1);
        link_up[victim] <= 1'b1;

        // Traffic after the link is back
        sent.delete();
        for (int n = 0; n < packets_per_port; n++) begin
          sent.push_back(make_packet(random_port(victim), victim, 0));
          sent.push_back(make_packet(victim, -1, 0, victim));
          sent.push_back(make_packet(random_port(), -1, 0));
        end
        foreach (sent[j]) push(sent[j]);
        drain();
      end
    end
    $display("fallcredit: %0d falls with a credit for an owed VC, %0d for a VC owing none, %0d down cycles checked",
             fall_episodes[2], fall_episodes[1], fall_checks);
    if (fall_episodes[1+owed] != rounds * victims.size() || fall_checks == 0)
      board.error("the link falls did not all take place");
  endtask

  // Minimal request or response for another group, of a kind that has the given length
  function automatic cj_packet make_remote(int in_port, int out_port, int vc, int length);
    cj_packet packet;
    kind_e kind;
    if (vc >= VcsPerClass) kind = length == 1 ? KindWriteResp : KindReadResp;
    else kind = length == 1 ? KindReadReq : KindWriteReq;
    do
    packet = make_on_vc(in_port, out_port, vc, length);
    while (packet.head.kind != kind || packet.head.route.nonminimal || packet.head.dst.group == cfg.group_id);
    return packet;
  endfunction

  // Marks a head for re-evaluation, as a source router of this group sends it
  function automatic void mark_progressive(cj_packet packet);
    head_t head;
    head = packet.head;
    head.route.progressive = 1'b1;
    head.src.group = cfg.group_id;
    head.src.router = RouterWidth'((int'(cfg.router_id) + 1) % model.num_routers());
    packet.head = head;
    packet.flits[0].data = FlitWidth'(head);
  endfunction

  // Every packet out and every credit home on both sides of every link
  task automatic settle();
    bit home;
    do begin
      wait_cycles(1);
      home = feeds_empty() && all_done();
      for (int p = 0; p < NumPorts; p++) if (!rx_idle[p] || !tx_idle[p]) home = 0;
    end while (!home);
    wait_cycles(8);
  endtask

  function automatic string port_list(int ports[$]);
    string text;
    text = "";
    foreach (ports[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", ports[i])};
    return text;
  endfunction

  // Six one-flit heads on one input, one per cycle, for four idle outputs in turn. The VCs of the
  // mask are taken in turn too. Every head must keep the zero-load hop, one cycle longer when the
  // run is re-evaluated.
  task automatic run_heads();
    int in_port;
    int outs[$];
    int vcs[$];
    int hop;
    int rounds;
    int late_rounds;
    bit progressive;

    progressive = $test$plusargs("progressive");
    hop = progressive ? 9 : 8;
    rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
    in_port = locals[0];
    outs = '{globals[0], globals[1], locals[1], locals[2]};
    for (int v = 0; v < NumVcs; v++) if (vc_mask[v]) vcs.push_back(v);
    quiet_links();
    late_rounds = 0;

    for (int round = 0; round < rounds; round++) begin
      cj_packet run[$];
      int run_outs[$];
      int run_vcs[$];
      int hops[$];
      bit late;
      int reevaluated;

      outs.shuffle();
      for (int i = 0; i < 6; i++) begin
        cj_packet packet;
        packet = make_remote(in_port, outs[i%4], vcs[i%vcs.size()], 1);
        if (progressive) mark_progressive(packet);
        run.push_back(packet);
        run_outs.push_back(outs[i%4]);
        run_vcs.push_back(packet.in_vc);
      end

      settle();
      reevaluated = board.reevaluated;

      // Pushed at the falling edge, so the link model sends each head at the next rising edge
      foreach (run[i]) begin
        @(negedge clk);
        push(run[i]);
      end
      foreach (run[i]) wait_done(run[i]);
      if (board.reevaluated - reevaluated != (progressive ? 6 : 0))
        board.error($sformatf("tb: %0d heads of round %0d re-evaluated", board.reevaluated - reevaluated, round));

      late = 0;
      foreach (run[i]) begin
        cj_packet_record record;
        record = board.records[run[i].id];
        if (record.arrival[0] != board.records[run[0].id].arrival[0] + i)
          board.error($sformatf("tb: head %0d of round %0d not received in cycle %0d of the run", i, round, i));
        if (record.expected_port != run_outs[i])
          board.error($sformatf(
                      "packet %0d left on port %0d instead of its minimal port %0d",
                      run[i].id,
                      record.expected_port,
                      run_outs[i]
                      ));
        hops.push_back(int'(record.head_out - record.arrival[0]));
        if (hops[i] != hop) late = 1;
      end
      $display("heads: round %0d, input %0d, VCs %s, outputs %s, on the transmit pins %s cycles after receive", round,
               in_port, port_list(run_vcs), port_list(run_outs), port_list(hops));
      if (late) begin
        late_rounds++;
        board.error(
            $sformatf(
            "round %0d: heads left %s cycles after their receive cycles, expected %0d each", round, port_list(hops), hop
            ));
      end
    end
    drain();
    $display("heads: %0d of %0d rounds missed the %0d-cycle hop", late_rounds, rounds, hop);
  endtask

  // A steady stream of packets of one length from one input to one output, on the VCs of the mask in
  // turn. The links credit every flit at once, so the router alone sets the rate.
  task automatic run_stream();
    int in_port;
    int out_port;
    int length;
    int warmup;
    int window;
    int min_rate;
    int count;
    int flits;
    int vcs[$];
    real rate;

    in_port  = locals[0];
    out_port = globals[0];
    length   = 1;
    warmup   = 300;
    window   = 1200;
    min_rate = 0;
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("min_rate=%d", min_rate));
    for (int v = 0; v < NumVcs; v++) if (vc_mask[v]) vcs.push_back(v);
    quiet_links();

    // More flits than the window can take at one per cycle
    count = (warmup + window) / length + 100;
    for (int n = 0; n < count; n++) push(make_remote(in_port, out_port, vcs[n%vcs.size()], length));

    wait_cycles(warmup);
    flits = 0;
    for (int cycle_index = 0; cycle_index < window; cycle_index++) begin
      @(negedge clk);
      if (tx_flit[out_port].valid) flits++;
      if (pending_flits(in_port) == 0) board.error($sformatf("port %0d ran out of packets in the window", in_port));
    end
    rate = real'(flits) / real'(window);
    $display("stream: %0d-flit packets on VCs %s from port %0d to port %0d, %0.3f flits per cycle over %0d cycles",
             length, port_list(vcs), in_port, out_port, rate, window);
    if (min_rate > 0 && flits * 100 < min_rate * window)
      board.error($sformatf(
                  "stream of %0d-flit packets ran at %0.3f flits per cycle, at least %0.2f required",
                  length,
                  rate,
                  real'(min_rate) / 100.0
                  ));
    drain();
  endtask

  // Port record for the gate-level power run: inputs and outputs of every cycle from reset,
  // sampled at the falling edge, with the measured window marked
  int record_fd;
  bit record_window;

  always @(negedge clk) begin
    if (record_fd != 0)
      $fdisplay(record_fd, "%b %b %h %h %h %h %h %h %h %h %h %b", record_window, rst_n, cfg, rx_flit, tx_credit,
                tx_sleep_ack, link_up, rx_credit, tx_flit, tx_sleep_req, link_ready, drained);
  end

  // Activity for the power run. With a load, every input sends on that share of its cycles,
  // uniform random over the outputs, and the window sits in the steady state. Without one, a
  // short burst drains and the window opens once every link sleeps.
  task automatic run_power();
    int load;
    int warmup;
    int window;
    int window_flits;
    load   = 50;
    warmup = 500;
    window = 1000;
    void'($value$plusargs("load=%d", load));
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    quiet_links();
    if (load == 0) begin
      run_random(0);
      while (tx_sleep_ack != '1) wait_cycles(1);
    end else begin
      int outs[$];
      for (int p = 0; p < NumPorts; p++) begin
        setting[p].send_percent = load;
        if (enabled(p)) outs.push_back(p);
      end
      push_uniform(outs);
      wait_cycles(warmup);
    end

    window_flits = 0;
    record_window <= 1'b1;
    for (int cycle_index = 0; cycle_index < window; cycle_index++) begin
      @(negedge clk);
      window_flits += $countones(tx_flit_valids());
      for (int p = 0; p < NumPorts; p++)
        if (load != 0 && enabled(p) && pending_flits(p) == 0)
          board.error($sformatf("port %0d ran out of packets in the window", p));
    end
    record_window <= 1'b0;
    $display("power window: load %0d%%, %0d cycles, %0d flits out, %0.3f flits per port per cycle", load, window,
             window_flits, real'(window_flits) / real'(NumPorts * window));
    if (load != 0 && window_flits == 0) board.error("no flit left in the load window");
    if (load == 0 && window_flits != 0) board.error("flits left in the idle window");
    if (load != 0) drain();
  endtask

  function automatic logic [NumPorts-1:0] tx_flit_valids();
    for (int p = 0; p < NumPorts; p++) tx_flit_valids[p] = tx_flit[p].valid;
  endfunction

  // Cycle watchdog
  initial begin
    max_cycles = 200000;
    void'($value$plusargs("cycles=%d", max_cycles));
    wait (cycle > max_cycles);
    if (board != null) board.final_check();
    $fatal(1, "watchdog: %0d cycles passed", max_cycles);
  end

  initial begin
    int num_groups;
    int num_routers;

    rst_n = 1'b0;
    link_up = '0;
    next_id = 1;
    scenario = "random";
    packets_per_port = 100;
    output_mask = -1;
    vc_mask = -1;
    length_force = 0;
    void'($value$plusargs("outputs=%h", output_mask));
    void'($value$plusargs("vcs=%h", vc_mask));
    void'($value$plusargs("length=%d", length_force));
    marks = $test$plusargs("marks");
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("packets=%d", packets_per_port));
    num_groups  = NumPorts == 32 ? 129 : 9;
    num_routers = NumPorts == 32 ? 16 : 4;
    void'($value$plusargs("groups=%d", num_groups));
    void'($value$plusargs("routers=%d", num_routers));
    begin
      string record_name;
      if ($value$plusargs("record=%s", record_name)) begin
        record_fd = $fopen(record_name, "w");
        if (record_fd == 0) $fatal(1, "cannot open %s", record_name);
      end
    end

    configure(num_groups, num_routers);
    if (scenario == "drop") begin
      cfg.port[locals[locals.size()-1]].role = RoleDisabled;
      $display("port %0d disabled", locals[locals.size()-1]);
    end
    begin
      int penalty;
      int threshold;
      penalty   = int'(cfg.sleep_penalty);
      threshold = int'(cfg.ugal_threshold);
      void'($value$plusargs("penalty=%d", penalty));
      void'($value$plusargs("threshold=%d", threshold));
      cfg.sleep_penalty = CountWidth'(penalty);
      cfg.ugal_threshold = 8'(threshold);
      model = new(cfg, Cfg.loop_port);
    end
    board = new(model, NumPorts, NumVcs);
    board.verbose = $test$plusargs("verbose");
    check_sleep = 0;
    monitor = board;
    case (scenario)
      "random": set_links(24, 20, 30, 60);
      "drop": set_links(8, 50, 60, 20);
      "linkdown": set_links(6, 50, 50, 20);
      default: set_links(0, 100, 100, 0);
    endcase

    wait_cycles(10);
    rst_n <= 1'b1;

    // Links come up once the router reports each port ready
    for (int wait_index = 0; wait_index < 1000 && link_up != '1; wait_index++) begin
      wait_cycles(1);
      for (int p = 0; p < NumPorts; p++) if (link_ready[p]) link_up[p] <= 1'b1;
    end
    wait_cycles(2);
    if (link_up != '1) $fatal(1, "link ready %b 1000 cycles after reset", link_ready);
    wait_cycles(3);

    case (scenario)
      "random": run_random(0);
      "drop": run_random(1);
      "hotspot": run_hotspot();
      "linkdown": run_linkdown();
      "latency": run_latency();
      "wake": run_wake();
      "expiry": run_expiry();
      "ready": run_ready();
      "progressive": run_progressive();
      "divert": run_divert();
      "throughput": run_throughput();
      "overlap": run_overlap();
      "gap": run_gap();
      "filler": run_filler();
      "fallcredit": run_fallcredit();
      "heads": run_heads();
      "stream": run_stream();
      "power": run_power();
      "headrun": run_headrun();

      "quiet": run_quiet();
      "stall": run_stall();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    board.final_check();
    if (scenario == "latency") board.report_latency();
    $display("%0d packets in, %0d out, %0d dropped, %0d cut, %0d flits out, age minus dwell %0d..%0d, %0d cycles",
             board.packets_in, board.packets_out, board.packets_dropped, board.packets_cut, board.flits_out,
             board.age_low, board.age_high, cycle);
    begin
      int total_sleeps = 0;
      for (int p = 0; p < NumPorts; p++) total_sleeps += sleeps[p];
      $display("%0d link sleeps acknowledged", total_sleeps);
      if (cfg.idle_time != 0 && total_sleeps == 0) board.error("idle time set but no link went to sleep");
    end
    $display("%0d marked heads re-evaluated, %0d diverted, %0d diversion events", board.reevaluated, board.diverts,
             divert_events);
    begin
      int unsigned checked_in;
      int unsigned checked_out;
      int unsigned filled_out;
      int cut_kept;
      checked_in = 0;
      checked_out = 0;
      filled_out = 0;
      cut_kept = 0;
      for (int p = 0; p < NumPorts; p++) begin
        checked_in += rx_packets[p];
        checked_out += tx_packets[p];
        filled_out += tx_filled[p];
      end
      foreach (board.records[id]) if (board.records[id].cut && !board.records[id].drop) cut_kept++;
      $display("link checks: %0d packets in, %0d out, %0d completed with filler flits", checked_in, checked_out,
               filled_out);
      if (checked_out != board.packets_out)
        board.error($sformatf("output link checks saw %0d packets, the scoreboard %0d", checked_out, board.packets_out
                    ));
      if (filled_out != cut_kept)
        board.error($sformatf("%0d packets with filler flits out for %0d cut packets", filled_out, cut_kept));
    end
    if (divert_events != board.diverts)
      board.error($sformatf("%0d diversion events for %0d diverted heads", divert_events, board.diverts));
    if (board.errors > 0) $fatal(1, "%0d errors", board.errors);
    if (board.packets_out == 0) $fatal(1, "no packet checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
