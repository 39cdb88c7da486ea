// AXI checkers on both port pairs of every endpoint
// The endpoint sees the synchronized reset, so only its first edge after release is ruled out. Every AXI
// output still comes from registers that hold their reset values at that edge.
bind cj_endpoint cj_axi_check #(
    .BlockManager(1'b0),
    .HeldEdges   (1)
) u_axi_initiator (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (slv_req_i),
    .resp_i(slv_resp_o)
);

bind cj_endpoint cj_axi_check #(
    .BlockManager(1'b1),
    .HeldEdges   (1)
) u_axi_memory (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (mst_req_o),
    .resp_i(mst_resp_i)
);
