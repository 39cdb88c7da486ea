// Column buffer of one (row, output) crosspoint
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
    input  logic                [SeqWidth-1:0] grant_seq_i,
    input  cj_pkg::flit_t       [RowPorts-1:0] row_flit_i,
    input  logic                [SeqWidth-1:0] drain_seq_i,
    input  logic                               pop_i,
    output logic                               free_o,
    output logic                               pending_o,
    output logic                               match_o,
    output cj_pkg::flit_t                      head_flit_o,
    output logic                               active_o
);

  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    cj_pkg::flit_t       flit;
  } entry_t;

  logic                    gated_clk;
  logic                    grant;
  logic                    stage1_valid_q;
  logic   [  RowPorts-1:0] stage1_select_q;
  logic   [  SeqWidth-1:0] stage1_seq_q;
  logic                    stage2_valid_q;
  logic   [  RowPorts-1:0] stage2_select_q;
  logic   [  SeqWidth-1:0] stage2_seq_q;
  logic   [CountWidth-1:0] reserved_q;
  entry_t                  write_entry;
  entry_t                  head_entry;
  logic                    stored_valid;
  logic                    push_ready;
  logic   [CountWidth-1:0] stored_count;

  assign grant    = grant_i.valid;
  assign active_o = grant || stage1_valid_q || stage2_valid_q || pop_i;

  // Buffer clock gate, open during reset so a reset held from time zero, with no edge, still
  // reaches the flops behind it
  cj_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (active_o || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // Grant delay to the row bus cycle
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
      stage1_seq_q    <= grant_seq_i;
    end
    if (stage1_valid_q) begin
      stage2_select_q <= stage1_select_q;
      stage2_seq_q    <= stage1_seq_q;
    end
  end

  // Reservations
  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (grant && !pop_i) begin
      reserved_q <= reserved_q + 1'b1;
    end else if (pop_i && !grant) begin
      reserved_q <= reserved_q - 1'b1;
    end
  end

  assign free_o    = reserved_q != CountWidth'(Depth);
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

  // Storage
  cj_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_storage (
      .clk_i       (gated_clk),
      .rst_ni      (rst_ni),
      .push_valid_i(stage2_valid_q),
      .push_ready_o(push_ready),
      .push_data_i (write_entry),
      .pop_valid_o (stored_valid),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_entry),
      .count_o     (stored_count)
  );

  assign match_o     = stored_valid && head_entry.seq == drain_seq_i;
  assign head_flit_o = head_entry.flit;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Slot accounting
  a_grant_needs_slot :
  assert property (grant |-> free_o);
  a_pop_needs_match :
  assert property (pop_i |-> match_o);
  a_row_flit_present :
  assert property (stage2_valid_q |-> write_entry.flit.valid);
  a_push_has_room :
  assert property (stage2_valid_q |-> push_ready);
  a_stored_within_reserved :
  assert property (stored_count <= reserved_q);
`endif

endmodule
