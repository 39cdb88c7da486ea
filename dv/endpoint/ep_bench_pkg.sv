// Set-up and end-of-run checks shared by the endpoint testbenches
package ep_bench_pkg;
  import cj_pkg::*;
  import ep_ref_pkg::*;
  import ep_bfm_pkg::*;

  // Event outputs of one endpoint. Route drops of both classes are counted together.
  localparam int EventRequest = 0;
  localparam int EventTimeout = 1;
  localparam int EventLate = 2;
  localparam int EventDecerr = 3;
  localparam int EventLifetimeDrop = 4;
  localparam int EventRouteDrop = 5;
  localparam int EventResponseRouteDrop = 6;
  localparam int EventCut = 7;
  localparam int NumEvents = 8;
  localparam int NumEventPins = 8;

  // Node of the three endpoints: every port in use and the reset values of the registers
  function automatic router_cfg_t bench_cfg();
    router_cfg_t value;
    value = '0;
    value.group_id = OwnGroup;
    value.router_id = OwnRouter;
    value.num_groups = (GroupWidth + 1)'(GroupCount);
    value.num_routers = (RouterWidth + 1)'(RouterCount);
    for (int p = 0; p < 32; p++) begin
      if (p < 8) value.port[p].role = RoleTerminal;
      else if (p < 23) begin
        value.port[p].role = RoleLocal;
        value.port[p].neighbour = LinkWidth'(p - 8);
      end else if (p < 31) begin
        value.port[p].role = RoleGlobal;
        value.port[p].neighbour = LinkWidth'(p - 23);
      end else value.port[p].role = RoleLoopback;
    end
    for (int a = 0; a < MaxRouters; a++)
    for (int b = 0; b < MaxRouters; b++) value.localport[a][b] = PortWidth'(8 + b);
    for (int j = 0; j < MaxLinks; j++) begin
      value.owner[j].router = RouterWidth'(j % RouterCount);
      value.owner[j].port   = PortWidth'(23 + (j / RouterCount) % 8);
    end
    value.class_cap_local[0] = CountWidth'(34);
    value.class_cap_local[1] = CountWidth'(34);
    value.class_cap_global[0] = CountWidth'(370);
    value.class_cap_global[1] = CountWidth'(370);
    value.mode[0] = ModeMinimal;
    value.mode[1] = ModeMinimal;
    value.sleep_penalty = CountWidth'(32);
    value.wake_latency = 16'd64;
    value.lifetime = 16'h4000;
    value.timeout = 20'h10000;
    value.incarnation = 8'h31;
    value.enable = 1'b1;
    return value;
  endfunction

  // The outside of the endpoints: masters, memories, the network that plays the router, and
  // the reference memory that decides every response
  class ep_bench;
    ep_memory_ref memref;
    ep_network net;
    ep_master masters[NumEndpoints];
    ep_memory memories[NumEndpoints];
    int event_count[NumEndpoints][NumEvents];

    function new();
      memref = new();
      net = new();
      for (int e = 0; e < NumEndpoints; e++) begin
        memories[e] = new(e, net);
        masters[e]  = new(e, memref, net);
      end
      for (int e = 0; e < NumEndpoints; e++) for (int k = 0; k < NumEvents; k++) event_count[e][k] = 0;
    endfunction

    function void set_time(longint now, router_cfg_t cfg);
      net.now = now;
      net.cfg = cfg;
      for (int e = 0; e < NumEndpoints; e++) begin
        masters[e].now  = now;
        memories[e].now = now;
      end
    endfunction

    function void reset();
      for (int e = 0; e < NumEndpoints; e++) begin
        masters[e].reset();
        memories[e].reset();
      end
      net.reset();
    endfunction

    function void count_events(logic [NumEventPins-1:0] events[NumEndpoints]);
      for (int e = 0; e < NumEndpoints; e++) begin
        for (int k = 0; k < NumEvents; k++)
        if (k != EventResponseRouteDrop && events[e][k] === 1'b1) event_count[e][k]++;
        if (events[e][EventResponseRouteDrop] === 1'b1) event_count[e][EventRouteDrop]++;
      end
    endfunction

    // Models step once per edge on the values sampled before it
    function void step(axi_resp_t slv_resp[NumEndpoints], flit_t tx_flit[NumEndpoints],
                       axi_req_t mst_req[NumEndpoints], credit_t rx_credit[NumEndpoints]);
      for (int e = 0; e < NumEndpoints; e++) masters[e].step(slv_resp[e]);
      for (int e = 0; e < NumEndpoints; e++) net.receive(e, tx_flit[e]);
      for (int e = 0; e < NumEndpoints; e++) memories[e].step(mst_req[e]);
      net.step(rx_credit);
    endfunction

    function bit all_idle();
      for (int e = 0; e < NumEndpoints; e++) if (!masters[e].idle() || !memories[e].idle()) return 0;
      return net.quiet();
    endfunction

    // Nothing left in the network or the memories once the run is over
    function void check_leftovers();
      if (!net.credits_home()) fail($sformatf("credits not home: in %p out %p", net.in_used, net.out_used));
      for (int e = 0; e < NumEndpoints; e++) begin
        int unexecuted;
        unexecuted = 0;
        foreach (net.delivered[e][i]) if (!net.delivered[e][i].may_drop) unexecuted++;
        if (net.expected[e].size() != 0)
          fail($sformatf("endpoint %0d: %0d issued line requests never sent", e, net.expected[e].size()));
        if (unexecuted != 0) fail($sformatf("endpoint %0d: %0d delivered requests never executed", e, unexecuted));
      end
      foreach (net.inflight[key])
      if (!net.inflight[key].may_drop) fail($sformatf("request with tag %h never answered", key));
    endfunction

    // Event pulses against what the models saw. After a reset only the late responses that
    // must have been dropped are checked, because the models forget the rest.
    function void check_events(bit after_reset, bit timeouts_off);
      for (int e = 0; e < NumEndpoints; e++) begin
        if (event_count[e][EventRouteDrop] != 0)
          fail($sformatf("endpoint %0d: %0d route drops", e, event_count[e][EventRouteDrop]));
        if (event_count[e][EventLifetimeDrop] < net.lifetime_must[e]
            || event_count[e][EventLifetimeDrop] > net.lifetime_must[e] + net.lifetime_may[e])
          fail($sformatf("endpoint %0d: %0d lifetime drops, expected %0d to %0d", e,
                         event_count[e][EventLifetimeDrop], net.lifetime_must[e],
                         net.lifetime_must[e] + net.lifetime_may[e]));
        if (!after_reset) begin
          if (event_count[e][EventRequest] != net.total_requests[e])
            fail($sformatf("endpoint %0d: %0d request events for %0d line requests", e,
                           event_count[e][EventRequest], net.total_requests[e]));
          if (event_count[e][EventDecerr] != masters[e].decerr_done)
            fail($sformatf("endpoint %0d: %0d decode error events for %0d DECERR bursts", e,
                           event_count[e][EventDecerr], masters[e].decerr_done));
          if (event_count[e][EventLate] < net.late_must[e]
              || event_count[e][EventLate] > net.late_must[e] + net.late_may[e])
            fail($sformatf("endpoint %0d: %0d late events, expected %0d to %0d", e,
                           event_count[e][EventLate], net.late_must[e],
                           net.late_must[e] + net.late_may[e]));
          if (event_count[e][EventCut] != net.cut_sent[e])
            fail($sformatf("endpoint %0d: %0d cut events for %0d cut packets", e, event_count[e][EventCut],
                           net.cut_sent[e]));
          if (event_count[e][EventTimeout] < net.timeout_must[e]
              || (timeouts_off && event_count[e][EventTimeout] != 0))
            fail($sformatf("endpoint %0d: %0d timeout events, at least %0d expected", e,
                           event_count[e][EventTimeout], net.timeout_must[e]));
        end else if (event_count[e][EventLate] < net.late_must[e]) begin
          fail($sformatf("endpoint %0d: %0d late events, at least %0d expected", e,
                         event_count[e][EventLate], net.late_must[e]));
        end
        pass_check();
      end
    endfunction
  endclass
endpackage
