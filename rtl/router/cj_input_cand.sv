// Heads of each VC that an input port shows the allocators. The switch sees the VC's first head
// that it has not taken and the head behind it. VC allocation sees the first two heads after
// those already offered, so a VC offers one head per cycle without waiting for the switch. Heads
// draw credits in queue order, and a decision that fails rolls the offered count back to the
// drawn one, so the failed head is shown again at once and the heads behind it follow.
module cj_input_cand #(
    parameter int unsigned NumVcs = 6,
    parameter int unsigned NumPorts = 32,
    parameter int unsigned Visible = 3,
    parameter int unsigned SlotWidth = 6,
    parameter type entry_t = logic
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic              [         NumVcs-1:0][Visible-1:0] entry_valid_i,
    input  entry_t            [         NumVcs-1:0][Visible-1:0] entry_i,
    input  logic                                                 hold_valid_i,
    input  logic              [      SlotWidth-1:0]              hold_slot_i,
    input  cj_pkg::in_grant_t                                    va_offer_i,
    input  cj_pkg::in_grant_t                                    va_refuse_i,
    input  cj_pkg::in_grant_t                                    va_grant_i,
    input  logic                                                 head_grant_i,
    input  logic              [cj_pkg::VcWidth-1:0]              head_vc_i,
    output cj_pkg::vc_cand_t  [         NumVcs-1:0]              cand_o,
    output cj_pkg::vc_cand_t  [         NumVcs-1:0]              next_o,
    output cj_pkg::vc_cand_t  [         NumVcs-1:0][        1:0] va_cand_o,
    output logic              [       NumPorts-1:0]              head_ports_o
);

  import cj_pkg::*;

  localparam int unsigned HeadCountWidth = 2;
  localparam int unsigned HeadsShown = 4;

  logic [NumVcs-1:0][HeadCountWidth-1:0] committed_q;
  logic [NumVcs-1:0][HeadCountWidth-1:0] drawn_q;

  // Events of this cycle by VC
  logic [NumVcs-1:0]                     offer_here;
  logic [NumVcs-1:0]                     grant_here;
  logic [NumVcs-1:0]                     refuse_here;
  logic [NumVcs-1:0]                     pop_here;

  for (genvar v = 0; v < NumVcs; v++) begin : g_event
    assign offer_here[v]  = va_offer_i.valid && va_offer_i.vc == VcWidth'(v);
    assign grant_here[v]  = va_grant_i.valid && va_grant_i.vc == VcWidth'(v);
    assign refuse_here[v] = va_refuse_i.valid && va_refuse_i.vc == VcWidth'(v);
    assign pop_here[v]    = head_grant_i && head_vc_i == VcWidth'(v);
  end

  // Heads in window order. Body flits of the packet in progress sit in front of the first head.
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    logic   [   Visible-1:0] is_head;
    logic   [HeadsShown-1:0] found;
    entry_t [HeadsShown-1:0] found_entry;

    for (genvar p = 0; p < Visible; p++) begin : g_position
      logic held;
      assign held = hold_valid_i && !entry_i[v][p].synthetic && entry_i[v][p].slot == hold_slot_i;
      assign is_head[p] = entry_valid_i[v][p] && entry_i[v][p].info.head && !held;
    end

    // The k-th visible head, counted from the front. A head held for its route stops the count,
    // so nothing behind it is shown either.
    always_comb begin
      logic [HeadCountWidth:0] count;
      logic                    blocked;
      found       = '0;
      found_entry = '0;
      count       = '0;
      blocked     = 1'b0;
      for (int p = 0; p < Visible; p++) begin
        if (entry_valid_i[v][p] && entry_i[v][p].info.head && !is_head[p]) blocked = 1'b1;
        if (is_head[p] && !blocked) begin
          found[count[HeadCountWidth-1:0]]       = 1'b1;
          found_entry[count[HeadCountWidth-1:0]] = entry_i[v][p];
          count                                  = count + 1'b1;
        end
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // the flags and the slot index stay in the window
    function automatic vc_cand_t shown(logic present, entry_t head, logic allocated);
      vc_cand_t cand;
      cand.valid     = present;
      cand.allocated = allocated;
      cand.length    = head.info.length;
      cand.port      = head.info.port;
      cand.out_vc    = VcWidth'(v) + VcWidth'(head.info.up);
      cand.rank      = head.info.rank;
      cand.bank      = head.slot[0];
      return cand;
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    assign cand_o[v] = shown(found[0], found_entry[0], drawn_q[v] != '0);
    assign next_o[v] = shown(found[1], found_entry[1], drawn_q[v] >= HeadCountWidth'(2));

    // Offers go to the heads after the committed ones. In the cycle of a refusal the count
    // still holds the failed head, so the drawn count is used instead and the failed head is
    // offered again without a lost cycle.
    logic   [HeadCountWidth-1:0] offered;
    logic   [               1:0] after;
    entry_t                      first_entry;
    entry_t                      second_entry;

    assign offered = refuse_here[v] ? drawn_q[v] : committed_q[v];
    assign after = 2'(found >> offered);
    assign first_entry = found_entry[offered];
    assign second_entry = (offered == HeadCountWidth'(HeadsShown - 1)) ? '0
        : found_entry[offered+1'b1];

    assign va_cand_o[v][0] = shown(after[0], first_entry, 1'b0);
    assign va_cand_o[v][1] = shown(after[0] && after[1], second_entry, 1'b0);
  end

  // Offered and drawn heads per VC. The head grant comes late from the switch allocator, so both
  // counts are formed with and without it and the grant only selects.
  logic [NumVcs-1:0][HeadCountWidth-1:0] drawn_next;
  logic [NumVcs-1:0][HeadCountWidth-1:0] committed_next;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [HeadCountWidth-1:0] drawn_kept;
      logic [HeadCountWidth-1:0] committed_kept;

      drawn_kept = drawn_q[v] + HeadCountWidth'(grant_here[v]);
      committed_kept = committed_q[v] + HeadCountWidth'(offer_here[v]);
      drawn_next[v] = pop_here[v] ? drawn_kept - 1'b1 : drawn_kept;
      if (refuse_here[v]) begin
        committed_next[v] = drawn_next[v];
      end else begin
        committed_next[v] = pop_here[v] ? committed_kept - 1'b1 : committed_kept;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      drawn_q     <= '0;
    end else begin
      committed_q <= committed_next;
      drawn_q     <= drawn_next;
    end
  end

  // Outputs named by any visible head, for the idle timers
  always_comb begin
    head_ports_o = '0;
    for (int v = 0; v < NumVcs; v++) begin
      for (int p = 0; p < Visible; p++) begin
        if (entry_valid_i[v][p] && entry_i[v][p].info.head
            && 32'(entry_i[v][p].info.port) < NumPorts) begin
          head_ports_o[entry_i[v][p].info.port] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_drawn_within_committed :
    assert property (drawn_q[v] <= committed_q[v]);
    a_committed_shown :
    assert property (committed_q[v] == '0 || g_vc[v].found[committed_q[v]-1'b1]);
    a_offer_shown :
    assert property (offer_here[v] |-> va_cand_o[v][0].valid);
    a_offer_not_refused :
    assert property (offer_here[v] |-> !refuse_here[v]);
    a_va_grant_committed :
    assert property (grant_here[v] |-> drawn_q[v] < committed_q[v]);
    a_head_grant_drawn :
    assert property (pop_here[v] |-> drawn_q[v] != '0 || grant_here[v]);
  end
`endif

endmodule
