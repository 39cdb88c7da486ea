// Eight-port configurations of the unit and router-level testbenches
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

endpackage
