// Congestion estimator of the router. The credit counts of every output are summed per class,
// charged the sleep penalty while the port sleeps or wakes, and registered. A second register
// stage broadcasts the estimates to the endpoints and precomputes the progressive re-evaluation:
// the order of the global ports and, for every minimal port, which global ports would win the
// UGAL compare against it. Every decision sees the counts and handshake levels of two cycles
// before. A port whose link is not up reads as full and is never offered for a diversion.
// Registers load only when their inputs change.
module cj_ugal #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input cj_pkg::router_cfg_t cfg_i,  // IDs, roles of the global ports, threshold and penalty
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumPorts-1:0][NumVcs-1:0][cj_pkg::CountWidth-1:0] credit_used_i,
    input logic [NumPorts-1:0] sleep_req_i,
    input logic [NumPorts-1:0] sleep_ack_i,
    input cj_pkg::link_state_e [NumPorts-1:0] link_state_i,
    output cj_pkg::estimate_t estimate_o,
    output cj_pkg::ugal_table_t table_o
);

  import cj_pkg::*;

  localparam int unsigned NumGlobal = Cfg.deep_last - Cfg.deep_first + 1;
  localparam int unsigned SumWidth = CountWidth + 3;
  localparam logic [EstimateWidth-1:0] EstimateMax = '1;

  // Estimates
  logic [NumPorts-1:0][1:0][EstimateWidth-1:0] estimate_next;
  logic [NumPorts-1:0][1:0][EstimateWidth-1:0] estimate_q;
  logic [NumPorts-1:0]                         estimate_load;
  logic [NumPorts-1:0]                         estimate_loaded_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic [SumWidth-1:0] sum;
        sum = '0;
        for (int v = c * VcsPerClass; v < (c + 1) * VcsPerClass; v++) begin
          sum = sum + SumWidth'(credit_used_i[p][v]);
        end
        if (sleep_req_i[p] || sleep_ack_i[p]) begin
          sum = sum + SumWidth'(cfg_i.sleep_penalty);
        end
        if (sum > SumWidth'(EstimateMax) || link_state_i[p] != LinkUp) begin
          estimate_next[p][c] = EstimateMax;
        end else begin
          estimate_next[p][c] = EstimateWidth'(sum);
        end
      end
      estimate_load[p] = estimate_next[p] != estimate_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q        <= '0;
      estimate_loaded_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (estimate_load[p]) begin
          estimate_q[p] <= estimate_next[p];
        end
      end
      if (estimate_loaded_q != '0 || estimate_load != '0) begin
        estimate_loaded_q <= estimate_load;
      end
    end
  end

  // Link state of the global ports, registered with the estimates so that the table sees both
  // from the same cycle
  logic [NumGlobal-1:0] global_up;
  logic [NumGlobal-1:0] global_up_q;

  for (genvar g = 0; g < NumGlobal; g++) begin : g_global_up
    assign global_up[g] = link_state_i[Cfg.deep_first+g] == LinkUp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_up_q <= '0;
    end else if (global_up != global_up_q) begin
      global_up_q <= global_up;
    end
  end

  // Broadcast to the endpoints
  logic [NumPorts-1:0][1:0][EstimateWidth-1:0] broadcast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (estimate_loaded_q[p]) begin
          broadcast_q[p] <= estimate_q[p];
        end
      end
    end
  end

  always_comb begin
    estimate_o = '0;
    estimate_o[NumPorts-1:0] = broadcast_q;
  end

  // Configuration the table depends on
  typedef struct packed {
    logic [7:0]                     threshold;
    logic [GroupWidth-1:0]          group_id;
    logic [GroupWidth:0]            num_groups;
    port_cfg_t [MaxGlobalPorts-1:0] global_cfg;
    logic [MaxGlobalPorts-1:0]      global_up;
  } table_cfg_t;

  table_cfg_t table_cfg;
  table_cfg_t table_cfg_q;
  logic       table_primed_q;
  logic       table_load;

  always_comb begin
    table_cfg            = '0;
    table_cfg.threshold  = cfg_i.ugal_threshold;
    table_cfg.group_id   = cfg_i.group_id;
    table_cfg.num_groups = cfg_i.num_groups;
    for (int g = 0; g < NumGlobal; g++) begin
      table_cfg.global_cfg[g] = cfg_i.port[Cfg.deep_first+g];
      table_cfg.global_up[g]  = global_up_q[g];
    end
  end

  assign table_load = !table_primed_q || estimate_loaded_q != '0 || table_cfg != table_cfg_q;

  // Re-evaluation table
  ugal_table_t table_next;
  ugal_table_t table_q;

  logic [1:0][NumPorts-1:0][CostWidth-1:0] minimal;
  logic [1:0][NumGlobal-1:0][CostWidth-1:0] detour;

  // The compares are made here, a cycle ahead, so the receive stage only selects a result
  always_comb begin
    table_next = '0;
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        minimal[c][p] = minimal_cost(estimate_q[p][c]);
      end
      for (int a = 0; a < NumGlobal; a++) begin
        detour[c][a] = detour_cost(estimate_q[Cfg.deep_first+a][c], table_cfg.threshold);
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int a = 0; a < NumGlobal; a++) begin
          table_next.detour_wins[c][p][a] = minimal[c][p] > detour[c][a];
        end
      end
    end
    for (int a = 0; a < NumGlobal; a++) begin
      logic [GroupWidth:0] group_sum;
      group_sum = (GroupWidth + 1)'(table_cfg.group_id)
          + (GroupWidth + 1)'(table_cfg.global_cfg[a].neighbour) + (GroupWidth + 1)'(1);
      table_next.global_port[a] = table_cfg.global_cfg[a].role == RoleGlobal
          && table_cfg.global_up[a];
      table_next.far_group[a] = (group_sum >= table_cfg.num_groups)
          ? GroupWidth'(group_sum - table_cfg.num_groups) : GroupWidth'(group_sum);
      for (int c = 0; c < 2; c++) begin
        // A strict order: smaller estimate first, lower port on a tie
        for (int b = 0; b < NumGlobal; b++) begin
          table_next.ahead[c][a][b] =
              (estimate_q[Cfg.deep_first+a][c] < estimate_q[Cfg.deep_first+b][c])
              || (estimate_q[Cfg.deep_first+a][c] == estimate_q[Cfg.deep_first+b][c] && a <= b);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_primed_q <= 1'b0;
      table_cfg_q    <= '0;
      table_q        <= '0;
    end else if (table_load) begin
      table_primed_q <= 1'b1;
      table_cfg_q    <= table_cfg;
      table_q        <= table_next;
    end
  end

  assign table_o = table_q;

  if (NumGlobal > MaxGlobalPorts || Cfg.deep_last >= NumPorts || NumPorts > 32) begin : g_bad_size
    $error("cj_ugal: at most %0d global ports below port 32", MaxGlobalPorts);
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_inputs_known :
  assert property (!$isunknown({credit_used_i, sleep_req_i, sleep_ack_i, link_state_i}));
  a_broadcast_follows :
  assert property (estimate_loaded_q == '0 |-> broadcast_q == estimate_q);
  a_table_follows :
  assert property (!table_load |-> table_q == table_next);
  for (genvar a = 0; a < NumGlobal; a++) begin : g_check_global
    a_down_never_offered :
    assert property (table_q.global_port[a] |-> table_cfg_q.global_up[a]);
  end
`endif

endmodule
