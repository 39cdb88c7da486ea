// Minimal and Valiant route lookup for the router a packet enters next (or for this
// router itself when here_i is set). The first stage finds that router from the
// output port and the circulant global wiring, and the second looks up its port
// toward the target group (the intermediate group until it is reached, then the
// destination group) in the owner and localport tables. The result follows valid_i
// by exactly two cycles.
module cj_route_compute #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input cj_pkg::router_cfg_t cfg_i,  // routing uses only the IDs and tables
    // verilator lint_on UNUSEDSIGNAL
    input logic valid_i,
    input logic here_i,
    input logic [cj_pkg::PortWidth-1:0] out_port_i,
    input cj_pkg::node_id_t dst_i,
    input cj_pkg::route_state_t route_i,
    output logic valid_o,
    output logic [cj_pkg::PortWidth-1:0] port_o,
    output cj_pkg::route_state_t route_o,
    output logic drop_o
);

  import cj_pkg::*;

  localparam int unsigned LinkIndexWidth = $clog2(MaxLinks);
  localparam logic [PortWidth-1:0] LoopPort = PortWidth'(Cfg.loop_port);

  // Stage 1: router reached through the port
  port_cfg_t                      hop_port;
  logic         [ GroupWidth-1:0] wrapped_group;
  logic         [   GroupWidth:0] group_sum;
  logic         [  LinkWidth-1:0] far_link;
  logic         [ GroupWidth-1:0] hop_group;
  logic         [RouterWidth-1:0] hop_router;
  logic                           dst_invalid;

  logic                           stage_valid_q;
  logic         [ GroupWidth-1:0] stage_group_q;
  logic         [RouterWidth-1:0] stage_router_q;
  node_id_t                       stage_dst_q;
  route_state_t                   stage_route_q;
  logic                           stage_drop_q;

  assign hop_port = cfg_i.port[out_port_i];
  assign group_sum = (GroupWidth + 1)'(cfg_i.group_id) + (GroupWidth + 1)'(hop_port.neighbour)
      + (GroupWidth + 1)'(1);
  assign wrapped_group = GroupWidth'(group_sum - cfg_i.num_groups);
  assign far_link = LinkWidth'(cfg_i.num_groups - (GroupWidth + 1)'(2)
      - (GroupWidth + 1)'(hop_port.neighbour));

  always_comb begin
    hop_group  = cfg_i.group_id;
    hop_router = cfg_i.router_id;
    if (!here_i && hop_port.role == RoleLocal) begin
      hop_router = hop_port.neighbour[RouterWidth-1:0];
    end else if (!here_i && hop_port.role == RoleGlobal) begin
      hop_group  = (group_sum >= cfg_i.num_groups) ? wrapped_group : group_sum[GroupWidth-1:0];
      hop_router = cfg_i.owner[far_link[LinkIndexWidth-1:0]].router;
    end
  end

  // Terminals 8 to 14 do not exist
  assign dst_invalid = ((GroupWidth + 1)'(dst_i.group) >= cfg_i.num_groups)
      || ((RouterWidth + 1)'(dst_i.router) >= cfg_i.num_routers)
      || (dst_i.term >= TermWidth'(NumClusterTerms) && dst_i.term != LoopTerm);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage_group_q  <= hop_group;
      stage_router_q <= hop_router;
      stage_dst_q    <= dst_i;
      stage_route_q  <= route_i;
      stage_drop_q   <= dst_invalid;
    end
  end

  // Stage 2: port at that router
  logic                                             reached_intermediate;
  logic                                             nonminimal;
  logic         [    GroupWidth-1:0]                target_group;
  logic signed  [    GroupWidth+1:0]                link_diff;
  logic         [LinkIndexWidth-1:0]                link_offset;
  owner_t                                           owner;
  logic         [    MaxRouters-1:0][PortWidth-1:0] local_row;
  logic         [     PortWidth-1:0]                port;
  route_state_t                                     route;

  assign reached_intermediate = stage_route_q.intermediate == stage_group_q;
  assign nonminimal = stage_route_q.nonminimal && !reached_intermediate;
  assign target_group = nonminimal ? stage_route_q.intermediate : stage_dst_q.group;

  // (target - group - 1) mod N by one compare and add, since both groups are below N
  assign link_diff = $signed(
      {2'b00, target_group}
  ) - $signed(
      {2'b00, stage_group_q}
  ) - $signed(
      (GroupWidth + 2)'(1)
  );
  assign link_offset = link_diff[GroupWidth+1] ? LinkIndexWidth'(link_diff + $signed(
      {1'b0, cfg_i.num_groups}
  )) : LinkIndexWidth'(link_diff);
  assign owner = cfg_i.owner[link_offset];
  assign local_row = cfg_i.localport[stage_router_q];

  always_comb begin
    route = stage_route_q;
    route.nonminimal = nonminimal;
    if (stage_dst_q.group == stage_group_q) begin
      if (stage_dst_q.router == stage_router_q) begin
        port = (stage_dst_q.term == LoopTerm) ? LoopPort : PortWidth'(stage_dst_q.term);
      end else begin
        port = local_row[stage_dst_q.router];
      end
    end else if (owner.router == stage_router_q) begin
      port = owner.port;
    end else begin
      port = local_row[owner.router];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      port_o  <= port;
      route_o <= route;
      drop_o  <= stage_drop_q;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_inputs_known :
  assert property (valid_i |-> !$isunknown({here_i, out_port_i, dst_i, route_i}));
  a_latency_two :
  assert property (valid_i |-> ##2 valid_o);
  a_outputs_known :
  assert property (valid_o |-> !$isunknown({port_o, route_o, drop_o}));
`endif

endmodule
