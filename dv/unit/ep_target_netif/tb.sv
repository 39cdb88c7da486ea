// Target side and network interface of one endpoint against router and memory models
module tb;
  import cj_pkg::*;
  import cj_test_cfg_pkg::group_local_port;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int TermIndex = 2;
  localparam int NumVcs = 6;
  localparam int HereGroup = 2;
  localparam int HereRouter = 1;
  localparam int NumGroups = 9;
  localparam int NumRouters = cj_test_cfg_pkg::GroupRouters;
  localparam int Lifetime = 3000;
  localparam int InjectDepth = 64;
  localparam int InjectCap = 34;
  localparam int EjectDepth = 50;
  localparam int EjectPool = 16;
  localparam int Watchdog = 400000;
  localparam int AgeSlack = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  router_cfg_t cfg;

  flit_t inject_req_flit;
  logic inject_req_ready;
  flit_t target_rsp_flit;
  logic target_rsp_ready;
  flit_t eject_req_flit;
  logic eject_req_ready;
  flit_t eject_rsp_flit;
  logic eject_rsp_ready;
  flit_t tx_flit;
  credit_t tx_credit;
  flit_t rx_flit;
  credit_t rx_credit;
  axi_req_t mst_req;
  axi_resp_t mst_resp;
  logic target_drop;
  logic target_idle;
  logic netif_idle;
  logic [1:0] route_drop;
  logic cut;

  cj_ep_netif #(
      .Cfg(Cfg),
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
      .eject_rsp_ready_i (eject_rsp_ready),
      .tx_flit_o         (tx_flit),
      .tx_credit_i       (tx_credit),
      .rx_flit_i         (rx_flit),
      .rx_credit_o       (rx_credit),
      .route_drop_o      (route_drop[0]),
      .cut_o             (cut),
      .idle_o            (netif_idle),
      .rsp_route_drop_o  (route_drop[1])
  );

  cj_ep_target #(
      .Cfg(Cfg),
      .TermIndex(TermIndex)
  ) u_target (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .req_flit_i (eject_req_flit),
      .req_ready_o(eject_req_ready),
      .rsp_flit_o (target_rsp_flit),
      .rsp_ready_i(target_rsp_ready),
      .mst_req_o  (mst_req),
      .mst_resp_i (mst_resp),
      .drop_o     (target_drop),
      .idle_o     (target_idle)
  );

  // Configuration and reference routing

  function automatic void build_cfg();
    cfg = cj_test_cfg_pkg::group_router_cfg(HereGroup, HereRouter, NumGroups, InjectCap, Lifetime);
  endfunction

  // Output port of this router toward dst on a minimal route
  function automatic int expected_port(node_id_t dst);
    int target_group;
    int link;
    int owner_router;
    int owner_port;
    if (int'(dst.group) == HereGroup) begin
      if (int'(dst.router) == HereRouter) return dst.term == LoopTerm ? 31 : int'(dst.term);
      return group_local_port(HereRouter, int'(dst.router));
    end
    target_group = int'(dst.group);
    link = (target_group - HereGroup - 1 + NumGroups) % NumGroups;
    owner_router = link / 2;
    owner_port = 23 + link % 2;
    return owner_router == HereRouter ? owner_port : group_local_port(HereRouter, owner_router);
  endfunction

  function automatic node_id_t random_node();
    node_id_t node;
    node.group  = GroupWidth'($urandom_range(NumGroups - 1));
    node.router = RouterWidth'($urandom_range(NumRouters - 1));
    node.term   = TermWidth'($urandom_range(7));
    return node;
  endfunction

  function automatic logic [FlitWidth-1:0] random_data();
    logic [FlitWidth-1:0] data;
    for (int i = 0; i < FlitWidth / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  // Scoreboard state

  typedef flit_t packet_t[$];

  typedef struct {
    head_t                head;
    logic [FlitWidth-1:0] data[2];
    bit                   expect_drop;
    bit                   done;
    bit                   reply_unroutable;
    resp_e                resp;
    logic [FlitWidth-1:0] rdata[2];
  } remote_req_t;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  string phase = "reset";

  remote_req_t remote[int];  // by tag index
  int expect_ar[$];
  int expect_aw[$];
  int expect_w[$];
  packet_t expect_reorder[$];
  int expected_drops = 0;
  int seen_drops = 0;
  int responses_seen = 0;
  int reorder_seen = 0;
  int tag_counter = 0;

  function automatic void fail(string text);
    $error("[%0d %s] %s", cycle, phase, text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Request source on the injection side (stands in for the request side)

  typedef struct {
    packet_t     flits;
    int unsigned taken_at;
    bit          unroutable;
  } local_packet_t;

  local_packet_t inject_queue[$];
  local_packet_t inject_sent[$];
  int inject_index = 0;
  int inject_rate = 50;
  int local_packets_made = 0;
  int local_packets_checked = 0;
  int unroutable_made = 0;
  int unroutable_percent = 2;
  int reply_unroutable_percent = 0;
  int age_slack_seen = 0;

  function automatic packet_t make_local_request(bit long_write);
    packet_t pkt;
    head_t head;
    flit_t flit;
    int length;
    head = '0;
    head.dst = random_node();
    head.src = '{
        group: GroupWidth'(HereGroup),
        router: RouterWidth'(HereRouter),
        term: TermWidth'(TermIndex)
    };
    head.kind = (!long_write && $urandom_range(1) == 0) ? KindReadReq : KindWriteReq;
    length = head.kind == KindReadReq ? 1 : long_write ? 3 : 2 + $urandom_range(1);
    head.length = 2'(length);
    head.tag.index = TagIndexWidth'($urandom);
    head.tag.incarnation = cfg.incarnation;
    head.line = {$urandom, $urandom};
    head.mask = {$urandom, $urandom};
    for (int f = 0; f < length; f++) begin
      flit = '0;
      flit.valid = 1'b1;
      flit.head = f == 0;
      flit.tail = f == length - 1;
      flit.data = f == 0 ? FlitWidth'(head) : random_data();
      pkt.push_back(flit);
    end
    return pkt;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_req_flit <= '0;
      inject_index = 0;
    end else begin
      if (inject_req_flit.valid && inject_req_ready) begin
        if (inject_index == 0) inject_queue[0].taken_at = cycle;
        inject_index++;
        if (inject_index == inject_queue[0].flits.size()) begin
          inject_sent.push_back(inject_queue.pop_front());
          inject_index = 0;
        end
      end
      if (inject_queue.size() != 0 && (inject_index != 0 || inject_req_flit.valid || $urandom_range(
              99
          ) < inject_rate)) begin
        inject_req_flit <= inject_queue[0].flits[inject_index];
      end else begin
        inject_req_flit <= '0;
      end
    end
  end

  // Router input port model on the transmit side

  int tx_used[NumVcs];
  int tx_buffered[NumVcs];
  bit freeze_vc0 = 0;
  bit freeze_vc3 = 0;
  int credit_rate = 70;
  packet_t tx_packet[NumVcs];
  int tx_open_vc = -1;
  int response_flits_in_window = 0;

  // A head of `length` flits is allowed when, counted whole on its VC, it overdraws neither the
  // pool beyond the 3 flits every VC owns nor its class share
  function automatic bit rule_allows(int used[NumVcs], int vc, int length, int depth, int cap);
    int pool_class;
    int pool_total;
    int count;
    pool_class = 0;
    pool_total = 0;
    for (int v = 0; v < NumVcs; v++) begin
      count = used[v] + (v == vc ? length : 0);
      if (count > MaxPacketFlits) begin
        pool_total += count - MaxPacketFlits;
        if (v / 3 == vc / 3) pool_class += count - MaxPacketFlits;
      end
    end
    return pool_class <= cap && pool_total <= depth - NumVcs * MaxPacketFlits;
  endfunction

  int tx_head_cycle = 0;

  task automatic check_local_request(packet_t pkt);
    local_packet_t want;
    head_t got_head;
    head_t want_head;
    int port;
    if (inject_sent.size() == 0) begin
      fail("request packet on VC 0 that was never injected");
      return;
    end
    while (inject_sent.size() != 0 && inject_sent[0].unroutable) begin
      void'(inject_sent.pop_front());
      local_packets_checked++;
    end
    if (inject_sent.size() == 0) begin
      fail("request packet on VC 0 that was never injected");
      return;
    end
    want = inject_sent.pop_front();
    local_packets_checked++;
    if (want.unroutable) fail("unroutable request was injected");
    if (pkt.size() != want.flits.size()) begin
      fail($sformatf("VC 0 packet has %0d flits, expected %0d", pkt.size(), want.flits.size()));
      return;
    end
    got_head = head_t'(pkt[0].data);
    want_head = head_t'(want.flits[0].data);
    port = expected_port(want_head.dst);
    if (int'(got_head.lookahead) != port)
      fail($sformatf("lookahead %0d, expected %0d", got_head.lookahead, port));
    if (got_head.route != '0) fail("route state not minimal");
    if (got_head.stamp != '0) fail("stamp not cleared");
    // Every cycle from the handshake to the link counts, less the fixed route pipeline
    begin
      int most;
      most = int'(want_head.age) + int'(tx_head_cycle - want.taken_at);
      if (int'(got_head.age) < most - AgeSlack || int'(got_head.age) > most)
        fail($sformatf("request age %0d outside [%0d, %0d]", got_head.age, most - AgeSlack, most));
      if (most - int'(got_head.age) > age_slack_seen) age_slack_seen = most - int'(got_head.age);
    end
    got_head.lookahead = want_head.lookahead;
    got_head.route = want_head.route;
    got_head.age = want_head.age;
    if (got_head != want_head) fail("request head fields changed on injection");
    for (int f = 1; f < pkt.size(); f++) begin
      if (pkt[f].data != want.flits[f].data) fail("request data changed on injection");
    end
  endtask

  task automatic check_response(packet_t pkt);
    head_t head;
    int index;
    remote_req_t req;
    node_id_t own;
    head = head_t'(pkt[0].data);
    index = int'({head.tag.generation, head.tag.index});
    own = '{
        group: GroupWidth'(HereGroup),
        router: RouterWidth'(HereRouter),
        term: TermWidth'(TermIndex)
    };
    if (!remote.exists(index)) begin
      fail($sformatf("response for unknown tag %0d", index));
      return;
    end
    req = remote[index];
    responses_seen++;
    if (req.expect_drop) fail($sformatf("response for dropped request %0d", index));
    if (req.reply_unroutable) fail($sformatf("unroutable response for request %0d injected", index));
    if (req.done) fail($sformatf("second response for request %0d", index));
    if (head.tag != req.head.tag) fail("response tag differs");
    if (head.dst != req.head.src) fail("response not sent to the request source");
    if (head.src != own) fail("response source is not this terminal");
    if (int'(head.lookahead) != expected_port(head.dst)) fail("response lookahead wrong");
    if (head.resp != req.resp)
      fail($sformatf("response code %0d, memory gave %0d", head.resp, req.resp));
    if (req.head.kind == KindReadReq) begin
      if (head.kind != KindReadResp || head.length != 2'd3 || pkt.size() != 3)
        fail("read response shape wrong");
      else if (pkt[1].data != req.rdata[0] || pkt[2].data != req.rdata[1])
        fail($sformatf("read response data differs for request %0d", index));
    end else begin
      if (head.kind != KindWriteResp || head.length != 2'd1 || pkt.size() != 1)
        fail("write response shape wrong");
    end
    remote[index].done = 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_credit <= '0;
      tx_open_vc = -1;
      for (int v = 0; v < NumVcs; v++) begin
        tx_used[v] = 0;
        tx_buffered[v] = 0;
        tx_packet[v].delete();
      end
    end else begin
      // Credit return from the modelled buffer
      begin
        int pick;
        int start;
        pick  = -1;
        start = $urandom_range(NumVcs - 1);
        if ($urandom_range(99) < credit_rate) begin
          for (int k = 0; k < NumVcs; k++) begin
            int v;
            v = (start + k) % NumVcs;
            if (pick < 0 && tx_buffered[v] > 0 && !(v == 0 && freeze_vc0) && !(v == 3 && freeze_vc3))
              pick = v;
          end
        end
        if (pick >= 0) begin
          tx_buffered[pick]--;
          tx_used[pick]--;
          tx_credit <= '{valid: 1'b1, vc: VcWidth'(pick)};
        end else begin
          tx_credit <= '0;
        end
      end

      // Arrivals: whole packets on consecutive cycles, credits for all flits at the head
      if (!tx_flit.valid && tx_open_vc >= 0) fail("idle cycle inside an injected packet");
      if (tx_flit.valid) begin
        int v;
        head_t head;
        v = int'(tx_flit.vc);
        head = head_t'(tx_flit.data);
        if (v != 0 && v != 3) fail($sformatf("injection on VC %0d", v));
        if (tx_flit.head) begin
          if (tx_open_vc >= 0) fail("head injected inside another packet");
          if (!rule_allows(tx_used, v, int'(head.length), InjectDepth, InjectCap))
            fail($sformatf("%0d-flit packet on VC %0d without credits", head.length, v));
          tx_used[v] += int'(head.length);
          tx_open_vc = v;
        end else if (v != tx_open_vc) begin
          fail($sformatf("body flit on VC %0d, open packet on VC %0d", v, tx_open_vc));
        end
        tx_buffered[v]++;
        if (tx_flit.head != (tx_packet[v].size() == 0)) fail("injected packet not whole");
        tx_packet[v].push_back(tx_flit);
        if (v == 0 && tx_flit.head) tx_head_cycle = cycle;
        if (v == 3) response_flits_in_window++;
        if (tx_flit.tail) begin
          tx_open_vc = -1;
          if (v == 0) check_local_request(tx_packet[v]);
          else check_response(tx_packet[v]);
          tx_packet[v].delete();
        end
      end
    end
  end

  // Router output port model on the receive side

  int rx_used[NumVcs];
  packet_t rx_queue[NumVcs];
  int rx_request_index[NumVcs];
  int rx_rate = 60;
  int remote_request_rate = 30;
  int remote_response_rate = 30;
  int expire_percent = 5;
  int poison_percent = 3;
  int line_pool = 16;
  int read_percent = 50;
  bit rx_generate = 0;

  // The router's terminal output: 50 flits, 3 per VC and 16 per class, so the total never binds
  function automatic bit eject_allowed(int vc, flit_t head_flit);
    head_t head;
    head = head_t'(head_flit.data);
    return rule_allows(rx_used, vc, int'(head.length), EjectDepth, EjectPool);
  endfunction

  function automatic resp_e line_response(logic [LineAddrWidth-1:0] line);
    case (line[3:0])
      4'hd: return RespSlverr;
      4'he: return RespDecerr;
      default: return RespOkay;
    endcase
  endfunction

  function automatic int make_remote_request(int vc, int age);
    remote_req_t req;
    flit_t flit;
    int index;
    int length;
    int half;
    index = tag_counter++;
    req.head = '0;
    req.head.dst = '{
        group: GroupWidth'(HereGroup),
        router: RouterWidth'(HereRouter),
        term: TermWidth'(TermIndex)
    };
    req.head.src = random_node();
    req.reply_unroutable = 0;
    // A source on terminals 8 to 14 makes the response unroutable, so the interface drops it
    if ($urandom_range(99) < reply_unroutable_percent) begin
      req.head.src.term = TermWidth'(8 + $urandom_range(6));
      req.reply_unroutable = 1;
    end
    req.head.kind = ($urandom_range(99) < read_percent) ? KindReadReq : KindWriteReq;
    req.head.lookahead = PortWidth'(TermIndex);
    req.head.age = AgeWidth'(age);
    req.head.tag.incarnation = 8'h33;
    {req.head.tag.generation, req.head.tag.index} = (TagGenWidth + TagIndexWidth)'(index);
    req.head.line = LineAddrWidth'(64'h10000 + $urandom_range(line_pool - 1));
    req.head.prot = 3'($urandom);
    req.head.cache = 4'($urandom);
    req.head.qos = 4'($urandom);
    if (req.head.kind == KindReadReq) begin
      length = 1;
      req.head.mask = {$urandom, $urandom};
    end else begin
      half = $urandom_range(3);
      if (half == 3) begin
        length = 3;
        req.head.mask = {$urandom, $urandom};
      end else begin
        length = 2;
        if (half == 0) req.head.mask = {32'h0, $urandom};
        else if (half == 1) req.head.mask = {$urandom | 32'h1, 32'h0};
        else req.head.mask = '0;
      end
    end
    req.head.length = 2'(length);
    req.data[0] = random_data();
    req.data[1] = random_data();
    req.expect_drop = age >= Lifetime;
    req.done = 0;
    req.resp = RespOkay;
    remote[index] = req;
    for (int f = 0; f < length; f++) begin
      flit = '0;
      flit.valid = 1'b1;
      flit.head = f == 0;
      flit.tail = f == length - 1;
      flit.vc = VcWidth'(vc);
      flit.data = f == 0 ? FlitWidth'(req.head) : req.data[f-1];
      rx_queue[vc].push_back(flit);
    end
    return index;
  endfunction

  function automatic void make_remote_response(int vc);
    head_t head;
    flit_t flit;
    int length;
    head = '0;
    head.dst = '{
        group: GroupWidth'(HereGroup),
        router: RouterWidth'(HereRouter),
        term: TermWidth'(TermIndex)
    };
    head.src = random_node();
    head.kind = ($urandom_range(1) == 0) ? KindReadResp : KindWriteResp;
    length = head.kind == KindReadResp ? 3 : 1;
    head.length = 2'(length);
    head.tag.index = TagIndexWidth'($urandom);
    head.resp = resp_e'($urandom_range(3));
    for (int f = 0; f < length; f++) begin
      flit = '0;
      flit.valid = 1'b1;
      flit.head = f == 0;
      flit.tail = f == length - 1;
      flit.vc = VcWidth'(vc);
      flit.data = f == 0 ? FlitWidth'(head) : random_data();
      rx_queue[vc].push_back(flit);
    end
  endfunction

  // A packet cut by a link restart upstream arrives completed by poisoned zero-data fillers from
  // the cut on, so the body and the tail may both be poisoned
  int cuts_made = 0;
  int cuts_seen = 0;
  int cut_bodies = 0;

  // New packets are made only on an empty VC queue, so the queue holds exactly the packet
  function automatic void maybe_cut(int vc);
    int length;
    int cut_at;
    length = rx_queue[vc].size();
    if (length < 2 || $urandom_range(99) >= poison_percent) return;
    cut_at = 1 + $urandom_range(length - 2);
    if (cut_at < length - 1) cut_bodies++;
    for (int f = cut_at; f < length; f++) begin
      rx_queue[vc][f].poison = 1'b1;
      rx_queue[vc][f].data   = '0;
    end
  endfunction

  packet_t rx_partial[NumVcs];
  int rx_open_vc = -1;

  task automatic rx_tail_sent(int vc, flit_t tail);
    packet_t pkt;
    pkt = rx_partial[vc];
    rx_partial[vc].delete();
    if (vc < 3) begin
      int index;
      index = rx_request_index[vc];
      if (tail.poison) begin
        remote[index].expect_drop = 1;
        remote[index].done = 1;
        return;
      end
      if (remote[index].expect_drop) begin
        expected_drops++;
        return;
      end
      if (remote[index].head.kind == KindReadReq) expect_ar.push_back(index);
      else expect_aw.push_back(index);
    end else if (!tail.poison) begin
      expect_reorder.push_back(pkt);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_flit <= '0;
      rx_open_vc = -1;
      for (int v = 0; v < NumVcs; v++) begin
        rx_used[v] = 0;
        rx_queue[v].delete();
        rx_partial[v].delete();
      end
    end else begin
      if (rx_credit.valid) begin
        if (rx_used[rx_credit.vc] == 0) fail("ejection credit for an empty VC");
        else rx_used[rx_credit.vc]--;
      end
      if (cut) cuts_seen++;

      // New packets on idle VCs
      if (rx_generate) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (rx_queue[v].size() == 0 && rx_partial[v].size() == 0) begin
            if (v < 3 && $urandom_range(99) < remote_request_rate) begin
              int age;
              age = ($urandom_range(99) < expire_percent) ? Lifetime + $urandom_range(200) :
                  $urandom_range(100);
              rx_request_index[v] = make_remote_request(v, age);
              maybe_cut(v);
            end else if (v >= 3 && $urandom_range(99) < remote_response_rate) begin
              make_remote_response(v);
              maybe_cut(v);
            end
          end
        end
      end

      // Packet by packet: a head from a random VC whose whole packet fits draws all its credits,
      // then that packet's flits with random gaps
      begin
        int pick;
        int start;
        pick  = -1;
        start = $urandom_range(NumVcs - 1);
        if ($urandom_range(99) < rx_rate) begin
          if (rx_open_vc >= 0) pick = rx_open_vc;
          else begin
            for (int k = 0; k < NumVcs; k++) begin
              int v;
              v = (start + k) % NumVcs;
              if (pick < 0 && rx_queue[v].size() != 0
                  && eject_allowed(v, rx_queue[v][0]))
                pick = v;
            end
          end
        end
        if (pick >= 0) begin
          flit_t flit;
          flit = rx_queue[pick].pop_front();
          if (flit.head) begin
            head_t head;
            head = head_t'(flit.data);
            rx_used[pick] += int'(head.length);
            rx_open_vc = pick;
          end
          if (flit.tail) rx_open_vc = -1;
          rx_partial[pick].push_back(flit);
          rx_flit <= flit;
          if (flit.tail && flit.poison) cuts_made++;
          if (flit.tail) rx_tail_sent(pick, flit);
        end else begin
          rx_flit <= '0;
        end
      end
    end
  end

  // Reorder buffer stand-in

  int reorder_ready_rate = 95;
  packet_t reorder_got;

  always @(posedge clk) begin
    if (!rst_n) begin
      eject_rsp_ready <= 1'b0;
      reorder_got.delete();
    end else begin
      if (eject_rsp_flit.valid && eject_rsp_ready) begin
        reorder_got.push_back(eject_rsp_flit);
        if (eject_rsp_flit.tail) begin
          packet_t want;
          reorder_seen++;
          if (expect_reorder.size() == 0)
            fail("response packet to the reorder buffer not expected");
          else begin
            want = expect_reorder.pop_front();
            if (want.size() != reorder_got.size()) fail("response packet length changed");
            else begin
              for (int f = 0; f < want.size(); f++) begin
                if (want[f].data != reorder_got[f].data || want[f].head != reorder_got[f].head
                    || want[f].tail != reorder_got[f].tail || want[f].vc != reorder_got[f].vc)
                  fail($sformatf("response flit %0d to the reorder buffer differs", f));
              end
            end
          end
          reorder_got.delete();
        end
      end
      eject_rsp_ready <= $urandom_range(99) < reorder_ready_rate;
    end
  end

  // Memory model

  typedef struct {
    int          index;
    bit          write;
    int unsigned due;
  } answer_t;

  int ready_rate = 70;
  int max_latency = 40;
  bit memory_stall = 0;
  bit answer_hold = 0;
  logic [7:0] memory[logic [AxiAddrWidth-1:0]];
  int read_of_id[int];
  int write_of_id[int];
  int open_write_line[logic [LineAddrWidth-1:0]];
  answer_t answers[$];
  bit write_addr_done[int];
  bit write_data_done[int];
  int id_of_write[int];
  int w_beat = 0;
  int r_open[$];
  int r_beat_of[int];
  bit mem_interleave = 0;
  int interleaved_beats = 0;
  int open_limit = 8;
  bit last_hold = 0;
  int parked_peak = 0;
  int b_pending = -1;

  function automatic logic [FlitWidth-1:0] read_line_half(logic [LineAddrWidth-1:0] line, int half);
    logic [FlitWidth-1:0] data;
    for (int b = 0; b < 32; b++) begin
      logic [AxiAddrWidth-1:0] addr;
      addr = {line, 6'd0} + AxiAddrWidth'(half * 32 + b);
      data[b*8+:8] = memory.exists(addr) ? memory[addr] : 8'(addr ^ (addr >> 8));
    end
    return data;
  endfunction

  int aw_matched = -1;
  int passed_writes = 0;

  function automatic int match_aw();
    int pick;
    int index;
    pick = -1;
    foreach (expect_aw[i]) begin
      if (pick < 0 && remote[expect_aw[i]].head.line == mst_req.aw.addr[AxiAddrWidth-1:6]) pick = i;
    end
    if (pick < 0) return -1;
    index = expect_aw[pick];
    expect_aw.delete(pick);
    if (pick > 0) passed_writes++;
    expect_w.push_back(index);
    return index;
  endfunction

  function automatic void schedule(int index, bit write);
    answer_t answer;
    answer.index = index;
    answer.write = write;
    answer.due   = cycle + 1 + $urandom_range(max_latency);
    answers.push_back(answer);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mst_resp <= '0;
      w_beat = 0;
      aw_matched = -1;
      r_open.delete();
      r_beat_of.delete();
      b_pending = -1;
      answers.delete();
      read_of_id.delete();
      write_of_id.delete();
      open_write_line.delete();
      write_addr_done.delete();
      write_data_done.delete();
      id_of_write.delete();
    end else begin
      axi_resp_t next;
      next = mst_resp;

      // AR
      if (mst_req.ar_valid && mst_resp.ar_ready) begin
        int index;
        remote_req_t req;
        if (expect_ar.size() == 0) fail("unexpected AR");
        else begin
          index = expect_ar.pop_front();
          req   = remote[index];
          if (mst_req.ar.addr != {req.head.line, 6'd0} || mst_req.ar.len != 8'd1
              || mst_req.ar.size != 3'd5 || mst_req.ar.burst != BurstIncr
              || mst_req.ar.prot != req.head.prot || mst_req.ar.cache != req.head.cache
              || mst_req.ar.qos != req.head.qos)
            fail($sformatf("AR for request %0d wrong", index));
          if (int'(mst_req.ar.id) >= Cfg.target_entries) fail("AR ID beyond the target table");
          if (read_of_id.exists(int'(mst_req.ar.id)) || write_of_id.exists(int'(mst_req.ar.id)))
            fail("AR ID already outstanding");
          read_of_id[int'(mst_req.ar.id)] = index;
          schedule(int'(mst_req.ar.id), 0);
        end
      end

      // AW, with the same-line rule. A held write is passed by writes to other lines, so we take the
      // oldest waiting write of the AW's line, and W beats then follow AW order. A write's first W
      // beat may come before its AW handshake, and then it matches the AW on the bus.
      if (mst_req.w_valid && mst_resp.w_ready && expect_w.size() == 0 && aw_matched < 0
          && mst_req.aw_valid)
        aw_matched = match_aw();
      if (mst_req.aw_valid && mst_resp.aw_ready) begin
        int index;
        remote_req_t req;
        logic [AxiAddrWidth-1:0] addr;
        index = aw_matched >= 0 ? aw_matched : match_aw();
        aw_matched = -1;
        if (index < 0) fail("unexpected AW");
        else begin
          req   = remote[index];
          addr  = {req.head.line, 6'd0};
          if (req.head.length == 2'd2 && req.head.mask[31:0] == '0 && req.head.mask[63:32] != '0)
            addr += 32;
          if (mst_req.aw.addr != addr || mst_req.aw.size != 3'd5 || mst_req.aw.burst != BurstIncr
              || mst_req.aw.len != 8'(req.head.length - 2) || mst_req.aw.prot != req.head.prot
              || mst_req.aw.cache != req.head.cache || mst_req.aw.qos != req.head.qos)
            fail($sformatf("AW for request %0d wrong", index));
          if (open_write_line.exists(req.head.line))
            fail($sformatf(
                 "write to line %h issued while an older one is outstanding", req.head.line));
          if (read_of_id.exists(int'(mst_req.aw.id)) || write_of_id.exists(int'(mst_req.aw.id)))
            fail("AW ID already outstanding");
          open_write_line[req.head.line] = index;
          write_of_id[int'(mst_req.aw.id)] = index;
          id_of_write[index] = int'(mst_req.aw.id);
          write_addr_done[index] = 1;
          if (write_data_done.exists(index)) schedule(int'(mst_req.aw.id), 1);
        end
      end

      // W beats follow the write order
      if (mst_req.w_valid && mst_resp.w_ready) begin
        int index;
        remote_req_t req;
        logic [31:0] strb;
        logic [FlitWidth-1:0] data;
        int beats;
        if (expect_w.size() == 0) fail("unexpected W beat");
        else begin
          index = expect_w[0];
          req   = remote[index];
          beats = int'(req.head.length) - 1;
          if (beats == 2) strb = w_beat == 0 ? req.head.mask[31:0] : req.head.mask[63:32];
          else
            strb = (req.head.mask[31:0] == '0 && req.head.mask[63:32] != '0)
              ? req.head.mask[63:32] : req.head.mask[31:0];
          data = req.data[w_beat];
          if (mst_req.w.strb != strb || mst_req.w.data != data
              || mst_req.w.last != (w_beat == beats - 1))
            fail($sformatf("W beat %0d of request %0d wrong", w_beat, index));
          begin
            logic [AxiAddrWidth-1:0] base;
            base = {req.head.line, 6'd0};
            if (beats == 1 && req.head.mask[31:0] == '0 && req.head.mask[63:32] != '0) base += 32;
            else if (beats == 2 && w_beat == 1) base += 32;
            for (int b = 0; b < 32; b++) if (strb[b]) memory[base+AxiAddrWidth'(b)] = data[b*8+:8];
          end
          w_beat++;
          if (w_beat == beats) begin
            void'(expect_w.pop_front());
            w_beat = 0;
            write_data_done[index] = 1;
            if (write_addr_done.exists(index)) schedule(id_of_write[index], 1);
          end
        end
      end

      // R, beats of different IDs interleaved when asked to
      if (mst_resp.r_valid && mst_req.r_ready) begin
        int id;
        int index;
        int beat;
        id = int'(mst_resp.r.id);
        index = read_of_id[id];
        beat = r_beat_of[id];
        remote[index].rdata[beat] = mst_resp.r.data;
        if (beat == 0) remote[index].resp = mst_resp.r.resp;
        else if (mst_resp.r.resp > remote[index].resp) remote[index].resp = mst_resp.r.resp;
        if (beat == 1) begin
          read_of_id.delete(id);
          r_beat_of.delete(id);
          foreach (r_open[i]) begin
            if (r_open[i] == id) begin
              r_open.delete(i);
              break;
            end
          end
        end else begin
          r_beat_of[id] = 1;
        end
      end
      if (!(mst_resp.r_valid && !mst_req.r_ready)) next.r_valid = 1'b0;
      if (r_open.size() == 0 || (mem_interleave && r_open.size() < open_limit && $urandom_range(1) == 0))
      begin
        for (int i = 0; i < answers.size(); i++) begin
          if (!answers[i].write && !answer_hold && answers[i].due <= cycle && $urandom_range(
                  3
              ) == 0) begin
            r_open.push_back(answers[i].index);
            r_beat_of[answers[i].index] = 0;
            answers.delete(i);
            break;
          end
        end
      end
      if (r_open.size() != 0 && !next.r_valid && $urandom_range(99) < ready_rate) begin
        int id;
        int index;
        int beat;
        int candidates[$];
        // While last beats are held, only first beats go out
        candidates.delete();
        foreach (r_open[i]) if (!last_hold || r_beat_of[r_open[i]] == 0) candidates.push_back(r_open[i]);
        if (candidates.size() != 0) begin
          id = mem_interleave ? candidates[$urandom_range(candidates.size() - 1)] : candidates[0];
          index = read_of_id[id];
          beat = r_beat_of[id];
          if (mem_interleave && r_open.size() > 1) interleaved_beats++;
          next.r_valid = 1'b1;
          next.r.id = AxiIdWidth'(id);
          next.r.data = read_line_half(remote[index].head.line, beat);
          next.r.last = beat == 1;
          next.r.resp = beat == 1 ? line_response(remote[index].head.line) :
              (remote[index].head.line[3:0] == 4'hc ? RespSlverr : RespOkay);
        end
      end
      begin
        int parked;
        parked = 0;
        foreach (r_beat_of[id]) if (r_beat_of[id] == 1) parked++;
        if (parked > parked_peak) parked_peak = parked;
      end

      // B
      if (mst_resp.b_valid && mst_req.b_ready) begin
        int index;
        index = write_of_id[b_pending];
        remote[index].resp = line_response(remote[index].head.line);
        open_write_line.delete(remote[index].head.line);
        write_of_id.delete(b_pending);
        b_pending = -1;
      end
      next.b_valid = 1'b0;
      if (b_pending < 0) begin
        for (int i = 0; i < answers.size(); i++) begin
          if (answers[i].write && !answer_hold && answers[i].due <= cycle && $urandom_range(
                  3
              ) == 0) begin
            b_pending = answers[i].index;
            answers.delete(i);
            break;
          end
        end
      end
      if (b_pending >= 0) begin
        next.b_valid = 1'b1;
        next.b.id = AxiIdWidth'(b_pending);
        next.b.resp = line_response(remote[write_of_id[b_pending]].head.line);
      end

      next.ar_ready = !memory_stall && $urandom_range(99) < ready_rate;
      next.aw_ready = !memory_stall && $urandom_range(99) < ready_rate;
      next.w_ready  = !memory_stall && $urandom_range(99) < ready_rate;
      mst_resp <= next;
    end
  end

  // Counters and sequence

  int line_hold_cycles = 0;
  int held_writes = 0;
  int held_drops = 0;
  int table_full_cycles = 0;
  int route_drops_seen = 0;
  int double_drops = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog expired in phase %s", phase);
    if (rst_n && target_drop) seen_drops++;
    if (rst_n && u_target.line_busy && !u_target.expired) line_hold_cycles++;
    if (rst_n && u_target.hold_now) held_writes++;
    if (rst_n && u_target.held_drop) held_drops++;
    if (rst_n && u_target.hold_valid_q && !u_target.entry_free) table_full_cycles++;
    if (rst_n) route_drops_seen += $countones(route_drop);
    if (rst_n && route_drop == 2'b11) double_drops++;
  end

  // A write held behind a write to its line that waits for its B keeps aging, and is dropped once
  // its age reaches LIFETIME
  task automatic held_aged_check();
    int index;
    int drops_before;
    int held_drops_before;
    int saved_pool;
    int saved_read;
    phase = "held_aged";
    saved_pool = line_pool;
    saved_read = read_percent;
    line_pool = 1;
    read_percent = 0;
    answer_hold = 1;
    rx_request_index[0] = make_remote_request(0, 0);
    while (rx_queue[0].size() != 0) @(posedge clk);
    index = make_remote_request(0, Lifetime - 100);
    rx_request_index[0] = index;
    while (rx_queue[0].size() != 0) @(posedge clk);
    drops_before = expected_drops;
    held_drops_before = held_drops;
    wait_cycles(400);
    foreach (expect_aw[i]) if (expect_aw[i] == index) expect_aw.delete(i);
    remote[index].expect_drop = 1;
    expected_drops = drops_before + 1;
    if (held_drops != held_drops_before + 1)
      fail($sformatf("%0d held writes dropped for age, expected 1", held_drops - held_drops_before));
    answer_hold = 0;
    line_pool = saved_pool;
    read_percent = saved_read;
    drain(20000);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic add_local_requests(int n, bit long_write);
    for (int i = 0; i < n; i++) begin
      local_packet_t pkt;
      pkt.flits = make_local_request(long_write);
      pkt.taken_at = 0;
      pkt.unroutable = 0;
      // Terminals 8 to 14 do not exist, so route compute drops the packet in the interface
      if (!long_write && $urandom_range(99) < unroutable_percent) begin
        head_t head;
        head = head_t'(pkt.flits[0].data);
        head.dst.term = TermWidth'(8 + $urandom_range(6));
        pkt.flits[0].data = FlitWidth'(head);
        pkt.unroutable = 1;
        unroutable_made++;
      end
      inject_queue.push_back(pkt);
      local_packets_made++;
    end
  endtask

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = inject_queue.size() != 0 || expect_ar.size() != 0
          || expect_aw.size() != 0 || expect_w.size() != 0 || expect_reorder.size() != 0
          || answers.size() != 0 || r_open.size() != 0 || b_pending >= 0 || !target_idle || !netif_idle;
      for (int v = 0; v < NumVcs; v++) busy |= rx_queue[v].size() != 0 || rx_used[v] != 0;
      foreach (inject_sent[i]) busy |= !inject_sent[i].unroutable;
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    if (waited == limit) fail("did not drain");
  endtask

  // A request with age just under the lifetime waits behind a stalled memory port. Its wait in
  // the network interface and the target must push it over the lifetime.
  task automatic aged_request_check();
    int index;
    int drops_before;
    phase = "aged";
    memory_stall = 1;
    for (int i = 0; i < 3; i++) begin
      rx_request_index[0] = make_remote_request(0, 0);
      while (rx_queue[0].size() != 0) @(posedge clk);
    end
    index = make_remote_request(0, Lifetime - 100);
    rx_request_index[0] = index;
    while (rx_queue[0].size() != 0) @(posedge clk);
    drops_before = expected_drops;
    wait_cycles(400);
    memory_stall = 0;
    // The tail of the aged request was counted as a live one when sent, so move it over
    foreach (expect_ar[i]) if (expect_ar[i] == index) expect_ar.delete(i);
    foreach (expect_aw[i]) if (expect_aw[i] == index) expect_aw.delete(i);
    foreach (expect_w[i]) if (expect_w[i] == index) expect_w.delete(i);
    remote[index].expect_drop = 1;
    expected_drops = drops_before + 1;
    drain(20000);
  endtask

  // Reset in the middle of traffic. Everything in flight is lost, and traffic starts again in the
  // first cycle after reset on both the injection and the receive side.
  task automatic reset_under_traffic();
    phase = "reset";
    rx_generate = 1;
    add_local_requests(100, 0);
    wait_cycles(200 + $urandom_range(100));
    @(negedge clk);
    rst_n = 1'b0;
    foreach (remote[i]) begin
      if (!remote[i].done && !remote[i].expect_drop) begin
        remote[i].expect_drop = 1;
        remote[i].done = 1;
      end
    end
    local_packets_made -= inject_queue.size() + inject_sent.size();
    inject_queue.delete();
    inject_sent.delete();
    unroutable_made = route_drops_seen;
    expect_ar.delete();
    expect_aw.delete();
    expect_w.delete();
    expect_reorder.delete();
    expected_drops = seen_drops;
    wait_cycles(3);
    @(negedge clk);
    add_local_requests(60, 0);
    inject_rate = 100;
    rx_rate = 100;
    for (int v = 0; v < NumVcs; v++) begin
      if (v < 3) begin
        rx_request_index[v] = make_remote_request(v, 0);
      end else begin
        make_remote_response(v);
      end
    end
    rst_n = 1'b1;
    wait_cycles(20);
    inject_rate = 50;
    rx_rate = 60;
    wait_cycles(1500);
    rx_generate = 0;
    drain(40000);
  endtask

  // Requests with unroutable destinations leave while responses with unroutable destinations
  // come back, so both classes drop a head in the same cycle now and then. Each drop counts.
  task automatic double_drop();
    int seen_before;
    int made_before;
    int replies;
    phase = "drops";
    seen_before = route_drops_seen;
    made_before = unroutable_made;
    unroutable_percent = 100;
    reply_unroutable_percent = 100;
    expire_percent = 0;
    poison_percent = 0;
    rx_generate = 1;
    inject_rate = 100;
    add_local_requests(300, 0);
    wait_cycles(1500);
    rx_generate = 0;
    drain(40000);
    replies = 0;
    foreach (remote[i]) begin
      if (remote[i].reply_unroutable && !remote[i].expect_drop && !remote[i].done) begin
        replies++;
        remote[i].done = 1;
      end
    end
    if (route_drops_seen - seen_before != unroutable_made - made_before + replies)
      fail($sformatf("%0d route drops, expected %0d requests and %0d responses",
                     route_drops_seen - seen_before, unroutable_made - made_before, replies));
    if (double_drops == 0) fail("no cycle with a drop in both classes");
    $display("drops: %0d requests and %0d responses dropped, %0d cycles with both",
             unroutable_made - made_before, replies, double_drops);
    unroutable_percent = 2;
    reply_unroutable_percent = 0;
    expire_percent = 5;
    poison_percent = 3;
    inject_rate = 50;
  endtask

  // The memory holds its answers while reads stream in, so the target table fills and heads
  // wait for a free entry
  task automatic full_table();
    phase = "full";
    read_percent = 100;
    expire_percent = 0;
    poison_percent = 0;
    remote_response_rate = 0;
    remote_request_rate = 100;
    answer_hold = 1;
    rx_generate = 1;
    wait_cycles(600);
    rx_generate = 0;
    if (table_full_cycles == 0) fail("target table never filled");
    answer_hold = 0;
    drain(40000);
    read_percent = 50;
    expire_percent = 5;
    poison_percent = 3;
    remote_response_rate = 30;
    remote_request_rate = 30;
  endtask

  // Every target entry a read whose first beat is parked, with the response side blocked by
  // VC 3 credits, then the last beats in random order while responses are still held back
  task automatic park_full();
    phase = "park";
    read_percent = 100;
    expire_percent = 0;
    poison_percent = 0;
    remote_response_rate = 0;
    remote_request_rate = 100;
    mem_interleave = 1;
    open_limit = Cfg.target_entries;
    last_hold = 1;
    freeze_vc3 = 1;
    parked_peak = 0;
    rx_generate = 1;
    for (int n = 0; n < 4000 && parked_peak < Cfg.target_entries; n++) @(posedge clk);
    rx_generate = 0;
    if (parked_peak < Cfg.target_entries)
      fail($sformatf("only %0d first beats parked at once", parked_peak));
    last_hold = 0;
    wait_cycles(400);
    freeze_vc3 = 0;
    drain(40000);
    $display("park: %0d first beats parked at once", parked_peak);
    read_percent = 50;
    expire_percent = 5;
    poison_percent = 3;
    remote_response_rate = 30;
    remote_request_rate = 30;
    mem_interleave = $test$plusargs("mem_interleave");
    open_limit = 8;
  endtask

  initial begin
    int packets;
    if (!$value$plusargs("packets=%d", packets)) packets = 400;
    if ($test$plusargs("slow_memory")) begin
      ready_rate  = 30;
      max_latency = 200;
    end
    mem_interleave = $test$plusargs("mem_interleave");
    build_cfg();
    freeze_vc0   = 0;
    rx_generate  = 0;
    memory_stall = 0;
    answer_hold = 0;
    wait_cycles(5);
    rst_n = 1'b1;

    // Mixed traffic both ways
    phase = "mixed";
    rx_generate = 1;
    add_local_requests(packets, 0);
    wait_cycles(packets * 6);
    rx_generate = 0;
    drain(40000);
    $display("mixed: %0d local requests, %0d responses, %0d to reorder, %0d drops, %0d hold cycles",
             local_packets_checked, responses_seen, reorder_seen, seen_drops, line_hold_cycles);
    $display("mixed: %0d writes held, %0d requests issued past a waiting write", held_writes,
             passed_writes);
    if (held_writes == 0) fail("no write was held at the target");
    if (passed_writes == 0) fail("no request passed a held write");

    // VC 0 starved of credits while responses keep leaving
    phase = "starve";
    freeze_vc0 = 1;
    expire_percent = 0;
    // 3-flit writes use up the request class share (34 pool flits over 3 reserved), and the
    // next request must then wait between packets while responses pass it
    add_local_requests(20, 1);
    add_local_requests(40, 0);
    wait_cycles(200);
    if (tx_packet[0].size() != 0) fail("VC 0 stalled inside a packet");
    if (tx_used[0] < MaxPacketFlits + InjectCap - 2)
      fail($sformatf("VC 0 stalled with %0d flits counted", tx_used[0]));
    response_flits_in_window = 0;
    rx_generate = 1;
    remote_response_rate = 0;
    wait_cycles(2000);
    rx_generate = 0;
    if (response_flits_in_window < 100)
      fail($sformatf("only %0d response flits left while VC 0 was starved", response_flits_in_window
           ));
    if (inject_queue.size() == 0 && inject_sent.size() == 0)
      fail("VC 0 starvation did not hold requests");
    $display("starve: %0d response flits while VC 0 was held, %0d requests waiting",
             response_flits_in_window, inject_queue.size() + inject_sent.size());
    freeze_vc0 = 0;
    remote_response_rate = 30;
    expire_percent = 5;
    drain(40000);

    aged_request_check();
    held_aged_check();
    double_drop();
    full_table();
    if ($test$plusargs("park")) park_full();

    // Every cut packet reported once, counted before the reset loses packets on the way
    if (cuts_seen != cuts_made) fail($sformatf("%0d cut packets reported, %0d sent", cuts_seen, cuts_made));
    if (cut_bodies == 0) fail("no packet cut before its last body flit");
    reset_under_traffic();

    wait_cycles(20);
    if (seen_drops != expected_drops)
      fail($sformatf("%0d lifetime drops, expected %0d", seen_drops, expected_drops));
    foreach (remote[i]) begin
      if (remote[i].reply_unroutable && !remote[i].expect_drop && !remote[i].done) begin
        unroutable_made++;
        remote[i].done = 1;
      end
      if (!remote[i].expect_drop && !remote[i].done)
        fail($sformatf("no response for request %0d", i));
    end
    if (line_hold_cycles == 0) fail("same-line write hold never exercised");
    if (mem_interleave && interleaved_beats == 0) fail("memory never interleaved read data");
    while (inject_sent.size() != 0 && inject_sent[0].unroutable) begin
      void'(inject_sent.pop_front());
      local_packets_checked++;
    end
    if (local_packets_checked != local_packets_made) fail("local requests missing on VC 0");
    if (route_drops_seen != unroutable_made)
      fail($sformatf("%0d route drops, expected %0d", route_drops_seen, unroutable_made));
    $display("cycles with a head waiting on a full target table: %0d", table_full_cycles);
    $display("cut packets: %0d, %0d of them with a poisoned body flit", cuts_made, cut_bodies);
    if (mem_interleave) $display("R beats sent with another read open: %0d", interleaved_beats);
    $display("largest uncounted request wait on injection: %0d cycles", age_slack_seen);
    $display(
        "total: %0d remote requests, %0d responses, %0d drops, %0d local requests, %0d reorder packets",
        tag_counter, responses_seen, seen_drops, local_packets_checked, reorder_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
