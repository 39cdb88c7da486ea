// Age arbiter: non-speculative first, then highest rank, then round robin.
// The candidates are narrowed one key bit at a time from the speculation flag
// down to the rank LSB, keeping those with the bit set whenever any has it, so
// the survivors are exactly the requests with the largest key. A round-robin
// arbiter then breaks ties among the survivors.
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

  logic [N-1:0][KeyWidth-1:0] key;
  logic [N-1:0]               oldest;

  for (genvar i = 0; i < N; i++) begin : g_key
    assign key[i] = {nonspec_i[i], rank_i[i]};
  end

  // Narrow by key bit, MSB first
  always_comb begin
    logic [N-1:0] survivors;
    logic [N-1:0] with_bit;
    survivors = req_i;
    for (int b = KeyWidth - 1; b >= 0; b--) begin
      for (int i = 0; i < N; i++) begin
        with_bit[i] = survivors[i] & key[i][b];
      end
      if (|with_bit) begin
        survivors = with_bit;
      end
    end
    oldest = survivors;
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
