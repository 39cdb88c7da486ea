// Head pick of one input port for switch allocation, registered for the output pick.
// Every cycle it chooses the head that may cross the switch in the next cycle: an urgent
// allocated head first, then an allocated head by rank and round robin, else the head
// that VC allocation is deciding on, as a speculative pick. We keep picking while the
// input still sends a packet, so the next head can follow its tail without a gap, and a
// second copy of the pick, used when the current pick is granted, sees the head behind it.
module cj_sa_input_pick #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cj_pkg::vc_cand_t  [           NumVcs-1:0] cand_i,
    input  cj_pkg::vc_cand_t  [           NumVcs-1:0] next_i,
    input  logic                                      avoid_valid_i,
    input  logic                                      avoid_bank_i,
    input  logic              [         NumPorts-1:0] path_open_i,
    input  cj_pkg::in_grant_t                         offer_i,
    input  logic                                      head_grant_i,
    output logic                                      pick_valid_o,
    output logic                                      pick_spec_o,
    output logic              [  cj_pkg::VcWidth-1:0] pick_vc_o,
    output logic              [cj_pkg::PortWidth-1:0] pick_port_o,
    output logic              [                  1:0] pick_length_o,
    output logic              [cj_pkg::RankWidth-1:0] pick_rank_o,
    output logic                                      pick_bank_o
);

  import cj_pkg::*;

  localparam int unsigned LengthWidth = 2;

  // An allocated head that waits 15 cycles becomes urgent. It then goes first in its
  // input and counts as the oldest rank in its row, which bounds the wait of a young
  // packet behind a stream of older ones.
  localparam int unsigned WaitWidth = 4;

  // Copy 0 sees every VC's candidate. Copy 1 is for the case that the current pick is granted
  // now, so for that VC it sees the head behind the granted one.
  localparam int unsigned NumCopies = 2;

  logic                                  pick_valid_q;
  logic                                  pick_spec_q;
  logic [    VcWidth-1:0]                pick_vc_q;
  logic [  PortWidth-1:0]                pick_port_q;
  logic [LengthWidth-1:0]                pick_length_q;
  logic [  RankWidth-1:0]                pick_rank_q;
  logic                                  pick_bank_q;

  logic [     NumVcs-1:0]                urgent;
  logic [     NumVcs-1:0]                current;
  logic [     NumVcs-1:0][WaitWidth-1:0] wait_q;

  assign current = pick_valid_q ? NumVcs'(1) << pick_vc_q : '0;

  // Wait counters of the candidates
  for (genvar v = 0; v < NumVcs; v++) begin : g_wait
    logic waiting;

    assign urgent[v] = &wait_q[v];
    assign waiting   = cand_i[v].valid && cand_i[v].allocated && !(head_grant_i && current[v]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[v] <= '0;
      end else if (waiting && !urgent[v]) begin
        wait_q[v] <= wait_q[v] + 1'b1;
      end else if (!waiting && wait_q[v] != '0) begin
        wait_q[v] <= '0;
      end
    end
  end

  // Arbitration order
  logic [NumVcs-1:0]             urgent_first_q;
  logic [NumVcs-1:0]             normal_first_q;
  logic [NumVcs-1:0][NumVcs-1:0] urgent_ahead;
  logic [NumVcs-1:0][NumVcs-1:0] normal_turn;

  for (genvar v = 0; v < NumVcs; v++) begin : g_order
    for (genvar w = 0; w < NumVcs; w++) begin : g_other
      if (w == v) begin : g_self
        assign urgent_ahead[v][w] = 1'b0;
        assign normal_turn[v][w]  = 1'b0;
      end else begin : g_pair
        assign urgent_ahead[v][w] = (urgent_first_q[w] && !urgent_first_q[v])
            || (urgent_first_q[w] == urgent_first_q[v] && w < v);
        assign normal_turn[v][w] = (normal_first_q[w] && !normal_first_q[v])
            || (normal_first_q[w] == normal_first_q[v] && w < v);
      end
    end
  end

  // Both copies of the pick
  logic     [NumCopies-1:0][NumVcs-1:0] copy_pick;
  logic     [NumCopies-1:0]             copy_spec;
  logic     [NumCopies-1:0]             copy_urgent;
  vc_cand_t [NumCopies-1:0]             copy_cand;
  logic     [NumCopies-1:0][NumVcs-1:0] copy_ready;

  for (genvar c = 0; c < NumCopies; c++) begin : g_copy
    vc_cand_t [NumVcs-1:0]                cand;
    logic     [NumVcs-1:0]                ready;
    logic     [NumVcs-1:0]                urgent_in;
    logic     [NumVcs-1:0]                normal_in;
    logic     [NumVcs-1:0]                spec_in;
    logic     [NumVcs-1:0][RankWidth-1:0] rank;
    logic     [NumVcs-1:0]                urgent_grant;
    logic     [NumVcs-1:0]                normal_grant;

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      logic [NumPorts-1:0] port_decoded;
      logic                target_ok;
      logic                fresh;

      // The head behind a granted one has not waited, so it is never urgent
      assign fresh = (c == 1) && current[v];
      assign cand[v] = fresh ? next_i[v] : cand_i[v];
      assign rank[v] = cand[v].rank;
      assign target_ok = 32'(cand[v].port) < NumPorts && 32'(cand[v].out_vc) < NumVcs;

      for (genvar o = 0; o < NumPorts; o++) begin : g_port
        assign port_decoded[o] = cand[v].port == PortWidth'(o);
      end

      // The path and bank are hints here, the output pick checks both again
      assign ready[v] = cand[v].valid && target_ok && (port_decoded & path_open_i) != '0
          && !(avoid_valid_i && avoid_bank_i == cand[v].bank);
      assign normal_in[v] = ready[v] && cand[v].allocated;
      assign urgent_in[v] = normal_in[v] && urgent[v] && !fresh;
      assign spec_in[v] = ready[v] && !cand[v].allocated && offer_i.valid
          && offer_i.vc == VcWidth'(v);
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_grant
      logic [NumVcs-1:0] normal_ahead;

      for (genvar w = 0; w < NumVcs; w++) begin : g_other
        assign normal_ahead[w] = (w != v) && (rank[w] > rank[v]
            || (rank[w] == rank[v] && normal_turn[v][w]));
      end

      assign urgent_grant[v] = urgent_in[v] && (urgent_in & urgent_ahead[v]) == '0;
      assign normal_grant[v] = normal_in[v] && (normal_in & normal_ahead) == '0;
    end

    logic [NumVcs-1:0] pick;
    logic              spec;
    logic              urgent_pick;

    always_comb begin
      spec        = 1'b0;
      urgent_pick = 1'b0;
      if (urgent_in != '0) begin
        pick        = urgent_grant;
        urgent_pick = 1'b1;
      end else if (normal_in != '0) begin
        pick = normal_grant;
      end else begin
        pick = spec_in;
        spec = spec_in != '0;
      end
    end

    // One-hot select of the picked candidate, ahead of the late copy select
    always_comb begin
      copy_cand[c] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (pick[v]) begin
          copy_cand[c] = copy_cand[c] | cand[v];
        end
      end
    end

    assign copy_pick[c]   = pick;
    assign copy_spec[c]   = spec;
    assign copy_urgent[c] = urgent_pick;
    assign copy_ready[c]  = ready;
  end

  // Choose the copy. The head grant settles late, so it only steers this last select.
  logic                   next_valid;
  logic                   next_spec;
  logic                   next_urgent;
  logic     [ NumVcs-1:0] next_pick;
  logic     [VcWidth-1:0] next_vc;
  /* verilator lint_off UNUSEDSIGNAL */  // the allocated flag and the out VC stay behind
  vc_cand_t               next_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  assign next_pick   = head_grant_i ? copy_pick[1] : copy_pick[0];
  assign next_spec   = head_grant_i ? copy_spec[1] : copy_spec[0];
  assign next_urgent = head_grant_i ? copy_urgent[1] : copy_urgent[0];
  assign next_valid  = next_pick != '0;

  assign next_cand   = head_grant_i ? copy_cand[1] : copy_cand[0];

  // One-hot select, to keep an index encode and a mux off the path
  always_comb begin
    next_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (next_pick[v]) begin
        next_vc = next_vc | VcWidth'(v);
      end
    end
  end

  // Round-robin turns. The urgent turn moves on only once its winner is granted, so that
  // VC keeps asking every cycle until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_first_q <= '1;
    end else if (head_grant_i && (urgent & current) != '0) begin
      urgent_first_q <= ~((current << 1) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_first_q <= '1;
    end else if (next_valid && !next_urgent && !next_spec) begin
      normal_first_q <= ~((next_pick << 1) - 1'b1);
    end
  end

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
      pick_length_q <= '0;
      pick_rank_q   <= '0;
      pick_bank_q   <= 1'b0;
    end else if (next_valid) begin
      pick_spec_q   <= next_spec;
      pick_vc_q     <= next_vc;
      pick_port_q   <= next_cand.port;
      pick_length_q <= next_cand.length;
      pick_rank_q   <= next_urgent ? '1 : next_cand.rank;
      pick_bank_q   <= next_cand.bank;
    end
  end

  assign pick_valid_o  = pick_valid_q;
  assign pick_spec_o   = pick_spec_q;
  assign pick_vc_o     = pick_vc_q;
  assign pick_port_o   = pick_port_q;
  assign pick_length_o = pick_length_q;
  assign pick_rank_o   = pick_rank_q;
  assign pick_bank_o   = pick_bank_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pick_onehot :
  assert property ($onehot0(next_pick));
  a_next_ready :
  assert property (next_valid |-> copy_ready[head_grant_i][next_vc]);
  a_spec_only_unallocated :
  assert property (next_valid && next_spec |-> !next_cand.allocated);
  a_spec_matches_offer :
  assert property (next_valid && next_spec |-> offer_i.valid && offer_i.vc == next_vc);
  a_nonspec_allocated :
  assert property (next_valid && !next_spec |-> next_cand.allocated);
  a_urgent_first :
  assert property (g_copy[1].urgent_in != '0 |-> next_valid && next_urgent);
  a_granted_vc_picks_next_head :
  assert property (head_grant_i && (next_pick & current) != '0 |-> next_cand == next_i[pick_vc_q]);
  a_grant_was_picked :
  assert property (head_grant_i |-> pick_valid_q);
`endif

endmodule
