// AR and AW are each taken into a one-entry slot, and every ready flag of the port is a flop
// loaded with the value it will have next cycle, so the cluster sees no logic behind it except
// the ENABLE gate on AWREADY and ARREADY. We walk one burst at a time from the slots, decode its
// node ID and split it into 64-byte lines. A read line leaves at once, a write line collects its
// W beats into a byte mask and two data words first. Consecutive beats in one line share a line
// request, except that every FIXED beat makes its own.
module cj_ep_split #(
    parameter type axi_req_t = cj_pkg::axi_req_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // decode fields and enable, AXI request fields
    input  cj_pkg::router_cfg_t                              cfg_i,
    input  axi_req_t                                         axi_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             aw_ready_o,
    output logic                                             ar_ready_o,
    output logic                                             w_ready_o,
    output logic                                             line_valid_o,
    input  logic                                             line_ready_i,
    output cj_pkg::ep_line_t                                 line_o,
    output logic                [2*cj_pkg::AxiDataWidth-1:0] line_data_o,
    output logic                                             decerr_o,
    output logic                                             idle_o
);

  import cj_pkg::*;

  localparam int unsigned WordBytes = AxiStrbWidth;

  // Burst state
  logic                           busy_q;
  logic                           write_q;
  logic                           decerr_q;
  logic                           first_q;
  logic     [BurstLinesWidth-1:0] lines_q;
  logic     [     AxiIdWidth-1:0] id_q;
  logic     [  LineAddrWidth-1:0] line_q;
  logic     [                5:0] offset_q;
  logic     [                8:0] remaining_q;
  logic     [                2:0] size_q;
  logic                           fixed_q;
  logic     [                5:0] wrap_mask_q;
  logic     [                2:0] wrap_lines_q;
  logic     [                2:0] prot_q;
  logic     [                3:0] cache_q;
  logic     [                3:0] qos_q;

  // Write collection within the current line
  logic     [                5:0] beat_addr_q;
  logic     [                5:0] beat_count_q;
  logic     [      MaskWidth-1:0] mask_q;
  logic     [ 2*AxiDataWidth-1:0] data_q;

  logic                           out_valid_q;
  ep_line_t                       out_q;
  logic     [ 2*AxiDataWidth-1:0] out_data_q;

  logic                           prefer_write_q;
  logic                           take_ar;
  logic                           take_aw;
  /* verilator lint_off UNUSEDSIGNAL */  // lock is ignored, region and user are not carried
  axi_ax_t                        ax;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           out_free;

  // Address slots
  // A slot takes a new request while it is empty or handing its burst on. The ready flops reset
  // low and first load at the edge that ends reset, so ready is low in reset and in the cycle
  // after it, as the parent's start flop would make it.
  logic                           ar_full_q;
  logic                           aw_full_q;
  axi_ax_t                        ar_q;
  axi_ax_t                        aw_q;
  logic                           ar_load;
  logic                           aw_load;
  logic                           ar_ready_q;
  logic                           aw_ready_q;
  logic                           w_ready_q;

  assign ar_ready_o = ar_ready_q && cfg_i.enable;
  assign aw_ready_o = aw_ready_q && cfg_i.enable;
  assign w_ready_o  = w_ready_q;
  assign ar_load    = ar_ready_o && axi_req_i.ar_valid;
  assign aw_load    = aw_ready_o && axi_req_i.aw_valid;

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= axi_req_i.ar;
    end
    if (aw_load) begin
      aw_q <= axi_req_i.aw;
    end
  end

  // Burst pick
  assign out_free = !out_valid_q || line_ready_i;
  assign take_ar = !busy_q && ar_full_q && (!aw_full_q || !prefer_write_q);
  assign take_aw = !busy_q && aw_full_q && !take_ar;
  assign ax = take_aw ? aw_q : ar_q;

  // Node decode
  node_id_t node;
  logic     node_ok;

  assign node = node_id_t'(ax.addr[AxiAddrWidth-1-:NodeWidth]);
  assign node_ok = (node.term < TermWidth'(NumClusterTerms)
      && {1'b0, node.group} < cfg_i.num_groups && {1'b0, node.router} < cfg_i.num_routers)
      || (node.term == LoopTerm && node.group == cfg_i.group_id
      && node.router == cfg_i.router_id);

  // Burst geometry
  logic [5:0] step_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the line number of the last beat counts
  logic [13:0] incr_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [9:0] wrap_bytes;
  logic [8:0] incr_lines;
  logic [BurstLinesWidth-1:0] burst_lines;
  logic [5:0] start_offset;

  assign step_mask = 6'((7'd1 << ax.size) - 7'd1);
  assign start_offset = ax.addr[5:0] & ~step_mask;
  assign incr_end = {2'b0, ax.addr[11:6], start_offset} + (14'(ax.len) << ax.size);
  assign incr_lines = 9'(incr_end[13:6]) - 9'(ax.addr[11:6]) + 9'd1;
  assign wrap_bytes = 10'((11'(ax.len) + 11'd1) << ax.size);

  logic [5:0] wrap_mask_new;
  logic [2:0] wrap_lines_new;

  assign wrap_mask_new = (ax.burst == BurstWrap && wrap_bytes <= 10'd64) ? 6'(wrap_bytes - 10'd1) : '0;
  assign wrap_lines_new = (ax.burst == BurstWrap && wrap_bytes > 10'd64) ? 3'(wrap_bytes[9:6] - 4'd1) : '0;

  always_comb begin
    unique case (ax.burst)
      BurstFixed: burst_lines = 9'(ax.len) + 9'd1;
      BurstWrap:
      burst_lines = (wrap_bytes <= 10'd64) ? 9'd1 : 9'(wrap_bytes[9:6]) + 9'(ax.addr[5:0] != 6'd0);
      default: burst_lines = incr_lines;
    endcase
  end

  // Current line geometry
  function automatic logic [8:0] beats_in_line(logic fixed, logic [5:0] wrap_mask,
                                               logic [8:0] remaining, logic [5:0] offset,
                                               logic [2:0] size);
    logic [6:0] room;
    logic [8:0] beats;
    room = (7'd64 - 7'(offset)) >> size;
    if (fixed) begin
      beats = 9'd1;
    end else if (wrap_mask != '0 || remaining < 9'(room)) begin
      beats = remaining;
    end else begin
      beats = 9'(room);
    end
    return beats;
  endfunction

  logic [              8:0] line_beats;
  logic                     line_is_last;
  logic [LineAddrWidth-1:0] next_line;

  assign line_beats = beats_in_line(fixed_q, wrap_mask_q, remaining_q, offset_q, size_q);
  assign line_is_last = remaining_q == line_beats;
  assign next_line = fixed_q ? line_q
      : {line_q[LineAddrWidth-1:3], (line_q[2:0] & ~wrap_lines_q)
         | ((line_q[2:0] + 3'd1) & wrap_lines_q)} + LineAddrWidth'(wrap_lines_q == '0);

  // W beat merge
  logic                      w_take;
  logic                      line_done;
  logic                      beat_word;
  logic [               5:0] beat_next;
  logic [     MaskWidth-1:0] mask_merged;
  logic [2*AxiDataWidth-1:0] data_merged;

  assign beat_word = beat_addr_q[5];
  assign beat_next = (wrap_mask_q != '0)
      ? ((beat_addr_q & ~wrap_mask_q) | ((beat_addr_q + (6'd1 << size_q)) & wrap_mask_q))
      : (beat_addr_q + (6'd1 << size_q));

  always_comb begin
    mask_merged = mask_q;
    data_merged = data_q;
    for (int b = 0; b < WordBytes; b++) begin
      if (axi_req_i.w.strb[b]) begin
        mask_merged[32'(beat_word)*WordBytes+b] = 1'b1;
        data_merged[(32'(beat_word)*WordBytes+b)*8+:8] = axi_req_i.w.data[b*8+:8];
      end
    end
  end

  // A write line closes on its last beat, a read line as soon as it is reached
  assign w_take = w_ready_q && axi_req_i.w_valid;
  assign line_done = busy_q && (write_q ? (w_take && 9'(beat_count_q) + 9'd1 == line_beats)
                                        : out_free);

  // Next burst state
  logic       busy_next;
  logic       write_next;
  logic       prefer_write_next;
  logic       out_valid_next;
  logic       ar_full_next;
  logic       aw_full_next;
  logic       fixed_next;
  logic [5:0] wrap_mask_next;
  logic [8:0] remaining_next;
  logic [5:0] offset_next;
  logic [2:0] size_next;
  logic [5:0] beat_count_next;

  always_comb begin
    busy_next         = busy_q;
    write_next        = write_q;
    prefer_write_next = prefer_write_q;
    out_valid_next    = out_valid_q && !line_ready_i;
    ar_full_next      = (ar_load || take_ar) ? ar_load : ar_full_q;
    aw_full_next      = (aw_load || take_aw) ? aw_load : aw_full_q;
    fixed_next        = fixed_q;
    wrap_mask_next    = wrap_mask_q;
    remaining_next    = remaining_q;
    offset_next       = offset_q;
    size_next         = size_q;
    beat_count_next   = beat_count_q;

    if (take_ar || take_aw) begin
      busy_next         = 1'b1;
      write_next        = take_aw;
      prefer_write_next = take_ar;
      fixed_next        = ax.burst == BurstFixed;
      wrap_mask_next    = wrap_mask_new;
      remaining_next    = 9'(ax.len) + 9'd1;
      offset_next       = start_offset;
      size_next         = ax.size;
      beat_count_next   = '0;
    end

    if (w_take && !line_done) begin
      beat_count_next = beat_count_q + 6'd1;
    end

    if (line_done) begin
      busy_next       = !line_is_last;
      out_valid_next  = 1'b1;
      remaining_next  = remaining_q - line_beats;
      offset_next     = fixed_q ? offset_q : '0;
      beat_count_next = '0;
    end
  end

  // Ready flags for next cycle
  // WREADY waits for the line register to be empty before the last beat of a line, rather than
  // for the line being taken, so it never follows the tracking table in the same cycle. The line
  // lengths it needs come from registers, and this cycle's W beat and line handshake only choose
  // among them, which keeps the path from WVALID to the flop short.
  logic       take_ar_next;
  logic       take_aw_next;
  logic [8:0] first_beats;
  logic [8:0] following_beats;
  logic [5:0] beats_taken;
  logic       w_ready_next;

  assign take_ar_next = !busy_next && ar_full_next && (!aw_full_next || !prefer_write_next);
  assign take_aw_next = !busy_next && aw_full_next && !take_ar_next;
  assign first_beats = beats_in_line(
      ax.burst == BurstFixed, wrap_mask_new, 9'(ax.len) + 9'd1, start_offset, ax.size
  );
  assign following_beats = beats_in_line(
      fixed_q, wrap_mask_q, remaining_q - line_beats, fixed_q ? offset_q : '0, size_q
  );
  assign beats_taken = beat_count_q + 6'(w_take);

  always_comb begin
    if (take_ar || take_aw) begin
      w_ready_next = take_aw && (first_beats > 9'd1 || !out_valid_next);
    end else if (line_done) begin
      w_ready_next = !line_is_last && write_q && following_beats > 9'd1;
    end else begin
      w_ready_next = busy_q && write_q && (9'(beats_taken) + 9'd1 < line_beats || !out_valid_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      ar_ready_q <= !ar_full_next || take_ar_next;
      aw_ready_q <= !aw_full_next || take_aw_next;
      w_ready_q  <= w_ready_next;
    end
  end

  // Burst and slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q      <= 1'b0;
      aw_full_q      <= 1'b0;
      busy_q         <= 1'b0;
      prefer_write_q <= 1'b0;
      out_valid_q    <= 1'b0;
      write_q        <= 1'b0;
      fixed_q        <= 1'b0;
      wrap_mask_q    <= '0;
      remaining_q    <= '0;
      offset_q       <= '0;
      size_q         <= '0;
      beat_count_q   <= '0;
    end else begin
      ar_full_q      <= ar_full_next;
      aw_full_q      <= aw_full_next;
      busy_q         <= busy_next;
      prefer_write_q <= prefer_write_next;
      out_valid_q    <= out_valid_next;
      write_q        <= write_next;
      fixed_q        <= fixed_next;
      wrap_mask_q    <= wrap_mask_next;
      remaining_q    <= remaining_next;
      offset_q       <= offset_next;
      size_q         <= size_next;
      beat_count_q   <= beat_count_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decerr_q     <= 1'b0;
      first_q      <= 1'b0;
      lines_q      <= '0;
      id_q         <= '0;
      line_q       <= '0;
      wrap_lines_q <= '0;
      prot_q       <= '0;
      cache_q      <= '0;
      qos_q        <= '0;
      beat_addr_q  <= '0;
      mask_q       <= '0;
    end else begin
      // New burst
      if (take_ar || take_aw) begin
        decerr_q     <= !node_ok;
        first_q      <= 1'b1;
        lines_q      <= burst_lines;
        id_q         <= ax.id;
        line_q       <= ax.addr[AxiAddrWidth-1:LineOffsetWidth];
        wrap_lines_q <= wrap_lines_new;
        prot_q       <= ax.prot;
        cache_q      <= ax.cache;
        qos_q        <= ax.qos;
        beat_addr_q  <= start_offset;
        mask_q       <= '0;
      end

      // W beats inside a line
      if (w_take && !line_done) begin
        beat_addr_q <= beat_next;
        mask_q      <= mask_merged;
      end

      // Line handed on
      if (line_done) begin
        first_q     <= 1'b0;
        line_q      <= next_line;
        beat_addr_q <= fixed_q ? offset_q : '0;
        mask_q      <= '0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (w_take && !line_done) begin
      data_q <= data_merged;
    end
    if (line_done) begin
      out_q.write     <= write_q;
      out_q.decerr    <= decerr_q;
      out_q.first     <= first_q;
      out_q.last      <= line_is_last;
      out_q.lines     <= lines_q;
      out_q.id        <= id_q;
      out_q.line      <= line_q;
      out_q.offset    <= offset_q;
      out_q.beats     <= 6'(line_beats - 9'd1);
      out_q.size      <= size_q;
      out_q.wrap_mask <= wrap_mask_q;
      out_q.prot      <= prot_q;
      out_q.cache     <= cache_q;
      out_q.qos       <= qos_q;
      out_q.mask      <= write_q ? mask_merged : '1;
      out_data_q      <= data_merged;
    end
  end

  assign line_valid_o = out_valid_q;
  assign line_o       = out_q;
  assign line_data_o  = out_data_q;
  assign decerr_o     = (take_ar || take_aw) && !node_ok;
  assign idle_o       = !busy_q && !out_valid_q && !ar_full_q && !aw_full_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_line_held :
  assert property (line_valid_o && !line_ready_i |=> line_valid_o && $stable(line_o));
  a_ar_slot_held :
  assert property (ar_full_q && !take_ar |=> ar_full_q && $stable(ar_q));
  a_aw_slot_held :
  assert property (aw_full_q && !take_aw |=> aw_full_q && $stable(aw_q));
  a_ready_flags :
  assert property (##1 ar_ready_q == (!ar_full_q || take_ar) && aw_ready_q == (!aw_full_q || take_aw)
      && w_ready_q == (busy_q && write_q && (9'(beat_count_q) + 9'd1 < line_beats || !out_valid_q)));
  a_beats_fit :
  assert property (busy_q |-> line_beats != '0 && line_beats <= 9'd64);
  logic [BurstLinesWidth-1:0] emitted_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) emitted_q <= '0;
    else if (take_ar || take_aw) emitted_q <= '0;
    else if (line_done) emitted_q <= emitted_q + 1'b1;
  end
  a_line_count :
  assert property (line_done && line_is_last |-> emitted_q + 1'b1 == lines_q);
  a_wlast :
  assert property (w_take |-> axi_req_i.w.last == (line_done && line_is_last));
`endif

endmodule
