// Progressive re-evaluation of one head against this router's global ports. The eligible port with
// the smallest estimate is taken from the order in the re-evaluation table, and the head is
// diverted to it when the minimal port's cost exceeds the detour cost. Everything but the final
// compare is precomputed in cj_ugal, so this fits the receive-register cycle.
module cj_progressive #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input cj_pkg::ugal_table_t table_i,  // entries of ports beyond this build are zero
    // verilator lint_on UNUSEDSIGNAL
    input logic [cj_pkg::GroupWidth-1:0] src_group_i,
    input logic [cj_pkg::GroupWidth-1:0] dst_group_i,
    input logic msg_class_i,
    input logic [cj_pkg::PortWidth-1:0] minimal_port_i,
    output logic divert_o,
    output logic [cj_pkg::PortWidth-1:0] port_o,
    output logic [cj_pkg::GroupWidth-1:0] far_group_o
);

  import cj_pkg::*;

  localparam int unsigned NumGlobal = Cfg.deep_last - Cfg.deep_first + 1;

  logic [NumGlobal-1:0] eligible;
  logic [NumGlobal-1:0] chosen;
  logic [CostWidth-1:0] detour;
  logic [CostWidth-1:0] minimal;

  // Candidate pick
  always_comb begin
    for (int a = 0; a < NumGlobal; a++) begin
      eligible[a] = table_i.global_port[a] && table_i.far_group[a] != src_group_i
          && table_i.far_group[a] != dst_group_i;
    end
    for (int a = 0; a < NumGlobal; a++) begin
      chosen[a] = eligible[a];
      for (int b = 0; b < NumGlobal; b++) begin
        if (b != a && eligible[b] && !table_i.ahead[msg_class_i][a][b]) begin
          chosen[a] = 1'b0;
        end
      end
    end
  end

  // One-hot select of the candidate
  always_comb begin
    detour      = '0;
    port_o      = '0;
    far_group_o = '0;
    for (int a = 0; a < NumGlobal; a++) begin
      if (chosen[a]) begin
        detour      = detour | table_i.detour_cost[msg_class_i][a];
        port_o      = port_o | PortWidth'(Cfg.deep_first + a);
        far_group_o = far_group_o | table_i.far_group[a];
      end
    end
  end

  assign minimal  = table_i.minimal_cost[msg_class_i][minimal_port_i];
  assign divert_o = (chosen != '0) && (minimal > detour);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_candidate :
  assert property ($onehot0(chosen));
  a_candidate_when_eligible :
  assert property ((eligible != '0) == (chosen != '0));
`endif

endmodule
