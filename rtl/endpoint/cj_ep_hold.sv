// Same-line write hazards of the request side. Each tracking entry of a write on its way to the
// network keeps a valid bit and a signature (AXI ID and a fold of the line) in flops until the write
// completes. A new write that matches one of them or a set-aside write is set aside in an in-order
// FIFO, whose head is released once it matches no valid entry.
module cj_ep_hold #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type packet_t = logic,
    localparam int unsigned IndexWidth = $clog2(Cfg.track_entries),
    localparam int unsigned SignatureWidth = cj_pkg::AxiIdWidth + Cfg.signature_width
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // check of the line at the head of the stream
    input  logic    [SignatureWidth-1:0] check_signature_i,
    output logic                         check_match_o,
    // writes taking their entry, to the packet queue or set aside
    input  logic                         sent_valid_i,
    input  logic                         aside_valid_i,
    input  logic    [    IndexWidth-1:0] alloc_index_i,
    input  logic    [SignatureWidth-1:0] alloc_signature_i,
    input  packet_t                      alloc_packet_i,
    output logic                         aside_full_o,
    // release of the FIFO head into the packet queue
    input  logic                         release_ready_i,
    output logic                         release_valid_o,
    output logic    [    IndexWidth-1:0] release_index_o,
    output packet_t                      release_packet_o,
    // completion of a counted write
    input  logic                         complete_valid_i,
    input  logic    [    IndexWidth-1:0] complete_index_i,
    output logic                         empty_o
);

  localparam int unsigned Entries = Cfg.track_entries;
  localparam int unsigned Depth = Cfg.set_aside_depth;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [SignatureWidth-1:0] signature_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  // Valid-sent table
  logic       [   Entries-1:0] sent_valid_q;
  signature_t                  sent_signature_q   [Entries];
  logic                        sent_set;
  index_t                      sent_set_index;
  signature_t                  sent_set_signature;

  // Set-aside FIFO
  logic       [     Depth-1:0] aside_valid_q;
  signature_t                  aside_signature_q  [  Depth];
  index_t                      aside_index_q      [  Depth];
  packet_t                     aside_packet_q     [  Depth];
  ptr_t                        head_ptr_q;
  ptr_t                        tail_ptr_q;
  logic       [CountWidth-1:0] count_q;
  logic                        head_valid;
  logic                        head_clear_q;
  logic                        pop;

  // Two searches of the table, for the stream head and for the next FIFO head
  signature_t                  next_signature;
  logic       [   Entries-1:0] check_hit;
  logic       [   Entries-1:0] next_hit;
  logic       [     Depth-1:0] aside_hit;

  for (genvar i = 0; i < Entries; i++) begin : g_search
    assign check_hit[i] = sent_valid_q[i] && sent_signature_q[i] == check_signature_i;
    assign next_hit[i]  = sent_valid_q[i] && sent_signature_q[i] == next_signature;
  end

  for (genvar k = 0; k < Depth; k++) begin : g_aside_hit
    assign aside_hit[k] = aside_valid_q[k] && aside_signature_q[k] == check_signature_i;
  end

  assign check_match_o = |check_hit || |aside_hit;

  // Release
  assign head_valid = aside_valid_q[head_ptr_q];
  assign release_valid_o = head_valid && head_clear_q && release_ready_i;
  assign release_index_o = aside_index_q[head_ptr_q];
  assign release_packet_o = aside_packet_q[head_ptr_q];
  assign pop = release_valid_o;

  // Next head's check, registered. The head leaving now becomes a valid entry only at the next edge,
  // so it is compared with the next head directly. A push never meets a pop, because nothing is
  // allocated in a release cycle.
  ptr_t next_ptr;
  logic next_clear;

  assign next_ptr = pop ? head_ptr_q + 1'b1 : head_ptr_q;
  assign next_signature = (pop || head_valid) ? aside_signature_q[next_ptr] : alloc_signature_i;
  assign next_clear = !(|next_hit) && !(pop && aside_signature_q[head_ptr_q] == next_signature);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_clear_q <= 1'b0;
    end else begin
      head_clear_q <= next_clear;
    end
  end

  // FIFO state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aside_valid_q <= '0;
      head_ptr_q    <= '0;
      tail_ptr_q    <= '0;
      count_q       <= '0;
    end else begin
      if (aside_valid_i) begin
        aside_valid_q[tail_ptr_q] <= 1'b1;
        tail_ptr_q                <= tail_ptr_q + 1'b1;
      end
      if (pop) begin
        aside_valid_q[head_ptr_q] <= 1'b0;
        head_ptr_q                <= head_ptr_q + 1'b1;
      end
      if (aside_valid_i != pop) begin
        count_q <= aside_valid_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aside_valid_i) begin
      aside_signature_q[tail_ptr_q] <= alloc_signature_i;
      aside_index_q[tail_ptr_q]     <= alloc_index_i;
      aside_packet_q[tail_ptr_q]    <= alloc_packet_i;
    end
  end

  assign aside_full_o = count_q == CountWidth'(Depth);
  assign empty_o = count_q == '0;

  // Valid-sent table
  assign sent_set = sent_valid_i || pop;
  assign sent_set_index = pop ? aside_index_q[head_ptr_q] : alloc_index_i;
  assign sent_set_signature = pop ? aside_signature_q[head_ptr_q] : alloc_signature_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= '0;
    end else begin
      if (complete_valid_i) begin
        sent_valid_q[complete_index_i] <= 1'b0;
      end
      if (sent_set) begin
        sent_valid_q[sent_set_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_set) begin
      sent_signature_q[sent_set_index] <= sent_set_signature;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Depth < 2 || 2 ** PtrWidth != Depth) begin : g_bad_depth
    $error("cj_ep_hold: set_aside_depth must be a power of two of at least 2");
  end

  // FIFO handshakes
  a_push_not_full :
  assert property (aside_valid_i |-> !aside_full_o);
  a_push_not_with_pop :
  assert property (!(aside_valid_i && pop));
  a_push_not_sent :
  assert property (!(aside_valid_i && sent_valid_i));
  a_count_matches :
  assert property (32'(count_q) == $countones(aside_valid_q));

  // A write reaches the packet queue only while no sent write of its signature is outstanding,
  // and a direct write matches no set-aside write either
  logic release_hit;
  logic direct_hit;

  always_comb begin
    release_hit = 1'b0;
    direct_hit  = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (sent_valid_q[i] && sent_signature_q[i] == aside_signature_q[head_ptr_q]) begin
        release_hit = 1'b1;
      end
      if (sent_valid_q[i] && sent_signature_q[i] == alloc_signature_i) begin
        direct_hit = 1'b1;
      end
    end
    for (int k = 0; k < Depth; k++) begin
      if (aside_valid_q[k] && aside_signature_q[k] == alloc_signature_i) begin
        direct_hit = 1'b1;
      end
    end
  end

  a_release_clear :
  assert property (pop |-> !release_hit);
  a_direct_clear :
  assert property (sent_valid_i |-> !direct_hit);
  a_set_clear_apart :
  assert property (!(sent_set && complete_valid_i && sent_set_index == complete_index_i));
  a_complete_sent :
  assert property (complete_valid_i |-> sent_valid_q[complete_index_i]);
`endif

endmodule
