// One crossbar output with its column of buffers.
// Each head granted to this output takes the next packet sequence number a cycle after its
// grant, several of one cycle in row order, and the number travels with the head into its column
// buffer. The output sends the head carrying the drain number and then stays on that row until
// the packet's tail, idling when the next body flit has not reached the column yet, so packets
// never interleave on the link.
module cj_xbar_output #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned RowPorts = Cfg.subswitch,
    localparam int unsigned NumRows = NumPorts / RowPorts,
    localparam int unsigned SeqWidth = $clog2(NumRows * Cfg.column_depth),
    localparam int unsigned RowCountWidth = $clog2(NumRows + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cj_pkg::xbar_grant_t [ NumRows-1:0] grant_i,
    input  cj_pkg::flit_t       [NumPorts-1:0] row_flit_i,
    output logic                [ NumRows-1:0] col_free_o,
    output cj_pkg::flit_t                      out_flit_o,
    input  logic                               out_ready_i,
    output logic                               pending_o,
    input  logic                               column_clk_i,
    output logic                               active_o
);

  logic          [      NumRows-1:0]               row_active;
  logic          [      NumRows-1:0]               row_pending;
  logic          [      NumRows-1:0]               row_match;
  logic          [      NumRows-1:0]               row_pop;
  logic          [      NumRows-1:0]               row_staged_head;
  logic          [      NumRows-1:0][SeqWidth-1:0] row_seq;
  cj_pkg::flit_t [      NumRows-1:0]               row_head;
  logic          [     SeqWidth-1:0]               next_seq_q;
  logic          [     SeqWidth-1:0]               drain_seq_q;
  logic                                            open_q;
  logic          [      NumRows-1:0]               open_row_q;
  logic          [RowCountWidth-1:0]               head_count;
  logic                                            pop;

  // Packet numbers in row order
  always_comb begin
    head_count = '0;
    for (int r = 0; r < NumRows; r++) begin
      row_seq[r] = next_seq_q + SeqWidth'(head_count);
      head_count = head_count + RowCountWidth'(row_staged_head[r]);
    end
  end

  // Drain select
  always_comb begin
    out_flit_o = '0;
    for (int r = 0; r < NumRows; r++) begin
      if (row_match[r]) begin
        out_flit_o = out_flit_o | row_head[r];
      end
    end
  end

  assign pop       = out_flit_o.valid && out_ready_i;
  assign row_pop   = pop ? row_match : '0;
  assign pending_o = |row_pending;
  assign active_o  = |row_active;

  // Packet numbers and the open packet, on the column's parent clock
  always_ff @(posedge column_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q  <= '0;
      drain_seq_q <= '0;
      open_q      <= 1'b0;
      open_row_q  <= '0;
    end else begin
      if (head_count != '0) begin
        next_seq_q <= next_seq_q + SeqWidth'(head_count);
      end
      if (pop && out_flit_o.head) begin
        drain_seq_q <= drain_seq_q + 1'b1;
        open_row_q  <= row_match;
      end
      if (pop) begin
        open_q <= !out_flit_o.tail;
      end
    end
  end

  // Column buffers
  for (genvar r = 0; r < NumRows; r++) begin : g_row
    cj_column_buffer #(
        .Cfg     (Cfg),
        .SeqWidth(SeqWidth)
    ) u_buffer (
        .clk_i        (column_clk_i),
        .rst_ni       (rst_ni),
        .grant_i      (grant_i[r]),
        .staged_head_o(row_staged_head[r]),
        .staged_seq_i (row_seq[r]),
        .row_flit_i   (row_flit_i[r*RowPorts+:RowPorts]),
        .drain_seq_i  (drain_seq_q),
        .open_i       (open_q),
        .open_here_i  (open_row_q[r]),
        .pop_i        (row_pop[r]),
        .free_o       (col_free_o[r]),
        .pending_o    (row_pending[r]),
        .match_o      (row_match[r]),
        .head_flit_o  (row_head[r]),
        .active_o     (row_active[r])
    );
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Drain checks
  a_one_match :
  assert property ($onehot0(row_match));
  a_pending_when_valid :
  assert property (out_flit_o.valid |-> pending_o);
  a_head_only_between_packets :
  assert property (out_flit_o.valid |-> out_flit_o.head == !open_q);
  a_open_row_one_hot :
  assert property (open_q |-> $onehot(open_row_q));
  a_open_row_held :
  assert property (out_flit_o.valid && open_q |-> row_match == open_row_q);
`endif

endmodule
