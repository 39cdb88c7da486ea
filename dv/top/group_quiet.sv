// Idle quiet check: probes bound into every clock gate, SRAM and register file
package group_quiet_pkg;

  bit watching;
  int watched[string];

  // The congestion estimators settle after the node is quiet, so their probes wait for this flag.
  // A scope of 0 watches every probe, and k + 1 the network interface gate of endpoint k alone.
  bit settled;
  int scope;
  int loud[string];

  // Totals for a Verilator hierarchical block, whose copy of this package is its own and is read through ports
  int gate_probes;
  int sram_probes;
  int file_probes;
  int load_probes;
  int netif_probes;
  int enables_high;

  function automatic void add_probe(string kind);
    if (watched.exists(kind)) watched[kind]++;
    else watched[kind] = 1;
    case (kind)
      "clock gate": gate_probes++;
      "SRAM chip": sram_probes++;
      "register load": load_probes++;
      default: file_probes++;
    endcase
  endfunction

  function automatic bit watched_now(bit settling, int netif_of);
    if (!watching) return 0;
    if (scope != 0) return netif_of + 1 == scope;
    return !settling || settled;
  endfunction

  // Endpoint whose network interface gate a probe sits in, or -1
  function automatic int netif_of(string path);
    int found;
    found = -1;
    for (int i = 0; i + 12 <= path.len(); i++) if (path.substr(i, i + 11) == "u_netif_gate") found = i;
    if (found < 0) return -1;
    for (int i = found - 11; i >= 0; i--)
    if (path.substr(i, i + 10) == "g_endpoint[") return int'(path.getc(i + 11)) - 48;
    return -1;
  endfunction

  function automatic void enable_seen(string name);
    enables_high++;
    if (loud.exists(name)) loud[name]++;
    else begin
      loud[name] = 1;
      $display("quiet: %s first high at the edge of time %0t", name, $time);
    end
  endfunction

  function automatic void list_loud();
    foreach (loud[name]) $display("quiet: %s high in %0d cycles", name, loud[name]);
  endfunction

  function automatic void open_window();
    loud.delete();
    watching = 1;
  endfunction

  // Prints every enable that rose in the window and returns how many there were
  function automatic int close_window(longint cycles);
    int probes;
    watching = 0;
    probes = 0;
    foreach (watched[kind]) begin
      $display("quiet: %0d %s enables watched over %0d cycles", watched[kind], kind, cycles);
      probes += watched[kind];
    end
    foreach (loud[name]) $display("quiet: %s high in %0d cycles", name, loud[name]);
    if (probes == 0) begin
      $display("quiet: no probe is bound, so nothing was checked");
      return 1;
    end
    return loud.size();
  endfunction

endpackage

module group_quiet_probe #(
    parameter string Kind = "clock gate",
    parameter bit Settling = 0
) (
    input logic clk_i,
    input logic enable_i
);

  int netif;

  initial begin
    group_quiet_pkg::add_probe(Kind);
    netif = group_quiet_pkg::netif_of($sformatf("%m"));
    if (netif >= 0) group_quiet_pkg::netif_probes++;
  end

  // An unknown enable counts as high
  always @(posedge clk_i) begin
    if (group_quiet_pkg::watched_now(Settling, netif) && enable_i !== 1'b0)
      group_quiet_pkg::enable_seen($sformatf("%m"));
  end

endmodule

bind cj_clock_gate group_quiet_probe #(
    .Kind("clock gate")
) u_quiet_probe (
    .clk_i   (clk_i),
    .enable_i(en_i || test_en_i)
);

bind cj_sram_sp group_quiet_probe #(
    .Kind("SRAM chip")
) u_quiet_probe (
    .clk_i   (clk_i),
    .enable_i(ce_i)
);

bind cj_rf_1r1w group_quiet_probe #(
    .Kind("register file")
) u_quiet_probe (
    .clk_i   (clk_i),
    .enable_i(we_i || re_i)
);
