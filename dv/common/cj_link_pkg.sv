// Packets, link settings and monitor hooks shared by the link models
package cj_link_pkg;
  import cj_pkg::*;

  localparam int MaxPorts = 32;
  localparam int MaxVcs = 8;

  class cj_packet;
    int id;
    int in_port;
    int in_vc;
    flit_t flits[$];
    head_t head;
    // Idle cycles the sending link model leaves before flit index
    int pause[int];

    function new(int id);
      this.id = id;
    endfunction

    function int length();
      return flits.size();
    endfunction
  endclass

  class cj_link_setting;
    int depth;
    int class_cap[2];
    int num_vcs;
    int cable_delay;
    int credit_delay;
    int send_percent;
    int release_percent;
    int hold_cycles;
    int ack_delay_max;
    int wake_latency;
    bit wake_worst;
    bit paused;

    // Pins around a link fall. Once armed, the model puts a credit for fall_credit_vc on the lane
    // at its next edge, which must be the edge where link-up falls, and then drives random flits
    // and credits on both lanes for noise_cycles cycles of link down.
    bit fall_armed;
    int fall_credit_vc;
    int noise_cycles;

    // Downstream buffer behind the transmit side
    int out_depth;
    int out_class_cap[2];

    function new();
      num_vcs = 6;
      depth = 64;
      class_cap = '{34, 34};
      out_depth = 64;
      out_class_cap = '{34, 34};
      cable_delay = 0;
      credit_delay = 0;
      send_percent = 100;
      release_percent = 100;
      hold_cycles = 0;
      ack_delay_max = 4;
      wake_latency = 20;
      wake_worst = 0;
      paused = 0;
      fall_armed = 0;
      fall_credit_vc = 0;
      noise_cycles = 0;
    endfunction
  endclass

  // Hooks implemented by the scoreboard
  virtual class cj_link_monitor;
    pure virtual function void rx_flit(int port, cj_packet packet, int index, longint now);
    pure virtual function void tx_flit(int port, flit_t flit, longint now);
    pure virtual function void link_down(int port, longint now);
    pure virtual function void error(string message);
  endclass

  cj_link_monitor monitor;
  cj_link_setting setting[MaxPorts];
  cj_packet feed[MaxPorts][MaxVcs][$];
  longint cycle;
  bit rx_idle[MaxPorts];
  bit tx_idle[MaxPorts];
  int sleeps[MaxPorts];

  // Cut-through admission of an L-flit packet on VC vc: one reserved packet per VC, a shared
  // pool of depth - 3 x num_vcs and a cap per class, with all L credits drawn at the head. used holds
  // the counts before the head and may be any array of at least num_vcs entries.
  function automatic bit packet_allows(int used[], int num_vcs, int depth, int class_cap[2], int vc, int length);
    int pool;
    int class_pool;
    int count;
    pool = 0;
    class_pool = 0;
    for (int v = 0; v < num_vcs; v++) begin
      count = used[v] + (v == vc ? length : 0);
      if (count > MaxPacketFlits) begin
        pool += count - MaxPacketFlits;
        if ((v >= VcsPerClass) == (vc >= VcsPerClass)) class_pool += count - MaxPacketFlits;
      end
    end
    return pool <= depth - MaxPacketFlits * num_vcs && class_pool <= class_cap[vc>=VcsPerClass];
  endfunction

  function automatic int pending_flits(int port);
    int total = 0;
    for (int v = 0; v < MaxVcs; v++) foreach (feed[port][v][i]) total += feed[port][v][i].flits.size();
    return total;
  endfunction

endpackage
