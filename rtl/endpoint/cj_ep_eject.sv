// Ejection side of the endpoint network interface. Received flits are written into a slot memory
// of their class, and a packet is handed on only once its tail has arrived, whole, to the target
// side (requests) or the reorder buffer (responses). Every flit read out returns its credit to the
// router, one per cycle. A packet cut by a link going down ends in poisoned filler flits, and we
// drop it here and report it on cut_o.
module cj_ep_eject #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic            [cj_pkg::StampWidth-1:0] wait_clock_i,
    input  logic                                     epoch_advance_i,
    input  cj_pkg::flit_t                            rx_flit_i,
    output cj_pkg::credit_t                          rx_credit_o,
    output cj_pkg::flit_t                            eject_req_flit_o,
    input  logic                                     eject_req_ready_i,
    output cj_pkg::flit_t                            eject_rsp_flit_o,
    input  logic                                     eject_rsp_ready_i,
    output logic                                     cut_o,
    output logic                                     request_waiting_o,
    output logic                                     idle_o
);

  import cj_pkg::*;

  localparam int unsigned NumVcs = Cfg.num_vcs;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned Reserved = VcsPerClass * MaxPacketFlits;
  localparam int unsigned Pool = (Cfg.eject_depth - NumVcs * MaxPacketFlits) / NumClasses;
  localparam int unsigned Slots = Reserved + Pool;
  localparam int unsigned BankDepth = (Slots + 1) / 2;
  localparam int unsigned SlotWidth = $clog2(2 * BankDepth);
  localparam int unsigned PendingWidth = $clog2(Slots + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned DescCountWidth = $clog2(Slots + 1);

  typedef struct packed {
    logic [VcWidth-1:0]        vc;
    logic [1:0]                length;
    logic                      poison;
    logic                      stale;
    logic [StampWidth-1:0]     stamp;
    logic [2:0][SlotWidth-1:0] slot;
  } desc_t;

  logic                                  rx_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit is kept in rx_valid_q
  flit_t                                 rx_flit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  rx_class;
  logic  [NumClasses-1:0][    Slots-1:0] slot_free_q;
  logic  [NumClasses-1:0][SlotWidth-1:0] slot_alloc;
  logic  [NumClasses-1:0]                desc_push;
  desc_t                                 desc_new;
  logic  [NumClasses-1:0]                read_issue;
  logic  [NumClasses-1:0][SlotWidth-1:0] read_slot;
  logic  [NumClasses-1:0][  VcWidth-1:0] read_vc;
  logic  [NumClasses-1:0]                class_idle;

  // Receive register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_flit_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_flit_i.valid) begin
      rx_flit_q <= rx_flit_i;
    end
  end

  assign rx_class = class_of_vc(rx_flit_q.vc);

  // Slot allocation, lowest free slot first
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      slot_alloc[c] = '0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (slot_free_q[c][s]) begin
          slot_alloc[c] = SlotWidth'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int s = 0; s < Slots; s++) begin
          if (rx_valid_q && rx_class == c[0] && slot_alloc[c] == SlotWidth'(s)) begin
            slot_free_q[c][s] <= 1'b0;
          end else if (read_issue[c] && read_slot[c] == SlotWidth'(s)) begin
            slot_free_q[c][s] <= 1'b1;
          end
        end
      end
    end
  end

  // Reassembly of the open packet. Packets never interleave on the link, so one set of registers
  // serves every VC.
  logic [           1:0]                asm_count_q;
  logic [   VcWidth-1:0]                asm_vc_q;
  logic [           2:0][SlotWidth-1:0] asm_slot_q;
  logic [StampWidth-1:0]                asm_stamp_q;
  logic                                 asm_poison_q;
  logic [ SlotWidth-1:0]                rx_slot;

  assign rx_slot = slot_alloc[rx_class];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_count_q  <= '0;
      asm_poison_q <= 1'b0;
    end else if (rx_valid_q) begin
      asm_count_q  <= rx_flit_q.tail ? 2'd0 : asm_count_q + 2'd1;
      asm_poison_q <= !rx_flit_q.tail && (asm_poison_q || rx_flit_q.poison);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_q && !rx_flit_q.tail) begin
      asm_slot_q[asm_count_q] <= rx_slot;
    end
    if (rx_valid_q && rx_flit_q.head && !rx_flit_q.tail) begin
      asm_stamp_q <= wait_clock_i;
      asm_vc_q    <= rx_flit_q.vc;
    end
  end

  // A head whose tail is late goes stale when the epoch comes round to the parity of its stamp
  logic asm_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_stale_q <= 1'b0;
    end else if (rx_valid_q && rx_flit_q.head) begin
      asm_stale_q <= 1'b0;
    end else if (epoch_advance_i && asm_count_q != '0
        && asm_stamp_q[AgeWidth] != wait_clock_i[AgeWidth]) begin
      asm_stale_q <= 1'b1;
    end
  end

  always_comb begin
    desc_new = '0;
    desc_new.vc = rx_flit_q.vc;
    desc_new.length = asm_count_q + 2'd1;
    desc_new.poison = asm_poison_q || rx_flit_q.poison;
    desc_new.stale = !rx_flit_q.head && asm_stale_q;
    desc_new.stamp = rx_flit_q.head ? wait_clock_i : asm_stamp_q;
    desc_new.slot = asm_slot_q;
    desc_new.slot[asm_count_q] = rx_slot;
    desc_push = '0;
    desc_push[rx_class] = rx_valid_q && rx_flit_q.tail;
  end

  // Cut packets of both classes, one tail a cycle at most
  assign cut_o = rx_valid_q && rx_flit_q.tail && desc_new.poison;

  // Request packets from their tail to the target handshake, by stamp epoch of the tail. Poisoned
  // packets never reach the target, so they are not counted.
  logic request_stale;

  cj_epoch_count #(
      .NumQueues(1),
      .Depth    (Slots + OutDepth + 1)
  ) u_epochs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .epoch_i     (wait_clock_i[AgeWidth]),
      .advance_i   (epoch_advance_i),
      .push_valid_i(desc_push[0] && !desc_new.poison),
      .push_queue_i(1'b0),
      .pop_valid_i (eject_req_flit_o.valid && eject_req_ready_i && eject_req_flit_o.head),
      .pop_queue_i (1'b0),
      .stale_o     (request_stale)
  );

  // Class memories and readers
  for (genvar c = 0; c < NumClasses; c++) begin : g_eject
    logic                                      desc_valid;
    desc_t                                     desc;
    logic                                      desc_pop;
    logic  [DescCountWidth-1:0]                desc_count;
    logic                                      desc_ready;
    logic  [               1:0]                index_q;
    logic                                      last_flit;
    logic                                      inflight_q;
    logic                                      inflight_head_q;
    logic                                      inflight_tail_q;
    logic                                      inflight_bank_q;
    logic  [       VcWidth-1:0]                inflight_vc_q;
    logic  [    StampWidth-1:0]                inflight_stamp_q;
    logic                                      inflight_stale_q;
    logic  [               1:0][FlitWidth-1:0] bank_rdata;
    flit_t                                     out_push_flit;
    head_t                                     out_head;
    logic                                      out_valid;
    logic                                      out_ready;
    logic                                      out_pop;
    logic                                      out_push_ready;
    flit_t                                     out_flit;
    logic  [ OutCountWidth-1:0]                out_count;
    logic                                      space;

    cj_fifo #(
        .T    (desc_t),
        .Depth(Slots)
    ) u_desc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(desc_push[c]),
        .push_ready_o(desc_ready),
        .push_data_i (desc_new),
        .pop_valid_o (desc_valid),
        .pop_ready_i (desc_pop),
        .pop_data_o  (desc),
        .count_o     (desc_count)
    );

    // A poisoned packet is walked like any other so that its slots and credits come back, but
    // nothing is read or handed on.
    assign out_pop = out_valid && out_ready;
    assign space = 32'(out_count) - 32'(out_pop) + 32'(inflight_q) < OutDepth;
    assign read_issue[c] = desc_valid && (desc.poison || space);
    assign read_slot[c] = desc.slot[index_q];
    assign read_vc[c] = desc.vc;
    assign last_flit = index_q == desc.length - 2'd1;
    assign desc_pop = read_issue[c] && last_flit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q    <= '0;
        inflight_q <= 1'b0;
      end else begin
        if (read_issue[c]) begin
          index_q <= last_flit ? 2'd0 : index_q + 2'd1;
        end
        inflight_q <= read_issue[c] && !desc.poison;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_issue[c] && !desc.poison) begin
        inflight_head_q  <= index_q == 2'd0;
        inflight_tail_q  <= last_flit;
        inflight_bank_q  <= read_slot[c][0];
        inflight_vc_q    <= desc.vc;
        inflight_stamp_q <= desc.stamp;
        inflight_stale_q <= desc.stale;
      end
    end

    // Two one-read one-write banks, selected by the low slot bit
    for (genvar b = 0; b < 2; b++) begin : g_bank
      cj_rf_1r1w #(
          .Depth(BankDepth),
          .Width(FlitWidth)
      ) u_bank (
          .clk_i  (clk_i),
          .we_i   (rx_valid_q && rx_class == c[0] && rx_slot[0] == b[0]),
          .waddr_i(rx_slot[SlotWidth-1:1]),
          .wdata_i(rx_flit_q.data),
          .re_i   (read_issue[c] && !desc.poison && read_slot[c][0] == b[0]),
          .raddr_i(read_slot[c][SlotWidth-1:1]),
          .rdata_o(bank_rdata[b]),
          .rst_ni (rst_ni)
      );
    end

    // Requests keep their stamp down to the target handshake, because a head can sit in the
    // output queue for as long as the target stalls.
    always_comb begin
      out_head       = head_t'(bank_rdata[inflight_bank_q]);
      out_head.stamp = c == 0 ? inflight_stamp_q : '0;
      if (c == 0 && inflight_stale_q) begin
        out_head.age = '1;
      end
      out_push_flit       = '0;
      out_push_flit.valid = 1'b1;
      out_push_flit.head  = inflight_head_q;
      out_push_flit.tail  = inflight_tail_q;
      out_push_flit.vc    = inflight_vc_q;
      out_push_flit.data  = inflight_head_q ? FlitWidth'(out_head) : bank_rdata[inflight_bank_q];
    end

    cj_fifo #(
        .T    (flit_t),
        .Depth(OutDepth)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(inflight_q),
        .push_ready_o(out_push_ready),
        .push_data_i (out_push_flit),
        .pop_valid_o (out_valid),
        .pop_ready_i (out_ready),
        .pop_data_o  (out_flit),
        .count_o     (out_count)
    );

    if (c == 0) begin : g_to_target
      head_t target_head;
      assign out_ready = eject_req_ready_i;
      always_comb begin
        target_head = head_t'(out_flit.data);
        if (out_flit.head) begin
          target_head.age = request_stale ? '1 :
              aged(target_head.age, wait_clock_i, target_head.stamp);
          target_head.stamp = '0;
        end
        eject_req_flit_o       = out_flit;
        eject_req_flit_o.valid = out_valid;
        eject_req_flit_o.data  = out_flit.head ? FlitWidth'(target_head) : out_flit.data;
      end
    end else begin : g_to_reorder
      assign out_ready = eject_rsp_ready_i;
      always_comb begin
        eject_rsp_flit_o       = out_flit;
        eject_rsp_flit_o.valid = out_valid;
      end
    end

    assign class_idle[c] = &slot_free_q[c] && !desc_valid && !inflight_q && !out_valid;

