// Configurations of the unit and router-level testbenches and of the mutant proofs
package cj_test_cfg_pkg;
  import cj_pkg::*;

  // Ports 0 and 1 are terminals, 7 the loopback, and deep_first to 6 take 512-flit buffers
  function automatic cfg_t eight_port_cfg(int unsigned deep_first);
    return '{
        num_ports: 8,
        num_vcs: 6,
        num_terminals: 2,
        deep_first: deep_first,
        deep_last: 6,
        loop_port: 7,
        shallow_depth: 64,
        deep_depth: 512,
        eject_depth: 50,
        column_depth: 8,
        subswitch: 4,
        track_entries: 512,
        reorder_lines: 512,
        target_entries: 64,
        set_aside_depth: 8,
        signature_width: 16,
        held_writes: 4,
        macro_bits: 4096
    };
  endfunction

  localparam cfg_t EightPortCfg = eight_port_cfg(6);

  // Product node with a 16-entry tracking table and reorder buffer, small enough to fill and
  // time out in a short run and to prove at
  function automatic cfg_t track_cfg();
    cfg_t cfg;
    cfg = DefaultCfg;
    cfg.track_entries = 16;
    cfg.reorder_lines = 16;
    cfg.set_aside_depth = 4;
    cfg.signature_width = 4;
    return cfg;
  endfunction

  localparam cfg_t TrackCfg = track_cfg();

  // One router of a four-router group: terminals 0 to 7, local ports 8 to 10 to the other three
  // routers in router order, global ports 23 and 24, and the loopback. Global link j of the
  // group leaves from router j / 2.
  localparam int GroupRouters = 4;

  function automatic int group_local_port(int from, int to);
    return 8 + (to < from ? to : to - 1);
  endfunction

  function automatic router_cfg_t group_router_cfg(int group, int router, int groups, int class_cap,
                                                   int lifetime);
    router_cfg_t cfg;
    cfg = '0;
    cfg.group_id = GroupWidth'(group);
    cfg.router_id = RouterWidth'(router);
    cfg.num_groups = (GroupWidth + 1)'(groups);
    cfg.num_routers = (RouterWidth + 1)'(GroupRouters);
    for (int p = 0; p < 8; p++) cfg.port[p].role = RoleTerminal;
    for (int p = 8; p < 11; p++) cfg.port[p].role = RoleLocal;
    for (int a = 0; a < GroupRouters; a++)
    for (int b = 0; b < GroupRouters; b++)
    if (a != b) cfg.localport[a][b] = PortWidth'(group_local_port(a, b));
    cfg.port[23].role = RoleGlobal;
    cfg.port[24].role = RoleGlobal;
    cfg.port[31].role = RoleLoopback;
    for (int j = 0; j < groups - 1; j++) begin
      cfg.owner[j].router = RouterWidth'(j / 2);
      cfg.owner[j].port   = PortWidth'(23 + j % 2);
    end
    cfg.class_cap_local = {CountWidth'(class_cap), CountWidth'(class_cap)};
    cfg.class_cap_global = {CountWidth'(384), CountWidth'(384)};
    cfg.lifetime = AgeWidth'(lifetime);
    cfg.incarnation = 8'h5a;
    cfg.enable = 1'b1;
    return cfg;
  endfunction

endpackage
