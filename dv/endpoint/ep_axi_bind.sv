// AXI checkers on both port pairs of every endpoint
// The endpoint's reset is already synchronized, so we hold only the first edge after its release, where
// every AXI output still comes from registers at their reset values.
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
