// Small configurations for the mutant equivalence proofs
package cj_formal_cfg_pkg;
  import cj_pkg::*;

  // One row of four inputs with two VCs each
  localparam cfg_t SwitchCfg = '{
      num_ports: 4,
      num_vcs: 2,
      num_terminals: 2,
      deep_first: 2,
      deep_last: 2,
      loop_port: 3,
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

  // The tracking table size of the track_reorder test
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
