// Cut-through credit rule of a receiving buffer, shared by the link models and the terminal link checker
package group_rule_pkg;
  import cj_pkg::*;

  localparam int RuleVcs = 6;
  localparam int Reserved = MaxPacketFlits;

  // Flits or credits on the pins in the first cycles after link-up falls, before the port has registered it
  localparam int DownGrace = 3;

  // Bound checkers inside a node count their findings here and the node passes the totals out
  int errors;
  int heads;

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

  function automatic void report(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s", message);
  endfunction
endpackage

// One direction of a link as seen at a pin pair: whole packets and the credit rule
module group_link_rule #(
    parameter string Name = "link"
) (
    input logic            clk_i,
    input logic            rst_ni,
    input int              depth_i,
    input int              cap_i  [2],
    input cj_pkg::flit_t   flit_i,
    input cj_pkg::credit_t credit_i
);
  import cj_pkg::*;
  import group_rule_pkg::*;

  int used[RuleVcs];
  int open_vc;
  int left;
  bit poisoned;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (used[v]) used[v] = 0;
      open_vc = -1;
      left = 0;
      poisoned = 0;
    end else begin
      if (credit_i.valid) begin
        if (int'(credit_i.vc) >= RuleVcs || used[credit_i.vc] == 0)
          report($sformatf("%m (%s): credit on VC %0d with nothing outstanding", Name, credit_i.vc));
        else used[credit_i.vc]--;
      end
      if (flit_i.valid) begin
        int vc;
        vc = int'(flit_i.vc);
        if (vc >= RuleVcs) report($sformatf("%m (%s): flit on VC %0d", Name, vc));
        else if (flit_i.head) begin
          head_t head;
          head = head_t'(flit_i.data);
          heads++;
          if (open_vc >= 0)
            report($sformatf("%m (%s): head on VC %0d while a packet on VC %0d has %0d flits to go", Name, vc,
                             open_vc, left));
          if (head.length == 0 || flit_i.poison)
            report($sformatf("%m (%s): head of length %0d, poison %0b", Name, head.length, flit_i.poison));
          else if (!packet_allows(used, int'(head.length), vc, depth_i, cap_i))
            report($sformatf("%m (%s): %0d-flit packet on VC %0d beyond the buffer (used %p, B %0d, caps %p)",
                             Name, head.length, vc, used, depth_i, cap_i));
          used[vc] += int'(head.length);
          open_vc = vc;
          left = int'(head.length) - 1;
          poisoned = 0;
        end else if (open_vc < 0) report($sformatf("%m (%s): body flit on VC %0d outside a packet", Name, vc));
        else if (vc != open_vc)
          report($sformatf("%m (%s): flit on VC %0d inside a packet on VC %0d", Name, vc, open_vc));
        else begin
          left--;
          if (poisoned && !flit_i.poison) report($sformatf("%m (%s): clean flit after a filler flit", Name));
          if (flit_i.poison && flit_i.data != '0) report($sformatf("%m (%s): filler flit with data", Name));
          poisoned |= flit_i.poison;
        end
        if (flit_i.tail != (left == 0))
          report($sformatf("%m (%s): tail %0b with %0d flits to go on VC %0d", Name, flit_i.tail, left, vc));
        if (left <= 0) open_vc = -1;
      end
    end
  end

endmodule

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
  int inject_caps[2];
  int eject_caps[2];

  assign inject_caps[0] = int'(cfg_i.class_cap_local[0]);
  assign inject_caps[1] = int'(cfg_i.class_cap_local[1]);
  assign eject_caps[0]  = 16;
  assign eject_caps[1]  = 16;

  group_link_rule #(
      .Name("injection")
  ) u_inject (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .depth_i (int'(cj_pkg::DefaultCfg.shallow_depth)),
      .cap_i   (inject_caps),
      .flit_i  (tx_flit_i),
      .credit_i(tx_credit_i)
  );

  group_link_rule #(
      .Name("ejection")
  ) u_eject (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .depth_i (int'(cj_pkg::DefaultCfg.eject_depth)),
      .cap_i   (eject_caps),
      .flit_i  (rx_flit_i),
      .credit_i(rx_credit_i)
  );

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
