// Network interface of the endpoint on terminal port TermIndex. Requests and responses are staged
// per class, get the source router's output port from route compute, and inject on VC 0 and VC 3
// flit by flit, each flit checking its own VC's credit. Ejected flits are written into a per-class
// slot memory and reassembled per VC, and only a packet whose tail has arrived is handed on, whole,
// to the target side (requests) or the reorder buffer (responses).
//
// Network side:
// - tx_flit_o feeds input port TermIndex of the router, whose buffer depth and class caps are
//   mirrored by the credit manager (cfg_i.class_cap_local).
// - rx_flit_i comes from output port TermIndex. The router's credit manager for that output must
//   count against Cfg.eject_depth with one reserved flit per VC and a class cap of
//   (eject_depth - num_vcs) / 2, so each class owns a pool of 17 flits here. An arrival beyond that
//   is an assertion failure.
// - rx_credit_o returns at most one credit per cycle. A poisoned packet is discarded here and its
//   credits are returned like any other.
// - Heads leave with lookahead and route state filled and stamp cleared. A request's age grows by
//   the cycles it waited in this module, in both directions.
module cj_ep_netif #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned TermIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cj_pkg::router_cfg_t cfg_i,
    input  cj_pkg::flit_t       inject_req_flit_i,
    output logic                inject_req_ready_o,
    input  cj_pkg::flit_t       inject_rsp_flit_i,
    output logic                inject_rsp_ready_o,
    output cj_pkg::flit_t       eject_req_flit_o,
    input  logic                eject_req_ready_i,
    output cj_pkg::flit_t       eject_rsp_flit_o,
    input  logic                eject_rsp_ready_i,
    output cj_pkg::flit_t       tx_flit_o,
    input  cj_pkg::credit_t     tx_credit_i,
    input  cj_pkg::flit_t       rx_flit_i,
    output cj_pkg::credit_t     rx_credit_o,
    output logic                route_drop_o,
    output logic                idle_o,
    output logic                rsp_route_drop_o,
    input  cj_pkg::estimate_t   estimate_i,
    output logic                nonminimal_o
);

  import cj_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned Reserved = NumVcs / NumClasses;
  localparam int unsigned Pool = (Cfg.eject_depth - NumVcs) / NumClasses;
  localparam int unsigned Slots = Reserved + Pool;
  localparam int unsigned BankDepth = (Slots + 1) / 2;
  localparam int unsigned SlotWidth = $clog2(2 * BankDepth);
  localparam int unsigned PendingWidth = $clog2(Slots + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned DescCountWidth = $clog2(Slots + 1);

  typedef struct packed {
    logic  drop;
    flit_t flit;
  } staged_t;

  typedef struct packed {
    logic [VcWidth-1:0]        vc;
    logic [1:0]                length;
    logic                      poison;
    logic [StampWidth-1:0]     stamp;
    logic [2:0][SlotWidth-1:0] slot;
  } desc_t;

  function automatic logic [AgeWidth-1:0] aged(logic [AgeWidth-1:0] age, logic [StampWidth-1:0] now,
                                               logic [StampWidth-1:0] stamp);
    logic [AgeWidth:0] sum;
    sum = {1'b0, age} + {1'b0, AgeWidth'(now - stamp)};
    return sum[AgeWidth] ? '1 : sum[AgeWidth-1:0];
  endfunction

  // Wait clock for request ages. It runs only while a request waits in this module, and a packet
  // is charged now minus its stamp, which is exact because the clock never stops under it. A wait
  // of more than 65,535 cycles in one queue wraps and is undercharged.
  logic [StampWidth-1:0] wait_clock_q;
  logic                  request_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_clock_q <= '0;
    end else if (request_waiting) begin
      wait_clock_q <= wait_clock_q + 1'b1;
    end
  end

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

  // Injection

  logic    [NumClasses-1:0]                      stage_valid;
  staged_t [NumClasses-1:0]                      stage_front;
  logic    [NumClasses-1:0]                      stage_pop;
  logic    [NumClasses-1:0][StageCountWidth-1:0] stage_count;
  logic    [NumClasses-1:0]                      send_ok;
  logic    [NumClasses-1:0]                      class_drop;
  logic    [    NumVcs-1:0]                      can_send;
  logic    [    NumVcs-1:0]                      draw;
  logic                                          send;
  logic                                          send_class;
  logic                                          last_class_q;
  flit_t                                         send_flit;
  logic                                          tx_valid_q;
  flit_t                                         tx_flit_q;
  logic                                          credits_home;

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
        staged_head.stamp     = c == 0 ? wait_clock_q : '0;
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

    assign class_drop[c] = stage_valid[c] && stage_front[c].drop;
    assign send_ok[c] = stage_valid[c] && !stage_front[c].drop && can_send[ClassVc];
    assign stage_pop[c] = class_drop[c] || (send && send_class == c[0]);

`ifndef SYNTHESIS
    a_route_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        route_valid == (d2_valid_q && d2_flit_q.head));
    a_stage_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) d2_valid_q |-> push_ready);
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

  // Flit-by-flit class interleave
  assign send = |send_ok;
  assign send_class = (&send_ok) ? !last_class_q : send_ok[1];

  always_comb begin
    head_t head;
    send_flit = stage_front[send_class].flit;
    head = head_t'(send_flit.data);
    if (send_flit.head) begin
      if (send_class == ClassRequest) begin
        head.age = aged(head.age, wait_clock_q, head.stamp);
      end
      head.stamp = '0;
    end
    send_flit.data = FlitWidth'(head);
  end

  always_comb begin
    draw = '0;
    if (send) begin
      draw[send_flit.vc] = 1'b1;
    end
  end

  // Heads sent with an intermediate group feed NONMINIMAL, at most one a cycle
  /* verilator lint_off UNUSEDSIGNAL */  // only the route state is read
  head_t send_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  nonminimal_sent;
  logic  nonminimal_q;

  assign send_head = head_t'(send_flit.data);
  assign nonminimal_sent = send && send_flit.head && send_head.route.nonminimal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q   <= 1'b0;
      last_class_q <= 1'b0;
      nonminimal_q <= 1'b0;
    end else begin
      tx_valid_q <= send;
      if (send) begin
        last_class_q <= send_class;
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

  // Credits toward the router input port
  logic [NumClasses-1:0][CountWidth-1:0] class_cap;
  /* verilator lint_off UNUSEDSIGNAL */  // per-VC counts are not needed here
  logic [    NumVcs-1:0][CountWidth-1:0] credits_used;
  /* verilator lint_on UNUSEDSIGNAL */

  assign class_cap = cfg_i.class_cap_local;

  cj_credit_mgr #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (1'b1),
      .depth_i    (CountWidth'(port_depth(Cfg, TermIndex))),
      .class_cap_i(class_cap),
      .draw_i     (draw),
      .credit_i   (tx_credit_i),
      .can_send_o (can_send),
      .used_o     (credits_used),
      .idle_o     (credits_home),
      /* verilator lint_off PINCONNECTEMPTY */  // the interface's clock is not gated per counter
      .active_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Ejection

  logic                                  rx_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit is kept in rx_valid_q
  flit_t                                 rx_flit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  rx_class;
  logic  [NumClasses-1:0][    Slots-1:0] slot_free_q;
  logic  [NumClasses-1:0][SlotWidth-1:0] slot_alloc;
  logic  [NumClasses-1:0]                desc_push;
  desc_t                                 desc_new;
  logic  [NumClasses-1:0]                read_issue;
  logic  [NumClasses-1:0][SlotWidth-1:0] read_slot;
  logic  [NumClasses-1:0][  VcWidth-1:0] read_vc;
  logic  [NumClasses-1:0]                class_idle;

  // Receive register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_flit_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_flit_i.valid) begin
      rx_flit_q <= rx_flit_i;
    end
  end

  assign rx_class = class_of_vc(rx_flit_q.vc);

  // Slot allocation, lowest free slot first
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      slot_alloc[c] = '0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (slot_free_q[c][s]) begin
          slot_alloc[c] = SlotWidth'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Slots; s++) begin
          if (rx_valid_q && rx_class == c[0] && slot_alloc[c] == SlotWidth'(s)) begin
            slot_free_q[c][s] <= 1'b0;
          end else if (read_issue[c] && read_slot[c] == SlotWidth'(s)) begin
            slot_free_q[c][s] <= 1'b1;
          end
        end
      end
    end
  end

  // Per-VC reassembly
  logic [   NumVcs-1:0][           1:0]                asm_count_q;
  logic [   NumVcs-1:0][           2:0][SlotWidth-1:0] asm_slot_q;
  logic [   NumVcs-1:0][StampWidth-1:0]                asm_stamp_q;
  logic [SlotWidth-1:0]                                rx_slot;

  assign rx_slot = slot_alloc[rx_class];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_count_q <= '0;
    end else if (rx_valid_q) begin
      asm_count_q[rx_flit_q.vc] <= rx_flit_q.tail ? 2'd0 : asm_count_q[rx_flit_q.vc] + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_q && !rx_flit_q.tail) begin
      asm_slot_q[rx_flit_q.vc][asm_count_q[rx_flit_q.vc]] <= rx_slot;
    end
    if (rx_valid_q && rx_flit_q.head && !rx_flit_q.tail) begin
      asm_stamp_q[rx_flit_q.vc] <= wait_clock_q;
    end
  end

  always_comb begin
    desc_new = '0;
    desc_new.vc = rx_flit_q.vc;
    desc_new.length = asm_count_q[rx_flit_q.vc] + 2'd1;
    desc_new.poison = rx_flit_q.poison;
    desc_new.stamp = rx_flit_q.head ? wait_clock_q : asm_stamp_q[rx_flit_q.vc];
    desc_new.slot = asm_slot_q[rx_flit_q.vc];
    desc_new.slot[asm_count_q[rx_flit_q.vc]] = rx_slot;
    desc_push = '0;
    desc_push[rx_class] = rx_valid_q && rx_flit_q.tail;
  end

  // Class memories and readers
  for (genvar c = 0; c < NumClasses; c++) begin : g_eject
    logic                                      desc_valid;
    desc_t                                     desc;
    logic                                      desc_pop;
    logic  [DescCountWidth-1:0]                desc_count;
    logic                                      desc_ready;
    logic  [               1:0]                index_q;
    logic                                      last_flit;
    logic                                      inflight_q;
    logic                                      inflight_head_q;
    logic                                      inflight_tail_q;
    logic                                      inflight_bank_q;
    logic  [       VcWidth-1:0]                inflight_vc_q;
    logic  [    StampWidth-1:0]                inflight_stamp_q;
    logic  [               1:0][FlitWidth-1:0] bank_rdata;
    flit_t                                     out_push_flit;
    head_t                                     out_head;
    logic                                      out_valid;
    logic                                      out_ready;
    logic                                      out_pop;
    logic                                      out_push_ready;
    flit_t                                     out_flit;
    logic  [ OutCountWidth-1:0]                out_count;
    logic                                      space;

    cj_fifo #(
        .T    (desc_t),
        .Depth(Slots)
    ) u_desc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(desc_push[c]),
        .push_ready_o(desc_ready),
        .push_data_i (desc_new),
        .pop_valid_o (desc_valid),
        .pop_ready_i (desc_pop),
        .pop_data_o  (desc),
        .count_o     (desc_count)
    );

    // A poisoned packet is walked like any other so that its slots and credits come back, but
    // nothing is read or handed on.
    assign out_pop = out_valid && out_ready;
    assign space = 32'(out_count) - 32'(out_pop) + 32'(inflight_q) < OutDepth;
    assign read_issue[c] = desc_valid && (desc.poison || space);
    assign read_slot[c] = desc.slot[index_q];
    assign read_vc[c] = desc.vc;
    assign last_flit = index_q == desc.length - 2'd1;
    assign desc_pop = read_issue[c] && last_flit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q    <= '0;
        inflight_q <= 1'b0;
      end else begin
        if (read_issue[c]) begin
          index_q <= last_flit ? 2'd0 : index_q + 2'd1;
        end
        inflight_q <= read_issue[c] && !desc.poison;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_issue[c] && !desc.poison) begin
        inflight_head_q  <= index_q == 2'd0;
        inflight_tail_q  <= last_flit;
        inflight_bank_q  <= read_slot[c][0];
        inflight_vc_q    <= desc.vc;
        inflight_stamp_q <= desc.stamp;
      end
    end

    // Two one-read one-write banks, selected by the low slot bit
    for (genvar b = 0; b < 2; b++) begin : g_bank
      cj_rf_1r1w #(
          .Depth(BankDepth),
          .Width(FlitWidth)
      ) u_bank (
          .clk_i  (clk_i),
          .we_i   (rx_valid_q && rx_class == c[0] && rx_slot[0] == b[0]),
          .waddr_i(rx_slot[SlotWidth-1:1]),
          .wdata_i(rx_flit_q.data),
          .re_i   (read_issue[c] && !desc.poison && read_slot[c][0] == b[0]),
          .raddr_i(read_slot[c][SlotWidth-1:1]),
          .rdata_o(bank_rdata[b]),
          .rst_ni (rst_ni)
      );
    end

    // Requests keep their stamp down to the target handshake, because a head can sit in the
    // output queue for as long as the target stalls.
    always_comb begin
      out_head            = head_t'(bank_rdata[inflight_bank_q]);
      out_head.stamp      = c == 0 ? inflight_stamp_q : '0;
      out_push_flit       = '0;
      out_push_flit.valid = 1'b1;
      out_push_flit.head  = inflight_head_q;
      out_push_flit.tail  = inflight_tail_q;
      out_push_flit.vc    = inflight_vc_q;
      out_push_flit.data  = inflight_head_q ? FlitWidth'(out_head) : bank_rdata[inflight_bank_q];
    end

    cj_fifo #(
        .T    (flit_t),
        .Depth(OutDepth)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(inflight_q),
        .push_ready_o(out_push_ready),
        .push_data_i (out_push_flit),
        .pop_valid_o (out_valid),
        .pop_ready_i (out_ready),
        .pop_data_o  (out_flit),
        .count_o     (out_count)
    );

    if (c == 0) begin : g_to_target
      head_t target_head;
      assign out_ready = eject_req_ready_i;
      always_comb begin
        target_head = head_t'(out_flit.data);
        if (out_flit.head) begin
          target_head.age   = aged(target_head.age, wait_clock_q, target_head.stamp);
          target_head.stamp = '0;
        end
        eject_req_flit_o       = out_flit;
        eject_req_flit_o.valid = out_valid;
        eject_req_flit_o.data  = out_flit.head ? FlitWidth'(target_head) : out_flit.data;
      end
    end else begin : g_to_reorder
      assign out_ready = eject_rsp_ready_i;
      always_comb begin
        eject_rsp_flit_o       = out_flit;
        eject_rsp_flit_o.valid = out_valid;
      end
    end

    assign class_idle[c] = &slot_free_q[c] && !desc_valid && !inflight_q && !out_valid;

`ifndef SYNTHESIS
    a_desc_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) desc_push[c] |-> desc_ready);
    a_out_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_push_ready);
    a_slot_for_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_q && rx_class == c[0] |-> slot_free_q[c] != '0);
    a_desc_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(desc_count) <= Slots);
    a_bank_read_for_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_bank[0].u_bank.re_i || g_bank[1].u_bank.re_i |-> desc_valid && !desc.poison && space);
