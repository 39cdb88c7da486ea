// Endpoint request side.
// Line requests from the burst splitter wait one cycle in a decide register, take a tracking-table
// entry in issue order and become request packets on the flit stream to the network interface. A
// write that may meet an older write of its ID to its line is checked on its way into the decide
// register and is set aside after taking its entry, so the lines behind it keep going. A line whose
// node ID failed decode still takes an entry, which completes at once with DECERR and sends nothing.
module cj_ep_request #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    localparam int unsigned IndexWidth = $clog2(Cfg.track_entries)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cj_pkg::router_cfg_t                           cfg_i,
    input  logic                [  cj_pkg::TermWidth-1:0] terminal_i,
    input  axi_req_t                                      axi_req_i,
    output logic                                          aw_ready_o,
    output logic                                          ar_ready_o,
    output logic                                          w_ready_o,
    // tracking table allocation
    output logic                                          alloc_valid_o,
    input  logic                                          alloc_ready_i,
    output cj_pkg::ep_line_t                              alloc_line_o,
    output logic                                          alloc_held_o,
    input  logic                [         IndexWidth-1:0] alloc_index_i,
    input  logic                [cj_pkg::TagGenWidth-1:0] alloc_generation_i,
    // set-aside write released, and counted write completed
    output logic                                          release_valid_o,
    output logic                [         IndexWidth-1:0] release_index_o,
    input  logic                                          complete_valid_i,
    input  logic                [         IndexWidth-1:0] complete_index_i,
    // request flits
    output cj_pkg::flit_t                                 req_flit_o,
    input  logic                                          req_ready_i,
    output logic                                          event_request_o,
    output logic                                          event_decerr_o,
    output logic                                          idle_o
);

  import cj_pkg::*;

  typedef struct packed {
    head_t                     head;
    logic [2*AxiDataWidth-1:0] data;
    logic                      upper_only;
  } packet_t;

  localparam int unsigned FoldWidth = Cfg.signature_width;
  localparam int unsigned SignatureWidth = AxiIdWidth + FoldWidth;

  typedef logic [SignatureWidth-1:0] signature_t;

  // The ID is kept whole, so only writes of one ID can meet by a fold collision
  function automatic signature_t signature_of(logic [AxiIdWidth-1:0] id,
                                              logic [LineAddrWidth-1:0] line);
    logic [FoldWidth-1:0] fold;
    fold = '0;
    for (int i = 0; i < LineAddrWidth; i++) begin
      fold[i%FoldWidth] ^= line[i];
    end
    return {id, fold};
  endfunction

  logic                          line_valid;
  logic                          line_ready;
  ep_line_t                      line;
  logic     [2*AxiDataWidth-1:0] line_data;
  logic                          split_idle;

  cj_ep_split #(
      .axi_req_t(axi_req_t)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .axi_req_i   (axi_req_i),
      .aw_ready_o  (aw_ready_o),
      .ar_ready_o  (ar_ready_o),
      .w_ready_o   (w_ready_o),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_o      (line),
      .line_data_o (line_data),
      .decerr_o    (event_decerr_o),
      .idle_o      (split_idle)
  );

  // Decide register
  // The hazard check of a line is made as it enters, and compared with the line ahead of it, which
  // takes its entry in that cycle. Set-aside writes only leave the FIFO, so a line found clear stays
  // clear while it waits here.
  logic                            decide_valid_q;
  ep_line_t                        decide_line_q;
  logic       [2*AxiDataWidth-1:0] decide_data_q;
  signature_t                      decide_signature_q;
  logic                            decide_conflict_q;
  signature_t                      line_signature;
  logic                            line_counted;
  logic                            decide_counted;
  logic                            check_match;
  logic                            conflict;
  logic                            load;
  logic                            fire;

  assign line_signature = signature_of(line.id, line.line);
  assign line_counted = line.write && !line.decerr;
  assign decide_counted = decide_line_q.write && !decide_line_q.decerr;
  assign conflict = line_counted && (check_match
      || (decide_valid_q && decide_counted && decide_signature_q == line_signature));
  assign load = line_valid && (!decide_valid_q || fire);
  assign line_ready = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q    <= 1'b0;
      decide_conflict_q <= 1'b0;
    end else if (load) begin
      decide_valid_q    <= 1'b1;
      decide_conflict_q <= conflict;
    end else if (fire) begin
      decide_valid_q    <= 1'b0;
      decide_conflict_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      decide_line_q      <= line;
      decide_data_q      <= line_data;
      decide_signature_q <= line_signature;
    end
  end

  // Allocation
  // A release takes the packet queue and the tracking table's epoch port, so no line takes an
  // entry in that cycle.
  logic    packet_ready;
  logic    packet_valid;
  packet_t packet_in;
  packet_t packet;
  packet_t release_packet;
  logic    packet_pop;
  logic    aside_full;
  logic    hold_empty;
  logic    direct;

  assign alloc_valid_o = decide_valid_q && !release_valid_o
      && (decide_line_q.decerr || (decide_conflict_q ? !aside_full : packet_ready));
  assign alloc_line_o = decide_line_q;
  assign alloc_held_o = decide_conflict_q;
  assign fire = alloc_valid_o && alloc_ready_i;
  assign direct = fire && decide_counted && !decide_conflict_q;

  // Head build
  logic lower_used;
  logic upper_used;

  assign lower_used = |decide_line_q.mask[MaskWidth/2-1:0];
  assign upper_used = |decide_line_q.mask[MaskWidth-1:MaskWidth/2];

  always_comb begin
    packet_in = '0;
    packet_in.head.dst = node_id_t'(decide_line_q.line[LineAddrWidth-1-:NodeWidth]);
    packet_in.head.src = '{group: cfg_i.group_id, router: cfg_i.router_id, term: terminal_i};
    packet_in.head.kind = decide_line_q.write ? KindWriteReq : KindReadReq;
    packet_in.head.length = !decide_line_q.write ? 2'd1 : (lower_used && upper_used) ? 2'd3 : 2'd2;
    packet_in.head.tag.incarnation = cfg_i.incarnation;
    packet_in.head.tag.generation = alloc_generation_i;
    packet_in.head.tag.index = TagIndexWidth'(alloc_index_i);
    packet_in.head.line = decide_line_q.line;
    packet_in.head.mask = decide_line_q.mask;
    packet_in.head.prot = decide_line_q.prot;
    packet_in.head.cache = decide_line_q.cache;
    packet_in.head.qos = decide_line_q.qos;
    packet_in.head.resp = RespOkay;
    packet_in.data = decide_data_q;
    packet_in.upper_only = upper_used && !lower_used;
  end

  // Set-aside writes
  cj_ep_hold #(
      .Cfg     (Cfg),
      .packet_t(packet_t)
  ) u_hold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .check_signature_i(line_signature),
      .check_match_o    (check_match),
      .sent_valid_i     (direct),
      .aside_valid_i    (fire && decide_conflict_q),
      .alloc_index_i    (alloc_index_i),
      .alloc_signature_i(decide_signature_q),
      .alloc_packet_i   (packet_in),
      .aside_full_o     (aside_full),
      .release_ready_i  (packet_ready),
      .release_valid_o  (release_valid_o),
      .release_index_o  (release_index_o),
      .release_packet_o (release_packet),
      .complete_valid_i (complete_valid_i),
      .complete_index_i (complete_index_i),
      .empty_o          (hold_empty)
  );

  cj_fifo #(
      .T    (packet_t),
      .Depth(2)
  ) u_packets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(release_valid_o || (fire && !decide_line_q.decerr && !decide_conflict_q)),
      .push_ready_o(packet_ready),
      .push_data_i (release_valid_o ? release_packet : packet_in),
      .pop_valid_o (packet_valid),
      .pop_ready_i (packet_pop),
      .pop_data_o  (packet),
      /* verilator lint_off PINCONNECTEMPTY */  // ready alone limits the packet queue
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Flit sender
  logic [1:0] flit_index_q;
  logic       flit_tail;

  assign flit_tail  = flit_index_q == packet.head.length - 2'd1;
  assign packet_pop = packet_valid && req_ready_i && flit_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_index_q <= '0;
    end else if (packet_valid && req_ready_i) begin
      flit_index_q <= flit_tail ? '0 : flit_index_q + 2'd1;
    end
  end

  always_comb begin
    req_flit_o       = '0;
    req_flit_o.valid = packet_valid;
    req_flit_o.head  = flit_index_q == 2'd0;
    req_flit_o.tail  = flit_tail;
    unique case (flit_index_q)
      2'd0: req_flit_o.data = packet.head;
      2'd1:
      req_flit_o.data = packet.upper_only ? packet.data[2*AxiDataWidth-1:AxiDataWidth]
                                                : packet.data[AxiDataWidth-1:0];
      default: req_flit_o.data = packet.data[2*AxiDataWidth-1:AxiDataWidth];
    endcase
  end

  assign event_request_o = packet_valid && req_ready_i && flit_index_q == 2'd0;
  assign idle_o = split_idle && !packet_valid && !line_valid && !decide_valid_q && hold_empty;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_flit_held :
  assert property (req_flit_o.valid && !req_ready_i |=> req_flit_o.valid && $stable(req_flit_o));
  a_release_alone :
  assert property (release_valid_o |-> !alloc_valid_o);
  a_held_counted :
  assert property (decide_valid_q && decide_conflict_q |-> decide_counted);
`endif

endmodule
