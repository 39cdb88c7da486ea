// Column buffer of one (row, output) crosspoint.
// A head grant reserves slots for its whole packet and body grants use them, so a flit never
// waits for room here. The oldest flit sits in a front register, which keeps the output's drain
// select free of the storage read mux.
module cj_column_buffer #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned SeqWidth = 6,
    localparam int unsigned Depth = Cfg.column_depth,
    localparam int unsigned RowPorts = Cfg.subswitch,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cj_pkg::xbar_grant_t                grant_i,
    output logic                               staged_head_o,
    input  logic                [SeqWidth-1:0] staged_seq_i,
    input  cj_pkg::flit_t       [RowPorts-1:0] row_flit_i,
    input  logic                [SeqWidth-1:0] drain_seq_i,
    input  logic                               open_i,
    input  logic                               open_here_i,
    input  logic                               pop_i,
    output logic                               free_o,
    output logic                               pending_o,
    output logic                               match_o,
    output cj_pkg::flit_t                      head_flit_o,
    output logic                               active_o
);

  localparam int unsigned Room = Depth - cj_pkg::MaxPacketFlits;
  localparam int unsigned BackCountWidth = $clog2(Depth);

  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    cj_pkg::flit_t       flit;
  } entry_t;

  logic                        gated_clk;
  logic                        grant;
  logic                        head_grant;
  logic                        stage1_valid_q;
  logic   [      RowPorts-1:0] stage1_select_q;
  logic                        stage1_head_q;
  logic                        stage2_valid_q;
  logic   [      RowPorts-1:0] stage2_select_q;
  logic   [      SeqWidth-1:0] stage2_seq_q;
  logic                        stage2_head_q;
  logic   [    CountWidth-1:0] reserved_q;
  entry_t                      write_entry;
  entry_t                      front_q;
  logic                        front_valid_q;
  logic                        front_take;
  entry_t                      back_entry;
  logic                        back_valid;
  logic                        back_push;
  logic                        back_pop;
  logic                        back_ready;
  logic   [BackCountWidth-1:0] back_count;

  assign grant      = grant_i.valid;
  assign head_grant = grant && grant_i.head;
  assign active_o   = grant || stage1_valid_q || stage2_valid_q || pop_i;

  // Buffer clock gate, open during reset so a reset held from time zero, with no edge, still
  // reaches the flops behind it
  cj_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (active_o || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // Grant delay to the row bus cycle. A head is numbered in the first stage, not at its grant,
  // because the grant settles late behind the bank-avoid flags of the input ports.
  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= grant;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (grant) begin
      stage1_select_q <= RowPorts'(1) << grant_i.offset;
      stage1_head_q   <= grant_i.head;
    end
    if (stage1_valid_q) begin
      stage2_select_q <= stage1_select_q;
      stage2_seq_q    <= staged_seq_i;
      stage2_head_q   <= stage1_head_q;
    end
  end

  assign staged_head_o = stage1_valid_q && stage1_head_q;

  // Reservations, a whole packet at its head
  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (head_grant || pop_i) begin
      reserved_q <= reserved_q + (head_grant ? CountWidth'(grant_i.length) : '0)
          - CountWidth'(pop_i);
    end
  end

  assign free_o    = reserved_q <= CountWidth'(Room);
  assign pending_o = reserved_q != '0;

  // Row bus select
  always_comb begin
    write_entry.seq  = stage2_seq_q;
    write_entry.flit = '0;
    for (int i = 0; i < RowPorts; i++) begin
      if (stage2_select_q[i]) begin
        write_entry.flit = write_entry.flit | row_flit_i[i];
      end
    end
  end

  // Front register, refilled from the backing store first and from the row bus when that is
  // empty
  assign front_take = !front_valid_q || pop_i;
  assign back_pop   = front_take && back_valid;
  assign back_push  = stage2_valid_q && (back_valid || !front_take);

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
    end else if (front_take) begin
      front_valid_q <= back_valid || stage2_valid_q;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (back_pop) begin
      front_q <= back_entry;
    end else if (front_take && stage2_valid_q) begin
      front_q <= write_entry;
    end
  end

  cj_fifo #(
      .T    (entry_t),
      .Depth(Depth - 1)
  ) u_storage (
      .clk_i       (gated_clk),
      .rst_ni      (rst_ni),
      .push_valid_i(back_push),
      .push_ready_o(back_ready),
      .push_data_i (write_entry),
      .pop_valid_o (back_valid),
      .pop_ready_i (back_pop),
      .pop_data_o  (back_entry),
      .count_o     (back_count)
  );

  // Drain match: the head whose sequence number is next, or the next flit of the open packet
  assign match_o = front_valid_q
      && (open_i ? open_here_i : front_q.flit.head && front_q.seq == drain_seq_i);
  assign head_flit_o = front_q.flit;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Packets granted into this column, flit by flit
  logic [1:0] grant_left_q;
  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_left_q <= '0;
    end else if (grant) begin
      grant_left_q <= grant_i.head ? grant_i.length - 1'b1 : grant_left_q - 1'b1;
    end
  end

  a_head_needs_room :
  assert property (head_grant |-> free_o && grant_i.length != '0);
  a_head_between_packets :
  assert property (head_grant |-> grant_left_q == '0);
  a_body_inside_packet :
  assert property (grant && !grant_i.head |-> grant_left_q != '0);
  a_pop_needs_match :
  assert property (pop_i |-> match_o);
  a_row_flit_present :
  assert property (stage2_valid_q |-> write_entry.flit.valid);
  a_row_flit_kind :
  assert property (stage2_valid_q |-> write_entry.flit.head == stage2_head_q);
  a_push_has_room :
  assert property (back_push |-> back_ready);
  a_stored_within_reserved :
  assert property (CountWidth'(back_count) + CountWidth'(front_valid_q) + CountWidth'(stage1_valid_q)
      + CountWidth'(stage2_valid_q) <= reserved_q);
  a_reserved_in_range :
  assert property (reserved_q <= CountWidth'(Depth));
  a_open_front_is_body :
  assert property (open_i && open_here_i && front_valid_q |-> !front_q.flit.head);
`endif

endmodule