`ifndef SYNTHESIS
    a_desc_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) desc_push[c] |-> desc_ready);
    a_out_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_push_ready);
    a_slot_for_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_q && rx_class == c[0] |-> slot_free_q[c] != '0);
    a_desc_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(desc_count) <= Slots);
    a_bank_read_for_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_bank[0].u_bank.re_i || g_bank[1].u_bank.re_i |-> desc_valid && !desc.poison && space);
`endif
  end

  // Credit return, one per cycle
  logic    [        NumVcs-1:0][PendingWidth-1:0] pending_q;
  logic    [        NumVcs-1:0]                   pending_any;
  logic    [        NumVcs-1:0]                   credit_grant;
  logic    [$clog2(NumVcs)-1:0]                   credit_index;
  logic                                           credit_send;
  credit_t                                        rx_credit_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      pending_any[v] = pending_q[v] != '0;
    end
  end

  cj_rr_arb #(
      .N(NumVcs)
  ) u_credit_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pending_any),
      .advance_i    (1'b1),
      .grant_o      (credit_grant),
      .grant_index_o(credit_index),
      .valid_o      (credit_send)
  );

  logic [NumVcs-1:0] credit_up;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      credit_up[v] = (read_issue[0] && read_vc[0] == VcWidth'(v))
          || (read_issue[1] && read_vc[1] == VcWidth'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (credit_up[v] && !credit_grant[v]) begin
          pending_q[v] <= pending_q[v] + 1'b1;
        end else if (!credit_up[v] && credit_grant[v]) begin
          pending_q[v] <= pending_q[v] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_credit_q <= '0;
    end else begin
      rx_credit_q.valid <= credit_send;
      if (credit_send) begin
        rx_credit_q.vc <= VcWidth'(credit_index);
      end
    end
  end

  assign rx_credit_o = rx_credit_q;

  // Status
  assign request_waiting_o = !class_idle[0];
  assign idle_o = !rx_valid_q && &class_idle && pending_any == '0 && asm_count_q == '0
      && !rx_credit_q.valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Whole packets, one at a time on the link
  a_rx_head_starts_packet :
  assert property (rx_valid_q |-> rx_flit_q.head == (asm_count_q == 2'd0));
  a_rx_packet_length :
  assert property (rx_valid_q && !rx_flit_q.tail |-> asm_count_q < 2'd2);
  a_rx_packet_one_vc :
  assert property (rx_valid_q && !rx_flit_q.head |-> rx_flit_q.vc == asm_vc_q);

  // Ejection buffer rule as the router's terminal credit manager applies it: a head counts its
  // whole packet on its VC, every VC owns one packet of the largest size, and the rest of each
  // class comes from that class's pool
  logic  [NumVcs-1:0][PendingWidth-1:0] held_q;
  logic  [NumVcs-1:0][PendingWidth-1:0] held_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the arrival rule reads the length only
  head_t                                rx_head_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_head_in = head_t'(rx_flit_i.data);

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      held_next[v] = held_q[v];
      if (rx_flit_i.valid && rx_flit_i.head && rx_flit_i.vc == VcWidth'(v)) begin
        held_next[v] = held_next[v] + PendingWidth'(rx_head_in.length);
      end
      if (rx_credit_q.valid && rx_credit_q.vc == VcWidth'(v)) begin
        held_next[v] = held_next[v] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_pool_check
    int unsigned pool_used;
    always_comb begin
      pool_used = 0;
      for (int v = c * VcsPerClass; v < (c + 1) * VcsPerClass; v++) begin
        if (32'(held_next[v]) > MaxPacketFlits) begin
          pool_used += 32'(held_next[v]) - MaxPacketFlits;
        end
      end
    end
    a_pool_cap :
    assert property (pool_used <= Pool);
  end

  // Whole packets on both ejection streams
  for (genvar c = 0; c < NumClasses; c++) begin : g_whole_check
    flit_t       flit;
    head_t       head;
    logic        ready;
    logic  [1:0] left_q;
    assign flit  = c == 0 ? eject_req_flit_o : eject_rsp_flit_o;
    assign ready = c == 0 ? eject_req_ready_i : eject_rsp_ready_i;
    assign head  = head_t'(flit.data);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_q <= '0;
      end else if (flit.valid && ready) begin
        left_q <= flit.head ? head.length - 2'd1 : left_q - 2'd1;
      end
    end
    a_eject_head_when_expected :
    assert property (flit.valid |-> flit.head == (left_q == 2'd0));
    a_eject_tail_matches :
    assert property (flit.valid && !flit.head |-> flit.tail == (left_q == 2'd1));
    // Registered copies instead of $stable, which misfires here inside a generate loop. A waiting
    // request head keeps aging, so the age field is left out of the comparison.
    flit_t shown_q;
    flit_t unaged;
    head_t unaged_head;
    logic  stalled_q;
    always_comb begin
      unaged_head     = head;
      unaged_head.age = '0;
      unaged          = flit;
      if (flit.head) begin
        unaged.data = FlitWidth'(unaged_head);
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= flit.valid && !ready;
      end
    end
    always_ff @(posedge clk_i) begin
      shown_q <= unaged;
    end
    a_eject_stable :
    assert property (stalled_q |-> unaged == shown_q);
  end
`endif

endmodule
