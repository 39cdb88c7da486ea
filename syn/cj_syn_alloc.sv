// Timing slice of cj_router: VC allocation with every output's credit manager, which closes the
// loop from the ready bits through the output pick and the draw back into the ready bits. The link
// state and the per-port configuration come from flops in the router (the link guards and cj_regs),
// so they are registered here too. The allocator slices and the credit managers run behind clock
// gates enabled as in the router, so the enables are timed against the gate's own setup.
module cj_syn_alloc #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned CountWidth = cj_pkg::CountWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input cj_pkg::vc_cand_t [NumPorts-1:0][NumVcs-1:0][1:0] cand_i,
    input cj_pkg::link_state_e [NumPorts-1:0] state_i,
    input logic [NumPorts-1:0][CountWidth-1:0] depth_i,
    input logic [NumPorts-1:0][1:0][CountWidth-1:0] class_cap_i,
    input cj_pkg::credit_t [NumPorts-1:0] credit_i,
    output cj_pkg::in_grant_t [NumPorts-1:0] va_offer_o,
    output cj_pkg::in_grant_t [NumPorts-1:0] va_grant_o,
    output cj_pkg::in_grant_t [NumPorts-1:0] va_refuse_o,
    output logic [NumPorts-1:0][NumVcs-1:0][CountWidth-1:0] used_o,
    output logic [NumPorts-1:0] idle_o
);

  logic                [NumPorts-1:0][    NumVcs-1:0]                 ready;
  logic                [NumPorts-1:0][    NumVcs-1:0]                 draw;
  logic                [NumPorts-1:0][           1:0]                 draw_length;
  logic                [NumPorts-1:0]                                 draw_valid;
  logic                [NumPorts-1:0]                                 slice_active;
  logic                [NumPorts-1:0]                                 slice_clk;

  cj_pkg::link_state_e [NumPorts-1:0]                                 state_q;
  logic                [NumPorts-1:0][CountWidth-1:0]                 depth_q;
  logic                [NumPorts-1:0][           1:0][CountWidth-1:0] class_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {NumPorts{cj_pkg::LinkDown}};
      depth_q     <= '0;
      class_cap_q <= '0;
    end else begin
      state_q     <= state_i;
      depth_q     <= depth_i;
      class_cap_q <= class_cap_i;
    end
  end

  cj_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (cand_i),
      .ready_i       (ready),
      .va_offer_o    (va_offer_o),
      .va_grant_o    (va_grant_o),
      .va_refuse_o   (va_refuse_o),
      .draw_o        (draw),
      .draw_length_o (draw_length),
      .draw_valid_o  (draw_valid),
      .slice_clk_i   (slice_clk),
      .slice_active_o(slice_active)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_output
    logic credit_active;
    logic output_clk;

    cj_clock_gate u_alloc_gate (
        .clk_i    (clk_i),
        .en_i     (slice_active[p] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (slice_clk[p])
    );

    cj_clock_gate u_output_gate (
        .clk_i    (clk_i),
        .en_i     (credit_active || draw_valid[p] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (output_clk)
    );

    cj_credit_mgr #(
        .Cfg(Cfg)
    ) u_credit_mgr (
        .clk_i        (output_clk),
        .rst_ni       (rst_ni),
        .state_i      (state_q[p]),
        .depth_i      (depth_q[p]),
        .class_cap_i  (class_cap_q[p]),
        .draw_i       (draw[p]),
        .draw_length_i(draw_length[p]),
        .credit_i     (credit_i[p]),
        .ready_o      (ready[p]),
        .used_o       (used_o[p]),
        .idle_o       (idle_o[p]),
        .active_o     (credit_active)
    );
  end

endmodule