`endif
  end

  // Credit return, one per cycle
  logic    [        NumVcs-1:0][PendingWidth-1:0] pending_q;
  logic    [        NumVcs-1:0]                   pending_any;
  logic    [        NumVcs-1:0]                   credit_grant;
  logic    [$clog2(NumVcs)-1:0]                   credit_index;
  logic                                           credit_send;
  credit_t                                        rx_credit_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      pending_any[v] = pending_q[v] != '0;
    end
  end

  cj_rr_arb #(
      .N(NumVcs)
  ) u_credit_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pending_any),
      .advance_i    (1'b1),
      .grant_o      (credit_grant),
      .grant_index_o(credit_index),
      .valid_o      (credit_send)
  );

  logic [NumVcs-1:0] credit_up;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      credit_up[v] = (read_issue[0] && read_vc[0] == VcWidth'(v))
          || (read_issue[1] && read_vc[1] == VcWidth'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (credit_up[v] && !credit_grant[v]) begin
          pending_q[v] <= pending_q[v] + 1'b1;
        end else if (!credit_up[v] && credit_grant[v]) begin
          pending_q[v] <= pending_q[v] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_credit_q <= '0;
    end else begin
      rx_credit_q.valid <= credit_send;
      if (credit_send) begin
        rx_credit_q.vc <= VcWidth'(credit_index);
      end
    end
  end

  assign rx_credit_o = rx_credit_q;

  // Status
  logic [NumVcs-1:0] assembling;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      assembling[v] = asm_count_q[v] != '0;
    end
  end

  assign request_waiting = g_inject[0].d2_valid_q || stage_valid[0] || !class_idle[0];
  assign idle_o = !tx_valid_q && credits_home && stage_count == '0
      && !g_inject[0].d1_valid_q && !g_inject[0].d2_valid_q
      && !g_inject[1].d1_valid_q && !g_inject[1].d2_valid_q
      && !rx_valid_q && &class_idle && pending_any == '0 && assembling == '0
      && !rx_credit_q.valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Injection
  a_send_has_credit :
  assert property (send |-> can_send[send_flit.vc]);
  a_tx_vc_by_class :
  assert property (tx_flit_o.valid |-> tx_flit_o.vc == vc_of(
      ClassRequest, 2'd0
  ) || tx_flit_o.vc == vc_of(
      ClassResponse, 2'd0
  ));

  // Ejection order per VC
  a_rx_head_starts_packet :
  assert property (rx_valid_q |-> rx_flit_q.head == (asm_count_q[rx_flit_q.vc] == 2'd0));
  a_rx_packet_length :
  assert property (rx_valid_q && !rx_flit_q.tail |-> asm_count_q[rx_flit_q.vc] < 2'd2);

  // Ejection buffer credit rule: one reserved flit per VC and a pool per class
  logic [NumVcs-1:0][PendingWidth-1:0] held_q;

  logic [NumVcs-1:0] arrive;
  logic [NumVcs-1:0] leave;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      arrive[v] = rx_flit_i.valid && rx_flit_i.vc == VcWidth'(v);
      leave[v]  = rx_credit_q.valid && rx_credit_q.vc == VcWidth'(v);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        held_q[v] <= held_q[v] + PendingWidth'(arrive[v]) - PendingWidth'(leave[v]);
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_pool_check
    int unsigned pool_used;
    always_comb begin
      pool_used = 0;
      for (int v = c * Reserved; v < (c + 1) * Reserved; v++) begin
        if (held_q[v] > 1) begin
          pool_used += 32'(held_q[v]) - 1;
        end
      end
    end
    a_pool_cap :
    assert property (pool_used <= Pool);
  end

  // Whole packets on both ejection streams
  for (genvar c = 0; c < NumClasses; c++) begin : g_whole_check
    flit_t       flit;
    head_t       head;
    logic        ready;
    logic  [1:0] left_q;
    assign flit  = c == 0 ? eject_req_flit_o : eject_rsp_flit_o;
    assign ready = c == 0 ? eject_req_ready_i : eject_rsp_ready_i;
    assign head  = head_t'(flit.data);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_q <= '0;
      end else if (flit.valid && ready) begin
        left_q <= flit.head ? head.length - 2'd1 : left_q - 2'd1;
      end
    end
    a_eject_head_when_expected :
    assert property (flit.valid |-> flit.head == (left_q == 2'd0));
    a_eject_tail_matches :
    assert property (flit.valid && !flit.head |-> flit.tail == (left_q == 2'd1));
    // Registered copies instead of $stable, which misfires here inside a generate loop. A waiting
    // request head keeps aging, so the age field is left out of the comparison.
    flit_t shown_q;
    flit_t unaged;
    head_t unaged_head;
    logic  stalled_q;
    always_comb begin
      unaged_head     = head;
      unaged_head.age = '0;
      unaged          = flit;
      if (flit.head) begin
        unaged.data = FlitWidth'(unaged_head);
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= flit.valid && !ready;
      end
    end
    always_ff @(posedge clk_i) begin
      shown_q <= unaged;
    end
    a_eject_stable :
    assert property (stalled_q |-> unaged == shown_q);
  end
`endif

endmodule
