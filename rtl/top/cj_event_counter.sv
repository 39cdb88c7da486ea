// Wrapping 32-bit event counter that adds every pulse of its input vector
module cj_event_counter #(
    parameter int unsigned Inputs = 1,
    localparam int unsigned CountWidth = 32,
    localparam int unsigned SumWidth = $clog2(Inputs + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    Inputs-1:0] events_i,
    output logic [CountWidth-1:0] count_o
);

  logic [CountWidth-1:0] count_q;
  logic                  add_valid;
  logic [  SumWidth-1:0] add_amount;

  if (Inputs == 1) begin : g_single
    assign add_valid  = events_i[0];
    assign add_amount = 1'b1;
  end else begin : g_vector
    logic                add_valid_q;
    logic [SumWidth-1:0] add_amount_q;
    logic [SumWidth-1:0] pulse_sum;

    // The population count and the 32-bit add do not fit one cycle together, so the sum is
    // registered first. The counter therefore lags its events by one cycle.
    always_comb begin
      pulse_sum = '0;
      for (int unsigned i = 0; i < Inputs; i++) begin
        pulse_sum += SumWidth'(events_i[i]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        add_valid_q <= 1'b0;
      end else if (add_valid_q || |events_i) begin
        add_valid_q <= |events_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (|events_i) begin
        add_amount_q <= pulse_sum;
      end
    end

    assign add_valid  = add_valid_q;
    assign add_amount = add_amount_q;
  end

  // Count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (add_valid) begin
      count_q <= count_q + CountWidth'(add_amount);
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_amount_nonzero :
  assert property (add_valid |-> add_amount != '0 && 32'(add_amount) <= Inputs);
  a_quiet_when_idle :
  assert property (!add_valid |=> $stable(count_q));
  a_events_known :
  assert property (!$isunknown(events_i));
`endif

endmodule
