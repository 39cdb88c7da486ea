// Switch allocation input pick of one input port, registered for the output pick.
// Each cycle it offers one VC: an urgent VC first, then a VC that holds its output
// VC by rank and round robin, then the head that VC allocation offers, as a
// speculative request. The VC in flight may be offered again, because the output
// pick reads whatever flit is at the front of that VC by then.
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
    output logic              [cj_pkg::RankWidth-1:0]             pick_rank_o
);

  import cj_pkg::*;

  localparam int unsigned PortIndexWidth = $clog2(NumPorts);
  localparam int unsigned VcIndexWidth = $clog2(NumVcs);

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

  // Urgent VCs
  /* verilator lint_off UNUSEDSIGNAL */  // the index form of the grant is used
  logic [      NumVcs-1:0] urgent_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VcIndexWidth-1:0] urgent_index;
  logic                    urgent_valid;
  logic                    urgent_done;

  // Rotate only once the urgent winner is granted, so it keeps requesting
  // every cycle until then.
  assign urgent_done = grant_i.valid && grant_i.vc == VcWidth'(urgent_index);

  cj_rr_arb #(
      .N(NumVcs)
  ) u_urgent (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (urgent_req),
      .advance_i    (urgent_done),
      .grant_o      (urgent_grant),
      .grant_index_o(urgent_index),
      .valid_o      (urgent_valid)
  );

  // Allocated VCs
  /* verilator lint_off UNUSEDSIGNAL */  // the index form of the grant is used
  logic [      NumVcs-1:0] normal_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VcIndexWidth-1:0] normal_index;
  logic                    normal_valid;

  cj_age_arb #(
      .N(NumVcs)
  ) u_normal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (nonspec_req),
      .nonspec_i    ('1),
      .rank_i       (rank),
      .advance_i    (!urgent_valid),
      .grant_o      (normal_grant),
      .grant_index_o(normal_index),
      .valid_o      (normal_valid)
  );

  // Choose the pick
  logic                   spec_ok;
  logic                   next_valid;
  logic                   next_spec;
  logic     [VcWidth-1:0] next_vc;
  /* verilator lint_off UNUSEDSIGNAL */  // only the packet fields are registered
  vc_cand_t               next_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  assign spec_ok = offer_i.valid && ready[offer_i.vc];

  always_comb begin
    next_valid = 1'b1;
    next_spec  = 1'b0;
    next_vc    = '0;
    if (urgent_valid) begin
      next_vc = VcWidth'(urgent_index);
    end else if (normal_valid) begin
      next_vc = VcWidth'(normal_index);
    end else if (spec_ok) begin
      next_vc   = offer_i.vc;
      next_spec = 1'b1;
    end else begin
      next_valid = 1'b0;
    end
  end

  assign next_cand = cand_i[next_vc];

  // Pick register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= next_valid;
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
      pick_rank_q   <= urgent[next_vc] ? '1 : next_cand.rank;
    end
  end

  assign pick_valid_o  = pick_valid_q;
  assign pick_spec_o   = pick_spec_q;
  assign pick_vc_o     = pick_vc_q;
  assign pick_port_o   = pick_port_q;
  assign pick_out_vc_o = pick_out_vc_q;
  assign pick_rank_o   = pick_rank_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_spec_only_head :
  assert property (next_valid && next_spec |-> next_cand.head && !next_cand.allocated);
  a_spec_matches_offer :
  assert property (next_valid && next_spec |-> offer_i.valid && offer_i.vc == next_vc);
  a_urgent_beats_rank :
  assert property (urgent_valid |-> next_valid && !next_spec && urgent[next_vc]);
  a_grant_was_picked :
  assert property (grant_i.valid |-> pick_valid_q && grant_i.vc == pick_vc_q);
`endif

endmodule
