// Reference route computation for router-level checking
package cj_route_model_pkg;
  import cj_pkg::*;

  typedef struct {
    bit           drop;
    int           port;
    route_state_t route;
  } route_result_t;

  typedef struct {
    bit valid;
    int group;
    int router;
  } hop_t;

  class cj_route_model;
    router_cfg_t cfg;
    int unsigned loop_port;

    function new(router_cfg_t cfg, int unsigned loop_port);
      this.cfg = cfg;
      this.loop_port = loop_port;
    endfunction

    function int num_groups();
      return int'(cfg.num_groups);
    endfunction

    function int num_routers();
      return int'(cfg.num_routers);
    endfunction

    // Router reached through an output port of this router
    function hop_t next_hop(int port);
      hop_t hop;
      int   offset;
      hop.valid = 0;
      hop.group = 0;
      hop.router = 0;
      offset = int'(cfg.port[port].neighbour);
      case (cfg.port[port].role)
        RoleLocal: begin
          hop.valid  = 1;
          hop.group  = int'(cfg.group_id);
          hop.router = offset;
        end
        RoleGlobal: begin
          hop.valid  = 1;
          hop.group  = (int'(cfg.group_id) + offset + 1) % num_groups();
          hop.router = int'(cfg.owner[num_groups()-2-offset].router);
        end
        default: ;
      endcase
      return hop;
    endfunction

    // Output port at router (group, router) for a packet to dst
    function route_result_t compute(int group, int router, node_id_t dst, route_state_t route);
      route_result_t result;
      int target;
      int offset;
      int owner_router;
      result.drop  = 0;
      result.port  = 0;
      result.route = route;

      if (int'(dst.group) >= num_groups() || int'(dst.router) >= num_routers()
          || (dst.term >= 8 && dst.term <= 14)) begin
        result.drop = 1;
        return result;
      end

      if (route.nonminimal && int'(route.intermediate) == group) result.route.nonminimal = 0;

      if (int'(dst.group) == group) begin
        if (int'(dst.router) == router) result.port = (dst.term == LoopTerm) ? int'(loop_port) : int'(dst.term);
        else result.port = int'(cfg.localport[router][dst.router]);
        return result;
      end

      target = result.route.nonminimal ? int'(result.route.intermediate) : int'(dst.group);
      offset = (target - group - 1 + 2 * num_groups()) % num_groups();
      owner_router = int'(cfg.owner[offset].router);
      if (owner_router == router) result.port = int'(cfg.owner[offset].port);
      else result.port = int'(cfg.localport[router][owner_router]);
      return result;
    endfunction

    // Port at this router, as the upstream lookahead would have chosen it
    function route_result_t here(node_id_t dst, route_state_t route);
      return compute(int'(cfg.group_id), int'(cfg.router_id), dst, route);
    endfunction

    // Port at the router behind an output port of this router
    function route_result_t beyond(int port, node_id_t dst, route_state_t route);
      hop_t hop;
      route_result_t result;
      hop = next_hop(port);
      if (!hop.valid) begin
        result.drop  = 0;
        result.port  = -1;
        result.route = route;
        return result;
      end
      return compute(hop.group, hop.router, dst, route);
    endfunction

    function bit is_global(int port);
      return cfg.port[port].role == RoleGlobal;
    endfunction
  endclass

endpackage
