// Link helpers of the group models and the terminal link checkers bound in the endpoints
package group_rule_pkg;
  import cj_pkg::*;

  localparam int RuleVcs = 6;

  // Flits or credits on the pins in the first cycles after link-up falls, before the port has registered it
  localparam int DownGrace = 3;

  // Packets seen by the terminal link checkers inside a node, which the node passes out
  int packets;

  function automatic int length_of(flit_t flit);
    head_t head;
    head = head_t'(flit.data);
    return int'(head.length);
  endfunction

  // A 3-flit packet would still be allowed on VC vc
  function automatic bit vc_ready(int used[RuleVcs], int vc, int depth, int cap[2]);
    return cj_link_pkg::packet_allows(used, RuleVcs, depth, cap, vc, MaxPacketFlits);
  endfunction

endpackage

// Both directions of an endpoint's terminal link. The endpoint's ejection buffer reserves 3 flits per VC
// and 16 per class, which the rule gives exactly with B = 50 and caps of 16.
module group_term_check (
    input logic                clk_i,
    input logic                rst_ni,
    input cj_pkg::router_cfg_t cfg_i,
    input cj_pkg::flit_t       tx_flit_i,
    input cj_pkg::credit_t     tx_credit_i,
    input cj_pkg::flit_t       rx_flit_i,
    input cj_pkg::credit_t     rx_credit_i
);
  import cj_pkg::*;

  logic [1:0][CountWidth-1:0] eject_caps;
  int unsigned inject_packets;
  int unsigned eject_packets;
  int unsigned inject_filled;
  int unsigned eject_filled;
  int unsigned counted;

  assign eject_caps = {CountWidth'(16), CountWidth'(16)};

  cj_link_check #(
      .Name("endpoint injection")
  ) u_inject (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (1'b1),
      .flit_i     (tx_flit_i),
      .credit_i   (tx_credit_i),
      .depth_i    (CountWidth'(DefaultCfg.shallow_depth)),
      .class_cap_i(cfg_i.class_cap_local),
      .packets_o  (inject_packets),
      .filled_o   (inject_filled)
  );

  cj_link_check #(
      .Name("endpoint ejection")
  ) u_eject (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (1'b1),
      .flit_i     (rx_flit_i),
      .credit_i   (rx_credit_i),
      .depth_i    (CountWidth'(DefaultCfg.eject_depth)),
      .class_cap_i(eject_caps),
      .packets_o  (eject_packets),
      .filled_o   (eject_filled)
  );

  // The counts restart at every reset
  always @(posedge clk_i) begin
    if (inject_packets + eject_packets >= counted) group_rule_pkg::packets += int'(inject_packets + eject_packets - counted);
    counted = inject_packets + eject_packets;
  end

endmodule

bind cj_endpoint group_term_check u_term_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .tx_flit_i  (tx_flit_o),
    .tx_credit_i(tx_credit_i),
    .rx_flit_i  (rx_flit_i),
    .rx_credit_i(rx_credit_o)
);
