// Endpoint response reorder buffer.
// Response data flits are written at line rate into the slot of their tracking entry, so the
// response class always sinks. Two engines, one for R and one for B, pop ready bursts and walk
// their lines through the tracking table's list. R returns a burst whole at one beat per cycle,
// B returns the worst response of the burst's lines, and neither waits on the other. RVALID,
// BVALID and their payload come straight from output flops.
module cj_ep_reorder #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t,
    localparam int unsigned Entries = Cfg.track_entries,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // response flits from the network interface
    input  cj_pkg::flit_t                                               resp_flit_i,
    output logic                                                        resp_ready_o,
    output cj_pkg::flit_t                                               rx_flit_o,
    // data writes decided by the tracking table
    input  logic                                                        next_write_valid_i,
    input  logic                [       IndexWidth-1:0]                 next_write_index_i,
    input  logic                                                        next_write_word_i,
    input  logic                                                        write_valid_i,
    input  logic                [       IndexWidth-1:0]                 write_index_i,
    input  logic                                                        write_word_i,
    input  logic                [cj_pkg::FlitWidth-1:0]                 write_data_i,
    // ready bursts and line reads, index 0 for R and 1 for B
    input  logic                [                  1:0]                 ready_valid_i,
    output logic                [                  1:0]                 ready_pop_o,
    input  logic                [                  1:0][IndexWidth-1:0] ready_index_i,
    output logic                [                  1:0]                 line_read_o,
    output logic                [                  1:0][IndexWidth-1:0] line_index_o,
    input  cj_pkg::ep_deliver_t [                  1:0]                 line_info_i,
    input  logic                [                  1:0][IndexWidth-1:0] line_next_i,
    input  cj_pkg::resp_e       [                  1:0]                 line_resp_i,
    output logic                [                  1:0]                 free_valid_o,
    input  logic                [                  1:0]                 free_ready_i,
    output logic                [                  1:0][IndexWidth-1:0] free_index_o,
    output cj_pkg::ep_deliver_t [                  1:0]                 free_info_o,
    // AXI R and B
    /* verilator lint_off UNUSEDSIGNAL */  // R and B ready only
    input  axi_req_t                                                    axi_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cj_pkg::axi_r_t                                              r_o,
    output logic                                                        r_valid_o,
    output cj_pkg::axi_b_t                                              b_o,
    output logic                                                        b_valid_o,
    output logic                                                        idle_o,
    output logic                                                        active_o
);

  import cj_pkg::*;

  // Bank macros hold 256 words, so the reorder data is spread over several bellow memories
  localparam int unsigned Words = 2 * Cfg.reorder_lines;
  localparam int unsigned MemDepth = (Words > 512) ? 512 : Words;
  localparam int unsigned NumMems = Words / MemDepth;
  localparam int unsigned MemAddrWidth = $clog2(MemDepth);
  localparam int unsigned MemIndexWidth = MemAddrWidth - 1;
  localparam int unsigned SelectWidth = (NumMems > 1) ? $clog2(NumMems) : 1;
  localparam int unsigned RDepth = 4;
  localparam int unsigned RQueueDepth = RDepth - 1;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    resp_e                 resp;
    logic                  last;
  } beat_t;

  function automatic logic [SelectWidth-1:0] mem_select(index_t index);
    return (NumMems > 1) ? SelectWidth'(index >> MemIndexWidth) : '0;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the upper index bits pick the memory
  function automatic logic [MemAddrWidth-1:0] mem_addr(index_t index, logic word);
    return {MemIndexWidth'(index), word};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Receive register
  logic  ready_q;
  flit_t rx_q;

  logic  rx_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      rx_valid_q <= 1'b0;
    end else begin
      if (!ready_q) begin
        ready_q <= 1'b1;
      end
      rx_valid_q <= resp_flit_i.valid && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_flit_i.valid && ready_q) begin
      rx_q <= resp_flit_i;
    end
  end

  assign resp_ready_o = ready_q;

  always_comb begin
    rx_flit_o       = rx_q;
    rx_flit_o.valid = rx_valid_q;
  end

  // ------------------------------------------------------------------
  // Reorder data

  logic                                    read_valid_q;
  index_t                                  read_index_q;
  logic                                    read_word_q;
  logic   [SelectWidth-1:0]                read_select_q;
  logic   [    NumMems-1:0]                avoid_valid;
  logic   [    NumMems-1:0]                avoid_bank;
  logic   [    NumMems-1:0][FlitWidth-1:0] mem_data;

  for (genvar m = 0; m < NumMems; m++) begin : g_mem
    cj_bellow_mem #(
        .Depth    (MemDepth),
        .Width    (FlitWidth),
        .MacroBits(Cfg.macro_bits)
    ) u_data (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_valid_i     (write_valid_i && mem_select(write_index_i) == SelectWidth'(m)),
        .wr_addr_i      (mem_addr(write_index_i, write_word_i)),
        .wr_data_i      (write_data_i),
        .rd_valid_i     (read_valid_q && read_select_q == SelectWidth'(m)),
        .rd_addr_i      (mem_addr(read_index_q, read_word_q)),
        .rd_data_o      (mem_data[m]),
        .next_wr_valid_i(next_write_valid_i && mem_select(next_write_index_i) == SelectWidth'(m)),
        .next_wr_bank_i (next_write_word_i),
        .avoid_valid_o  (avoid_valid[m]),
        .avoid_bank_o   (avoid_bank[m]),
        /* verilator lint_off PINCONNECTEMPTY */  // bellow conflicts are counted in the router only
        .conflict_o     (),
        // The bellow's pending write matters only to a clock gate around the memory
        .busy_o         (),
        // The reorder buffer writes each word to a fixed bank, so it has no bank to choose
        .next_valid_o   (),
        .next_bank_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ------------------------------------------------------------------
  // Line walk, shared by both engines

  logic        [1:0] fetched_q;
  logic        [1:0] cur_valid_q;
  index_t      [1:0] cur_index_q;
  ep_deliver_t [1:0] cur_info_q;
  resp_e       [1:0] cur_resp_q;
  logic        [1:0] cur_finish;
  logic        [1:0] load;
  index_t      [1:0] line_index_q;

  for (genvar d = 0; d < 2; d++) begin : g_walk
    logic   from_queue;
    logic   fetch;
    index_t fetch_index;

    assign load[d] = fetched_q[d] && (!cur_valid_q[d] || cur_finish[d]);

    // The next line follows the one being loaded, or starts the next burst
    assign from_queue = load[d] ? line_info_i[d].last
        : (!fetched_q[d] && (!cur_valid_q[d] || cur_info_q[d].last));
    assign ready_pop_o[d] = from_queue && ready_valid_i[d] && (!fetched_q[d] || load[d]);
    assign fetch = ready_pop_o[d] || (load[d] && !line_info_i[d].last);
    assign fetch_index = ready_pop_o[d] ? ready_index_i[d] : line_next_i[d];
    assign line_read_o[d] = fetch;
    assign line_index_o[d] = fetch_index;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetched_q[d]    <= 1'b0;
        cur_valid_q[d]  <= 1'b0;
        cur_index_q[d]  <= '0;
        cur_info_q[d]   <= '0;
        cur_resp_q[d]   <= RespOkay;
        line_index_q[d] <= '0;
      end else begin
        if (fetch) begin
          fetched_q[d] <= 1'b1;
        end else if (load[d]) begin
          fetched_q[d] <= 1'b0;
        end
        if (fetch) begin
          line_index_q[d] <= fetch_index;
        end
        if (load[d]) begin
          cur_valid_q[d] <= 1'b1;
          cur_index_q[d] <= line_index_q[d];
          cur_info_q[d]  <= line_info_i[d];
          cur_resp_q[d]  <= line_resp_i[d];
        end else if (cur_finish[d]) begin
          cur_valid_q[d] <= 1'b0;
        end
      end
    end

    assign free_index_o[d] = cur_index_q[d];
    assign free_info_o[d]  = cur_info_q[d];
  end

  // ------------------------------------------------------------------
  // R engine: one beat per cycle, the line is freed with its last beat

  logic  [                      5:0] beat_addr_q;
  logic  [                      5:0] beat_count_q;
  logic                              beat_last_in_line;
  logic                              beat_room;
  logic                              beat_avoided;
  logic                              beat_issue;
  logic  [                      5:0] beat_step;
  logic  [                      5:0] beat_next;
  logic  [                      5:0] beat_addr;
  logic                              first_beat_q;
  logic                              meta_valid_q;
  beat_t                             meta_q;
  beat_t                             read_meta_q;
  logic                              r_push_ready;
  logic                              r_valid_q;
  logic  [$clog2(RQueueDepth+1)-1:0] r_queue_count;

  assign beat_addr = first_beat_q ? cur_info_q[0].offset : beat_addr_q;
  assign beat_step = 6'd1 << cur_info_q[0].size;
  assign beat_next = (cur_info_q[0].wrap_mask != '0)
      ? ((beat_addr & ~cur_info_q[0].wrap_mask) | ((beat_addr + beat_step) & cur_info_q[0].wrap_mask))
      : (beat_addr + beat_step);
  assign beat_last_in_line = beat_count_q == cur_info_q[0].beats;
  assign beat_room = (32'(r_queue_count) + 32'(r_valid_q) + 32'(read_valid_q) + 32'(meta_valid_q))
      < RDepth;

  // A read is not placed in the bank that the bellow needs next cycle
  assign beat_avoided = avoid_valid[mem_select(
      cur_index_q[0]
  )] && avoid_bank[mem_select(
      cur_index_q[0]
  )] == beat_addr[5];
  assign beat_issue = cur_valid_q[0] && beat_room && !beat_avoided
      && (!beat_last_in_line || free_ready_i[0]);
  assign cur_finish[0] = beat_issue && beat_last_in_line;
  assign free_valid_o[0] = cur_valid_q[0] && beat_room && !beat_avoided && beat_last_in_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_addr_q  <= '0;
      beat_count_q <= '0;
      first_beat_q <= 1'b1;
      read_valid_q <= 1'b0;
      meta_valid_q <= 1'b0;
    end else begin
      if (beat_issue) begin
        beat_addr_q  <= beat_next;
        beat_count_q <= beat_last_in_line ? '0 : beat_count_q + 6'd1;
        first_beat_q <= beat_last_in_line;
      end
      read_valid_q <= beat_issue;
      meta_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_issue) begin
      read_index_q     <= cur_index_q[0];
      read_word_q      <= beat_addr[5];
      read_select_q    <= mem_select(cur_index_q[0]);
      read_meta_q.id   <= cur_info_q[0].id;
      read_meta_q.resp <= cur_resp_q[0];
      read_meta_q.last <= beat_last_in_line && cur_info_q[0].last;
    end
    if (read_valid_q) begin
      meta_q <= read_meta_q;
    end
  end

  logic [SelectWidth-1:0] data_select_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      data_select_q <= read_select_q;
    end
  end

  axi_r_t r_in;

  always_comb begin
    r_in      = '0;
    r_in.id   = meta_q.id;
    r_in.data = mem_data[data_select_q];
    r_in.resp = meta_q.resp;
    r_in.last = meta_q.last;
  end

  // R queue
  // The oldest beat waits in the output register and the others in a FIFO behind it. A beat
  // that finds the FIFO empty and the register free goes straight to the register, so a beat
  // still reaches the port one cycle after its memory read, as through a plain FIFO.
  axi_r_t r_q;
  logic   r_free;
  logic   r_queue_push;
  logic   r_queue_ready;
  logic   r_queue_valid;
  axi_r_t r_queue_data;

  assign r_free       = !r_valid_q || axi_req_i.r_ready;
  assign r_queue_push = meta_valid_q && (r_queue_valid || !r_free);
  assign r_push_ready = (r_free && !r_queue_valid) || r_queue_ready;

  cj_fifo #(
      .T    (axi_r_t),
      .Depth(RQueueDepth)
  ) u_r (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_queue_push),
      .push_ready_o(r_queue_ready),
      .push_data_i (r_in),
      .pop_valid_o (r_queue_valid),
      .pop_ready_i (r_free),
      .pop_data_o  (r_queue_data),
      .count_o     (r_queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (r_free) begin
      r_valid_q <= r_queue_valid || meta_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_free && r_queue_valid) begin
      r_q <= r_queue_data;
    end else if (r_free && meta_valid_q) begin
      r_q <= r_in;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o       = r_q;

  // ------------------------------------------------------------------
  // B engine: one line per cycle, the worst response goes out with the last line

  resp_e  worst_q;
  resp_e  worst;
  logic   b_push;
  logic   b_push_ready;
  axi_b_t b_in;

  assign worst = (cur_resp_q[1] > worst_q) ? cur_resp_q[1] : worst_q;
  assign free_valid_o[1] = cur_valid_q[1] && (!cur_info_q[1].last || b_push_ready);
  assign cur_finish[1] = free_valid_o[1] && free_ready_i[1];
  assign b_push = cur_finish[1] && cur_info_q[1].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_q <= RespOkay;
    end else if (cur_finish[1]) begin
      worst_q <= cur_info_q[1].last ? RespOkay : worst;
    end
  end

  always_comb begin
    b_in      = '0;
    b_in.id   = cur_info_q[1].id;
    b_in.resp = worst;
  end

  // B queue of two, the older answer in the output register
  cj_skid #(
      .T(axi_b_t)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_push),
      .in_ready_o (b_push_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid_o),
      .out_ready_i(axi_req_i.b_ready),
      .out_data_o (b_o)
  );

  assign idle_o = !rx_valid_q && cur_valid_q == '0 && fetched_q == '0 && !read_valid_q
      && !meta_valid_q && !r_valid_o && !b_valid_o;

  // A write can sit in a bellow only if the cycle before had a write or a read, and a read is
  // still seen in meta_valid_q, so we keep the last write to hold the clock for the drain.
  logic write_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_last_q <= 1'b0;
    end else if (write_valid_i || write_last_q) begin
      write_last_q <= write_valid_i;
    end
  end

  // Work that moves without a new input. Beats held in the R and B queues move only on the
  // master's ready, which the parent adds to the gate enable.
  assign active_o = rx_valid_q || cur_valid_q != '0 || fetched_q != '0 || read_valid_q
      || meta_valid_q || write_last_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_r_room :
  assert property (meta_valid_q |-> r_push_ready);
  a_r_queue_behind :
  assert property (r_queue_valid |-> r_valid_q);
  a_r_held :
  assert property (r_valid_o && !axi_req_i.r_ready |=> r_valid_o && $stable(r_o));
  a_b_held :
  assert property (b_valid_o && !axi_req_i.b_ready |=> b_valid_o && $stable(b_o));
  a_resp_always_sinks :
  assert property (##1 resp_ready_o);

  // Data memory access only for an arrived data flit or an issued R beat
  a_write_follows_arrival :
  assert property (write_valid_i |-> $past(rx_valid_q));
  a_read_for_beat :
  assert property (read_valid_q |-> $past(cur_valid_q[0]));
`endif

endmodule
