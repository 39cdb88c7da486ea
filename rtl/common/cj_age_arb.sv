// Age arbiter: non-speculative first, then highest rank, then round robin.
// The survivors are exactly the requests with the largest key {nonspec, rank}. We
// find them in parallel: each request's key is decoded to one-hot, the highest key
// present is picked, and a round-robin arbiter breaks ties among its requests.
module cj_age_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned RankWidth = cj_pkg::RankWidth,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [         N-1:0]                req_i,
    input  logic [         N-1:0]                nonspec_i,
    input  logic [         N-1:0][RankWidth-1:0] rank_i,
    input  logic                                 advance_i,
    output logic [         N-1:0]                grant_o,
    output logic [IndexWidth-1:0]                grant_index_o,
    output logic                                 valid_o
);

  localparam int unsigned KeyWidth = RankWidth + 1;
  localparam int unsigned Keys = 1 << KeyWidth;

  logic [   N-1:0][KeyWidth-1:0] key;
  logic [   N-1:0][    Keys-1:0] key_hot;
  logic [Keys-1:0]               present;
  logic [Keys-1:0]               top;
  logic [   N-1:0]               oldest;

  for (genvar i = 0; i < N; i++) begin : g_key
    assign key[i] = {nonspec_i[i], rank_i[i]};
    assign key_hot[i] = req_i[i] ? Keys'(1) << key[i] : '0;
  end

  // A serial narrowing, one key bit at a time, chained five wide reductions on the
  // allocators' critical path, so the largest key is taken from one-hot codes instead
  always_comb begin
    present = '0;
    for (int i = 0; i < N; i++) begin
      present = present | key_hot[i];
    end
    for (int k = 0; k < Keys; k++) begin
      top[k] = present[k] && (k == Keys - 1 || (present >> (k + 1)) == '0);
    end
    for (int i = 0; i < N; i++) begin
      oldest[i] = (key_hot[i] & top) != '0;
    end
  end

  cj_rr_arb #(
      .N(N)
  ) u_tie_break (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (oldest),
      .advance_i    (advance_i),
      .grant_o      (grant_o),
      .grant_index_o(grant_index_o),
      .valid_o      (valid_o)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_grant_onehot :
  assert property ($onehot0(grant_o));
  a_grant_implies_req :
  assert property ((grant_o & ~req_i) == '0);
  a_valid_iff_req :
  assert property (valid_o == (req_i != '0));
  a_nonspec_first :
  assert property ((req_i & nonspec_i) != '0 |-> (grant_o & nonspec_i) != '0);

  for (genvar i = 0; i < N; i++) begin : g_assert_key
    a_no_larger_key :
    assert property (valid_o && req_i[i] |-> key[i] <= key[grant_index_o]);
  end
`endif

endmodule
