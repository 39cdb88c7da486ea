// AXI checkers on the initiator and memory ports of every node
module group_axi_check #(
    parameter int unsigned NumTerms = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input cj_pkg::axi_req_t  cl_req_i  [NumTerms],
    input cj_pkg::axi_resp_t cl_resp_o [NumTerms],
    input cj_pkg::axi_req_t  mem_req_o [NumTerms],
    input cj_pkg::axi_resp_t mem_resp_i[NumTerms]
);

  // The raw reset is synchronized inside the node, so the first two edges after release take nothing
  for (genvar k = 0; k < NumTerms; k++) begin : g_cluster
    cj_axi_check #(
        .BlockManager(1'b0),
        .HeldEdges   (2)
    ) u_initiator (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (cl_req_i[k]),
        .resp_i(cl_resp_o[k])
    );

    cj_axi_check #(
        .BlockManager(1'b1),
        .HeldEdges   (2)
    ) u_memory (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (mem_req_o[k]),
        .resp_i(mem_resp_i[k])
    );
  end

endmodule

bind cj_dfr group_axi_check #(
    .NumTerms(NumTerms)
) u_axi_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cl_req_i  (cl_req_i),
    .cl_resp_o (cl_resp_o),
    .mem_req_o (mem_req_o),
    .mem_resp_i(mem_resp_i)
);
