// A tracking entry leaves the waiting state in one of two ways: its response head passes the tag
// check, or the timeout sweep finds it too old. Both decisions are made here. The check reads the
// entry's generation in the receive cycle and decides in the next, and the sweep reads one issue
// epoch per cycle and decides in the next. A head accepted in the cycle the sweep decides on its
// entry wins, so a response is never split between two owners.
module cj_ep_check #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned Entries = Cfg.track_entries,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // timeout and incarnation only
    input  cj_pkg::router_cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // allocation
    input  logic                                          alloc_valid_i,
    input  logic                [         IndexWidth-1:0] alloc_index_i,
    input  logic                                          alloc_write_i,
    input  logic                [cj_pkg::TagGenWidth-1:0] alloc_generation_i,
    input  logic                                          release_valid_i,
    input  logic                [         IndexWidth-1:0] release_index_i,
    // entry state
    input  logic                [            Entries-1:0] waiting_i,
    input  logic                                          empty_i,
    input  logic                                          decerr_pending_i,
    // response flit in the receive register
    input  cj_pkg::flit_t                                 rx_flit_i,
    output logic                                          next_write_valid_o,
    output logic                [         IndexWidth-1:0] next_write_index_o,
    output logic                                          next_write_word_o,
    output logic                                          write_valid_o,
    output logic                [         IndexWidth-1:0] write_index_o,
    output logic                                          write_word_o,
    output logic                [  cj_pkg::FlitWidth-1:0] write_data_o,
    // decisions
    output logic                                          accept_valid_o,
    output logic                [         IndexWidth-1:0] accept_index_o,
    output logic                                          accept_whole_o,
    output logic                                          done_valid_o,
    output logic                [         IndexWidth-1:0] done_index_o,
    output cj_pkg::resp_e                                 done_resp_o,
    output logic                                          poison_valid_o,
    output logic                [         IndexWidth-1:0] poison_index_o,
    output logic                                          sweep_valid_o,
    output logic                [         IndexWidth-1:0] sweep_index_o,
    output logic                                          late_o,
    output logic                                          active_o
);

  import cj_pkg::*;

  localparam int unsigned EpochWidth = 20 - IndexWidth + 1;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Entries - 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [EpochWidth-1:0] epoch_t;

  // ------------------------------------------------------------------
  // Response check (R0 receive register, R1 decision)

  logic                   r1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the check reads the tag, kind and response of a head
  flit_t                  r1_flit_q;
  head_t                  r1_head;
  head_t                  rx_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   r1_word_q;
  logic                   rx_word_q;
  logic                   packet_accept_q;
  index_t                 packet_index_q;
  resp_e                  packet_resp_q;
  logic                   last_alloc_valid_q;
  index_t                 last_alloc_index_q;
  logic   [TagGenWidth:0] last_alloc_check_q;
  logic   [TagGenWidth:0] check_read;
  logic   [TagGenWidth:0] check_value;
  logic                   head_check;
  index_t                 rx_index;
  logic                   r1_in_range;
  logic                   head_accept;
  logic                   head_reject;
  index_t                 r1_index;

  assign rx_head = head_t'(rx_flit_i.data);
  assign rx_index = IndexWidth'(rx_head.tag.index);
  assign head_check = rx_flit_i.valid && rx_flit_i.head;
  assign r1_head = head_t'(r1_flit_q.data);
  assign r1_index = IndexWidth'(r1_head.tag.index);
  assign r1_in_range = 32'(r1_head.tag.index) < Entries;

  cj_rf_1r1w #(
      .Depth(Entries),
      .Width(TagGenWidth + 1)
  ) u_check (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_index_i),
      .wdata_i({alloc_write_i, alloc_generation_i}),
      .re_i   (head_check),
      .raddr_i(rx_index),
      .rdata_o(check_read),
      .rst_ni (rst_ni)
  );

  // An allocation in the cycle of the generation read is seen through a bypass
  assign check_value = (last_alloc_valid_q && last_alloc_index_q == r1_index) ? last_alloc_check_q
                                                                              : check_read;

  assign head_accept = r1_valid_q && r1_flit_q.head && !r1_flit_q.poison && r1_in_range
      && r1_head.tag.incarnation == cfg_i.incarnation
      && check_value == {r1_head.kind == KindWriteResp, r1_head.tag.generation}
      && (r1_head.kind == KindReadResp || r1_head.kind == KindWriteResp)
      && waiting_i[r1_index];
  assign head_reject = r1_valid_q && r1_flit_q.head && !head_accept;

  always_comb begin
    done_valid_o   = 1'b0;
    done_index_o   = r1_index;
    done_resp_o    = r1_head.resp;
    poison_valid_o = 1'b0;
    if (r1_valid_q && r1_flit_q.tail) begin
      if (r1_flit_q.head) begin
        done_valid_o = head_accept;
      end else if (packet_accept_q) begin
        done_valid_o   = !r1_flit_q.poison;
        poison_valid_o = r1_flit_q.poison;
        done_index_o   = packet_index_q;
        done_resp_o    = packet_resp_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q         <= 1'b0;
      r1_word_q          <= 1'b0;
      rx_word_q          <= 1'b0;
      packet_accept_q    <= 1'b0;
      packet_index_q     <= '0;
      packet_resp_q      <= RespOkay;
      last_alloc_valid_q <= 1'b0;
      last_alloc_index_q <= '0;
      last_alloc_check_q <= '0;
    end else begin
      r1_valid_q <= rx_flit_i.valid;
      if (rx_flit_i.valid) begin
        r1_word_q <= rx_flit_i.head ? 1'b0 : rx_word_q;
        rx_word_q <= rx_flit_i.head ? 1'b0 : rx_word_q + 1'b1;
      end
      if (r1_valid_q && r1_flit_q.head) begin
        packet_accept_q <= head_accept && !r1_flit_q.tail;
        packet_index_q  <= r1_index;
        packet_resp_q   <= r1_head.resp;
      end else if (r1_valid_q && r1_flit_q.tail) begin
        packet_accept_q <= 1'b0;
      end
      last_alloc_valid_q <= alloc_valid_i;
      if (alloc_valid_i) begin
        last_alloc_index_q <= alloc_index_i;
        last_alloc_check_q <= {alloc_write_i, alloc_generation_i};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_flit_i.valid) begin
      r1_flit_q <= rx_flit_i;
    end
  end

  assign next_write_valid_o = rx_flit_i.valid && !rx_flit_i.head;
  assign next_write_index_o = (r1_valid_q && r1_flit_q.head) ? r1_index : packet_index_q;
  assign next_write_word_o = rx_word_q;
  assign write_valid_o = r1_valid_q && !r1_flit_q.head && !r1_flit_q.poison && packet_accept_q;
  assign write_index_o = packet_index_q;
  assign write_word_o = r1_word_q;
  assign write_data_o = r1_flit_q.data;

  assign accept_valid_o = head_accept;
  assign accept_index_o = r1_index;
  assign accept_whole_o = r1_flit_q.tail;
  assign poison_index_o = packet_index_q;
  assign late_o = head_reject;

  // ------------------------------------------------------------------
  // Timeout sweep (S0 epoch read, S1 decision)

  epoch_t epoch_q;
  epoch_t epoch_read;
  logic   sweep_read;
  index_t sweep_ptr_q;
  logic   s1_valid_q;
  index_t s1_index_q;
  logic   sweep_due;
  logic   sweep_blocked;
  epoch_t timeout_epochs;
  logic   epoch_write;
  index_t epoch_index;

  // A released write starts its timeout at the release. The request side allocates nothing in
  // that cycle, so the write port is free.
  assign epoch_write = alloc_valid_i || release_valid_i;
  assign epoch_index = release_valid_i ? release_index_i : alloc_index_i;

  cj_rf_1r1w #(
      .Depth(Entries),
      .Width(EpochWidth)
  ) u_epoch (
      .clk_i  (clk_i),
      .we_i   (epoch_write),
      .waddr_i(epoch_index),
      .wdata_i(epoch_q),
      .re_i   (sweep_read),
      .raddr_i(sweep_ptr_q),
      .rdata_o(epoch_read),
      .rst_ni (rst_ni)
  );

  assign timeout_epochs = EpochWidth'(cfg_i.timeout >> IndexWidth);

  // One extra epoch keeps the earliest timeout at or after the programmed count
  assign sweep_due = s1_valid_q && waiting_i[s1_index_q] && cfg_i.timeout != '0
      && (epoch_q - epoch_read) > timeout_epochs + 1'b1
      && !(head_accept && r1_index == s1_index_q);
  assign sweep_blocked = sweep_due && (done_valid_o || decerr_pending_i);
  assign sweep_valid_o = sweep_due && !sweep_blocked;
  assign sweep_index_o = s1_index_q;
  assign sweep_read = !empty_i && !sweep_blocked;

  // The sweep and the epoch stop while the table is empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_index_q  <= '0;
      sweep_ptr_q <= '0;
      epoch_q     <= '0;
    end else if (empty_i) begin
      s1_valid_q <= 1'b0;
    end else if (sweep_read) begin
      // An allocation or release overwrites the epoch in the cycle we read it, so skip that visit
      s1_valid_q  <= !(epoch_write && epoch_index == sweep_ptr_q);
      s1_index_q  <= sweep_ptr_q;
      sweep_ptr_q <= (sweep_ptr_q == LastIndex) ? '0 : sweep_ptr_q + 1'b1;
      if (sweep_ptr_q == LastIndex) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign active_o = r1_valid_q || last_alloc_valid_q || s1_valid_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Register files are enabled only for an access whose result is taken
  a_check_read_used :
  assert property (head_check |=> r1_valid_q && r1_flit_q.head);
  a_epoch_read_in_use :
  assert property (sweep_read |-> !empty_i);
  a_epoch_one_writer :
  assert property (!(alloc_valid_i && release_valid_i));
`endif

endmodule
