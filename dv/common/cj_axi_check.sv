// AXI4 protocol and order checker for one port pair
module cj_axi_check #(
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t,
    parameter bit BlockManager = 1'b0,
    parameter int unsigned HeldEdges = 2,
    parameter int unsigned MemoryIds = 64
) (
    input logic      clk_i,
    input logic      rst_ni,
    input axi_req_t  req_i,
    input axi_resp_t resp_i
);
  import cj_pkg::*;

  localparam int unsigned IdCount = 1 << AxiIdWidth;

  typedef struct packed {
    logic [63:0] sequence_number;
    logic [7:0]  len;
    logic        decerr;
  } burst_t;

  // Handshakes
  logic aw_fire, w_fire, b_fire, ar_fire, r_fire;
  assign aw_fire = req_i.aw_valid && resp_i.aw_ready;
  assign w_fire  = req_i.w_valid && resp_i.w_ready;
  assign b_fire  = resp_i.b_valid && req_i.b_ready;
  assign ar_fire = req_i.ar_valid && resp_i.ar_ready;
  assign r_fire  = resp_i.r_valid && req_i.r_ready;

  // Edges since the release
  longint unsigned edges_q;
  logic held;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_q <= 0;
    else edges_q <= edges_q + 1;
  end

  assign held = !rst_ni || edges_q < longint'(HeldEdges);

  // Outputs of the block
  logic [4:0] block_out;
  assign block_out = BlockManager ?
      {req_i.aw_valid, req_i.w_valid, req_i.ar_valid, req_i.b_ready, req_i.r_ready} :
      {resp_i.aw_ready, resp_i.w_ready, resp_i.ar_ready, resp_i.b_valid, resp_i.r_valid};

  // Outstanding bursts
  logic [63:0] aw_count_q;
  logic [63:0] w_done_q;
  int unsigned w_beat_q;
  logic [7:0] w_lens[$];
  int unsigned w_early[$];
  burst_t writes[IdCount][$];
  burst_t reads[IdCount][$];
  int unsigned r_beat_q[IdCount];
  logic r_open_q;
  logic [AxiIdWidth-1:0] r_open_id_q;

  function automatic logic decode_error(logic [AxiAddrWidth-1:0] addr);
    return !BlockManager && addr[35:32] >= 4'd8 && addr[35:32] <= 4'd14;
  endfunction

  function automatic logic wrap_len_ok(logic [7:0] len);
    return len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_done_q <= '0;
      w_beat_q <= 0;
      w_lens.delete();
      w_early.delete();
      for (int id = 0; id < IdCount; id++) begin
        writes[id].delete();
        reads[id].delete();
        r_beat_q[id] <= 0;
      end
      r_open_q <= 1'b0;
      r_open_id_q <= '0;
    end else begin
      logic b_known, r_known;
      b_known = b_fire && writes[resp_i.b.id].size() != 0;
      r_known = r_fire && reads[resp_i.r.id].size() != 0;

      // Responses, ahead of requests taken at the same edge
      if (b_known) void'(writes[resp_i.b.id].pop_front());
      if (r_known) begin
        if (resp_i.r.last) begin
          void'(reads[resp_i.r.id].pop_front());
          r_beat_q[resp_i.r.id] <= 0;
          r_open_q <= 1'b0;
        end else begin
          r_beat_q[resp_i.r.id] <= r_beat_q[resp_i.r.id] + 1;
          r_open_q <= 1'b1;
          r_open_id_q <= resp_i.r.id;
        end
      end

      // Write address
      if (aw_fire) begin
        writes[req_i.aw.id].push_back('{aw_count_q, req_i.aw.len, decode_error(req_i.aw.addr)});
        aw_count_q <= aw_count_q + 1;
        if (w_early.size() != 0) void'(w_early.pop_front());
        else w_lens.push_back(req_i.aw.len);
      end

      // Write data, which may lead its address
      if (w_fire) begin
        if (req_i.w.last) begin
          w_beat_q <= 0;
          w_done_q <= w_done_q + 1;
          if (w_lens.size() != 0) void'(w_lens.pop_front());
          else w_early.push_back(w_beat_q + 1);
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end

      if (ar_fire) reads[req_i.ar.id].push_back('{64'd0, req_i.ar.len, decode_error(req_i.ar.addr)});
    end
  end

  // Rules on the values before this edge
  logic w_known;
  logic [7:0] w_len;
  logic w_count_bad;
  logic w_early_bad;
  int unsigned w_early_seen;
  logic b_orphan;
  logic b_before_data;
  logic b_code_bad;
  burst_t b_head;
  logic r_orphan;
  logic r_last_bad;
  logic r_code_bad;
  logic r_interleaved;
  burst_t r_head;
  int unsigned r_beat;
  logic aw_id_busy;
  logic ar_id_busy;

  always_comb begin
    w_known = w_lens.size() != 0 || (aw_fire && w_early.size() == 0);
    w_len = (w_lens.size() != 0) ? w_lens[0] : req_i.aw.len;
    w_count_bad = w_fire && w_known && (w_beat_q > 32'(w_len) || req_i.w.last != (w_beat_q == 32'(w_len)));
    w_early_seen = (w_early.size() != 0) ? w_early[0] : 0;
    w_early_bad = aw_fire && w_early.size() != 0 && w_early_seen != 32'(req_i.aw.len) + 1;

    b_head = (writes[resp_i.b.id].size() != 0) ? writes[resp_i.b.id][0] : '0;
    b_orphan = resp_i.b_valid && writes[resp_i.b.id].size() == 0;
    b_before_data = resp_i.b_valid && !b_orphan && b_head.sequence_number >= w_done_q;
    b_code_bad = resp_i.b_valid && (resp_i.b.resp == RespExOkay || (!b_orphan && b_head.decerr
        && resp_i.b.resp != RespDecerr));

    r_head = (reads[resp_i.r.id].size() != 0) ? reads[resp_i.r.id][0] : '0;
    r_beat = r_beat_q[resp_i.r.id];
    r_orphan = resp_i.r_valid && reads[resp_i.r.id].size() == 0;
    r_last_bad = r_fire && !r_orphan && (r_beat > 32'(r_head.len) || resp_i.r.last != (r_beat == 32'(r_head.len)));
    r_code_bad = resp_i.r_valid && (resp_i.r.resp == RespExOkay || (!r_orphan && r_head.decerr
        && resp_i.r.resp != RespDecerr));
    r_interleaved = !BlockManager && resp_i.r_valid && r_open_q && resp_i.r.id != r_open_id_q;

    aw_id_busy = aw_fire && (writes[req_i.aw.id].size() != 0 || reads[req_i.aw.id].size() != 0);
    ar_id_busy = ar_fire && (writes[req_i.ar.id].size() != 0 || reads[req_i.ar.id].size() != 0
        || (aw_fire && req_i.aw.id == req_i.ar.id));
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset
  a_quiet_in_reset :
  assert property (held |-> block_out == '0)
  else $error("%m: AXI outputs {AW, W, AR, B, R} = %b with reset asserted or %0d edges after release, expected 0",
              block_out, edges_q);

  // Valid held and payload stable until the handshake
  a_aw_stable :
  assert property (disable iff (!rst_ni) req_i.aw_valid && !resp_i.aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  else $error("%m: AW valid %0d ID %h, expected held and stable from the edge before", req_i.aw_valid, req_i.aw.id);
  a_w_stable :
  assert property (disable iff (!rst_ni) req_i.w_valid && !resp_i.w_ready |=> req_i.w_valid && $stable(req_i.w))
  else $error("%m: W valid %0d last %0d, expected held and stable from the edge before", req_i.w_valid, req_i.w.last);
  a_ar_stable :
  assert property (disable iff (!rst_ni) req_i.ar_valid && !resp_i.ar_ready |=> req_i.ar_valid && $stable(req_i.ar))
  else $error("%m: AR valid %0d ID %h, expected held and stable from the edge before", req_i.ar_valid, req_i.ar.id);
  a_b_stable :
  assert property (disable iff (!rst_ni) resp_i.b_valid && !req_i.b_ready |=> resp_i.b_valid && $stable(resp_i.b))
  else $error("%m: B valid %0d ID %h, expected held and stable from the edge before", resp_i.b_valid, resp_i.b.id);
  a_r_stable :
  assert property (disable iff (!rst_ni) resp_i.r_valid && !req_i.r_ready |=> resp_i.r_valid && $stable(resp_i.r))
  else $error("%m: R valid %0d ID %h last %0d, expected held and stable from the edge before", resp_i.r_valid,
              resp_i.r.id, resp_i.r.last);

  // Write data against its address
  a_w_count :
  assert property (disable iff (!rst_ni) !w_count_bad)
  else $error("%m: W beat %0d with WLAST %0d, AWLEN %0d, %0d edges after release", w_beat_q, req_i.w.last, w_len,
              edges_q);
  a_w_early_count :
  assert property (disable iff (!rst_ni) !w_early_bad)
  else $error("%m: AW ID %h AWLEN %0d, its W burst had %0d beats", req_i.aw.id, req_i.aw.len, w_early_seen);

  // Responses against requests outstanding, in order per ID
  a_b_outstanding :
  assert property (disable iff (!rst_ni) !b_orphan)
  else $error("%m: B for ID %h with no write outstanding, %0d edges after release", resp_i.b.id, edges_q);
  a_b_after_data :
  assert property (disable iff (!rst_ni) !b_before_data)
  else $error("%m: B for ID %h before the last W beat of its burst (AW %0d, %0d W bursts done)", resp_i.b.id,
              b_head.sequence_number, w_done_q);
  a_b_code :
  assert property (disable iff (!rst_ni) !b_code_bad)
  else $error("%m: B for ID %h BRESP %0d, expected %0s", resp_i.b.id, resp_i.b.resp,
              b_head.decerr ? "DECERR" : "no EXOKAY");
  a_r_outstanding :
  assert property (disable iff (!rst_ni) !r_orphan)
  else $error("%m: R for ID %h with no read outstanding, %0d edges after release", resp_i.r.id, edges_q);
  a_r_last :
  assert property (disable iff (!rst_ni) !r_last_bad)
  else $error("%m: R for ID %h beat %0d RLAST %0d, ARLEN %0d of the oldest read", resp_i.r.id, r_beat,
              resp_i.r.last, r_head.len);
  a_r_code :
  assert property (disable iff (!rst_ni) !r_code_bad)
  else $error("%m: R for ID %h beat %0d RRESP %0d, expected %0s", resp_i.r.id, r_beat, resp_i.r.resp,
              r_head.decerr ? "DECERR" : "no EXOKAY");
  a_r_whole_bursts :
  assert property (disable iff (!rst_ni) !r_interleaved)
  else $error("%m: R for ID %h inside the open burst of ID %h", resp_i.r.id, r_open_id_q);

  if (BlockManager) begin : g_memory_port

    // Line transactions with entry IDs, nothing else
    a_ar_shape :
    assert property (disable iff (!rst_ni) req_i.ar_valid |-> req_i.ar.len == 8'd1 && req_i.ar.size == 3'd5
        && req_i.ar.burst == BurstIncr && req_i.ar.addr[5:0] == '0 && !req_i.ar.lock && req_i.ar.region == '0
        && req_i.ar.user == '0 && 32'(req_i.ar.id) < MemoryIds)
    else $error("%m: AR ID %h addr %h len %0d size %0d burst %0d lock %0d region %0d user %0d, expected a line read",
                req_i.ar.id, req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst, req_i.ar.lock,
                req_i.ar.region, req_i.ar.user);
    a_aw_shape :
    assert property (disable iff (!rst_ni) req_i.aw_valid |-> req_i.aw.len <= 8'd1 && req_i.aw.size == 3'd5
        && req_i.aw.burst == BurstIncr && req_i.aw.addr[4:0] == '0 && !(req_i.aw.len == 8'd1 && req_i.aw.addr[5])
        && !req_i.aw.lock && req_i.aw.region == '0 && req_i.aw.user == '0 && 32'(req_i.aw.id) < MemoryIds)
    else $error("%m: AW ID %h addr %h len %0d size %0d burst %0d lock %0d region %0d user %0d, expected a line write",
                req_i.aw.id, req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst, req_i.aw.lock,
                req_i.aw.region, req_i.aw.user);
    a_w_user :
    assert property (disable iff (!rst_ni) req_i.w_valid |-> req_i.w.user == '0)
    else $error("%m: W user %0d, expected 0", req_i.w.user);

    // An entry is one transaction, which also bounds the transactions outstanding
    a_aw_id_free :
    assert property (disable iff (!rst_ni) !aw_id_busy)
    else $error("%m: AW ID %h taken while a transaction of that ID is outstanding", req_i.aw.id);
    a_ar_id_free :
    assert property (disable iff (!rst_ni) !ar_id_busy)
    else $error("%m: AR ID %h taken while a transaction of that ID is outstanding", req_i.ar.id);

  end else begin : g_initiator_port

    // Bursts the cluster may issue
    a_aw_legal :
    assert property (disable iff (!rst_ni) req_i.aw_valid |-> req_i.aw.size <= 3'd5 && req_i.aw.burst != 2'd3
        && (req_i.aw.burst != BurstWrap || (wrap_len_ok(req_i.aw.len)
        && (6'(req_i.aw.addr[4:0]) & ((6'd1 << req_i.aw.size) - 6'd1)) == '0)))
    else $error("%m: AW ID %h addr %h len %0d size %0d burst %0d is not a legal burst", req_i.aw.id, req_i.aw.addr,
                req_i.aw.len, req_i.aw.size, req_i.aw.burst);
    a_ar_legal :
    assert property (disable iff (!rst_ni) req_i.ar_valid |-> req_i.ar.size <= 3'd5 && req_i.ar.burst != 2'd3
        && (req_i.ar.burst != BurstWrap || (wrap_len_ok(req_i.ar.len)
        && (6'(req_i.ar.addr[4:0]) & ((6'd1 << req_i.ar.size) - 6'd1)) == '0)))
    else $error("%m: AR ID %h addr %h len %0d size %0d burst %0d is not a legal burst", req_i.ar.id, req_i.ar.addr,
                req_i.ar.len, req_i.ar.size, req_i.ar.burst);

  end

endmodule
