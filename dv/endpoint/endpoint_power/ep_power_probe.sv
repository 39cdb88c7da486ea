// Enable probes bound into every clock gate and memory wrapper of the test
package ep_power_pkg;
  import ep_ref_pkg::*;

  // Set by the testbench while the endpoints must be quiet
  bit quiet = 0;
  int quiet_faults = 0;
  int gated_accesses = 0;
  longint open_cycles[string];
  longint probed_cycles = 0;

  function automatic bit in_twin(string path);
    for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "g_twin") return 1;
    return 0;
  endfunction

  function automatic void gated_access(string path);
    gated_accesses++;
    fail($sformatf("%s enabled in a cycle whose clock edge was gated", path));
  endfunction

  function automatic void quiet_fault(string path, string what);
    quiet_faults++;
    fail($sformatf("%s %s high in a quiet window", path, what));
  endfunction
endpackage

module ep_gate_probe (
    input logic clk_i,
    input logic en_i,
    input logic test_en_i
);
  import ep_power_pkg::*;

  // Twin gates are forced open through test_en_i and are left out
  always @(posedge clk_i) begin
    if (test_en_i !== 1'b1) begin
      if (en_i !== 1'b0) begin
        if (!open_cycles.exists($sformatf("%m"))) open_cycles[$sformatf("%m")] = 0;
        open_cycles[$sformatf("%m")]++;
      end
      if (quiet && en_i !== 1'b0) quiet_fault($sformatf("%m"), "gate enable");
    end
  end
endmodule

// Memory enables are sampled on the free-running clock, since the wrapper's own clock is gated.
// An enable in a cycle whose edge the gate held back is an access that never happened.
module ep_memory_probe (
    input logic free_clk_i,
    input logic clk_i,
    input logic [1:0] enable_i
);
  import ep_power_pkg::*;

  bit twin;
  bit enabled;
  realtime free_edge;
  realtime gated_edge;

  initial begin
    twin = in_twin($sformatf("%m"));
    free_edge = -1;
    gated_edge = -1;
  end

  always @(posedge clk_i) gated_edge = $realtime;

  always @(posedge free_clk_i) begin
    free_edge = $realtime;
    enabled   = enable_i !== 2'b00;
  end

  always @(negedge free_clk_i) begin
    if (!twin && enabled) begin
      if (gated_edge != free_edge) begin
        gated_access($sformatf("%m"));
      end
      if (quiet) quiet_fault($sformatf("%m"), "memory enable");
    end
  end
endmodule
