// Held writes of the target side. A write whose line is busy at the memory port keeps its target
// entry and moves its head fields and data flits into one of a few slots here, so the requests
// behind it can pass. The slots form one FIFO over all lines. The head keeps aging while it waits,
// and once it issues, its W beats are played out of the slot in order.
module cj_ep_held #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned EntryWidth = $clog2(Cfg.target_entries)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic           [ cj_pkg::AgeWidth-1:0] lifetime_i,
    // new held write and its data flits
    input  logic                                   push_valid_i,
    input  logic           [       EntryWidth-1:0] push_entry_i,
    input  cj_pkg::head_t                          push_head_i,
    input  logic                                   data_valid_i,
    input  logic                                   data_beat_i,
    input  logic                                   data_last_i,
    input  logic           [cj_pkg::FlitWidth-1:0] data_i,
    output logic                                   full_o,
    // oldest held write
    output logic                                   head_valid_o,
    output logic           [       EntryWidth-1:0] head_entry_o,
    output cj_pkg::head_t                          head_o,
    output logic                                   head_expired_o,
    input  logic                                   issue_i,
    input  logic                                   drop_i,
    // W beats of the issued write
    output logic                                   w_valid_o,
    output cj_pkg::axi_w_t                         w_o,
    input  logic                                   w_ready_i,
    output logic                                   empty_o
);

  import cj_pkg::*;

  localparam int unsigned Slots = Cfg.held_writes;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned HalfBytes = LineBytes / 2;

  typedef logic [SlotWidth-1:0] slot_t;

  // Slot state
  logic  [     Slots-1:0] used_q;
  logic  [     Slots-1:0] complete_q;
  head_t                  head_q     [Slots];
  logic  [EntryWidth-1:0] entry_q    [Slots];
  logic  [ FlitWidth-1:0] data_q     [Slots] [2];
  logic  [  AgeWidth-1:0] age_q      [Slots];
  slot_t                  head_ptr_q;
  slot_t                  tail_ptr_q;
  slot_t                  fill_ptr_q;
  logic  [   SlotWidth:0] pending_q;
  logic                   pop;

  assign full_o = used_q[tail_ptr_q];
  assign pop = issue_i || drop_i;
  assign head_valid_o = pending_q != '0 && complete_q[head_ptr_q];
  assign head_entry_o = entry_q[head_ptr_q];
  assign head_o = head_q[head_ptr_q];
  assign head_expired_o = age_q[head_ptr_q] >= lifetime_i;

  // W beat player
  logic  play_q;
  slot_t play_slot_q;
  logic  play_beat_q;
  logic  play_done;
  logic  single_half;
  logic  upper_only;
  logic  upper_beat;
  /* verilator lint_off UNUSEDSIGNAL */  // W needs the length and mask of the head
  head_t play_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign play_head = head_q[play_slot_q];
  assign single_half = play_head.length == 2'd2;
  assign upper_only = single_half && play_head.mask[HalfBytes-1:0] == '0
      && play_head.mask[LineBytes-1:HalfBytes] != '0;
  assign upper_beat = single_half ? upper_only : play_beat_q;
  assign w_valid_o = play_q;
  assign play_done = play_q && w_ready_i && (single_half || play_beat_q);

  always_comb begin
    w_o      = '0;
    w_o.data = data_q[play_slot_q][play_beat_q];
    w_o.strb = upper_beat ? play_head.mask[LineBytes-1:HalfBytes] : play_head.mask[HalfBytes-1:0];
    w_o.last = single_half || play_beat_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      complete_q  <= '0;
      head_ptr_q  <= '0;
      tail_ptr_q  <= '0;
      fill_ptr_q  <= '0;
      pending_q   <= '0;
      play_q      <= 1'b0;
      play_slot_q <= '0;
      play_beat_q <= 1'b0;
    end else begin
      if (push_valid_i) begin
        used_q[tail_ptr_q]     <= 1'b1;
        complete_q[tail_ptr_q] <= 1'b0;
        fill_ptr_q             <= tail_ptr_q;
        tail_ptr_q             <= tail_ptr_q + 1'b1;
      end
      if (data_valid_i && data_last_i) begin
        complete_q[fill_ptr_q] <= 1'b1;
      end
      if (pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (push_valid_i != pop) begin
        pending_q <= push_valid_i ? pending_q + 1'b1 : pending_q - 1'b1;
      end

      // A dropped slot is free at once, an issued one after its last W beat
      if (drop_i) begin
        used_q[head_ptr_q] <= 1'b0;
      end
      if (issue_i) begin
        play_q      <= 1'b1;
        play_slot_q <= head_ptr_q;
        play_beat_q <= 1'b0;
      end else if (play_done) begin
        play_q <= 1'b0;
      end else if (play_q && w_ready_i) begin
        play_beat_q <= 1'b1;
      end
      if (play_done) begin
        used_q[play_slot_q] <= 1'b0;
      end
    end
  end

  // Slot contents and ages
  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      head_q[tail_ptr_q]  <= push_head_i;
      entry_q[tail_ptr_q] <= push_entry_i;
    end
    if (data_valid_i) begin
      data_q[fill_ptr_q][data_beat_i] <= data_i;
    end
    for (int s = 0; s < Slots; s++) begin
      if (push_valid_i && tail_ptr_q == slot_t'(s)) begin
        age_q[s] <= push_head_i.age;
      end else if (used_q[s] && !(play_q && play_slot_q == slot_t'(s)) && age_q[s] != '1) begin
        age_q[s] <= age_q[s] + 1'b1;
      end
    end
  end

  assign empty_o = used_q == '0;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (2 ** SlotWidth != Slots) begin : g_bad_slots
    $error("cj_ep_held: held_writes must be a power of two");
  end

  a_push_not_full :
  assert property (push_valid_i |-> !full_o);
  a_pop_valid :
  assert property (pop |-> head_valid_o && !(issue_i && drop_i));
  a_issue_player_free :
  assert property (issue_i |-> !play_q);
  a_data_into_filling_slot :
  assert property (data_valid_i |-> used_q[fill_ptr_q] && !complete_q[fill_ptr_q]);
  a_pending_bounded :
  assert property (32'(pending_q) <= $countones(used_q));
  a_w_stable :
  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o));
`endif

endmodule
