// Injection side of the endpoint network interface. Requests and responses are staged per class
// after the source route decision, and a packet goes to the router's terminal input only once it is
// whole in staging and its VC has credits for all of its flits. Its flits then leave on consecutive
// cycles, and the classes take turns packet by packet, so a request waiting for credits never holds a
// response back. Heads leave with lookahead and route state filled and stamp cleared, and a request
// head is charged the cycles it waited here.
module cj_ep_inject #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned TermIndex = 0
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cj_pkg::router_cfg_t                          cfg_i,
    input  logic                [cj_pkg::StampWidth-1:0] wait_clock_i,
    input  logic                                         epoch_advance_i,
    input  cj_pkg::flit_t                                inject_req_flit_i,
    output logic                                         inject_req_ready_o,
    input  cj_pkg::flit_t                                inject_rsp_flit_i,
    output logic                                         inject_rsp_ready_o,
    output cj_pkg::flit_t                                tx_flit_o,
    input  cj_pkg::credit_t                              tx_credit_i,
    output logic                                         route_drop_o,
    output logic                                         rsp_route_drop_o,
    input  cj_pkg::estimate_t                            estimate_i,
    output logic                                         nonminimal_o,
    output logic                                         request_waiting_o,
    output logic                                         idle_o,
    output logic                                         active_o
);

  import cj_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned StageDepth = 2 * MaxPacketFlits;
  localparam int unsigned PacketCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);

  typedef struct packed {
    logic  drop;
    flit_t flit;
  } staged_t;

  // Source route decisions, filled in per class below
  logic         [NumClasses-1:0]                route_fire;
  node_id_t     [NumClasses-1:0]                route_dst;
  logic         [NumClasses-1:0]                route_done;
  logic         [NumClasses-1:0][PortWidth-1:0] route_ports;
  route_state_t [NumClasses-1:0]                route_states;
  logic         [NumClasses-1:0]                route_drops;

  cj_ep_route #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) u_route (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .estimate_i(estimate_i),
      .valid_i   (route_fire),
      .dst_i     (route_dst),
      .valid_o   (route_done),
      .port_o    (route_ports),
      .route_o   (route_states),
      .drop_o    (route_drops)
  );

  logic    [NumClasses-1:0]                       stage_valid;
  staged_t [NumClasses-1:0]                       stage_front;
  logic    [NumClasses-1:0]                       stage_pop;
  logic    [NumClasses-1:0][ StageCountWidth-1:0] stage_count;
  logic    [NumClasses-1:0][PacketCountWidth-1:0] whole_count_q;
  logic    [NumClasses-1:0]                       head_ok;
  logic    [NumClasses-1:0]                       class_drop;
  logic    [    NumVcs-1:0]                       vc_ready;
  logic    [    NumVcs-1:0]                       draw;
  logic    [           1:0]                       draw_length;
  logic                                           send;
  logic                                           send_head;
  logic                                           send_class;
  logic                                           last_class_q;
  logic                                           packet_open_q;
  flit_t                                          send_flit;
  logic                                           tx_valid_q;
  flit_t                                          tx_flit_q;
  logic                                           credits_home;
  logic                                           credits_active;
  logic                                           staging_empty;

  for (genvar c = 0; c < NumClasses; c++) begin : g_inject
    localparam logic [VcWidth-1:0] ClassVc = vc_of(c[0], 2'd0);

    flit_t                        source;
    /* verilator lint_off UNUSEDSIGNAL */  // only the destination steers route compute
    head_t                        source_head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                         room;
    logic                         fire;
    logic                         d1_valid_q;
    logic                         d2_valid_q;
    flit_t                        d1_flit_q;
    flit_t                        d2_flit_q;
    logic                         route_valid;
    logic         [PortWidth-1:0] route_port;
    route_state_t                 route_state;
    logic                         route_drop;
    logic                         dropping_q;
    staged_t                      staged;
    head_t                        staged_head;
    logic                         push_ready;
    logic                         tail_in;
    logic                         tail_out;

    assign source = c == 0 ? inject_req_flit_i : inject_rsp_flit_i;
    assign source_head = head_t'(source.data);

    // The route pipeline cannot stall, so a flit enters only with room reserved in staging
    assign room = 32'(stage_count[c]) + 32'(d1_valid_q) + 32'(d2_valid_q) < StageDepth;
    assign fire = source.valid && room;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        d1_valid_q <= 1'b0;
        d2_valid_q <= 1'b0;
      end else begin
        d1_valid_q <= fire;
        d2_valid_q <= d1_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fire) begin
        d1_flit_q <= source;
      end
      if (d1_valid_q) begin
        d2_flit_q <= d1_flit_q;
      end
    end

    // Source router decision
    assign route_fire[c] = fire && source.head;
    assign route_dst[c]  = source_head.dst;
    assign route_valid   = route_done[c];
    assign route_port    = route_ports[c];
    assign route_state   = route_states[c];
    assign route_drop    = route_drops[c];

    // Head patch on the way into staging
    always_comb begin
      staged_head = head_t'(d2_flit_q.data);
      if (d2_flit_q.head) begin
        staged_head.lookahead = route_port;
        staged_head.route     = route_state;
        staged_head.stamp     = c == 0 ? wait_clock_i : '0;
      end
      staged.flit       = d2_flit_q;
      staged.flit.data  = FlitWidth'(staged_head);
      staged.flit.vc    = ClassVc;
      staged.flit.valid = 1'b1;
      staged.drop       = d2_flit_q.head ? route_drop : dropping_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dropping_q <= 1'b0;
      end else if (d2_valid_q && d2_flit_q.head) begin
        dropping_q <= route_drop;
      end
    end

    cj_fifo #(
        .T    (staged_t),
        .Depth(StageDepth)
    ) u_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(d2_valid_q),
        .push_ready_o(push_ready),
        .push_data_i (staged),
        .pop_valid_o (stage_valid[c]),
        .pop_ready_i (stage_pop[c]),
        .pop_data_o  (stage_front[c]),
        .count_o     (stage_count[c])
    );

    // Whole packets in staging, counted by their tails
    assign tail_in  = d2_valid_q && d2_flit_q.tail;
    assign tail_out = stage_pop[c] && stage_front[c].flit.tail;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        whole_count_q[c] <= '0;
      end else if (tail_in != tail_out) begin
        whole_count_q[c] <= tail_in ? whole_count_q[c] + 1'b1 : whole_count_q[c] - 1'b1;
      end
    end

    // Dropped flits leave staging on their own, a packet in progress keeps the link
    assign class_drop[c] = stage_valid[c] && stage_front[c].drop;
    assign head_ok[c] = stage_valid[c] && stage_front[c].flit.head && !stage_front[c].drop
        && whole_count_q[c] != '0 && vc_ready[ClassVc];
    assign stage_pop[c] = class_drop[c] || (send && send_class == c[0]);

