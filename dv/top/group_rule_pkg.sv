// Cut-through credit rule of a receiving buffer, shared by the link models and the terminal link checker
package group_rule_pkg;
  import cj_pkg::*;

  localparam int RuleVcs = 6;
  localparam int Reserved = MaxPacketFlits;

  // Flits or credits on the pins in the first cycles after link-up falls, before the port has registered it
  localparam int DownGrace = 3;

  // Packets seen by the terminal link checkers inside a node, which the node passes out
  int packets;

  // Head of an L-flit packet on VC vc, with used[] as it stands before the head draws its credits
  function automatic bit packet_allows(int used[RuleVcs], int length, int vc, int depth, int cap[2]);
    int pool, class_pool;
    pool = 0;
    class_pool = 0;
    for (int v = 0; v < RuleVcs; v++) begin
      int count;
      count = used[v] + ((v == vc) ? length : 0);
      if (count > Reserved) begin
        pool += count - Reserved;
        if (v / 3 == vc / 3) class_pool += count - Reserved;
      end
    end
    return pool <= depth - Reserved * RuleVcs && class_pool <= cap[vc/3];
  endfunction

  function automatic int length_of(flit_t flit);
    head_t head;
    head = head_t'(flit.data);
    return int'(head.length);
  endfunction

  // A 3-flit packet would still be allowed on VC vc
  function automatic bit vc_ready(int used[RuleVcs], int vc, int depth, int cap[2]);
    return packet_allows(used, Reserved, vc, depth, cap);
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
