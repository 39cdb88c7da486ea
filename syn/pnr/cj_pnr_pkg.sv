// Reduced router configurations for the layout units
package cj_pnr_pkg;

  // The product with fewer ports. The last port is the loopback and the one before it the
  // only deep port, as in the eight-port router of the testbenches.
  function automatic cj_pkg::cfg_t ports_cfg(int unsigned ports);
    cj_pkg::cfg_t cfg;
    cfg = cj_pkg::DefaultCfg;
    cfg.num_ports = ports;
    cfg.num_terminals = ports / 4;
    cfg.deep_first = ports - 2;
    cfg.deep_last = ports - 2;
    cfg.loop_port = ports - 1;
    return cfg;
  endfunction

endpackage
