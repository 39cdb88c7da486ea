// Receive stage of a router input port: the receive register and what is decided for its flit.
// We pick the flit's bank as it arrives, and in the next cycle decode the head, decide a drop,
// run the progressive re-evaluation and stamp the head before the buffer write. Per VC we keep
// the port, rank and class step of the open packet for its body flits and the flits it still
// owes, and when the link cuts a packet we complete it with that many poisoned filler flits.
//
// The age rank offered to the allocators is the saturated leading-one class of the
// head's arrival age: 0 for age 0, else min(15, floor(log2(age)) + 1).
module cj_input_receive #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned PortIndex = 0,
    parameter type info_t = logic
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // the receive stage reads only roles, IDs and counts
    input  cj_pkg::router_cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          link_up_i,
    input  logic                 [cj_pkg::StampWidth-1:0] time_i,
    input  cj_pkg::flit_t                                 rx_flit_i,
    input  logic                 [     Cfg.num_ports-1:0] port_down_i,
    input  logic                 [                   1:0] bank_ready_next_i,
    input  logic                                          bellow_next_valid_i,
    input  logic                                          bellow_next_bank_i,
    /* verilator lint_off UNUSEDSIGNAL */  // terminal and loopback ports never re-evaluate
    input  cj_pkg::ugal_table_t                           reeval_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          accept_o,
    output logic                                          arrival_bank_o,
    output logic                                          valid_o,
    output logic                 [   cj_pkg::VcWidth-1:0] vc_o,
    output logic                                          bank_o,
    output logic                                          keep_o,
    output logic                                          drop_flit_o,
    output logic                                          head_valid_o,
    output info_t                                         info_o,
    output logic                 [ cj_pkg::FlitWidth-1:0] data_o,
    output logic                 [ cj_pkg::PortWidth-1:0] lookahead_o,
    output cj_pkg::node_id_t                              dst_o,
    output cj_pkg::route_state_t                          route_o,
    output logic                                          reeval_o,
    output logic                                          diverted_o,
    output logic                 [cj_pkg::GroupWidth-1:0] divert_group_o,
    output logic                 [ cj_pkg::PortWidth-1:0] port_o,
    output logic                 [     Cfg.num_ports-1:0] minimal_ports_o,
    output logic                 [     Cfg.num_ports-1:0] divert_ports_o,
    output logic                                          drop_o,
    output logic                                          progressive_o,
    output logic                 [       Cfg.num_vcs-1:0] poison_pending_o,
    output info_t                [       Cfg.num_vcs-1:0] synthetic_info_o,
    input  logic                 [       Cfg.num_vcs-1:0] synthetic_done_i,
    output logic                                          link_changed_o
);

  import cj_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumGlobal = Cfg.deep_last - Cfg.deep_first + 1;

  function automatic logic [RankWidth-1:0] age_rank(logic [AgeWidth-1:0] age);
    logic [RankWidth-1:0] rank;
    rank = '0;
    for (int i = 0; i < AgeWidth; i++) begin
      if (age[i]) begin
        rank = (i + 1 >= 15) ? RankWidth'(15) : RankWidth'(i + 1);
      end
    end
    return rank;
  endfunction

  // Receive register
  logic [   NumVcs-1:0] next_bank_q;
  logic                 accept;
  logic                 preferred_bank;
  logic                 wanted_bank;
  logic                 arrival_bank;

  logic                 rx_valid_q;
  logic                 rx_head_q;
  logic                 rx_tail_q;
  logic                 rx_poison_q;
  logic [  VcWidth-1:0] rx_vc_q;
  logic                 rx_bank_q;
  logic [FlitWidth-1:0] rx_data_q;

  assign accept = link_up_i && rx_flit_i.valid;
  assign preferred_bank = next_bank_q[rx_flit_i.vc];
  // While the bellow will hold a write, the arrival goes to the other bank if it can. Two
  // interleaved VCs would otherwise write the same bank twice in a row every fourth cycle, and
  // the avoid flag that follows costs a head of the run a cycle.
  assign wanted_bank = bellow_next_valid_i ? !bellow_next_bank_i : preferred_bank;
  assign arrival_bank = bank_ready_next_i[wanted_bank] ? wanted_bank : !wanted_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q  <= 1'b0;
      next_bank_q <= '0;
    end else begin
      rx_valid_q <= accept;
      if (accept) begin
        next_bank_q[rx_flit_i.vc] <= !arrival_bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rx_head_q   <= rx_flit_i.head;
      rx_tail_q   <= rx_flit_i.tail;
      rx_poison_q <= rx_flit_i.poison;
      rx_vc_q     <= rx_flit_i.vc;
      rx_bank_q   <= arrival_bank;
      rx_data_q   <= rx_flit_i.data;
    end
  end

  assign accept_o       = accept;
  assign arrival_bank_o = arrival_bank;
  assign valid_o        = rx_valid_q;
  assign vc_o           = rx_vc_q;
  assign bank_o         = rx_bank_q;

  // Head decode and drop decision
  head_t                                   rx_head_fields;
  role_e                                   rx_role;
  logic                                    dst_invalid;
  logic                                    head_drop;
  logic                                    drop_flit;
  info_t                                   rx_info;
  logic  [2**PortWidth-1:0]                port_down;
  logic  [2**PortWidth-1:0]                port_blocked;

  logic  [      NumVcs-1:0][          1:0] rx_left_q;
  logic  [      NumVcs-1:0]                rx_drop_q;
  logic  [      NumVcs-1:0][PortWidth-1:0] rx_port_q;
  logic  [      NumVcs-1:0][RankWidth-1:0] rx_rank_q;
  logic  [      NumVcs-1:0]                rx_up_q;

  assign rx_head_fields = head_t'(rx_data_q);
  assign rx_role = cfg_i.port[rx_head_fields.lookahead].role;

  // Same destination check as route computation, which answers too late for cycle 3
  assign dst_invalid = ((GroupWidth + 1)'(rx_head_fields.dst.group) >= cfg_i.num_groups)
      || ((RouterWidth + 1)'(rx_head_fields.dst.router) >= cfg_i.num_routers)
      || (rx_head_fields.dst.term >= TermWidth'(NumClusterTerms)
          && rx_head_fields.dst.term != LoopTerm);
  assign port_down = (2 ** PortWidth)'(port_down_i);

  // Blocked outputs are formed per port first, so the lookahead selects a single bit
  for (genvar p = 0; p < 2 ** PortWidth; p++) begin : g_blocked
    assign port_blocked[p] = cfg_i.port[p].role == RoleDisabled || port_down[p];
  end

  assign head_drop = port_blocked[rx_head_fields.lookahead] || dst_invalid;
  assign drop_flit = rx_valid_q && (rx_head_q ? head_drop : rx_drop_q[rx_vc_q]);

  assign keep_o = rx_valid_q && !drop_flit;
  assign drop_flit_o = drop_flit;
  assign head_valid_o = rx_valid_q && rx_head_q && !head_drop;
  assign drop_o = rx_valid_q && rx_head_q && head_drop;
  assign lookahead_o = rx_head_fields.lookahead;
  assign dst_o = rx_head_fields.dst;

  // Progressive re-evaluation of a marked head that came over a local link
  logic                  reeval;
  logic                  divert;
  logic [ NumGlobal-1:0] divert_choice;
  logic [ PortWidth-1:0] divert_port;
  logic [GroupWidth-1:0] divert_group;
  logic [ PortWidth-1:0] rx_port;

  if (PortIndex >= Cfg.num_terminals && PortIndex != Cfg.loop_port) begin : g_reeval
    cj_progressive #(
        .Cfg(Cfg)
    ) u_progressive (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .table_i       (reeval_i),
        .src_group_i   (rx_head_fields.src.group),
        .dst_group_i   (rx_head_fields.dst.group),
        .msg_class_i   (class_of_kind(rx_head_fields.kind)),
        .minimal_port_i(rx_head_fields.lookahead),
        .divert_o      (divert),
        .choice_o      (divert_choice),
        .port_o        (divert_port),
        .far_group_o   (divert_group)
    );
  end else begin : g_no_reeval
    assign divert        = 1'b0;
    assign divert_choice = '0;
    assign divert_port   = '0;
    assign divert_group  = '0;
  end

  assign reeval = rx_valid_q && rx_head_q && !head_drop && rx_head_fields.route.progressive
      && cfg_i.port[PortIndex].role == RoleLocal && rx_head_fields.dst.group != cfg_i.group_id
      && (rx_vc_q == '0 || rx_vc_q == VcWidth'(VcsPerClass));
  assign rx_port = (reeval && divert) ? divert_port : rx_head_fields.lookahead;

  assign reeval_o = reeval;
  assign diverted_o = reeval && divert;
  assign divert_group_o = divert_group;
  assign port_o = rx_port;

  // Output of a kept head for both outcomes, one-hot, so that the late divert decision only
  // selects between them
  always_comb begin
    minimal_ports_o = '0;
    divert_ports_o  = '0;
    for (int o = 0; o < NumPorts; o++) begin
      minimal_ports_o[o] = head_valid_o && rx_head_fields.lookahead == PortWidth'(o);
    end
    for (int a = 0; a < NumGlobal; a++) begin
      divert_ports_o[Cfg.deep_first+a] = head_valid_o && divert_choice[a];
    end
  end

  // Only the source router's hop to a local port keeps the progressive mark
  always_comb begin
    route_o = rx_head_fields.route;
    route_o.progressive = rx_head_fields.route.progressive
        && cfg_i.port[PortIndex].role == RoleTerminal && rx_role == RoleLocal;
  end

  always_comb begin
    rx_info.head   = rx_head_q;
    rx_info.tail   = rx_tail_q;
    rx_info.poison = rx_poison_q;
    rx_info.length = rx_head_q ? rx_head_fields.length : '0;
    if (rx_head_q) begin
      rx_info.port = rx_port;
      rx_info.rank = age_rank(rx_head_fields.age);
      rx_info.up   = (rx_role == RoleGlobal) || (reeval && divert);
    end else begin
      rx_info.port = rx_port_q[rx_vc_q];
      rx_info.rank = rx_rank_q[rx_vc_q];
      rx_info.up   = rx_up_q[rx_vc_q];
    end
  end

  assign info_o = rx_info;

  always_comb begin
    head_t stamped;
    stamped = rx_head_fields;
    stamped.stamp = time_i;
    data_o = rx_head_q ? FlitWidth'(stamped) : rx_data_q;
  end

  // Diversion events
  logic progressive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progressive_q <= 1'b0;
    end else if (progressive_q || (reeval && divert)) begin
      progressive_q <= reeval && divert;
    end
  end

  assign progressive_o = progressive_q;

  // Packet state per VC
  logic                   link_up_q;
  logic                   link_fall;
  logic [NumVcs-1:0][1:0] rx_left_next;
  logic [NumVcs-1:0]      rx_drop_next;
  logic [NumVcs-1:0][1:0] filler_left_q;

  assign link_fall = link_up_q && !link_up_i;
  assign link_changed_o = link_up_i != link_up_q;

  always_comb begin
    rx_left_next = rx_left_q;
    rx_drop_next = rx_drop_q;
    if (rx_valid_q) begin
      if (rx_tail_q) begin
        rx_left_next[rx_vc_q] = '0;
      end else if (rx_head_q) begin
        rx_left_next[rx_vc_q] = rx_head_fields.length - 2'd1;
      end else begin
        rx_left_next[rx_vc_q] = rx_left_q[rx_vc_q] - 2'd1;
      end
      if (rx_head_q) begin
        rx_drop_next[rx_vc_q] = head_drop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q     <= 1'b0;
      rx_left_q     <= '0;
      rx_drop_q     <= '0;
      filler_left_q <= '0;
    end else begin
      link_up_q <= link_up_i;
      if (link_fall) begin
        rx_left_q <= '0;
        rx_drop_q <= '0;
        for (int v = 0; v < NumVcs; v++) begin
          filler_left_q[v] <= rx_drop_next[v] ? 2'd0 : rx_left_next[v];
        end
      end else begin
        rx_left_q <= rx_left_next;
        rx_drop_q <= rx_drop_next;
        for (int v = 0; v < NumVcs; v++) begin
          filler_left_q[v] <= filler_left_q[v] - 2'(synthetic_done_i[v]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_q && rx_head_q) begin
      rx_port_q[rx_vc_q] <= rx_info.port;
      rx_rank_q[rx_vc_q] <= rx_info.rank;
      rx_up_q[rx_vc_q]   <= rx_info.up;
    end
  end

  // Zero-data poisoned fillers take no slot, and the last one is the tail
  for (genvar v = 0; v < NumVcs; v++) begin : g_synthetic
    assign poison_pending_o[v] = filler_left_q[v] != '0;
    assign synthetic_info_o[v] = '{
            head: 1'b0,
            tail: filler_left_q[v] == 2'd1,
            poison: 1'b1,
            length: 2'd0,
            port: rx_port_q[v],
            rank: rx_rank_q[v],
            up: rx_up_q[v]
        };
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Arrival checks
  a_rx_vc_in_range :
  assert property (accept |-> 32'(rx_flit_i.vc) < NumVcs);
  a_head_length :
  assert property (rx_valid_q && rx_head_q |-> rx_head_fields.length != '0);
  a_tail_at_length :
  assert property (rx_valid_q |-> rx_tail_q == (rx_head_q ? rx_head_fields.length == 2'd1
      : rx_left_q[rx_vc_q] == 2'd1));
  a_body_in_packet :
  assert property (rx_valid_q && !rx_head_q |-> rx_left_q[rx_vc_q] != '0);
  a_filler_after_fall :
  assert property (synthetic_done_i != '0 |-> !link_up_q);
  a_class_kept :
  assert property (keep_o && rx_head_q && rx_info.up |-> 32'(rx_vc_q) % VcsPerClass != VcsPerClass - 1);
`endif

endmodule
