// Management loopback of the loop port, one register stage each way with heads turned round
module cj_loopback #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cj_pkg::flit_t   tx_flit_i,
    output cj_pkg::credit_t tx_credit_o,
    output cj_pkg::flit_t   rx_flit_o,
    input  cj_pkg::credit_t rx_credit_i
);

  import cj_pkg::*;

  head_t               head_in;
  head_t               head_out;
  logic  [VcWidth-1:0] vc_out;
  logic                flit_valid_q;
  flit_t               flit_q;
  logic                credit_valid_q;
  logic  [VcWidth-1:0] credit_vc_q;

  // Turn the head round
  // The new destination is the issuing terminal of this router, so its terminal number is
  // already the output port and the packet cannot come back to the loop port.
  always_comb begin
    head_in            = head_t'(tx_flit_i.data);
    head_out           = head_in;
    head_out.dst       = head_in.src;
    head_out.src       = head_in.dst;
    head_out.lookahead = PortWidth'(head_in.src.term);
  end

  assign vc_out = vc_of(class_of_vc(tx_flit_i.vc), 2'd0);

  // Flit stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
    end else if (flit_valid_q || tx_flit_i.valid) begin
      flit_valid_q <= tx_flit_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tx_flit_i.valid) begin
      flit_q <= '{
          valid: 1'b1,
          head: tx_flit_i.head,
          tail: tx_flit_i.tail,
          poison: tx_flit_i.poison,
          vc: vc_out,
          data: tx_flit_i.head ? FlitWidth'(head_out) : tx_flit_i.data
      };
    end
  end

  // Credit stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= 1'b0;
    end else if (credit_valid_q || rx_credit_i.valid) begin
      credit_valid_q <= rx_credit_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_credit_i.valid) begin
      credit_vc_q <= rx_credit_i.vc;
    end
  end

  always_comb begin
    rx_flit_o       = flit_q;
    rx_flit_o.valid = flit_valid_q;
  end

  assign tx_credit_o = '{valid: credit_valid_q, vc: credit_vc_q};

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  /* verilator lint_off UNUSEDSIGNAL */  // only the lookahead of the sent head is checked
  head_t head_sent;
  /* verilator lint_on UNUSEDSIGNAL */
  assign head_sent = head_t'(flit_q.data);

  // Only this router's own terminals reach the loop port, on the first VC of their class.
  // Changing the VC of any other packet would break the credit count of the loop port.
  a_enters_without_hops :
  assert property (tx_flit_i.valid |-> vc_out == tx_flit_i.vc);
  a_enters_from_terminal :
  assert property (tx_flit_i.valid && tx_flit_i.head |->
                   32'(head_in.src.term) < Cfg.num_terminals && head_in.dst.term == LoopTerm);
  a_class_matches_vc :
  assert property (tx_flit_i.valid && tx_flit_i.head |-> class_of_kind(
      head_in.kind
  ) == class_of_vc(
      tx_flit_i.vc
  ));
  a_leaves_off_loop_port :
  assert property (flit_valid_q && flit_q.head |->
                   head_sent.lookahead != PortWidth'(Cfg.loop_port));
  a_credit_vc_valid :
  assert property (rx_credit_i.valid |-> 32'(rx_credit_i.vc) < Cfg.num_vcs);
`endif

endmodule
