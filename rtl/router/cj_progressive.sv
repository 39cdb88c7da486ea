// Progressive re-evaluation of one head against this router's global ports. The eligible port with
// the smallest estimate is taken from the order in the re-evaluation table, and the head is
// diverted to it when the table says that port wins the UGAL compare against the minimal port.
// cj_ugal makes every compare a cycle ahead, so only selection is left for the receive cycle.
module cj_progressive #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumGlobal = Cfg.deep_last - Cfg.deep_first + 1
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
    output logic [NumGlobal-1:0] choice_o,
    output logic [cj_pkg::PortWidth-1:0] port_o,
    output logic [cj_pkg::GroupWidth-1:0] far_group_o
);

  import cj_pkg::*;

  logic [NumGlobal-1:0] eligible;
  logic [NumGlobal-1:0] chosen;
  logic [NumGlobal-1:0] wins;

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
    port_o      = '0;
    far_group_o = '0;
    for (int a = 0; a < NumGlobal; a++) begin
      if (chosen[a]) begin
        port_o      = port_o | PortWidth'(Cfg.deep_first + a);
        far_group_o = far_group_o | table_i.far_group[a];
      end
    end
  end

  assign wins     = table_i.detour_wins[msg_class_i][minimal_port_i][NumGlobal-1:0];
  assign divert_o = (chosen & wins) != '0;
  assign choice_o = chosen;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_candidate :
  assert property ($onehot0(chosen));
  a_candidate_when_eligible :
  assert property ((eligible != '0) == (chosen != '0));
`endif

endmodule
