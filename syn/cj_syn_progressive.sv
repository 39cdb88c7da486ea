// Timing slice of cj_router: the congestion estimator and the input ports it re-evaluates for
module cj_syn_progressive #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned FirstPort = 8,
    parameter int unsigned Ports = 1,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input logic clk_i,
    input logic rst_ni,
    input cj_pkg::router_cfg_t cfg_i,
    input logic [NumPorts-1:0][NumVcs-1:0][cj_pkg::CountWidth-1:0] credit_used_i,
    input logic [NumPorts-1:0] sleep_req_i,
    input logic [NumPorts-1:0] sleep_ack_i,
    input cj_pkg::link_state_e [NumPorts-1:0] link_state_i,
    input logic [NumPorts-1:0] port_down_i,
    output cj_pkg::estimate_t estimate_o,
    input logic [Ports-1:0] link_up_i,
    input logic [cj_pkg::StampWidth-1:0] time_i,
    input cj_pkg::flit_t [Ports-1:0] rx_flit_i,
    output cj_pkg::credit_t [Ports-1:0] rx_credit_o,
    output cj_pkg::vc_cand_t [Ports-1:0][NumVcs-1:0] cand_o,
    output cj_pkg::vc_cand_t [Ports-1:0][NumVcs-1:0] next_o,
    output cj_pkg::vc_cand_t [Ports-1:0][NumVcs-1:0][1:0] va_cand_o,
    output logic [Ports-1:0][NumPorts-1:0] head_ports_o,
    input cj_pkg::in_grant_t [Ports-1:0] va_offer_i,
    input cj_pkg::in_grant_t [Ports-1:0] va_refuse_i,
    output cj_pkg::send_t [Ports-1:0] send_o,
    output logic [Ports-1:0] avoid_valid_o,
    output logic [Ports-1:0] avoid_bank_o,
    input cj_pkg::in_grant_t [Ports-1:0] va_grant_i,
    input cj_pkg::in_grant_t [Ports-1:0] sa_grant_i,
    output cj_pkg::flit_t [Ports-1:0] xbar_flit_o,
    output logic [Ports-1:0][NumPorts-1:0] rx_head_ports_o,
    output logic [Ports-1:0] drop_o,
    output logic [Ports-1:0] conflict_o,
    output logic [Ports-1:0] empty_o,
    output logic [Ports-1:0] progressive_o,
    output logic [Ports-1:0] active_o
);

  cj_pkg::ugal_table_t table_q;

  cj_ugal #(
      .Cfg(Cfg)
  ) u_ugal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .credit_used_i(credit_used_i),
      .sleep_req_i  (sleep_req_i),
      .sleep_ack_i  (sleep_ack_i),
      .link_state_i (link_state_i),
      .estimate_o   (estimate_o),
      .table_o      (table_q)
  );

  for (genvar p = 0; p < Ports; p++) begin : g_input
    cj_input_port #(
        .Cfg      (Cfg),
        .PortIndex(FirstPort + p)
    ) u_input_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_i),
        .link_up_i      (link_up_i[p]),
        .port_down_i    (port_down_i),
        .time_i         (time_i),
        .rx_flit_i      (rx_flit_i[p]),
        .rx_credit_o    (rx_credit_o[p]),
        .cand_o         (cand_o[p]),
        .next_o         (next_o[p]),
        .va_cand_o      (va_cand_o[p]),
        .head_ports_o   (head_ports_o[p]),
        .va_offer_i     (va_offer_i[p]),
        .va_refuse_i    (va_refuse_i[p]),
        .send_o         (send_o[p]),
        .avoid_valid_o  (avoid_valid_o[p]),
        .avoid_bank_o   (avoid_bank_o[p]),
        .va_grant_i     (va_grant_i[p]),
        .sa_grant_i     (sa_grant_i[p]),
        .xbar_flit_o    (xbar_flit_o[p]),
        .rx_head_ports_o(rx_head_ports_o[p]),
        .drop_o         (drop_o[p]),
        .conflict_o     (conflict_o[p]),
        .empty_o        (empty_o[p]),
        .reeval_i       (table_q),
        .progressive_o  (progressive_o[p]),
        .active_o       (active_o[p])
    );
  end

endmodule
