// cj_dfr at the eight-port test size with packed ports, synthesized for the gate-level test
module netlist_node
  import cj_pkg::*;
#(
    localparam cfg_t Cfg = cj_test_cfg_pkg::EightPortCfg,
    localparam int unsigned NumTerms = Cfg.num_terminals,
    localparam int unsigned FirstLink = Cfg.num_terminals,
    localparam int unsigned LastLink = Cfg.loop_port - 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  apb_req_t                       apb_req_i,
    output apb_resp_t                      apb_resp_o,
    output logic                           irq_o,
    input  axi_req_t  [      NumTerms-1:0] cl_req_i,
    output axi_resp_t [      NumTerms-1:0] cl_resp_o,
    output axi_req_t  [      NumTerms-1:0] mem_req_o,
    input  axi_resp_t [      NumTerms-1:0] mem_resp_i,
    input  flit_t     [LastLink:FirstLink] link_rx_flit_i,
    output credit_t   [LastLink:FirstLink] link_rx_credit_o,
    output flit_t     [LastLink:FirstLink] link_tx_flit_o,
    input  credit_t   [LastLink:FirstLink] link_tx_credit_i,
    output logic      [LastLink:FirstLink] link_sleep_req_o,
    input  logic      [LastLink:FirstLink] link_sleep_ack_i,
    input  logic      [LastLink:FirstLink] link_up_i,
    output logic      [LastLink:FirstLink] link_ready_o
);

  axi_req_t  cl_req  [NumTerms];
  axi_resp_t cl_resp [NumTerms];
  axi_req_t  mem_req [NumTerms];
  axi_resp_t mem_resp[NumTerms];

  for (genvar k = 0; k < NumTerms; k++) begin : g_cluster
    assign cl_req[k]    = cl_req_i[k];
    assign cl_resp_o[k] = cl_resp[k];
    assign mem_req_o[k] = mem_req[k];
    assign mem_resp[k]  = mem_resp_i[k];
  end

  cj_dfr #(
      .Cfg(Cfg)
  ) u_dfr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_resp_o      (apb_resp_o),
      .irq_o           (irq_o),
      .cl_req_i        (cl_req),
      .cl_resp_o       (cl_resp),
      .mem_req_o       (mem_req),
      .mem_resp_i      (mem_resp),
      .link_rx_flit_i  (link_rx_flit_i),
      .link_rx_credit_o(link_rx_credit_o),
      .link_tx_flit_o  (link_tx_flit_o),
      .link_tx_credit_i(link_tx_credit_i),
      .link_sleep_req_o(link_sleep_req_o),
      .link_sleep_ack_i(link_sleep_ack_i),
      .link_up_i       (link_up_i),
      .link_ready_o    (link_ready_o)
  );

endmodule
