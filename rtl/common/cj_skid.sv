// Registered skid buffer with full throughput
module cj_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  T     out_data_q;
  logic spare_valid_q;
  T     spare_data_q;
  logic in_fire;
  logic out_free;

  // Ready stays low in reset and in the cycle after it
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign in_ready_o = running_q && !spare_valid_q;
  assign in_fire    = in_valid_i && in_ready_o;
  assign out_free   = !out_valid_q || out_ready_i;

  // Valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q   <= spare_valid_q || in_fire;
      spare_valid_q <= 1'b0;
    end else if (in_fire) begin
      spare_valid_q <= 1'b1;
    end
  end

  // Data registers load only with valid data
  always_ff @(posedge clk_i) begin
    if (out_free && spare_valid_q) begin
      out_data_q <= spare_data_q;
    end else if (out_free && in_fire) begin
      out_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_free && in_fire) begin
      spare_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_hold_under_backpressure :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_spare_implies_out :
  assert property (spare_valid_q |-> out_valid_q);
  a_ready_after_drain :
  assert property (out_valid_o && out_ready_i |=> in_ready_o);
`endif

endmodule
