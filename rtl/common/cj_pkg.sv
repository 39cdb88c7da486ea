// Cluj-DFR shared configuration, packet and bus definitions
package cj_pkg;

  // Fixed field widths of the wire format
  localparam int unsigned FlitWidth = 256;
  localparam int unsigned VcWidth = 3;
  localparam int unsigned PortWidth = 5;
  localparam int unsigned GroupWidth = 8;
  localparam int unsigned RouterWidth = 4;
  localparam int unsigned TermWidth = 4;
  localparam int unsigned NodeWidth = GroupWidth + RouterWidth + TermWidth;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned StampWidth = 18;
  localparam int unsigned RankWidth = 4;
  localparam int unsigned TagIndexWidth = 9;
  localparam int unsigned TagGenWidth = 7;
  localparam int unsigned IncarnationWidth = 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiUserWidth = 1;
  localparam int unsigned LineAddrWidth = AxiAddrWidth - LineOffsetWidth;
  localparam int unsigned MaskWidth = LineBytes;
  localparam int unsigned MaxGroups = 129;
  localparam int unsigned MaxRouters = 16;
  localparam int unsigned MaxLinks = MaxGroups - 1;
  localparam int unsigned LinkWidth = 7;
  localparam int unsigned CountWidth = 10;

  // Terminal numbers inside a node ID
  localparam int unsigned NumClusterTerms = 8;
  localparam logic [TermWidth-1:0] LoopTerm = 4'd15;

  // Build-time sizes; the defaults are the product
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_vcs;
    int unsigned num_terminals;
    int unsigned deep_first;
    int unsigned deep_last;
    int unsigned loop_port;
    int unsigned shallow_depth;
    int unsigned deep_depth;
    int unsigned eject_depth;
    int unsigned column_depth;
    int unsigned subswitch;
    int unsigned track_entries;
    int unsigned reorder_lines;
    int unsigned target_entries;
    int unsigned set_aside_depth;
    int unsigned signature_width;
    int unsigned held_writes;
    int unsigned macro_bits;
  } cfg_t;

  localparam cfg_t DefaultCfg = '{
      num_ports: 32,
      num_vcs: 6,
      num_terminals: 8,
      deep_first: 23,
      deep_last: 30,
      loop_port: 31,
      shallow_depth: 64,
      deep_depth: 512,
      eject_depth: 50,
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

  function automatic int unsigned port_depth(cfg_t cfg, int unsigned port);
    return (port >= cfg.deep_first && port <= cfg.deep_last) ? cfg.deep_depth : cfg.shallow_depth;
  endfunction

  // Node IDs
  typedef struct packed {
    logic [GroupWidth-1:0]  group;
    logic [RouterWidth-1:0] router;
    logic [TermWidth-1:0]   term;
  } node_id_t;

  // Packet kinds; kind[1] is the message class
  typedef enum logic [1:0] {
    KindReadReq   = 2'd0,
    KindWriteReq  = 2'd1,
    KindReadResp  = 2'd2,
    KindWriteResp = 2'd3
  } kind_e;

  localparam logic ClassRequest = 1'b0;
  localparam logic ClassResponse = 1'b1;
  localparam int unsigned VcsPerClass = 3;

  // AXI response codes
  typedef enum logic [1:0] {
    RespOkay   = 2'd0,
    RespExOkay = 2'd1,
    RespSlverr = 2'd2,
    RespDecerr = 2'd3
  } resp_e;

  typedef struct packed {
    logic [IncarnationWidth-1:0] incarnation;
    logic [TagGenWidth-1:0]      generation;
    logic [TagIndexWidth-1:0]    index;
  } tag_t;

  typedef struct packed {
    logic                  nonminimal;
    logic [GroupWidth-1:0] intermediate;
    logic                  progressive;
  } route_state_t;

  // Head flit payload, packed into the 256 data bits (reserved bits are zero)
  localparam int unsigned HeadUsedWidth = 2 * NodeWidth + 2 + 2 + PortWidth + $bits(route_state_t)
      + AgeWidth + $bits(tag_t) + LineAddrWidth + MaskWidth + 3 + 4 + 4 + 2 + 1 + StampWidth;

  typedef struct packed {
    logic [FlitWidth-HeadUsedWidth-1:0] reserved;
    logic [StampWidth-1:0]              stamp;
    logic                               poison;
    resp_e                              resp;
    logic [3:0]                         qos;
    logic [3:0]                         cache;
    logic [2:0]                         prot;
    logic [MaskWidth-1:0]               mask;
    logic [LineAddrWidth-1:0]           line;
    tag_t                               tag;
    logic [AgeWidth-1:0]                age;
    route_state_t                       route;
    logic [PortWidth-1:0]               lookahead;
    logic [1:0]                         length;
    kind_e                              kind;
    node_id_t                           src;
    node_id_t                           dst;
  } head_t;

  // Link flit channel and credit lane
  typedef struct packed {
    logic                 valid;
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [VcWidth-1:0]   vc;
    logic [FlitWidth-1:0] data;
  } flit_t;

  typedef struct packed {
    logic               valid;
    logic [VcWidth-1:0] vc;
  } credit_t;

  // Port roles as programmed over APB
  typedef enum logic [2:0] {
    RoleDisabled = 3'd0,
    RoleTerminal = 3'd1,
    RoleLocal    = 3'd2,
    RoleGlobal   = 3'd3,
    RoleLoopback = 3'd4
  } role_e;

  // Neighbour is the far router for a local port and the link offset for a global port
  typedef struct packed {
    role_e                role;
    logic [LinkWidth-1:0] neighbour;
  } port_cfg_t;

  typedef struct packed {
    logic [RouterWidth-1:0] router;
    logic [PortWidth-1:0]   port;
  } owner_t;

  // Routing modes per class
  typedef enum logic [1:0] {
    ModeMinimal     = 2'd0,
    ModeValiant     = 2'd1,
    ModeUgalLocal   = 2'd2,
    ModeProgressive = 2'd3
  } mode_e;

  // Run-time configuration from the register block
  typedef struct packed {
    logic [GroupWidth-1:0]                      group_id;
    logic [RouterWidth-1:0]                     router_id;
    logic [GroupWidth:0]                        num_groups;
    logic [RouterWidth:0]                       num_routers;
    port_cfg_t [31:0]                           port;
    logic [MaxRouters-1:0][MaxRouters-1:0][PortWidth-1:0] localport;
    owner_t [MaxLinks-1:0]                      owner;
    logic [1:0][CountWidth-1:0]                 class_cap_local;
    logic [1:0][CountWidth-1:0]                 class_cap_global;
    mode_e [1:0]                                mode;
    logic [7:0]                                 ugal_threshold;
    logic [CountWidth-1:0]                      sleep_penalty;
    logic [15:0]                                idle_time;
    logic [15:0]                                wake_latency;
    logic [AgeWidth-1:0]                        lifetime;
    logic [19:0]                                timeout;
    logic [IncarnationWidth-1:0]                incarnation;
    logic                                       enable;
  } router_cfg_t;

  // Allocation candidate of one input VC: its next head that has not yet crossed
  // the switch. allocated is set once the head has drawn its packet's credits.
  typedef struct packed {
    logic                 valid;
    logic                 allocated;
    logic [1:0]           length;
    logic [PortWidth-1:0] port;
    logic [VcWidth-1:0]   out_vc;
    logic [RankWidth-1:0] rank;
    logic                 bank;
  } vc_cand_t;

  // Packet of one input on its way through the switch, from the cycle after its
  // head's grant to its tail's grant, with the flit at the front of its VC
  typedef struct packed {
    logic               active;
    logic [VcWidth-1:0] vc;
    logic               flit_valid;
    logic               flit_tail;
    logic               flit_bank;
  } send_t;

  // Output side of a link, as the link guard sees it: down, up with packets of the
  // down period still to discard, or up
  typedef enum logic [1:0] {
    LinkDown  = 2'd0,
    LinkFlush = 2'd1,
    LinkUp    = 2'd2
  } link_state_e;

  // Reserved flits per VC in every receiving buffer: one packet of the largest size
  localparam int unsigned MaxPacketFlits = 3;

  // Grant to one input port
  typedef struct packed {
    logic               valid;
    logic [VcWidth-1:0] vc;
  } in_grant_t;

  // AXI4 channels
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [3:0]              region;
    logic [AxiUserWidth-1:0] user;
  } axi_ax_t;

  typedef axi_ax_t axi_aw_t;
  typedef axi_ax_t axi_ar_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
    logic [AxiUserWidth-1:0] user;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    resp_e                   resp;
    logic [AxiUserWidth-1:0] user;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    resp_e                   resp;
    logic                    last;
    logic [AxiUserWidth-1:0] user;
  } axi_r_t;

  typedef struct packed {
    axi_aw_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ar_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_resp_t;

  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;

  // APB4
  typedef struct packed {
    logic [11:0] paddr;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } apb_resp_t;

  // Helpers
  function automatic logic class_of_kind(kind_e kind);
    return kind[1];
  endfunction

  function automatic logic [VcWidth-1:0] vc_of(logic msg_class, logic [1:0] hops);
    return msg_class ? VcWidth'(VcsPerClass + hops) : VcWidth'(hops);
  endfunction

  function automatic logic class_of_vc(logic [VcWidth-1:0] vc);
    return vc >= VcWidth'(VcsPerClass);
  endfunction

  // Age after waiting from stamp to now, saturated at the largest age
  function automatic logic [AgeWidth-1:0] aged(logic [AgeWidth-1:0] age, logic [StampWidth-1:0] now,
                                               logic [StampWidth-1:0] stamp);
    logic [StampWidth-1:0] waited;
    logic [  StampWidth:0] sum;
    waited = now - stamp;
    sum = (StampWidth + 1)'(age) + (StampWidth + 1)'(waited);
    return sum[StampWidth:AgeWidth] != '0 ? '1 : sum[AgeWidth-1:0];
  endfunction

  // Crossbar grant of one (row, output): input offset inside the row. A head grant
  // reserves column slots for its whole packet.
  typedef struct packed {
    logic       valid;
    logic       head;
    logic [1:0] length;
    logic [1:0] offset;
  } xbar_grant_t;

  // Endpoint line request, one per 64-byte line of an AXI burst
  localparam int unsigned BurstLinesWidth = 9;

  typedef struct packed {
    logic                       write;
    logic                       decerr;
    logic                       first;
    logic                       last;
    logic [BurstLinesWidth-1:0] lines;
    logic [AxiIdWidth-1:0]      id;
    logic [LineAddrWidth-1:0]   line;
    logic [5:0]                 offset;
    logic [5:0]                 beats;
    logic [2:0]                 size;
    logic [5:0]                 wrap_mask;
    logic [2:0]                 prot;
    logic [3:0]                 cache;
    logic [3:0]                 qos;
    logic [MaskWidth-1:0]       mask;
  } ep_line_t;

  // Fields the response side needs to return one line
  typedef struct packed {
    logic [TagGenWidth-1:0] generation;
    logic [AxiIdWidth-1:0]  id;
    logic [5:0]             offset;
    logic [5:0]             beats;
    logic [2:0]             size;
    logic [5:0]             wrap_mask;
    logic                   last;
  } ep_deliver_t;

  // Congestion estimates and UGAL costs
  localparam int unsigned EstimateWidth = 11;
  localparam int unsigned CostWidth = 14;
  localparam int unsigned MaxGlobalPorts = 8;

  typedef logic [31:0][1:0][EstimateWidth-1:0] estimate_t;

  typedef struct packed {
    logic [MaxGlobalPorts-1:0]                          global_port;
    logic [MaxGlobalPorts-1:0][GroupWidth-1:0]          far_group;
    logic [1:0][MaxGlobalPorts-1:0][MaxGlobalPorts-1:0] ahead;
    logic [1:0][31:0][MaxGlobalPorts-1:0]               detour_wins;
  } ugal_table_t;

  // The longest minimal path has three links and the longest Valiant path five
  function automatic logic [CostWidth-1:0] minimal_cost(logic [EstimateWidth-1:0] estimate);
    return (CostWidth'(estimate) << 1) + CostWidth'(estimate);
  endfunction

  function automatic logic [CostWidth-1:0] detour_cost(logic [EstimateWidth-1:0] estimate,
                                                       logic [7:0] threshold);
    return (CostWidth'(estimate) << 2) + CostWidth'(estimate) + CostWidth'(threshold);
  endfunction

endpackage
