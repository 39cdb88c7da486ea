// Source route decision of one endpoint for its two injection classes. Every head gets its minimal
// port at the source router and, when its class's mode allows a detour, the port toward an
// intermediate group drawn from the endpoint's own LFSR. Two cycles later, as the route lookups
// finish, the congestion estimates of the two ports decide between them by the UGAL-L inequality.
module cj_ep_route #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned TermIndex = 0,
    localparam int unsigned NumClasses = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input cj_pkg::router_cfg_t cfg_i,
    input cj_pkg::estimate_t estimate_i,
    input logic [NumClasses-1:0] valid_i,
    input cj_pkg::node_id_t [NumClasses-1:0] dst_i,
    output logic [NumClasses-1:0] valid_o,
    output logic [NumClasses-1:0][cj_pkg::PortWidth-1:0] port_o,
    output cj_pkg::route_state_t [NumClasses-1:0] route_o,
    output logic [NumClasses-1:0] drop_o
);

  import cj_pkg::*;

  localparam int unsigned DrawWidth = 16;
  localparam int unsigned LfsrWidth = NumClasses * DrawWidth;
  localparam logic [LfsrWidth-1:0] LfsrTaps = 32'h8020_0003;
  localparam logic [LfsrWidth-1:0] LfsrSeed = 32'h5A3C_96E1 ^ (32'(TermIndex) << 20);

  // LFSR, a whole word of fresh bits for every drawing cycle
  logic [NumClasses-1:0] draw;
  logic [ LfsrWidth-1:0] lfsr_q;
  logic [ LfsrWidth-1:0] lfsr_next;

  always_comb begin
    lfsr_next = lfsr_q;
    for (int i = 0; i < LfsrWidth; i++) begin
      lfsr_next = lfsr_next[0] ? (lfsr_next >> 1) ^ LfsrTaps : lfsr_next >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeed;
    end else if (draw != '0) begin
      lfsr_q <= lfsr_next;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    localparam int unsigned ProductWidth = DrawWidth + GroupWidth;

    logic                            detour;
    logic         [   DrawWidth-1:0] sample;
    /* verilator lint_off UNUSEDSIGNAL */  // the low half is the fraction below the pick
    logic         [ProductWidth-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         [  GroupWidth-1:0] low_group;
    logic         [  GroupWidth-1:0] high_group;
    logic         [  GroupWidth-1:0] pick;
    logic         [  GroupWidth-1:0] skip_low;
    logic         [  GroupWidth-1:0] intermediate;
    route_state_t                    detour_route;

    // Intermediate group, never the source or the destination group
    assign detour = cfg_i.mode[c] != ModeMinimal && dst_i[c].group != cfg_i.group_id
        && cfg_i.num_groups >= (GroupWidth + 1)'(3);
    assign draw[c] = valid_i[c] && detour;

    // The node ID decorrelates endpoints of different nodes, whose LFSRs start alike
    assign sample = lfsr_q[c*DrawWidth+:DrawWidth]
        ^ {cfg_i.group_id, cfg_i.router_id, TermWidth'(TermIndex)};
    assign product = ProductWidth'(sample) * ProductWidth'(cfg_i.num_groups - (GroupWidth + 1)'(2));
    assign pick = product[DrawWidth+:GroupWidth];
    assign low_group = (dst_i[c].group < cfg_i.group_id) ? dst_i[c].group : cfg_i.group_id;
    assign high_group = (dst_i[c].group < cfg_i.group_id) ? cfg_i.group_id : dst_i[c].group;
    assign skip_low = pick + GroupWidth'(pick >= low_group);
    assign intermediate = skip_low + GroupWidth'(skip_low >= high_group);

    always_comb begin
      detour_route              = '0;
      detour_route.nonminimal   = 1'b1;
      detour_route.intermediate = intermediate;
    end

    // Ports at the source router
    logic                         minimal_valid;
    logic         [PortWidth-1:0] minimal_port;
    route_state_t                 minimal_route;
    logic                         minimal_drop;
    logic                         detour_valid;
    logic         [PortWidth-1:0] detour_port;
    route_state_t                 detour_state;
    logic                         detour_drop;

    cj_route_compute #(
        .Cfg(Cfg)
    ) u_minimal (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cfg_i     (cfg_i),
        .valid_i   (valid_i[c]),
        .here_i    (1'b1),
        .out_port_i('0),
        .dst_i     (dst_i[c]),
        .route_i   ('0),
        .valid_o   (minimal_valid),
        .port_o    (minimal_port),
        .route_o   (minimal_route),
        .drop_o    (minimal_drop)
    );

    cj_route_compute #(
        .Cfg(Cfg)
    ) u_detour (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cfg_i     (cfg_i),
        .valid_i   (draw[c]),
        .here_i    (1'b1),
        .out_port_i('0),
        .dst_i     (dst_i[c]),
        .route_i   (detour_route),
        .valid_o   (detour_valid),
        .port_o    (detour_port),
        .route_o   (detour_state),
        .drop_o    (detour_drop)
    );

    // The mode travels with the head, so a MODE write never splits one decision
    mode_e       mode_q   [2];
    logic  [1:0] detour_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        detour_q <= '0;
      end else if (valid_i[c] || detour_q != '0) begin
        detour_q <= {detour_q[0], draw[c]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (draw[c]) begin
        mode_q[0] <= cfg_i.mode[c];
      end
      if (detour_q[0]) begin
        mode_q[1] <= mode_q[0];
      end
    end

    // UGAL-L decision
    logic [EstimateWidth-1:0] minimal_estimate;
    logic [EstimateWidth-1:0] detour_estimate;
    logic                     take_detour;
    logic                     mark;

    assign minimal_estimate = estimate_i[minimal_port][c];
    assign detour_estimate = estimate_i[detour_port][c];
    assign take_detour = detour_q[1] && (mode_q[1] == ModeValiant || minimal_cost(
        minimal_estimate
    ) > detour_cost(
        detour_estimate, cfg_i.ugal_threshold
    ));
    assign mark = detour_q[1] && mode_q[1] == ModeProgressive && !take_detour;

    assign valid_o[c] = minimal_valid;
    assign port_o[c] = take_detour ? detour_port : minimal_port;
    assign drop_o[c] = minimal_drop;

    always_comb begin
      route_o[c]             = take_detour ? detour_state : minimal_route;
      route_o[c].progressive = mark;
    end

`ifndef SYNTHESIS
    a_lookups_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) detour_valid |-> minimal_valid);
    a_detour_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) detour_q[1] == detour_valid);
    a_intermediate_eligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        draw[c] |-> intermediate != cfg_i.group_id && intermediate != dst_i[c].group
        && (GroupWidth + 1)'(intermediate) < cfg_i.num_groups);
    a_same_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        detour_valid |-> detour_drop == minimal_drop);
`endif
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_lfsr_alive :
  assert property (lfsr_q != '0);
`endif

endmodule
