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
        eject_depth: 40,
        column_depth: 8,
        subswitch: 4,
        track_entries: 512,
        reorder_lines: 512,
        target_entries: 64,
        filter_buckets: 64,
        macro_bits: 4096
    };
  endfunction

  localparam cfg_t EightPortCfg = eight_port_cfg(6);

  // Product node with a 16-entry tracking table and reorder buffer, small enough to fill and
  // time out in a short run and to prove at
  localparam cfg_t TrackCfg = '{
      num_ports: 32,
      num_vcs: 6,
      num_terminals: 8,
      deep_first: 23,
      deep_last: 30,
      loop_port: 31,
      shallow_depth: 64,
      deep_depth: 512,
      eject_depth: 40,
      column_depth: 8,
      subswitch: 4,
      track_entries: 16,
      reorder_lines: 16,
      target_entries: 64,
      filter_buckets: 8,
      macro_bits: 4096
  };

endpackage
