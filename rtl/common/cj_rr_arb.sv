// Round-robin arbiter with a combinational one-hot grant
module cj_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] req_i,
    input  logic                  advance_i,
    output logic [         N-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  valid_o
);

  // Bits at and above the current priority position are set
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req   = req_i & mask_q;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req_i & (~req_i + 1'b1);
  assign grant_o      = (|masked_req) ? masked_grant : plain_grant;
  assign valid_o      = |req_i;

  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_index_o = grant_index_o | IndexWidth'(i);
      end
    end
  end

  // Rotate past the winner. A winner in the top position clears the mask, which
  // behaves like all ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_grant_onehot :
  assert property ($onehot0(grant_o));
  a_grant_implies_req :
  assert property ((grant_o & ~req_i) == '0);
  a_valid_iff_grant :
  assert property (valid_o == (grant_o != '0));
  a_index_matches :
  assert property (valid_o |-> grant_o[grant_index_o]);
`endif

endmodule
