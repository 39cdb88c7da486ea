// Router configuration for one router of a regular dragonfly
package cj_net_builder_pkg;
  import cj_pkg::*;

  class cj_net_builder;
    int num_groups;
    int num_routers;
    int group;
    int router;
    int loop_port;
    int terminals[$];
    int locals[$];
    int globals[$];

    function new(int num_groups, int num_routers, int group, int router);
      this.num_groups = num_groups;
      this.num_routers = num_routers;
      this.group = group;
      this.router = router;
      this.loop_port = -1;
    endfunction

    // Role pattern, the same on every router of the network
    function void set_ports(int terminals[$], int locals[$], int globals[$], int loop_port);
      this.terminals = terminals;
      this.locals = locals;
      this.globals = globals;
      this.loop_port = loop_port;
    endfunction

    function router_cfg_t build();
      router_cfg_t cfg;
      int link;
      int far;
      cfg = '0;
      cfg.group_id = GroupWidth'(group);
      cfg.router_id = RouterWidth'(router);
      cfg.num_groups = (GroupWidth + 1)'(num_groups);
      cfg.num_routers = (RouterWidth + 1)'(num_routers);

      if (locals.size() < num_routers - 1)
        $fatal(1, "builder: %0d local ports for %0d routers", locals.size(), num_routers);
      if (globals.size() * num_routers < num_groups - 1)
        $fatal(1, "builder: %0d global ports per router for %0d groups", globals.size(), num_groups);

      // Roles
      foreach (terminals[i]) cfg.port[terminals[i]].role = RoleTerminal;
      if (loop_port >= 0) cfg.port[loop_port].role = RoleLoopback;

      // Local wiring: the k-th local port of router a reaches router a+k+1
      for (int a = 0; a < num_routers; a++) begin
        for (int k = 0; k < num_routers - 1; k++) begin
          far = (a + k + 1) % num_routers;
          cfg.localport[a][far] = PortWidth'(locals[k]);
        end
      end
      foreach (locals[k]) begin
        if (k < num_routers - 1) begin
          cfg.port[locals[k]].role = RoleLocal;
          cfg.port[locals[k]].neighbour = LinkWidth'((router + k + 1) % num_routers);
        end
      end

      // Global wiring: link j is owned by router j / G on its (j mod G)-th global port
      for (int j = 0; j < num_groups - 1; j++) begin
        cfg.owner[j].router = RouterWidth'(j / globals.size());
        cfg.owner[j].port   = PortWidth'(globals[j%globals.size()]);
      end
      foreach (globals[i]) begin
        link = router * globals.size() + i;
        if (link < num_groups - 1) begin
          cfg.port[globals[i]].role = RoleGlobal;
          cfg.port[globals[i]].neighbour = LinkWidth'(link);
        end
      end

      // Defaults of the register block
      cfg.class_cap_local = {2{CountWidth'(34)}};
      cfg.class_cap_global = {2{CountWidth'(370)}};
      cfg.mode = {ModeMinimal, ModeMinimal};
      cfg.idle_time = 16'd0;
      cfg.wake_latency = 16'd20;
      cfg.lifetime = '1;
      cfg.timeout = '1;
      cfg.enable = 1'b1;
      return cfg;
    endfunction
  endclass

endpackage
