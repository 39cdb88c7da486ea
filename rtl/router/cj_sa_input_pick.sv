// Switch allocation input pick of one input port, registered for the output pick.
// Each cycle it offers one VC: an urgent VC first, then a VC that holds its output
// VC by rank and round robin, then the head that VC allocation offers, as a
// speculative request. Only a VC whose output VC has can_send is picked, and the
// credit manager keeps that flag good for the draw in the next cycle. The VC in
// flight may be offered again with the flit behind. The pick also tells the output
// pick which flit will be at the front of the VC by then, so that stage needs no
// candidate lookup of its own.
module cj_sa_input_pick #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  cj_pkg::vc_cand_t  [           NumVcs-1:0]             cand_i,
    input  logic                                                  avoid_valid_i,
    input  logic                                                  avoid_bank_i,
    input  logic              [         NumPorts-1:0][NumVcs-1:0] can_send_i,
    input  logic              [         NumPorts-1:0]             col_free_i,
    input  cj_pkg::in_grant_t                                     offer_i,
    input  cj_pkg::in_grant_t                                     grant_i,
    output logic                                                  pick_valid_o,
    output logic                                                  pick_spec_o,
    output logic              [  cj_pkg::VcWidth-1:0]             pick_vc_o,
    output logic              [cj_pkg::PortWidth-1:0]             pick_port_o,
    output logic              [  cj_pkg::VcWidth-1:0]             pick_out_vc_o,
    output logic              [cj_pkg::RankWidth-1:0]             pick_rank_o,
    output logic                                                  front_valid_o,
    output logic                                                  front_head_o,
    output logic                                                  front_tail_o,
    output logic                                                  front_allocated_o,
    output logic                                                  front_bank_o
);

  import cj_pkg::*;

  localparam int unsigned PortIndexWidth = $clog2(NumPorts);

  // A VC that holds its output VC and waits 15 cycles without a grant becomes
  // urgent. It then goes first in its input and counts as the oldest rank in its
  // row, which bounds the wait of a young packet behind a stream of older ones.
  localparam int unsigned WaitWidth = 4;

  logic                                pick_valid_q;
  logic                                pick_spec_q;
  logic [  VcWidth-1:0]                pick_vc_q;
  logic [PortWidth-1:0]                pick_port_q;
  logic [  VcWidth-1:0]                pick_out_vc_q;
  logic [RankWidth-1:0]                pick_rank_q;

  logic [   NumVcs-1:0]                in_flight;
  logic [   NumVcs-1:0]                urgent;
  logic [   NumVcs-1:0]                ready;
  logic [   NumVcs-1:0]                waiting;
  logic [   NumVcs-1:0]                nonspec_req;
  logic [   NumVcs-1:0]                urgent_req;
  logic [   NumVcs-1:0][RankWidth-1:0] rank;
  logic [   NumVcs-1:0][WaitWidth-1:0] wait_q;

  // Per-VC eligibility
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    /* verilator lint_off UNUSEDSIGNAL */  // head and tail flags matter only at the output pick
    vc_cand_t cand;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     target_ok;
    logic     bank;
    logic     granted;

    assign cand = cand_i[v];
    assign in_flight[v] = pick_valid_q && pick_vc_q == VcWidth'(v);
    assign urgent[v] = &wait_q[v];
    assign target_ok = 32'(cand.port) < NumPorts && 32'(cand.out_vc) < NumVcs;

    // The bank is only a hint here, the output pick checks the front flit again
    assign bank = (in_flight[v] && cand.second_valid && !urgent[v]) ? cand.second_bank : cand.bank;

    assign ready[v] = target_ok && can_send_i[cand.port[PortIndexWidth-1:0]][cand.out_vc]
        && col_free_i[cand.port[PortIndexWidth-1:0]] && !(avoid_valid_i && avoid_bank_i == bank);

    // A VC in flight continues with the flit behind, or retries when urgent
    always_comb begin
      if (in_flight[v]) begin
        nonspec_req[v] = cand.valid && ready[v] && (pick_spec_q || cand.allocated)
            && (cand.second_valid || (urgent[v] && cand.allocated));
      end else begin
        nonspec_req[v] = cand.valid && ready[v] && cand.allocated;
      end
    end

    assign urgent_req[v] = nonspec_req[v] && urgent[v];
    assign rank[v] = cand.rank;

    // Wait counter
    assign granted = grant_i.valid && grant_i.vc == VcWidth'(v);
    assign waiting[v] = cand.valid && cand.allocated && !granted;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[v] <= '0;
      end else if (waiting[v] && !urgent[v]) begin
        wait_q[v] <= wait_q[v] + 1'b1;
      end else if (!waiting[v] && wait_q[v] != '0) begin
        wait_q[v] <= '0;
      end
    end
  end

  // Arbitration order
  logic [NumVcs-1:0]             urgent_first_q;
  logic [NumVcs-1:0]             normal_first_q;
  logic [NumVcs-1:0][NumVcs-1:0] urgent_ahead;
  logic [NumVcs-1:0][NumVcs-1:0] normal_ahead;

  // The round-robin turns come from registers and the rank compares need only the
  // candidates, so both orders are ready by the time the credit lookup settles.
  for (genvar v = 0; v < NumVcs; v++) begin : g_order
    for (genvar w = 0; w < NumVcs; w++) begin : g_other
      if (w == v) begin : g_self
        assign urgent_ahead[v][w] = 1'b0;
        assign normal_ahead[v][w] = 1'b0;
      end else begin : g_pair
        logic urgent_turn;
        logic normal_turn;

        assign urgent_turn = (urgent_first_q[w] && !urgent_first_q[v])
            || (urgent_first_q[w] == urgent_first_q[v] && w < v);
        assign normal_turn = (normal_first_q[w] && !normal_first_q[v])
            || (normal_first_q[w] == normal_first_q[v] && w < v);
        assign urgent_ahead[v][w] = urgent_turn;
        assign normal_ahead[v][w] = rank[w] > rank[v] || (rank[w] == rank[v] && normal_turn);
      end
    end
  end

  // Urgent and allocated VCs
  logic [NumVcs-1:0] urgent_grant;
  logic [NumVcs-1:0] normal_grant;
  logic              urgent_valid;
  logic              normal_valid;
  logic              urgent_done;

  for (genvar v = 0; v < NumVcs; v++) begin : g_grant
    assign urgent_grant[v] = urgent_req[v] && (urgent_req & urgent_ahead[v]) == '0;
    assign normal_grant[v] = nonspec_req[v] && (nonspec_req & normal_ahead[v]) == '0;
  end

  assign urgent_valid = urgent_req != '0;
  assign normal_valid = nonspec_req != '0;

  // Rotate the urgent turn only once its winner is granted, so it keeps requesting
  // every cycle until then
  assign urgent_done  = grant_i.valid && (urgent_grant & (NumVcs'(1) << grant_i.vc)) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_first_q <= '1;
    end else if (urgent_done) begin
      urgent_first_q <= ~((urgent_grant << 1) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_first_q <= '1;
    end else if (!urgent_valid && normal_valid) begin
      normal_first_q <= ~((normal_grant << 1) - 1'b1);
    end
  end

  // Choose the pick
  logic                   spec_ok;
  logic                   next_valid;
  logic                   next_spec;
  logic     [ NumVcs-1:0] next_pick;
  logic     [VcWidth-1:0] next_vc;
  /* verilator lint_off UNUSEDSIGNAL */  // only the packet fields are registered
  vc_cand_t               next_cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [ NumVcs-1:0] offer_onehot;
  logic     [ NumVcs-1:0] pick_urgent;

  assign offer_onehot = offer_i.valid ? NumVcs'(1) << offer_i.vc : '0;
  assign spec_ok = (offer_onehot & ready) != '0;

  always_comb begin
    next_valid = 1'b1;
    next_spec  = 1'b0;
    next_pick  = '0;
    if (urgent_valid) begin
      next_pick = urgent_grant;
    end else if (normal_valid) begin
      next_pick = normal_grant;
    end else if (spec_ok) begin
      next_pick = offer_onehot;
      next_spec = 1'b1;
    end else begin
      next_valid = 1'b0;
    end
  end

  // One-hot selects, to keep an index encode and a mux off the path
  always_comb begin
    next_vc   = '0;
    next_cand = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (next_pick[v]) begin
        next_vc   = next_vc | VcWidth'(v);
        next_cand = next_cand | cand_i[v];
      end
    end
  end

  assign pick_urgent = next_pick & urgent;

  // Pick register
  logic      first_valid_q;
  logic      first_head_q;
  logic      first_tail_q;
  logic      first_allocated_q;
  logic      first_bank_q;
  logic      second_valid_q;
  logic      second_tail_q;
  logic      second_bank_q;
  in_grant_t grant_q;
  logic      moved_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      grant_q      <= '0;
    end else begin
      pick_valid_q <= next_valid;
      grant_q      <= grant_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_spec_q   <= 1'b0;
      pick_vc_q     <= '0;
      pick_port_q   <= '0;
      pick_out_vc_q <= '0;
      pick_rank_q   <= '0;
    end else if (next_valid) begin
      pick_spec_q   <= next_spec;
      pick_vc_q     <= next_vc;
      pick_port_q   <= next_cand.port;
      pick_out_vc_q <= next_cand.out_vc;
      pick_rank_q   <= (pick_urgent != '0) ? '1 : next_cand.rank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q     <= 1'b0;
      first_head_q      <= 1'b0;
      first_tail_q      <= 1'b0;
      first_allocated_q <= 1'b0;
      first_bank_q      <= 1'b0;
      second_valid_q    <= 1'b0;
      second_tail_q     <= 1'b0;
      second_bank_q     <= 1'b0;
    end else if (next_valid) begin
      first_valid_q     <= next_cand.valid;
      first_head_q      <= next_cand.head;
      first_tail_q      <= next_cand.tail;
      first_allocated_q <= next_cand.allocated;
      first_bank_q      <= next_cand.bank;
      second_valid_q    <= next_cand.second_valid;
      second_tail_q     <= next_cand.second_tail;
      second_bank_q     <= next_cand.second_bank;
    end
  end

  // Front of the picked VC in the next cycle. Its list moves only when the switch grants the
  // VC, and then the flit behind comes up. The candidate shows that flit only within the
  // packet, so a grant of the tail leaves nothing to send, and the flit behind a granted
  // head belongs to a packet that now owns its output VC.
  assign moved_on          = grant_q.valid && grant_q.vc == pick_vc_q;
  assign front_valid_o     = moved_on ? second_valid_q : first_valid_q;
  assign front_head_o      = !moved_on && first_head_q;
  assign front_tail_o      = moved_on ? second_tail_q : first_tail_q;
  assign front_allocated_o = moved_on || first_allocated_q;
  assign front_bank_o      = moved_on ? second_bank_q : first_bank_q;

  assign pick_valid_o      = pick_valid_q;
  assign pick_spec_o       = pick_spec_q;
  assign pick_vc_o         = pick_vc_q;
  assign pick_port_o       = pick_port_q;
  assign pick_out_vc_o     = pick_out_vc_q;
  assign pick_rank_o       = pick_rank_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_pick_onehot :
  assert property ($onehot0(next_pick) && next_valid == (next_pick != '0));
  a_next_has_credit :
  assert property (next_valid |-> ready[next_vc]);
  a_spec_only_head :
  assert property (next_valid && next_spec |-> next_cand.head && !next_cand.allocated);
  a_spec_matches_offer :
  assert property (next_valid && next_spec |-> offer_i.valid && offer_i.vc == next_vc);
  a_urgent_beats_rank :
  assert property (urgent_valid |-> next_valid && !next_spec && urgent[next_vc]);
  a_grant_was_picked :
  assert property (grant_i.valid |-> pick_valid_q && grant_i.vc == pick_vc_q);
`endif

endmodule