`ifndef SYNTHESIS
    a_route_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        route_valid == (d2_valid_q && d2_flit_q.head));
    a_stage_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) d2_valid_q |-> push_ready);
    a_whole_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(whole_count_q[c]) <= 32'(stage_count[c]));
    flit_t source_shown_q;
    logic  source_stalled_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        source_stalled_q <= 1'b0;
      end else begin
        source_stalled_q <= source.valid && !room;
      end
    end
    always_ff @(posedge clk_i) begin
      source_shown_q <= source;
    end
    a_source_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        source_stalled_q |-> source == source_shown_q);
`endif
  end

  assign inject_req_ready_o = g_inject[0].room;
  assign inject_rsp_ready_o = g_inject[1].room;

  // One drop output per class, because both classes can drop a head in one cycle
  assign route_drop_o       = class_drop[0] && stage_front[0].flit.head;
  assign rsp_route_drop_o   = class_drop[1] && stage_front[1].flit.head;

  // Packet by packet between the classes. The packet in progress sends a flit every cycle,
  // because all its flits were staged before its head left.
  always_comb begin
    send_head  = 1'b0;
    send_class = last_class_q;
    if (packet_open_q) begin
      send = 1'b1;
    end else begin
      send = |head_ok;
      send_head = send;
      send_class = (&head_ok) ? !last_class_q : head_ok[1];
    end
  end

  // Request heads in staging by stamp epoch
  logic request_stale;

  cj_epoch_count #(
      .NumQueues(1),
      .Depth    (StageDepth)
  ) u_epochs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .epoch_i     (wait_clock_i[AgeWidth]),
      .advance_i   (epoch_advance_i),
      .push_valid_i(g_inject[0].d2_valid_q && g_inject[0].d2_flit_q.head),
      .push_queue_i(1'b0),
      .pop_valid_i (stage_pop[0] && stage_front[0].flit.head),
      .pop_queue_i (1'b0),
      .stale_o     (request_stale)
  );

  always_comb begin
    head_t head;
    send_flit = stage_front[send_class].flit;
    head = head_t'(send_flit.data);
    if (send_flit.head) begin
      if (send_class == ClassRequest) begin
        head.age = request_stale ? '1 : aged(head.age, wait_clock_i, head.stamp);
      end
      head.stamp = '0;
    end
    send_flit.data = FlitWidth'(head);
  end

  // The head draws the credits of its whole packet
  /* verilator lint_off UNUSEDSIGNAL */  // the length and the route state are read
  head_t send_head_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign send_head_fields = head_t'(send_flit.data);
  assign draw_length = send_head_fields.length;

  always_comb begin
    draw = '0;
    if (send_head) begin
      draw[send_flit.vc] = 1'b1;
    end
  end

  // Heads sent with an intermediate group feed NONMINIMAL, at most one a cycle
  logic nonminimal_sent;
  logic nonminimal_q;

  assign nonminimal_sent = send_head && send_head_fields.route.nonminimal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q    <= 1'b0;
      last_class_q  <= 1'b0;
      packet_open_q <= 1'b0;
      nonminimal_q  <= 1'b0;
    end else begin
      tx_valid_q <= send;
      if (send_head) begin
        last_class_q <= send_class;
      end
      if (send) begin
        packet_open_q <= !send_flit.tail;
      end
      if (nonminimal_q || nonminimal_sent) begin
        nonminimal_q <= nonminimal_sent;
      end
    end
  end

  assign nonminimal_o = nonminimal_q;

  always_ff @(posedge clk_i) begin
    if (send) begin
      tx_flit_q <= send_flit;
    end
  end

  always_comb begin
    tx_flit_o       = tx_flit_q;
    tx_flit_o.valid = tx_valid_q;
  end

  // Credits toward the router input port, which the endpoint always sees as up
  logic [NumClasses-1:0][CountWidth-1:0] class_cap;
  /* verilator lint_off UNUSEDSIGNAL */  // per-VC counts are not needed here
  logic [    NumVcs-1:0][CountWidth-1:0] credits_used;
  /* verilator lint_on UNUSEDSIGNAL */

  assign class_cap = cfg_i.class_cap_local;

  cj_credit_mgr #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (LinkUp),
      .depth_i      (CountWidth'(port_depth(Cfg, TermIndex))),
      .class_cap_i  (class_cap),
      .draw_i       (draw),
      .draw_length_i(draw_length),
      .credit_i     (tx_credit_i),
      .ready_o      (vc_ready),
      .used_o       (credits_used),
      .idle_o       (credits_home),
      .active_o     (credits_active)
  );

  // Status. Outstanding credits keep the side from being idle but need no clock, because a
  // returning credit opens the gate in its own cycle.
  assign request_waiting_o = g_inject[0].d2_valid_q || stage_valid[0];
  assign staging_empty = !tx_valid_q && stage_count == '0
      && !g_inject[0].d1_valid_q && !g_inject[0].d2_valid_q
      && !g_inject[1].d1_valid_q && !g_inject[1].d2_valid_q;
  assign idle_o = staging_empty && credits_home;
  assign active_o = !staging_empty || credits_active;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Whole packets, contiguous on the link, each head with credits for its packet
  a_head_has_credit :
  assert property (send_head |-> vc_ready[send_flit.vc]);
  a_packet_flit_staged :
  assert property (packet_open_q |-> stage_valid[last_class_q]
      && !stage_front[last_class_q].flit.head && !stage_front[last_class_q].drop);
  a_head_opens_packet :
  assert property (send |-> send_flit.head == send_head);
  a_head_length :
  assert property (send_head |-> send_head_fields.length != 2'd0);
  a_tx_vc_by_class :
  assert property (tx_flit_o.valid |-> tx_flit_o.vc == vc_of(
      ClassRequest, 2'd0
  ) || tx_flit_o.vc == vc_of(
      ClassResponse, 2'd0
  ));
`endif

endmodule
