// Product port layout and the adaptive routing rules, shared by the ugal and ep_route tests
package cj_ugal_ref_pkg;
  import cj_pkg::*;
  import cj_route_model_pkg::*;
  import cj_net_builder_pkg::*;

  localparam int FirstLocal = 8;
  localparam int FirstGlobal = 23;
  localparam int LastGlobal = 30;
  localparam int EstimateMax = 2047;

  // Terminals 0 to 7, locals 8 to 22 and globals 23 to 30 on every router
  function automatic router_cfg_t product_cfg(int num_groups, int num_routers, int group, int router,
                                              int loop_port);
    cj_net_builder builder;
    int terminals[$];
    int locals[$];
    int globals[$];
    for (int p = 0; p < FirstLocal; p++) terminals.push_back(p);
    for (int p = FirstLocal; p < FirstGlobal; p++) locals.push_back(p);
    for (int p = FirstGlobal; p <= LastGlobal; p++) globals.push_back(p);
    builder = new(num_groups, num_routers, group, router);
    builder.set_ports(terminals, locals, globals, loop_port);
    return builder.build();
  endfunction

  // Estimate of one port and class from its class's credit counts and handshake levels
  function automatic int estimate_of(int used, bit asleep, int penalty);
    int sum;
    sum = used + (asleep ? penalty : 0);
    return (sum > EstimateMax) ? EstimateMax : sum;
  endfunction

  // UGAL-L inequality of the source decision and the re-evaluation
  function automatic bit ugal_detour(int minimal_estimate, int detour_estimate, int threshold);
    return 3 * minimal_estimate > 5 * detour_estimate + threshold;
  endfunction

  function automatic route_state_t detour_state(int intermediate);
    route_state_t state;
    state = '0;
    state.nonminimal = 1'b1;
    state.intermediate = GroupWidth'(intermediate);
    return state;
  endfunction

  function automatic bit detour_allowed(router_cfg_t cfg, mode_e mode, node_id_t dst);
    return mode != ModeMinimal && dst.group != cfg.group_id && cfg.num_groups >= 3;
  endfunction

  // Source decision of one head against the routing modes. The draw is hidden, so a minimal UGAL-L
  // decision is accepted when some eligible intermediate group would not have won the compare.
  class cj_decision_ref;
    router_cfg_t   cfg;
    cj_route_model model;

    function new(router_cfg_t cfg, int loop_port);
      this.cfg = cfg;
      model = new(cfg, loop_port);
    endfunction

    // Returns the fault, or an empty string, and names the outcome
    function string check(node_id_t dst, int msg_class, mode_e mode, int port, route_state_t route,
                          bit estimates_known, estimate_t estimate, output string outcome);
      route_result_t minimal;
      bit allowed;
      int minimal_estimate;
      minimal = model.here(dst, '0);
      allowed = detour_allowed(cfg, mode, dst);
      minimal_estimate = int'(estimate[minimal.port][msg_class]);
      outcome = $sformatf("%s %s", mode.name(), route.nonminimal ? "detour" : "minimal");
      if (minimal.drop) return "head for an invalid destination was routed";

      if (route.nonminimal) begin
        int intermediate;
        route_result_t detour;
        intermediate = int'(route.intermediate);
        if (!allowed) return $sformatf("detour in mode %s to group %0d", mode.name(), dst.group);
        if (intermediate == int'(cfg.group_id) || intermediate == int'(dst.group)
            || intermediate >= int'(cfg.num_groups))
          return $sformatf("intermediate group %0d for source %0d destination %0d of %0d groups", intermediate,
                           cfg.group_id, dst.group, cfg.num_groups);
        detour = model.here(dst, detour_state(intermediate));
        if (port != detour.port)
          return $sformatf("detour through %0d on port %0d, expected %0d", intermediate, port, detour.port);
        if (route.progressive) return "detour marked progressive";
        if (estimates_known && mode != ModeValiant
            && !ugal_detour(minimal_estimate, int'(estimate[detour.port][msg_class]), int'(cfg.ugal_threshold)))
          return $sformatf("UGAL detour with estimates %0d (port %0d) and %0d (port %0d), threshold %0d",
                           minimal_estimate, minimal.port, estimate[detour.port][msg_class], detour.port,
                           cfg.ugal_threshold);
        return "";
      end

      if (port != minimal.port) return $sformatf("minimal route on port %0d, expected %0d", port, minimal.port);
      if (route.intermediate != '0) return "minimal route with an intermediate group";
      if (route.progressive != (allowed && mode == ModeProgressive))
        return $sformatf("mode %s to group %0d: progressive mark %0d", mode.name(), dst.group, route.progressive);
      if (allowed && mode == ModeValiant) return "Valiant packet routed minimally";
      if (estimates_known && allowed) begin
        bit could_stay;
        could_stay = 0;
        for (int g = 0; g < int'(cfg.num_groups); g++) begin
          route_result_t detour;
          if (g == int'(cfg.group_id) || g == int'(dst.group)) continue;
          detour = model.here(dst, detour_state(g));
          if (!ugal_detour(minimal_estimate, int'(estimate[detour.port][msg_class]), int'(cfg.ugal_threshold)))
            could_stay = 1;
        end
        if (!could_stay) return $sformatf("to group %0d stayed minimal although every detour was cheaper", dst.group);
      end
      return "";
    endfunction
  endclass

endpackage
