// Configurations of the M014 and credit proofs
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
      set_aside_depth: 8,
      signature_width: 16,
      held_writes: 4,
      macro_bits: 4096
  };

  // One output port with two VCs for the credit proof
  localparam cfg_t CreditCfg = '{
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
      set_aside_depth: 8,
      signature_width: 16,
      held_writes: 4,
      macro_bits: 4096
  };

endpackage
