// Router input port: the shared two-bank flit buffer and the per-VC queues that feed
// the allocators, behind the receive stage (cj_input_receive). A flit is written in
// the cycle after the receive pins into a slot of the bank its VC alternates to. Each VC
// shows its first heads to the allocators (cj_input_cand), so heads of one VC are offered
// one per cycle and packets of one VC follow each other without a gap. A granted flit is
// read in the next cycle and leaves on the crossbar row one cycle later, with a head
// rewritten for the next router, and its credit goes upstream.
module cj_input_port #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned PortIndex = 0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cj_pkg::router_cfg_t                               cfg_i,
    input  logic                                              link_up_i,
    input  logic                [cj_pkg::StampWidth-1:0]      time_i,
    input  cj_pkg::flit_t                                     rx_flit_i,
    output cj_pkg::credit_t                                   rx_credit_o,
    input  logic                [     Cfg.num_ports-1:0]      port_down_i,
    output cj_pkg::vc_cand_t    [       Cfg.num_vcs-1:0]      cand_o,
    output cj_pkg::vc_cand_t    [       Cfg.num_vcs-1:0]      next_o,
    output cj_pkg::vc_cand_t    [       Cfg.num_vcs-1:0][1:0] va_cand_o,
    output logic                [     Cfg.num_ports-1:0]      head_ports_o,
    output cj_pkg::send_t                                     send_o,
    output logic                                              avoid_valid_o,
    output logic                                              avoid_bank_o,
    input  cj_pkg::in_grant_t                                 va_offer_i,
    input  cj_pkg::in_grant_t                                 va_refuse_i,
    input  cj_pkg::in_grant_t                                 va_grant_i,
    input  cj_pkg::in_grant_t                                 sa_grant_i,
    output cj_pkg::flit_t                                     xbar_flit_o,
    output logic                [     Cfg.num_ports-1:0]      rx_head_ports_o,
    output logic                                              drop_o,
    output logic                                              conflict_o,
    output logic                                              empty_o,
    input  cj_pkg::ugal_table_t                               reeval_i,
    output logic                                              progressive_o,
    output logic                                              active_o
);

  import cj_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned Depth = port_depth(Cfg, PortIndex);
  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned IndexWidth = SlotWidth - 1;
  localparam int unsigned VcIndexWidth = (NumVcs > 1) ? $clog2(NumVcs) : 1;
  localparam int unsigned OccWidth = $clog2(Depth + 1);
  localparam int unsigned RouteWidth = PortWidth + $bits(route_state_t);

  typedef struct packed {
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [1:0]           length;
    logic [PortWidth-1:0] port;
    logic [RankWidth-1:0] rank;
    logic                 up;
  } info_t;

  typedef struct packed {
    logic                 synthetic;
    logic [SlotWidth-1:0] slot;
    info_t                info;
  } entry_t;

  typedef struct packed {
    logic               head;
    logic               tail;
    logic               poison;
    logic               synthetic;
    logic [VcWidth-1:0] out_vc;
    logic               stale;
  } read_t;

  // Receive stage
  logic                          accept;
  logic                          arrival_bank;
  logic                          rx_valid;
  logic         [   VcWidth-1:0] rx_vc;
  logic                          rx_bank;
  logic                          keep;
  logic                          drop_flit;
  logic                          head_valid;
  info_t                         rx_info;
  logic         [ FlitWidth-1:0] write_data;
  logic         [ PortWidth-1:0] rx_lookahead;
  node_id_t                      rx_dst;
  route_state_t                  rx_route;
  logic                          reeval;
  logic                          diverted;
  logic         [GroupWidth-1:0] divert_group;
  logic         [ PortWidth-1:0] rx_port;
  logic         [  NumPorts-1:0] minimal_ports;
  logic         [  NumPorts-1:0] divert_ports;
  logic         [  NumPorts-1:0] rx_ports;
  logic         [    NumVcs-1:0] poison_pending;
  info_t        [    NumVcs-1:0] synthetic_info;
  logic         [    NumVcs-1:0] synthetic_done;
  logic                          link_changed;
  logic         [           1:0] bank_ready_next;
  logic                          bellow_next_valid;
  logic                          bellow_next_bank;

  cj_input_receive #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex),
      .info_t   (info_t)
  ) u_receive (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .link_up_i          (link_up_i),
      .time_i             (time_i),
      .rx_flit_i          (rx_flit_i),
      .port_down_i        (port_down_i),
      .bank_ready_next_i  (bank_ready_next),
      .bellow_next_valid_i(bellow_next_valid),
      .bellow_next_bank_i (bellow_next_bank),
      .reeval_i           (reeval_i),
      .accept_o           (accept),
      .arrival_bank_o     (arrival_bank),
      .valid_o            (rx_valid),
      .vc_o               (rx_vc),
      .bank_o             (rx_bank),
      .keep_o             (keep),
      .drop_flit_o        (drop_flit),
      .head_valid_o       (head_valid),
      .info_o             (rx_info),
      .data_o             (write_data),
      .lookahead_o        (rx_lookahead),
      .dst_o              (rx_dst),
      .route_o            (rx_route),
      .reeval_o           (reeval),
      .diverted_o         (diverted),
      .divert_group_o     (divert_group),
      .port_o             (rx_port),
      .minimal_ports_o    (minimal_ports),
      .divert_ports_o     (divert_ports),
      .drop_o             (drop_o),
      .progressive_o      (progressive_o),
      .poison_pending_o   (poison_pending),
      .synthetic_info_o   (synthetic_info),
      .synthetic_done_i   (synthetic_done),
      .link_changed_o     (link_changed)
  );

  // Slot pools, one per bank
  logic                   read_valid_q;
  logic  [ SlotWidth-1:0] read_slot_q;
  logic  [   VcWidth-1:0] read_vc_q;
  read_t                  read_q;
  logic                   read_real;

  logic  [           1:0] bank_ready;
  logic  [           1:0] pool_busy;
  logic  [IndexWidth-1:0] bank_index   [2];
  logic  [ SlotWidth-1:0] write_slot;

  assign read_real = read_valid_q && !read_q.synthetic;

  for (genvar b = 0; b < 2; b++) begin : g_pool
    cj_slot_pool #(
        .Entries(Depth / 2)
    ) u_pool (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .free_valid_i (read_real && (read_slot_q[0] == 1'(b))),
        .free_index_i (read_slot_q[SlotWidth-1:1]),
        .take_i       (keep && (rx_bank == 1'(b))),
        .ready_valid_o(bank_ready[b]),
        .ready_index_o(bank_index[b]),
        .ready_next_o (bank_ready_next[b]),
        .busy_o       (pool_busy[b])
    );
  end

  assign write_slot = {bank_index[rx_bank], rx_bank};

  // Flit queues
  logic   [NumVcs-1:0][MaxPacketFlits-1:0] entry_valid;
  entry_t [NumVcs-1:0][MaxPacketFlits-1:0] entry;
  logic   [NumVcs-1:0]                     front_valid;
  entry_t [NumVcs-1:0]                     front;
  logic                                    lists_empty;

  cj_input_list #(
      .Depth  (Depth),
      .NumVcs (NumVcs),
      .info_t (info_t),
      .Visible(MaxPacketFlits)
  ) u_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_valid_i     (keep),
      .push_vc_i        (VcIndexWidth'(rx_vc)),
      .push_slot_i      (write_slot),
      .push_info_i      (rx_info),
      .synthetic_valid_i(poison_pending),
      .synthetic_info_i (synthetic_info),
      .synthetic_done_o (synthetic_done),
      .pop_valid_i      (sa_grant_i.valid),
      .pop_vc_i         (VcIndexWidth'(sa_grant_i.vc)),
      .entry_valid_o    (entry_valid),
      .entry_o          (entry),
      .empty_o          (lists_empty)
  );

  for (genvar v = 0; v < NumVcs; v++) begin : g_front
    assign front_valid[v] = entry_valid[v][0];
    assign front[v]       = entry[v][0];
  end

  // Packet in progress, from its head's grant to its tail's. The switch grants a head only
  // outside a packet, so the registered send state tells a head grant from a body grant and
  // the late grant does not have to look at the granted entry for that.
  entry_t               granted;
  logic                 granted_head;
  logic                 send_active_q;
  logic   [VcWidth-1:0] send_vc_q;
  logic   [        1:0] send_left_q;

  assign granted = front[sa_grant_i.vc];
  assign granted_head = !send_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_active_q <= 1'b0;
      send_vc_q     <= '0;
      send_left_q   <= '0;
    end else if (sa_grant_i.valid) begin
      if (granted_head) begin
        send_active_q <= !granted.info.tail;
        send_vc_q     <= sa_grant_i.vc;
        send_left_q   <= granted.info.length - 2'd1;
      end else begin
        send_active_q <= !granted.info.tail;
        send_left_q   <= send_left_q - 2'd1;
      end
    end
  end

  assign send_o.active     = send_active_q;
  assign send_o.vc         = send_vc_q;
  assign send_o.flit_valid = send_active_q && front_valid[send_vc_q];
  assign send_o.flit_tail  = front[send_vc_q].info.tail;
  assign send_o.flit_bank  = front[send_vc_q].slot[0];

  // Heads shown to the allocators
  logic hold_valid_q;
  logic [SlotWidth-1:0] hold_slot_q;

  cj_input_cand #(
      .NumVcs   (NumVcs),
      .NumPorts (NumPorts),
      .Visible  (MaxPacketFlits),
      .SlotWidth(SlotWidth),
      .entry_t  (entry_t)
  ) u_cand (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(entry_valid),
      .entry_i      (entry),
      .hold_valid_i (hold_valid_q),
      .hold_slot_i  (hold_slot_q),
      .va_offer_i   (va_offer_i),
      .va_refuse_i  (va_refuse_i),
      .va_grant_i   (va_grant_i),
      .head_grant_i (sa_grant_i.valid && granted_head),
      .head_vc_i    (sa_grant_i.vc),
      .cand_o       (cand_o),
      .next_o       (next_o),
      .va_cand_o    (va_cand_o),
      .head_ports_o (head_ports_o)
  );

  // Head counts per VC by stamp epoch
  logic [NumVcs-1:0] stale_front;

  cj_epoch_count #(
      .NumQueues(NumVcs),
      .Depth    (Depth)
  ) u_epochs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .epoch_i     (time_i[AgeWidth]),
      .advance_i   (time_i[AgeWidth-1:0] == '1),
      .push_valid_i(keep && rx_info.head),
      .push_queue_i(VcIndexWidth'(rx_vc)),
      .pop_valid_i (sa_grant_i.valid && granted_head),
      .pop_queue_i (VcIndexWidth'(sa_grant_i.vc)),
      .stale_o     (stale_front)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= sa_grant_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sa_grant_i.valid) begin
      read_slot_q <= granted.slot;
      read_vc_q <= sa_grant_i.vc;
      read_q <= '{
          head: granted_head,
          tail: granted.info.tail,
          poison: granted.info.poison,
          synthetic: granted.synthetic,
          out_vc: sa_grant_i.vc + VcWidth'(granted.info.up),
          stale: granted_head && stale_front[sa_grant_i.vc]
      };
    end
  end

  logic [ FlitWidth-1:0] read_data;
  logic [RouteWidth-1:0] route_rdata;
  logic                  bellow_busy;

  cj_bellow_mem #(
      .Depth    (Depth),
      .Width    (FlitWidth),
      .MacroBits(Cfg.macro_bits)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (keep),
      .wr_addr_i      (write_slot),
      .wr_data_i      (write_data),
      .rd_valid_i     (read_real),
      .rd_addr_i      (read_slot_q),
      .rd_data_o      (read_data),
      .next_wr_valid_i(accept),
      .next_wr_bank_i (arrival_bank),
      .avoid_valid_o  (avoid_valid_o),
      .avoid_bank_o   (avoid_bank_o),
      .next_valid_o   (bellow_next_valid),
      .next_bank_o    (bellow_next_bank),
      .conflict_o     (conflict_o),
      .busy_o         (bellow_busy)
  );

  // Route computation for the next router, kept per slot until the head leaves. A re-evaluated
  // head waits one cycle in the hold register for its decided port, and while the hold is
  // full every head behind it takes the same detour so that one unit serves them all.
  logic                         to_hold;
  logic                         route_start;
  logic         [PortWidth-1:0] hold_port_q;
  logic         [ NumPorts-1:0] hold_ports_q;
  node_id_t                     hold_dst_q;
  route_state_t                 hold_route_q;

  logic                         route_valid;
  logic         [PortWidth-1:0] route_port;
  route_state_t                 route_state;
  logic                         route_drop;
  logic         [SlotWidth-1:0] route_slot_q [2];

  assign to_hold = head_valid && (reeval || hold_valid_q);
  assign route_start = hold_valid_q || head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= to_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_hold) begin
      hold_slot_q  <= write_slot;
      hold_port_q  <= rx_port;
      hold_ports_q <= rx_ports;
      hold_dst_q   <= rx_dst;
      if (diverted) begin
        hold_route_q <= '{nonminimal: 1'b1, intermediate: divert_group, progressive: 1'b0};
      end else begin
        hold_route_q <= rx_route;
      end
    end
  end

  cj_route_compute #(
      .Cfg(Cfg)
  ) u_route (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .valid_i   (route_start),
      .here_i    (1'b0),
      .out_port_i(hold_valid_q ? hold_port_q : rx_lookahead),
      .dst_i     (hold_valid_q ? hold_dst_q : rx_dst),
      .route_i   (hold_valid_q ? hold_route_q : rx_route),
      .valid_o   (route_valid),
      .port_o    (route_port),
      .route_o   (route_state),
      .drop_o    (route_drop)
  );

  logic route_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_started_q <= 1'b0;
    end else begin
      route_started_q <= route_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (route_start) begin
      route_slot_q[0] <= hold_valid_q ? hold_slot_q : write_slot;
    end
    if (route_started_q) begin
      route_slot_q[1] <= route_slot_q[0];
    end
  end

  // A head in the hold register keeps its output awake in place of the receive register. The
  // divert decision comes last, so the hold select is made for both of its outcomes.
  assign rx_ports = diverted ? divert_ports : minimal_ports;
  assign rx_head_ports_o = diverted ? (hold_valid_q ? hold_ports_q : divert_ports)
      : (hold_valid_q ? hold_ports_q : minimal_ports);

  cj_rf_1r1w #(
      .Depth(Depth),
      .Width(RouteWidth)
  ) u_route_file (
      .clk_i  (clk_i),
      .we_i   (route_valid),
      .waddr_i(route_slot_q[1]),
      .wdata_i({route_port, route_state}),
      .re_i   (read_real && read_q.head),
      .raddr_i(read_slot_q),
      .rdata_o(route_rdata),
      .rst_ni (rst_ni)
  );

  // Row output with the head rewritten
  logic  out_valid_q;
  read_t out_q;
  head_t out_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      out_q <= read_q;
    end
  end

  always_comb begin
    out_head = head_t'(read_data);
    {out_head.lookahead, out_head.route} = route_rdata;
    if (out_q.stale) begin
      out_head.age = '1;
    end
  end

  assign xbar_flit_o.valid = out_valid_q;
  assign xbar_flit_o.head = out_q.head;
  assign xbar_flit_o.tail = out_q.tail;
  assign xbar_flit_o.poison = out_q.poison;
  assign xbar_flit_o.vc = out_q.out_vc;
  assign xbar_flit_o.data = out_q.synthetic ? '0 : out_q.head ? FlitWidth'(out_head) : read_data;

  // Credit return, one per cycle, none while the link is down
  logic    [      NumVcs-1:0][OccWidth-1:0] pending_q;
  logic    [      NumVcs-1:0]               credit_request;
  logic    [      NumVcs-1:0]               credit_grant;
  logic    [VcIndexWidth-1:0]               credit_vc;
  logic                                     credit_any;
  credit_t                                  credit_q;

  for (genvar v = 0; v < NumVcs; v++) begin : g_credit_request
    assign credit_request[v] = pending_q[v] != '0;
  end

  cj_rr_arb #(
      .N(NumVcs)
  ) u_credit_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (credit_request),
      .advance_i    (link_up_i),
      .grant_o      (credit_grant),
      .grant_index_o(credit_vc),
      .valid_o      (credit_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      credit_q.valid <= 1'b0;
      credit_q.vc    <= '0;
    end else if (!link_up_i) begin
      pending_q      <= '0;
      credit_q.valid <= 1'b0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        pending_q[v] <= pending_q[v]
            + OccWidth'(read_real && (read_vc_q == VcWidth'(v)))
            + OccWidth'(drop_flit && (rx_vc == VcWidth'(v)))
            - OccWidth'(credit_grant[v]);
      end
      credit_q.valid <= credit_any;
      if (credit_any) begin
        credit_q.vc <= VcWidth'(credit_vc);
      end
    end
  end

  assign rx_credit_o.valid = credit_q.valid && link_up_i;
  assign rx_credit_o.vc = credit_q.vc;

  assign empty_o = !rx_valid && lists_empty && !read_valid_q && !out_valid_q
      && (poison_pending == '0) && !credit_any && !rx_credit_o.valid;

  // Pending work for the clock gate. The power manager adds the receive pins as look-ahead.
  assign active_o = !empty_o || credit_q.valid || link_changed
      || route_started_q || route_valid || (pool_busy != '0) || bellow_busy;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Upstream credit counts, drawn whole at each head, for the buffer rule
  function automatic logic [1:0] head_length(logic [FlitWidth-1:0] data);
    /* verilator lint_off UNUSEDSIGNAL */  // only the length of the arriving head is counted
    head_t head;
    /* verilator lint_on UNUSEDSIGNAL */
    head = head_t'(data);
    return head.length;
  endfunction

  localparam int unsigned PoolFlits = Depth - MaxPacketFlits * NumVcs;

  logic [         1:0]                 arrival_length;
  logic [  NumVcs-1:0][  OccWidth-1:0] held_q;
  logic [  NumVcs-1:0][  OccWidth-1:0] held_after;
  logic [OccWidth+2:0]                 pool_after;
  logic [         1:0][  OccWidth+2:0] class_after;
  logic [         1:0][CountWidth-1:0] class_cap;
  logic                                arrival_class;

  assign arrival_length = head_length(rx_flit_i.data);
  assign arrival_class  = class_of_vc(rx_flit_i.vc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (!link_up_i) begin
      held_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        held_q[v] <= held_q[v]
            + ((accept && rx_flit_i.head && rx_flit_i.vc == VcWidth'(v))
               ? OccWidth'(arrival_length) : '0)
            - OccWidth'(credit_any && credit_grant[v]);
      end
    end
  end

  always_comb begin
    held_after = held_q;
    pool_after = '0;
    class_after = '0;
    held_after[rx_flit_i.vc] = held_q[rx_flit_i.vc] + OccWidth'(arrival_length);
    for (int v = 0; v < NumVcs; v++) begin
      if (held_after[v] > OccWidth'(MaxPacketFlits)) begin
        pool_after = pool_after + (OccWidth + 3)'(held_after[v] - OccWidth'(MaxPacketFlits));
        class_after[class_of_vc(VcWidth'(v))] = class_after[class_of_vc(VcWidth'(v))] +
            (OccWidth + 3)'(held_after[v] - OccWidth'(MaxPacketFlits));
      end
    end
    class_cap = (cfg_i.port[PortIndex].role == RoleGlobal) ? cfg_i.class_cap_global
        : cfg_i.class_cap_local;
  end

  a_credit_rule :
  assert property (accept && rx_flit_i.head |-> 32'(pool_after) <= PoolFlits
      && 32'(class_after[arrival_class]) <= 32'(class_cap[arrival_class]));
  a_slot_available :
  assert property (keep |-> bank_ready[rx_bank]);
  a_link_up_when_empty :
  assert property ($rose(link_up_i) |-> empty_o);
  a_bank_enable_on_access :
  assert property (u_mem.bank_ce != '0 |-> keep || read_real || bellow_busy);

  a_sa_grant_front :
  assert property (sa_grant_i.valid |-> front_valid[sa_grant_i.vc]);
  a_head_outside_send :
  assert property (sa_grant_i.valid |-> granted.info.head == !send_active_q);
  a_body_of_send :
  assert property (sa_grant_i.valid && send_active_q |-> sa_grant_i.vc == send_vc_q
      && granted.info.tail == (send_left_q == 2'd1));
  a_head_tail_length :
  assert property (sa_grant_i.valid && granted.info.head |-> granted.info.length != '0
      && granted.info.tail == (granted.info.length == 2'd1));
  a_send_left_range :
  assert property (send_active_q |-> send_left_q != '0 && 32'(send_left_q) < MaxPacketFlits);

  a_avoid_obeyed :
  assert property (avoid_valid_o && sa_grant_i.valid && !front[sa_grant_i.vc].synthetic
      |-> front[sa_grant_i.vc].slot[0] != avoid_bank_o);
  // Allocation takes a cycle after a head turns visible, which covers the route file write
  a_route_written_before_read :
  assert property (sa_grant_i.valid && granted.info.head && !granted.synthetic
      |-> !(route_started_q && route_slot_q[0] == granted.slot));
  a_route_agrees :
  assert property (route_valid |-> !route_drop);
  a_held_head_waits :
  assert property (hold_valid_q && sa_grant_i.valid |-> granted.synthetic || granted.slot != hold_slot_q);
`endif

endmodule
