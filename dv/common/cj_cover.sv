// Cover points of the test plan, bound into the RTL units
`default_nettype none

module cj_cover_bellow (
    input wire logic clk_i,
    input wire logic rst_ni,
    input wire logic conflict,
    input wire logic stays,
    input wire logic forward,
    input wire logic avoid
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [4:0] conflict_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_run_q <= '0;
    end else if (!conflict) begin
      conflict_run_q <= '0;
    end else if (conflict_run_q != 5'd16) begin
      conflict_run_q <= conflict_run_q + 5'd1;
    end
  end

  bellow_write_held :
  cover property (conflict);
  bellow_held_two_cycles :
  cover property (stays);
  bellow_avoid :
  cover property (avoid);
  bellow_read_forwarded :
  cover property (forward);
  bellow_conflict_16_cycles :
  cover property (conflict_run_q == 5'd16);

endmodule

// Input buffer occupancy is rebuilt from the pins: a flit taken while the link is up
// holds a slot until its credit goes back upstream.
module cj_cover_input #(
    parameter int unsigned Depth  = 64,
    parameter int unsigned NumVcs = 6
) (
    input wire logic                                          clk_i,
    input wire logic                                          rst_ni,
    input wire logic                                          link_up,
    input wire cj_pkg::flit_t                                 rx_flit,
    input wire cj_pkg::credit_t                               rx_credit,
    input wire logic            [1:0][cj_pkg::CountWidth-1:0] class_cap
);

  import cj_pkg::*;

  localparam int unsigned Reserved = NumVcs * MaxPacketFlits;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  int unsigned held_q[NumVcs];
  logic [NumVcs-1:0] open_q;
  int unsigned pool_used;
  int unsigned class_used[2];
  logic link_fell;
  logic cut_buffered;
  logic cut_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NumVcs; v++) held_q[v] <= 0;
      open_q <= '0;
    end else if (!link_up) begin
      for (int v = 0; v < NumVcs; v++) held_q[v] <= 0;
      open_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        held_q[v] <= held_q[v] + ((rx_flit.valid && rx_flit.vc == VcWidth'(v)) ? 1 : 0)
            - ((rx_credit.valid && rx_credit.vc == VcWidth'(v) && held_q[v] != 0) ? 1 : 0);
      end
      if (rx_flit.valid) begin
        open_q[rx_flit.vc] <= !rx_flit.tail;
      end
    end
  end

  always_comb begin
    pool_used = 0;
    class_used[0] = 0;
    class_used[1] = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (held_q[v] > MaxPacketFlits) begin
        pool_used += held_q[v] - MaxPacketFlits;
        class_used[v>=VcsPerClass] += held_q[v] - MaxPacketFlits;
      end
    end
  end

  // A cut packet's newest flit is still buffered when its VC holds any flit
  always_comb begin
    cut_buffered = 1'b0;
    cut_empty = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      if (open_q[v] && held_q[v] != 0) cut_buffered = 1'b1;
      if (open_q[v] && held_q[v] == 0) cut_empty = 1'b1;
    end
  end

  assign link_fell = $past(link_up) && !link_up;

  input_pool_full :
  cover property (pool_used + MaxPacketFlits > Depth - Reserved);
  input_request_class_at_cap :
  cover property (class_used[0] + MaxPacketFlits > 32'(class_cap[0]));
  input_response_class_at_cap :
  cover property (class_used[1] + MaxPacketFlits > 32'(class_cap[1]));
  input_cut_with_buffered_flits :
  cover property (link_fell && cut_buffered);
  input_cut_without_buffered_flits :
  cover property (link_fell && cut_empty);
  input_link_fall_with_flit :
  cover property (link_fell && rx_flit.valid);

endmodule

module cj_cover_switch #(
    parameter int unsigned NumPorts  = 8,
    parameter int unsigned Subswitch = 4
) (
    input wire logic                                                    clk_i,
    input wire logic                                                    rst_ni,
    input wire logic              [NumPorts-1:0]                        pick_valid,
    input wire logic              [NumPorts-1:0]                        pick_spec,
    input wire logic              [NumPorts-1:0][  cj_pkg::VcWidth-1:0] pick_vc,
    input wire logic              [NumPorts-1:0][cj_pkg::PortWidth-1:0] pick_port,
    input wire logic              [NumPorts-1:0]                        eligible,
    input wire logic              [NumPorts-1:0]                        avoided,
    input wire logic              [NumPorts-1:0]                        request,
    input wire logic              [NumPorts-1:0]                        head_grant,
    input wire cj_pkg::send_t     [NumPorts-1:0]                        send,
    input wire cj_pkg::in_grant_t [NumPorts-1:0]                        va_grant
);

  localparam int unsigned NumRows = NumPorts / Subswitch;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [NumPorts-1:0] confirmed;
  logic [NumPorts-1:0] next_head;
  logic [ NumRows-1:0] row_contest;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      confirmed[i] = va_grant[i].valid && va_grant[i].vc == pick_vc[i];
      next_head[i] = va_grant[i].valid && send[i].active && send[i].vc == va_grant[i].vc;
    end
    for (int r = 0; r < NumRows; r++) begin
      row_contest[r] = 1'b1;
      for (int k = 0; k < Subswitch; k++) begin
        row_contest[r] &= request[r*Subswitch+k] && pick_port[r*Subswitch+k] == pick_port[r*Subswitch];
      end
    end
  end

  alloc_spec_grant_final :
  cover property ((head_grant & pick_spec) != '0);
  alloc_spec_grant_cancelled :
  cover property ((pick_valid & pick_spec & ~confirmed) != '0);
  alloc_next_head_during_tail :
  cover property (next_head != '0);
  alloc_grant_refused_for_avoid :
  cover property ((eligible & avoided) != '0);
  alloc_row_four_bidders :
  cover property (row_contest != '0);

endmodule

module cj_cover_crossbar #(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumRows  = 2
) (
    input wire logic                                            clk_i,
    input wire logic                                            rst_ni,
    input wire cj_pkg::xbar_grant_t [NumRows-1:0][NumPorts-1:0] grant,
    input wire logic                [NumRows-1:0][NumPorts-1:0] col_free
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [NumPorts-1:0] every_row;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      every_row[o] = 1'b1;
      for (int r = 0; r < NumRows; r++) every_row[o] &= grant[r][o].valid;
    end
  end

  xbar_output_granted_by_every_row :
  cover property (every_row != '0);
  xbar_column_full :
  cover property (col_free != '1);

endmodule

module cj_cover_credit #(
    parameter int unsigned NumVcs = 6
) (
    input wire logic                         clk_i,
    input wire logic                         rst_ni,
    input wire logic            [NumVcs-1:0] draw,
    input wire cj_pkg::credit_t              credit
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); credit_draw_meets_return :
  cover property (credit.valid && draw[credit.vc]);

endmodule

// Router pins, and the credit ready bits that the allocators see
module cj_cover_router #(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumVcs   = 6
) (
    input wire logic                                                                   clk_i,
    input wire logic                                                                   rst_ni,
    input wire cj_pkg::router_cfg_t                                                    cfg,
    input wire cj_pkg::flit_t       [NumPorts-1:0]                                     rx_flit,
    input wire cj_pkg::flit_t       [NumPorts-1:0]                                     tx_flit,
    input wire cj_pkg::credit_t     [NumPorts-1:0]                                     tx_credit,
    input wire logic                [NumPorts-1:0]                                     sleep_req,
    input wire logic                [NumPorts-1:0]                                     sleep_ack,
    input wire logic                [NumPorts-1:0]                                     link_up,
    input wire logic                [NumPorts-1:0][NumVcs-1:0][cj_pkg::CountWidth-1:0] used,
    input wire logic                [NumPorts-1:0][NumVcs-1:0]                         ready
);

  import cj_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [NumPorts-1:0] packet_open_q;
  logic [NumPorts-1:0] sleep_req_q;
  logic [NumPorts-1:0] sleep_ack_q;
  logic [NumPorts-1:0] link_down_seen_q;
  logic [NumPorts-1:0] link_up_q;
  logic [NumPorts-1:0] gap;
  logic [NumPorts-1:0] spent_at_sleep;
  logic [NumPorts-1:0][1:0] head_phase;
  logic [NumPorts-1:0] head_for;
  logic [NumPorts-1:0] global_asleep;
  logic disabled_head;
  logic down_head;
  logic progressive_head;
  logic valiant_three;
  head_t head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q <= '0;
      sleep_req_q <= '0;
      sleep_ack_q <= '0;
      link_down_seen_q <= '0;
      link_up_q <= '0;
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        if (tx_flit[o].valid) packet_open_q[o] <= !tx_flit[o].tail;
      end
      sleep_req_q <= sleep_req;
      sleep_ack_q <= sleep_ack;
      link_down_seen_q <= link_down_seen_q | ~link_up;
      link_up_q <= link_up;
    end
  end

  always_comb begin
    head_for = '0;
    disabled_head = 1'b0;
    down_head = 1'b0;
    progressive_head = 1'b0;
    valiant_three = 1'b0;
    global_asleep = '0;
    for (int o = 0; o < NumPorts; o++) begin
      gap[o] = packet_open_q[o] && !tx_flit[o].valid;
      spent_at_sleep[o] = sleep_req[o] && !sleep_req_q[o] &&
          ((~ready[o]) & used_any(used[o])) != '0;
      global_asleep[o] = cfg.port[o].role == RoleGlobal && sleep_req[o] && sleep_ack[o];
    end
    for (int i = 0; i < NumPorts; i++) begin
      head = head_t'(rx_flit[i].data);
      if (rx_flit[i].valid && rx_flit[i].head) begin
        if (32'(head.lookahead) < NumPorts) begin
          head_for[head.lookahead] = 1'b1;
          if (cfg.port[head.lookahead].role == RoleDisabled) disabled_head = 1'b1;
          if (!link_up[head.lookahead]) down_head = 1'b1;
        end
        if (head.route.progressive && cfg.port[i].role == RoleLocal) progressive_head = 1'b1;
        if (head.route.nonminimal && cfg.num_groups == (GroupWidth + 1)'(3)) valiant_three = 1'b1;
      end
    end
    for (int o = 0; o < NumPorts; o++) head_phase[o] = {sleep_req[o], sleep_ack[o]};
  end

  function automatic logic [NumVcs-1:0] used_any(logic [NumVcs-1:0][CountWidth-1:0] counts);
    for (int v = 0; v < NumVcs; v++) used_any[v] = counts[v] != '0;
  endfunction

  function automatic logic phase_hit(logic [NumPorts-1:0] heads, logic [NumPorts-1:0][1:0] phase,
                                     logic [1:0] wanted);
    phase_hit = 1'b0;
    for (int o = 0; o < NumPorts; o++) phase_hit |= heads[o] && phase[o] == wanted;
  endfunction

  function automatic logic filler_after_fall(cj_pkg::flit_t [NumPorts-1:0] flits,
                                             logic [NumPorts-1:0] fallen);
    filler_after_fall = 1'b0;
    for (int o = 0; o < NumPorts; o++) filler_after_fall |= flits[o].valid && flits[o].poison;
    filler_after_fall &= fallen != '0;
  endfunction

  xbar_gap_in_packet :
  cover property (gap != '0);
  credit_last_spent_at_sleep :
  cover property (spent_at_sleep != '0);
  credit_returned_while_asleep :
  cover property ((tx_credit_valid(tx_credit) & sleep_req & sleep_ack) != '0);
  credit_filler_after_link_fall :
  cover property (filler_after_fall(tx_flit, link_down_seen_q));
  credit_at_link_fall :
  cover property ((tx_credit_valid(tx_credit) & link_up_q & ~link_up) != '0);
  power_sleep_cancelled :
  cover property ((sleep_req_q & ~sleep_req & ~sleep_ack & ~sleep_ack_q) != '0);
  power_head_while_awake :
  cover property (phase_hit(head_for, head_phase, 2'b00));
  power_head_while_sleep_requested :
  cover property (phase_hit(head_for, head_phase, 2'b10));
  power_head_while_asleep :
  cover property (phase_hit(head_for, head_phase, 2'b11));
  power_head_while_waking :
  cover property (phase_hit(head_for, head_phase, 2'b01));
  power_idle_time_zero :
  cover property (cfg.idle_time == '0 && tx_valid(tx_flit) != '0);
  route_drop_disabled_port :
  cover property (disabled_head);
  route_drop_link_down :
  cover property (down_head);
  route_progressive_global_asleep :
  cover property (progressive_head && global_asleep != '0);
  route_valiant_three_groups :
  cover property (valiant_three);

  function automatic logic [NumPorts-1:0] tx_credit_valid(cj_pkg::credit_t [NumPorts-1:0] credits);
    for (int o = 0; o < NumPorts; o++) tx_credit_valid[o] = credits[o].valid;
  endfunction

  function automatic logic [NumPorts-1:0] tx_valid(cj_pkg::flit_t [NumPorts-1:0] flits);
    for (int o = 0; o < NumPorts; o++) tx_valid[o] = flits[o].valid;
  endfunction

endmodule

// Steps of the next router's route, at the second stage of the computation
module cj_cover_route (
    input wire logic                                           clk_i,
    input wire logic                                           rst_ni,
    input wire logic                                           valid,
    input wire logic                                           drop,
    input wire cj_pkg::node_id_t                               dst,
    input wire logic                 [ cj_pkg::GroupWidth-1:0] group,
    input wire logic                 [cj_pkg::RouterWidth-1:0] router,
    input wire cj_pkg::route_state_t                           route,
    input wire logic                                           reached_intermediate,
    input wire logic                 [cj_pkg::RouterWidth-1:0] owner_router
);

  import cj_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic here;
  logic home_group;

  assign here = dst.group == group && dst.router == router;
  assign home_group = dst.group == group;

  route_step_terminal :
  cover property (valid && !drop && here && dst.term != LoopTerm);
  route_step_loopback :
  cover property (valid && !drop && here && dst.term == LoopTerm);
  route_step_local_to_destination :
  cover property (valid && !drop && home_group && !here);
  route_step_global_port :
  cover property (valid && !drop && !home_group && owner_router == router);
  route_step_local_to_owner :
  cover property (valid && !drop && !home_group && owner_router != router);
  route_step_intermediate_reached :
  cover property (valid && !drop && route.nonminimal && reached_intermediate);
  route_drop_invalid_destination :
  cover property (valid && drop);

endmodule

module cj_cover_track (
    input wire logic                             clk_i,
    input wire logic                             rst_ni,
    input wire logic                             alloc_fire,
    input wire logic [   cj_pkg::AxiIdWidth-1:0] alloc_id,
    input wire logic [cj_pkg::TagIndexWidth-1:0] alloc_index,
    input wire logic [  cj_pkg::TagGenWidth-1:0] alloc_generation,
    input wire logic                             alloc_possible,
    input wire logic                             empty
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic                                    one_id_q;
  logic [          cj_pkg::AxiIdWidth-1:0] first_id_q;
  logic [(1 << cj_pkg::TagIndexWidth)-1:0] last_generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_id_q <= 1'b1;
      first_id_q <= '0;
      last_generation_q <= '0;
    end else begin
      if (alloc_fire && empty) begin
        one_id_q   <= 1'b1;
        first_id_q <= alloc_id;
      end else if (alloc_fire && alloc_id != first_id_q) begin
        one_id_q <= 1'b0;
      end
      if (alloc_fire) last_generation_q[alloc_index] <= alloc_generation == '1;
    end
  end

  track_full_one_id :
  cover property (!alloc_possible && one_id_q);
  track_generation_wrap :
  cover property (alloc_fire && alloc_generation == '0 && last_generation_q[alloc_index]);

endmodule

module cj_cover_check (
    input wire logic                                        clk_i,
    input wire logic                                        rst_ni,
    input wire cj_pkg::router_cfg_t                         cfg,
    input wire logic                                        head_valid,
    input wire cj_pkg::head_t                               head,
    input wire logic                                        reject,
    input wire logic                [cj_pkg::TagGenWidth:0] expected,
    input wire logic                                        waiting,
    input wire logic                                        accept,
    input wire logic                                        sweep_visit,
    input wire logic                                        same_entry,
    input wire logic                                        release_at_read
);

  import cj_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic incarnation_ok;
  logic generation_ok;

  assign incarnation_ok = head.tag.incarnation == cfg.incarnation;
  assign generation_ok  = expected == {head.kind == KindWriteResp, head.tag.generation};

  track_head_in_sweep_cycle :
  cover property (accept && sweep_visit && same_entry);
  track_release_at_sweep_read :
  cover property (release_at_read);
  track_late_stale_incarnation :
  cover property (head_valid && reject && !incarnation_ok);
  track_late_generation_mismatch :
  cover property (head_valid && reject && incarnation_ok && !generation_ok);
  track_late_not_waiting :
  cover property (head_valid && reject && incarnation_ok && generation_ok && !waiting);

endmodule

module cj_cover_request (
    input wire logic clk_i,
    input wire logic rst_ni,
    input wire logic held,
    input wire logic aside_full,
    input wire logic passed,
    input wire logic released
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); track_same_line_write_hold :
  cover property (held);
  track_set_aside_full :
  cover property (aside_full);
  track_line_passes_held_write :
  cover property (passed);
  track_release_meets_line :
  cover property (released);

endmodule

module cj_cover_target (
    input wire logic              clk_i,
    input wire logic              rst_ni,
    input wire logic              drop,
    input wire logic              waiting,
    input wire logic              entry_free,
    input wire cj_pkg::axi_req_t  mst_req,
    input wire cj_pkg::axi_resp_t mst_resp
);

  import cj_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic r_fire;
  logic b_fire;
  logic out_of_order_q;
  logic interleaved_q;
  int unsigned sequence_q;
  int unsigned issued[int][$];
  bit in_burst[int];

  assign r_fire = mst_resp.r_valid && mst_req.r_ready;
  assign b_fire = mst_resp.b_valid && mst_req.b_ready;

  // An answer is out of order when another ID has an older request still open
  function automatic bit older_open(int id, int unsigned stamp);
    older_open = 0;
    foreach (issued[other]) begin
      if (other != id && issued[other].size() != 0 && issued[other][0] < stamp) older_open = 1;
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_order_q <= 1'b0;
      interleaved_q <= 1'b0;
      sequence_q <= 0;
      issued.delete();
      in_burst.delete();
    end else begin
      out_of_order_q <= 1'b0;
      interleaved_q  <= 1'b0;
      if (mst_req.ar_valid && mst_resp.ar_ready) begin
        issued[int'(mst_req.ar.id)].push_back(sequence_q);
        sequence_q <= sequence_q + 1;
      end else if (mst_req.aw_valid && mst_resp.aw_ready) begin
        issued[int'(mst_req.aw.id)].push_back(sequence_q);
        sequence_q <= sequence_q + 1;
      end
      if (r_fire) begin
        foreach (in_burst[other]) begin
          if (other != int'(mst_resp.r.id) && in_burst[other]) interleaved_q <= 1'b1;
        end
        in_burst[int'(mst_resp.r.id)] = !mst_resp.r.last;
      end
      if (r_fire && mst_resp.r.last && issued.exists(
              int'(mst_resp.r.id)
          ) && issued[int'(mst_resp.r.id)].size() != 0) begin
        if (older_open(int'(mst_resp.r.id), issued[int'(mst_resp.r.id)][0])) out_of_order_q <= 1'b1;
        void'(issued[int'(mst_resp.r.id)].pop_front());
      end
      if (b_fire && issued.exists(
              int'(mst_resp.b.id)
          ) && issued[int'(mst_resp.b.id)].size() != 0) begin
        if (older_open(int'(mst_resp.b.id), issued[int'(mst_resp.b.id)][0])) out_of_order_q <= 1'b1;
        void'(issued[int'(mst_resp.b.id)].pop_front());
      end
    end
  end

  target_lifetime_drop :
  cover property (drop);
  target_table_full :
  cover property (waiting && !entry_free);
  target_memory_slverr :
  cover property ((r_fire && mst_resp.r.resp == RespSlverr)
      || (b_fire && mst_resp.b.resp == RespSlverr));
  target_memory_decerr :
  cover property ((r_fire && mst_resp.r.resp == RespDecerr)
      || (b_fire && mst_resp.b.resp == RespDecerr));
  target_memory_out_of_order :
  cover property (out_of_order_q);
  target_read_data_interleaved :
  cover property (interleaved_q);

endmodule

// Cluster-side AXI port of one endpoint
module cj_cover_axi (
    input wire logic                clk_i,
    input wire logic                rst_ni,
    input wire cj_pkg::router_cfg_t cfg,
    input wire cj_pkg::axi_req_t    slv_req,
    input wire cj_pkg::axi_resp_t   slv_resp
);

  import cj_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic aw_fire;
  logic ar_fire;
  axi_ax_t ax;
  node_id_t node;
  int unsigned burst_bytes;
  int unsigned sequence_q;
  int unsigned issued[int][$];
  bit multi_line[int][$];
  logic out_of_order_q;

  assign aw_fire = slv_req.aw_valid && slv_resp.aw_ready;
  assign ar_fire = slv_req.ar_valid && slv_resp.ar_ready;
  assign ax = aw_fire ? slv_req.aw : slv_req.ar;
  assign node = node_id_t'(ax.addr[AxiAddrWidth-1:32]);
  assign burst_bytes = (32'(ax.len) + 1) << ax.size;

  function automatic bit older_open(int id, int unsigned stamp);
    older_open = 0;
    foreach (issued[other]) begin
      if (other != id && issued[other].size() != 0 && issued[other][0] < stamp) older_open = 1;
    end
  endfunction

  // A read burst over several lines that returns ahead of an older burst of another ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= 0;
      out_of_order_q <= 1'b0;
      issued.delete();
      multi_line.delete();
    end else begin
      out_of_order_q <= 1'b0;
      if (ar_fire) begin
        issued[int'(slv_req.ar.id)].push_back(sequence_q);
        multi_line[int'(slv_req.ar.id)].push_back(
            (32'(slv_req.ar.addr[5:0]) + burst_bytes > 64) && slv_req.ar.burst != BurstFixed);
        sequence_q <= sequence_q + 1;
      end
      if (slv_resp.r_valid && slv_req.r_ready && slv_resp.r.last && issued.exists(
              int'(slv_resp.r.id)
          ) && issued[int'(slv_resp.r.id)].size() != 0) begin
        if (multi_line[int'(slv_resp.r.id)][0] && older_open(
                int'(slv_resp.r.id), issued[int'(slv_resp.r.id)][0]
            )) begin
          out_of_order_q <= 1'b1;
        end
        void'(issued[int'(slv_resp.r.id)].pop_front());
        void'(multi_line[int'(slv_resp.r.id)].pop_front());
      end
    end
  end

  axi_incr :
  cover property ((aw_fire || ar_fire) && ax.burst == BurstIncr);
  axi_wrap :
  cover property ((aw_fire || ar_fire) && ax.burst == BurstWrap);
  axi_fixed :
  cover property ((aw_fire || ar_fire) && ax.burst == BurstFixed);
  axi_narrow :
  cover property ((aw_fire || ar_fire) && 32'(ax.size) < $clog2(AxiStrbWidth));
  axi_unaligned :
  cover property ((aw_fire || ar_fire) && (ax.addr & ((48'd1 << ax.size) - 48'd1)) != '0);
  axi_wrap_line_twice :
  cover property ((aw_fire || ar_fire) && ax.burst == BurstWrap
      && burst_bytes > LineBytes && ax.addr[LineOffsetWidth-1:0] != '0);
  axi_exclusive :
  cover property ((aw_fire || ar_fire) && ax.lock);
  axi_decerr_invalid_terminal :
  cover property ((aw_fire || ar_fire)
      && node.term >= TermWidth'(NumClusterTerms) && node.term != LoopTerm);
  axi_decerr_remote_loopback :
  cover property ((aw_fire || ar_fire) && node.term == LoopTerm
      && (node.group != cfg.group_id || node.router != cfg.router_id));
  axi_decerr_group_beyond_count :
  cover property ((aw_fire || ar_fire) && (GroupWidth + 1)'(node.group) >= cfg.num_groups);
  axi_decerr_router_beyond_count :
  cover property ((aw_fire || ar_fire) && (RouterWidth + 1)'(node.router) >= cfg.num_routers);
  reorder_multi_line_out_of_order :
  cover property (out_of_order_q);
  reorder_r_stalled_b_ready :
  cover property (slv_resp.r_valid && !slv_req.r_ready && slv_resp.b_valid && slv_req.b_ready);

endmodule

module cj_cover_regs #(
    parameter int unsigned NumPorts = 32
) (
    input wire logic                               clk_i,
    input wire logic                               rst_ni,
    input wire cj_pkg::apb_req_t                   apb_req,
    input wire cj_pkg::apb_resp_t                  apb_resp,
    input wire cj_pkg::router_cfg_t                cfg,
    input wire logic                               access,
    input wire logic                               write,
    input wire logic                               unmapped,
    input wire logic                               read_only,
    input wire logic                               routing,
    input wire logic                               enabled,
    input wire logic                               drained,
    input wire logic                               value_invalid,
    input wire logic                               status_clear_meets_event,
    input wire logic                [NumPorts-1:0] sleep_req,
    input wire logic                [NumPorts-1:0] sleep_ack
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic first_cycle_q;
  logic [NumPorts-1:0] sleep_req_q;
  logic [NumPorts-1:0] sleep_ack_q;
  logic write_done_q;
  cj_pkg::router_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cycle_q <= 1'b1;
      sleep_req_q   <= '0;
      sleep_ack_q   <= '0;
      write_done_q  <= 1'b0;
    end else begin
      first_cycle_q <= 1'b0;
      sleep_req_q <= sleep_req;
      sleep_ack_q <= sleep_ack;
      write_done_q <= apb_req.psel && apb_req.penable && apb_req.pwrite && apb_resp.pready
          && !apb_resp.pslverr;
    end
  end

  always_ff @(posedge clk_i) cfg_q <= cfg;

  regs_pslverr_unmapped :
  cover property (access && unmapped);
  regs_pslverr_read_only :
  cover property (access && write && read_only);
  regs_pslverr_enabled :
  cover property (access && write && routing && enabled);
  regs_pslverr_not_drained :
  cover property (access && write && routing && !enabled && !drained);
  regs_pslverr_invalid_value :
  cover property (access && write && value_invalid);
  regs_int_status_clear_meets_event :
  cover property (status_clear_meets_event);
  regs_access_first_cycle :
  cover property (first_cycle_q && apb_req.psel);
  regs_config_after_pready :
  cover property (write_done_q && cfg != cfg_q);
  regs_ack_rise_as_request_falls :
  cover property ((sleep_req_q & ~sleep_req & ~sleep_ack_q & sleep_ack) != '0);
  regs_cancelled_sleep :
  cover property ((sleep_req_q & ~sleep_req & ~sleep_ack_q & ~sleep_ack) != '0);

endmodule

// Bindings. Only these lines name signals inside the RTL, so a renamed net is fixed here.
bind cj_bellow_mem cj_cover_bellow u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .conflict(conflict_o),
    .stays   (bellow_stays),
    .forward (read_forward),
    .avoid   (avoid_valid_o)
);

bind cj_input_port cj_cover_input #(
    .Depth (Depth),
    .NumVcs(NumVcs)
) u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .link_up(link_up_i),
    .rx_flit(rx_flit_i),
    .rx_credit(rx_credit_o),
    .class_cap(cfg_i.port[PortIndex].role == cj_pkg::RoleGlobal ? cfg_i.class_cap_global
                                                                 : cfg_i.class_cap_local)
);

bind cj_switch_alloc cj_cover_switch #(
    .NumPorts (NumPorts),
    .Subswitch(Subswitch)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pick_valid(pick_valid),
    .pick_spec (pick_spec),
    .pick_vc   (pick_vc),
    .pick_port (pick_port),
    .eligible  (eligible),
    .avoided   (avoided),
    .request   (request),
    .head_grant(head_grant),
    .send      (send_i),
    .va_grant  (va_grant_i)
);

bind cj_crossbar cj_cover_crossbar #(
    .NumPorts(NumPorts),
    .NumRows (NumRows)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .grant   (grant_i),
    .col_free(col_free_o)
);

bind cj_credit_mgr cj_cover_credit #(
    .NumVcs(NumVcs)
) u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .draw  (draw_i),
    .credit(credit_i)
);

bind cj_router cj_cover_router #(
    .NumPorts(NumPorts),
    .NumVcs  (NumVcs)
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cfg      (cfg_i),
    .rx_flit  (rx_flit_i),
    .tx_flit  (tx_flit_o),
    .tx_credit(tx_credit_i),
    .sleep_req(tx_sleep_req_o),
    .sleep_ack(tx_sleep_ack_i),
    .link_up  (link_up_i),
    .used     (credit_used_o),
    .ready    (ready)
);

bind cj_route_compute cj_cover_route u_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .valid               (stage_valid_q),
    .drop                (stage_drop_q),
    .dst                 (stage_dst_q),
    .group               (stage_group_q),
    .router              (stage_router_q),
    .route               (stage_route_q),
    .reached_intermediate(reached_intermediate),
    .owner_router        (owner.router)
);

bind cj_ep_track cj_cover_track u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_fire      (alloc_valid_i && alloc_ready_o),
    .alloc_id        (alloc_line_i.id),
    .alloc_index     (cj_pkg::TagIndexWidth'(alloc_index_o)),
    .alloc_generation(alloc_generation_o),
    .alloc_possible  (alloc_possible),
    .empty           (empty_o)
);

bind cj_ep_check cj_cover_check u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg        (cfg_i),
    .head_valid (r1_valid_q && r1_flit_q.head),
    .head       (r1_head),
    .reject     (head_reject),
    .expected   (check_value),
    .waiting    (waiting_i[r1_index]),
    .accept     (accept_valid_o),
    .sweep_visit(s1_valid_q),
    .same_entry (accept_index_o == sweep_index_o),
    .release_at_read(release_valid_i && sweep_read && release_index_i == sweep_ptr_q)
);

bind cj_ep_request cj_cover_request u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .held      (fire && decide_conflict_q),
    .aside_full(decide_valid_q && decide_conflict_q && aside_full),
    .passed    (fire && !decide_conflict_q && !hold_empty),
    .released  (release_valid_o && decide_valid_q)
);

bind cj_ep_target cj_cover_target u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .drop      (drop_o),
    .waiting   (req_flit_i.valid),
    .entry_free(entry_free),
    .mst_req   (mst_req_o),
    .mst_resp  (mst_resp_i)
);

bind cj_endpoint cj_cover_axi u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .cfg     (cfg_i),
    .slv_req (slv_req_i),
    .slv_resp(slv_resp_o)
);

bind cj_regs cj_cover_regs #(
    .NumPorts(NumPorts)
) u_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .apb_req                 (apb_req_i),
    .apb_resp                (apb_resp_o),
    .cfg                     (cfg_o),
    .access                  (state_q == StateAccess),
    .write                   (write_q),
    .unmapped                (region_q == RegionNone),
    .read_only               (access_q == AccessRo),
    .routing                 (access_q == AccessRwd),
    .enabled                 (enable_q),
    .drained                 (drained),
    .value_invalid           (value_invalid),
    .status_clear_meets_event((int_clear & int_set) != '0),
    .sleep_req               (sleep_req_i),
    .sleep_ack               (sleep_ack_i)
);

`default_nettype wire
