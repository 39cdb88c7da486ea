// APB register block of the node. An access is decoded when PSEL is first seen, the register
// is read or written in the next cycle, and PREADY follows one cycle later with registered
// PRDATA and PSLVERR. The routing state (RWD) is written only while the node is disabled and
// drained. Event counters, the sleep meter and the interrupt status sit here too.
module cj_regs #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type apb_req_t = cj_pkg::apb_req_t,
    parameter type apb_resp_t = cj_pkg::apb_resp_t,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumTerms = Cfg.num_terminals
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // PSTRB, PPROT and PENABLE are not needed
    input  apb_req_t            apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_resp_t           apb_resp_o,
    output logic                irq_o,
    output cj_pkg::router_cfg_t cfg_o,

    // Drained status
    input logic                router_drained_i,
    input logic [NumTerms-1:0] ep_drained_i,

    // Port events and sleep handshake
    input logic [NumPorts-1:0] flit_in_i,
    input logic [NumPorts-1:0] flit_out_i,
    input logic [NumPorts-1:0] sleep_req_i,
    input logic [NumPorts-1:0] sleep_ack_i,

    // Router events
    input logic [2*NumPorts-1:0] route_drop_i,
    input logic [NumPorts-1:0] bellow_conflict_i,
    input logic [NumPorts-1:0] progressive_i,

    // Endpoint events
    input logic [NumTerms-1:0][1:0] ep_route_drop_i,
    input logic [NumTerms-1:0] nonminimal_i,
    input logic [NumTerms-1:0] request_i,
    input logic [NumTerms-1:0] timeout_i,
    input logic [NumTerms-1:0] late_response_i,
    input logic [NumTerms-1:0] decode_error_i,
    input logic [NumTerms-1:0] lifetime_drop_i,
    input logic [NumTerms-1:0] cut_packet_i
);

  import cj_pkg::*;

  localparam int unsigned MaxPorts = 32;
  localparam int unsigned MaxTerms = 8;
  localparam int unsigned WordWidth = 10;
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned IntBits = 5;
  localparam int unsigned PortCounters = 4;
  localparam int unsigned EpCounters = 6;
  localparam int unsigned RouterCounters = 4;

  // Control register indices (byte offset / 4)
  localparam logic [IndexWidth-1:0] RegCtrl = 7'd0;
  localparam logic [IndexWidth-1:0] RegStatus = 7'd1;
  localparam logic [IndexWidth-1:0] RegIds = 7'd2;
  localparam logic [IndexWidth-1:0] RegGroupCount = 7'd3;
  localparam logic [IndexWidth-1:0] RegRouterCount = 7'd4;
  localparam logic [IndexWidth-1:0] RegIncarnation = 7'd5;
  localparam logic [IndexWidth-1:0] RegMode = 7'd6;
  localparam logic [IndexWidth-1:0] RegUgalThreshold = 7'd7;
  localparam logic [IndexWidth-1:0] RegSleepPenalty = 7'd8;
  localparam logic [IndexWidth-1:0] RegIdleTime = 7'd9;
  localparam logic [IndexWidth-1:0] RegWakeLatency = 7'd10;
  localparam logic [IndexWidth-1:0] RegLifetime = 7'd11;
  localparam logic [IndexWidth-1:0] RegTimeout = 7'd12;
  localparam logic [IndexWidth-1:0] RegCapLocal = 7'd13;
  localparam logic [IndexWidth-1:0] RegCapGlobal = 7'd14;
  localparam logic [IndexWidth-1:0] RegIntStatus = 7'd15;
  localparam logic [IndexWidth-1:0] RegIntMask = 7'd16;

  // Reset values
  localparam logic [CountWidth-1:0] SleepPenaltyReset = 10'h020;
  localparam logic [15:0] WakeLatencyReset = 16'h0040;
  localparam logic [AgeWidth-1:0] LifetimeReset = 16'h4000;
  localparam logic [19:0] TimeoutReset = 20'h10000;
  localparam logic [CountWidth-1:0] CapLocalReset = 10'd34;
  localparam logic [CountWidth-1:0] CapGlobalReset = 10'd370;

  typedef enum logic [2:0] {
    RegionNone,
    RegionControl,
    RegionPortCfg,
    RegionLocalPort,
    RegionOwner,
    RegionRouterCount,
    RegionEpCount,
    RegionPortCount
  } region_e;

  typedef enum logic [1:0] {
    AccessRw,
    AccessRwd,
    AccessRo,
    AccessW1c
  } access_e;

  typedef enum logic [1:0] {
    StateIdle,
    StateAccess,
    StateRespond
  } state_e;

  // Roles each port may take, one bit per role value
  function automatic logic [7:0] allowed_roles(int unsigned port);
    logic [7:0] roles;
    roles = 8'(1 << RoleDisabled);
    if (port < NumPorts) begin
      if (port == Cfg.loop_port) begin
        roles |= 8'(1 << RoleLoopback);
      end else if (port < Cfg.num_terminals) begin
        roles |= 8'(1 << RoleTerminal);
      end else if (port >= Cfg.deep_first && port <= Cfg.deep_last) begin
        roles |= 8'(1 << RoleLocal) | 8'(1 << RoleGlobal);
      end else begin
        roles |= 8'(1 << RoleLocal);
      end
    end
    return roles;
  endfunction

  // Address decode
  logic    [ WordWidth-1:0] word;
  region_e                  decode_region;
  access_e                  decode_access;
  logic    [IndexWidth-1:0] decode_index;

  assign word = apb_req_i.paddr[11:2];

  always_comb begin
    decode_region = RegionNone;
    decode_access = AccessRo;
    decode_index  = word[IndexWidth-1:0];
    if (apb_req_i.paddr[1:0] == 2'b00) begin
      if (word <= WordWidth'(RegIntMask)) begin
        decode_region = RegionControl;
        case (word[IndexWidth-1:0])
          RegStatus: decode_access = AccessRo;
          RegIntStatus: decode_access = AccessW1c;
          RegIds, RegGroupCount, RegRouterCount, RegIncarnation, RegCapLocal, RegCapGlobal:
          decode_access = AccessRwd;
          default: decode_access = AccessRw;
        endcase
      end else if (word[9:5] == 5'b00001) begin
        decode_region = RegionPortCfg;
        decode_access = AccessRwd;
      end else if (word[9:6] == 4'b0001) begin
        decode_region = RegionLocalPort;
        decode_access = AccessRwd;
      end else if (word[9:7] == 3'b001) begin
        decode_region = RegionOwner;
        decode_access = AccessRwd;
      end else if (word[9:2] == 8'h40) begin
        decode_region = RegionRouterCount;
      end else if (word[9:6] == 4'b0101 && word[2:0] < 3'(EpCounters)) begin
        decode_region = RegionEpCount;
      end else if (word[9:7] == 3'b011) begin
        decode_region = RegionPortCount;
      end
    end
  end

  // Access sequence
  state_e                   state_q;
  region_e                  region_q;
  access_e                  access_q;
  logic    [IndexWidth-1:0] index_q;
  logic                     write_q;
  logic                     pready_q;
  logic                     pslverr_q;
  logic    [          31:0] prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      unique case (state_q)
        StateIdle: if (apb_req_i.psel) state_q <= StateAccess;
        StateAccess: state_q <= StateRespond;
        default: state_q <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StateIdle && apb_req_i.psel) begin
      region_q <= decode_region;
      access_q <= decode_access;
      index_q  <= decode_index;
      write_q  <= apb_req_i.pwrite;
    end
  end

  // Configuration registers
  logic                                                            enable_q;
  logic      [      GroupWidth-1:0]                                group_id_q;
  logic      [     RouterWidth-1:0]                                router_id_q;
  logic      [        GroupWidth:0]                                num_groups_q;
  logic      [       RouterWidth:0]                                num_routers_q;
  logic      [IncarnationWidth-1:0]                                incarnation_q;
  mode_e     [                 1:0]                                mode_q;
  logic      [                 7:0]                                ugal_threshold_q;
  logic      [      CountWidth-1:0]                                sleep_penalty_q;
  logic      [                15:0]                                idle_time_q;
  logic      [                15:0]                                wake_latency_q;
  logic      [        AgeWidth-1:0]                                lifetime_q;
  logic      [                19:0]                                timeout_q;
  logic      [                 1:0][CountWidth-1:0]                cap_local_q;
  logic      [                 1:0][CountWidth-1:0]                cap_global_q;
  logic      [         IntBits-1:0]                                int_status_q;
  logic      [         IntBits-1:0]                                int_mask_q;
  port_cfg_t [        MaxPorts-1:0]                                port_q;
  logic      [      MaxRouters-1:0][MaxRouters-1:0][PortWidth-1:0] localport_q;
  owner_t    [        MaxLinks-1:0]                                owner_q;

  // Write checks
  logic      [                31:0]                                wdata;
  logic                                                            drained;
  logic                                                            value_invalid;
  logic                                                            refused;
  logic                                                            write_allowed;
  logic                                                            write_ok;
  logic      [                 7:0]                                port_roles;

  assign wdata   = apb_req_i.pwdata;
  assign drained = router_drained_i && &ep_drained_i;

  always_comb begin
    port_roles = '0;
    for (int unsigned p = 0; p < MaxPorts; p++) begin
      if (index_q[4:0] == 5'(p)) begin
        port_roles = allowed_roles(p);
      end
    end
  end

  always_comb begin
    value_invalid = 1'b0;
    if (region_q == RegionPortCfg) begin
      value_invalid = !port_roles[wdata[2:0]];
    end else if (region_q == RegionControl && index_q == RegGroupCount) begin
      value_invalid = wdata[8:0] > 9'(MaxGroups);
    end else if (region_q == RegionControl && index_q == RegRouterCount) begin
      value_invalid = wdata[4:0] > 5'(MaxRouters);
    end
  end

  assign refused = region_q == RegionNone
      || (write_q && access_q == AccessRo)
      || (write_q && access_q == AccessRwd && (enable_q || !drained))
      || (write_q && value_invalid);

  assign write_allowed = state_q == StateAccess && write_q && !refused;

  // The write lands at the edge that completes the access, so a new ENABLE or mode is seen from
  // the cycle after PREADY and never by a transfer that completes together with the write.
  logic write_ok_q;
  logic write_ok_load;

  assign write_ok_load = write_ok_q != write_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ok_q <= 1'b0;
    end else if (write_ok_load) begin
      write_ok_q <= write_allowed;
    end
  end

  assign write_ok = write_ok_q;

  function automatic logic write_control(logic ok, region_e region, logic [IndexWidth-1:0] index,
                                         logic [IndexWidth-1:0] target);
    return ok && region == RegionControl && index == target;
  endfunction

  // Control and routing registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= 1'b0;
      group_id_q       <= '0;
      router_id_q      <= '0;
      num_groups_q     <= '0;
      num_routers_q    <= '0;
      incarnation_q    <= '0;
      mode_q           <= {ModeMinimal, ModeMinimal};
      ugal_threshold_q <= '0;
      sleep_penalty_q  <= SleepPenaltyReset;
      idle_time_q      <= '0;
      wake_latency_q   <= WakeLatencyReset;
      lifetime_q       <= LifetimeReset;
      timeout_q        <= TimeoutReset;
      cap_local_q      <= {CapLocalReset, CapLocalReset};
      cap_global_q     <= {CapGlobalReset, CapGlobalReset};
      int_mask_q       <= '0;
    end else begin
      if (write_control(write_ok, region_q, index_q, RegCtrl)) begin
        enable_q <= wdata[0];
      end
      if (write_control(write_ok, region_q, index_q, RegIds)) begin
        group_id_q  <= wdata[7:0];
        router_id_q <= wdata[11:8];
      end
      if (write_control(write_ok, region_q, index_q, RegGroupCount)) begin
        num_groups_q <= wdata[8:0];
      end
      if (write_control(write_ok, region_q, index_q, RegRouterCount)) begin
        num_routers_q <= wdata[4:0];
      end
      if (write_control(write_ok, region_q, index_q, RegIncarnation)) begin
        incarnation_q <= wdata[7:0];
      end
      if (write_control(write_ok, region_q, index_q, RegMode)) begin
        mode_q <= {mode_e'(wdata[3:2]), mode_e'(wdata[1:0])};
      end
      if (write_control(write_ok, region_q, index_q, RegUgalThreshold)) begin
        ugal_threshold_q <= wdata[7:0];
      end
      if (write_control(write_ok, region_q, index_q, RegSleepPenalty)) begin
        sleep_penalty_q <= wdata[9:0];
      end
      if (write_control(write_ok, region_q, index_q, RegIdleTime)) begin
        idle_time_q <= wdata[15:0];
      end
      if (write_control(write_ok, region_q, index_q, RegWakeLatency)) begin
        wake_latency_q <= wdata[15:0];
      end
      if (write_control(write_ok, region_q, index_q, RegLifetime)) begin
        lifetime_q <= wdata[15:0];
      end
      if (write_control(write_ok, region_q, index_q, RegTimeout)) begin
        timeout_q <= wdata[19:0];
      end
      if (write_control(write_ok, region_q, index_q, RegCapLocal)) begin
        cap_local_q <= {wdata[25:16], wdata[9:0]};
      end
      if (write_control(write_ok, region_q, index_q, RegCapGlobal)) begin
        cap_global_q <= {wdata[25:16], wdata[9:0]};
      end
      if (write_control(write_ok, region_q, index_q, RegIntMask)) begin
        int_mask_q <= wdata[IntBits-1:0];
      end
    end
  end

  for (genvar p = 0; p < MaxPorts; p++) begin : g_port_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_q[p] <= '{role: RoleDisabled, neighbour: '0};
      end else if (write_ok && region_q == RegionPortCfg && index_q[4:0] == 5'(p)) begin
        port_q[p] <= '{role: role_e'(wdata[2:0]), neighbour: wdata[14:8]};
      end
    end
  end

  // LOCALPORT[4a + b / 4] holds localport[a][b] for four consecutive b
  for (genvar r = 0; r < MaxRouters; r++) begin : g_localport_row
    for (genvar quad = 0; quad < MaxRouters / 4; quad++) begin : g_quad
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int n = 0; n < 4; n++) begin
            localport_q[r][4*quad+n] <= '0;
          end
        end else if (write_ok && region_q == RegionLocalPort && index_q[5:0] == 6'(4 * r + quad)) begin
          for (int n = 0; n < 4; n++) begin
            localport_q[r][4*quad+n] <= wdata[8*n+:PortWidth];
          end
        end
      end
    end
  end

  for (genvar j = 0; j < MaxLinks; j++) begin : g_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_q[j] <= '0;
      end else if (write_ok && region_q == RegionOwner && index_q == IndexWidth'(j)) begin
        owner_q[j] <= '{router: wdata[11:8], port: wdata[4:0]};
      end
    end
  end

  // Event counters
  logic [MaxPorts-1:0][PortCounters-1:0][31:0] port_count;
  logic [MaxTerms-1:0][EpCounters-1:0][31:0] ep_count;
  logic [RouterCounters-1:0][31:0] router_count;
  logic [IntBits-1:0] int_set;

  cj_regs_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flit_in_i        (flit_in_i),
      .flit_out_i       (flit_out_i),
      .sleep_req_i      (sleep_req_i),
      .sleep_ack_i      (sleep_ack_i),
      .route_drop_i     (route_drop_i),
      .bellow_conflict_i(bellow_conflict_i),
      .progressive_i    (progressive_i),
      .ep_route_drop_i  (ep_route_drop_i),
      .nonminimal_i     (nonminimal_i),
      .request_i        (request_i),
      .timeout_i        (timeout_i),
      .late_response_i  (late_response_i),
      .decode_error_i   (decode_error_i),
      .lifetime_drop_i  (lifetime_drop_i),
      .cut_packet_i     (cut_packet_i),
      .port_count_o     (port_count),
      .ep_count_o       (ep_count),
      .router_count_o   (router_count),
      .int_set_o        (int_set)
  );

  // Interrupts
  // A clear that meets a new event leaves the bit set. The interrupt is registered from the
  // next-state value, so irq_o always matches INT_STATUS and INT_MASK as software reads them.
  logic [IntBits-1:0] int_clear;
  logic [IntBits-1:0] int_status_d;
  logic [IntBits-1:0] int_mask_d;
  logic               irq_d;
  logic               irq_q;
  logic               int_status_load;
  logic               irq_load;

  assign int_clear = write_control(
      write_ok, region_q, index_q, RegIntStatus
  ) ? wdata[IntBits-1:0] : '0;
  assign int_status_d = (int_status_q & ~int_clear) | int_set;
  assign int_mask_d = write_control(
      write_ok, region_q, index_q, RegIntMask
  ) ? wdata[IntBits-1:0] : int_mask_q;
  assign irq_d = |(int_status_d & int_mask_d);
  assign int_status_load = int_status_q != int_status_d;
  assign irq_load = irq_q != irq_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (int_status_load) begin
        int_status_q <= int_status_d;
      end
      if (irq_load) begin
        irq_q <= irq_d;
      end
    end
  end

  assign irq_o = irq_q;

  // Read multiplexer
  logic [31:0] read_data;
  logic [31:0] control_data;
  logic [31:0] localport_data;

  always_comb begin
    control_data = '0;
    unique case (index_q)
      RegCtrl: control_data[0] = enable_q;
      RegStatus: begin
        control_data[0] = drained;
        control_data[1] = router_drained_i;
        control_data[8+:NumTerms] = ep_drained_i;
      end
      RegIds: control_data[11:0] = {router_id_q, group_id_q};
      RegGroupCount: control_data[8:0] = num_groups_q;
      RegRouterCount: control_data[4:0] = num_routers_q;
      RegIncarnation: control_data[7:0] = incarnation_q;
      RegMode: control_data[3:0] = {mode_q[1], mode_q[0]};
      RegUgalThreshold: control_data[7:0] = ugal_threshold_q;
      RegSleepPenalty: control_data[9:0] = sleep_penalty_q;
      RegIdleTime: control_data[15:0] = idle_time_q;
      RegWakeLatency: control_data[15:0] = wake_latency_q;
      RegLifetime: control_data[15:0] = lifetime_q;
      RegTimeout: control_data[19:0] = timeout_q;
      RegCapLocal: begin
        control_data[9:0]   = cap_local_q[0];
        control_data[25:16] = cap_local_q[1];
      end
      RegCapGlobal: begin
        control_data[9:0]   = cap_global_q[0];
        control_data[25:16] = cap_global_q[1];
      end
      RegIntStatus: control_data[IntBits-1:0] = int_status_q;
      RegIntMask: control_data[IntBits-1:0] = int_mask_q;
      default: control_data = '0;
    endcase
  end

  always_comb begin
    localport_data = '0;
    for (int n = 0; n < 4; n++) begin
      localport_data[8*n+:PortWidth] = localport_q[index_q[5:2]][{index_q[1:0], 2'(n)}];
    end
  end

  always_comb begin
    read_data = '0;
    unique case (region_q)
      RegionControl: read_data = control_data;
      RegionPortCfg: begin
        read_data[2:0]  = port_q[index_q[4:0]].role;
        read_data[14:8] = port_q[index_q[4:0]].neighbour;
      end
      RegionLocalPort: read_data = localport_data;
      RegionOwner: begin
        read_data[4:0]  = owner_q[index_q].port;
        read_data[11:8] = owner_q[index_q].router;
      end
      RegionRouterCount: read_data = router_count[index_q[1:0]];
      RegionEpCount: read_data = ep_count[index_q[5:3]][index_q[2:0]];
      RegionPortCount: read_data = port_count[index_q[6:2]][index_q[1:0]];
      default: read_data = '0;
    endcase
  end

  // Response
  logic pready_load;

  assign pready_load = pready_q != (state_q == StateAccess);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      if (pready_load) begin
        pready_q <= state_q == StateAccess;
      end
      if (state_q == StateAccess) begin
        pslverr_q <= refused;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StateAccess && !write_q) begin
      prdata_q <= read_data;
    end
  end

  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.prdata  = prdata_q;
    apb_resp_o.pready  = pready_q;
    apb_resp_o.pslverr = pslverr_q;
  end

  // Configuration out
  always_comb begin
    cfg_o                  = '0;
    cfg_o.group_id         = group_id_q;
    cfg_o.router_id        = router_id_q;
    cfg_o.num_groups       = num_groups_q;
    cfg_o.num_routers      = num_routers_q;
    cfg_o.port             = port_q;
    cfg_o.localport        = localport_q;
    cfg_o.owner            = owner_q;
    cfg_o.class_cap_local  = cap_local_q;
    cfg_o.class_cap_global = cap_global_q;
    cfg_o.mode             = mode_q;
    cfg_o.ugal_threshold   = ugal_threshold_q;
    cfg_o.sleep_penalty    = sleep_penalty_q;
    cfg_o.idle_time        = idle_time_q;
    cfg_o.wake_latency     = wake_latency_q;
    cfg_o.lifetime         = lifetime_q;
    cfg_o.timeout          = timeout_q;
    cfg_o.incarnation      = incarnation_q;
    cfg_o.enable           = enable_q;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // APB master behaviour assumed by the access sequence
  a_apb_access_held :
  assert property (apb_req_i.psel && apb_req_i.penable && !pready_q |=> apb_req_i.psel && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));
  a_apb_wdata_held :
  assert property (apb_req_i.psel && apb_req_i.pwrite && !pready_q |=> $stable(apb_req_i.pwdata));

  // Responses
  a_ready_in_access :
  assert property (pready_q |-> apb_req_i.psel && apb_req_i.penable);
  a_two_wait_states :
  assert property (apb_req_i.psel && apb_req_i.penable && state_q != StateRespond
                   |-> ##[1:2] pready_q);
  a_ready_one_cycle :
  assert property (pready_q |=> !pready_q);
  a_unmapped_zero :
  assert property (state_q == StateAccess && region_q == RegionNone && !write_q
                   |=> prdata_q == '0 && pslverr_q);
  a_routing_write_guard :
  assert property (write_allowed && access_q == AccessRwd |-> !enable_q && drained);
  a_write_with_ready :
  assert property (write_ok |-> pready_q);
  a_no_write_on_error :
  assert property (state_q == StateAccess && refused |=> $stable(cfg_o) ##1 $stable(cfg_o));
  a_irq_level :
  assert property (##1 irq_o == |(int_status_q & int_mask_q));
  a_ep_drained_known :
  assert property (!$isunknown({router_drained_i, ep_drained_i}));
`endif

endmodule
