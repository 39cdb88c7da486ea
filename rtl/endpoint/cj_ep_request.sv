// Endpoint request side.
// Line requests from the burst splitter pass a counting filter, take a tracking-table entry and
// become request packets on the flit stream to the network interface. The filter counts writes
// in flight per hash of (ID, line) and holds a write while its bucket is non-zero. A line whose
// node ID failed decode still takes an entry, which completes at once with DECERR and sends nothing.
module cj_ep_request #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    localparam int unsigned IndexWidth = $clog2(Cfg.track_entries),
    localparam int unsigned HashWidth = $clog2(Cfg.filter_buckets)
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
    output logic                [          HashWidth-1:0] alloc_hash_o,
    input  logic                [         IndexWidth-1:0] alloc_index_i,
    input  logic                [cj_pkg::TagGenWidth-1:0] alloc_generation_i,
    // filter release when a counted write completes
    input  logic                                          release_valid_i,
    input  logic                [          HashWidth-1:0] release_hash_i,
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

  typedef logic [CountWidth-1:0] count_t;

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

  // Counting filter
  count_t [Cfg.filter_buckets-1:0] filter_q;
  logic   [         HashWidth-1:0] hash;
  logic                            counted;
  logic                            hold;

  assign hash = HashWidth'(line.id) ^ HashWidth'(line.line)
      ^ HashWidth'(line.line >> HashWidth) ^ HashWidth'(line.line >> (2 * HashWidth));
  assign counted = line.write && !line.decerr;
  assign hold = counted && filter_q[hash] != '0;

  // Allocation
  logic    packet_ready;
  logic    packet_valid;
  packet_t packet_in;
  packet_t packet;
  logic    packet_pop;
  logic    fire;

  assign alloc_valid_o = line_valid && !hold && (line.decerr || packet_ready);
  assign alloc_line_o  = line;
  assign alloc_hash_o  = hash;
  assign fire          = alloc_valid_o && alloc_ready_i;
  assign line_ready    = fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
    end else begin
      for (int b = 0; b < Cfg.filter_buckets; b++) begin
        if (fire && counted && HashWidth'(b) == hash) begin
          if (!(release_valid_i && release_hash_i == hash)) begin
            filter_q[b] <= filter_q[b] + 1'b1;
          end
        end else if (release_valid_i && HashWidth'(b) == release_hash_i) begin
          filter_q[b] <= filter_q[b] - 1'b1;
        end
      end
    end
  end

  // Head build
  logic lower_used;
  logic upper_used;

  assign lower_used = |line.mask[MaskWidth/2-1:0];
  assign upper_used = |line.mask[MaskWidth-1:MaskWidth/2];

  always_comb begin
    packet_in = '0;
    packet_in.head.dst = node_id_t'(line.line[LineAddrWidth-1-:NodeWidth]);
    packet_in.head.src = '{group: cfg_i.group_id, router: cfg_i.router_id, term: terminal_i};
    packet_in.head.kind = line.write ? KindWriteReq : KindReadReq;
    packet_in.head.length = !line.write ? 2'd1 : (lower_used && upper_used) ? 2'd3 : 2'd2;
    packet_in.head.tag.incarnation = cfg_i.incarnation;
    packet_in.head.tag.generation = alloc_generation_i;
    packet_in.head.tag.index = TagIndexWidth'(alloc_index_i);
    packet_in.head.line = line.line;
    packet_in.head.mask = line.mask;
    packet_in.head.prot = line.prot;
    packet_in.head.cache = line.cache;
    packet_in.head.qos = line.qos;
    packet_in.head.resp = RespOkay;
    packet_in.data = line_data;
    packet_in.upper_only = upper_used && !lower_used;
  end

  cj_fifo #(
      .T    (packet_t),
      .Depth(2)
  ) u_packets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fire && !line.decerr),
      .push_ready_o(packet_ready),
      .push_data_i (packet_in),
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
  assign idle_o = split_idle && !packet_valid && !line_valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_flit_held :
  assert property (req_flit_o.valid && !req_ready_i |=> req_flit_o.valid && $stable(req_flit_o));
  a_release_counted :
  assert property (release_valid_i |-> filter_q[release_hash_i] != '0);
`endif

endmodule
