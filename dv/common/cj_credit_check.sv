// Credit conservation against the receiving buffer, the properties of the credit proof
module cj_credit_check #(
    parameter int unsigned NumVcs = 6,
    parameter int unsigned CountWidth = cj_pkg::CountWidth
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [    NumVcs-1:0][CountWidth-1:0] used_i,
    input logic [    NumVcs-1:0][CountWidth-1:0] flight_i,
    input logic [    NumVcs-1:0][CountWidth-1:0] buffered_i,
    input logic [    NumVcs-1:0][CountWidth-1:0] lane_i,
    input logic [CountWidth-1:0]                 depth_i,
    input logic [           1:0][CountWidth-1:0] class_cap_i
);

  localparam int unsigned Reserve = cj_pkg::MaxPacketFlits;
  localparam int unsigned SumWidth = CountWidth + 4;

  logic [SumWidth-1:0] buffered_total;
  logic [SumWidth-1:0] pool_used;
  logic [1:0][SumWidth-1:0] class_used;
  logic [SumWidth-1:0] pool_size;

  always_comb begin
    buffered_total = '0;
    pool_used = '0;
    class_used = '0;
    for (int v = 0; v < NumVcs; v++) begin
      buffered_total = buffered_total + SumWidth'(buffered_i[v]);
      if (buffered_i[v] > CountWidth'(Reserve)) begin
        pool_used = pool_used + SumWidth'(buffered_i[v] - CountWidth'(Reserve));
        class_used[cj_pkg::class_of_vc(cj_pkg::VcWidth'(v))] =
            class_used[cj_pkg::class_of_vc(cj_pkg::VcWidth'(v))] +
            SumWidth'(buffered_i[v] - CountWidth'(Reserve));
      end
    end
    pool_size = (depth_i > CountWidth'(Reserve * NumVcs)) ? SumWidth'(depth_i - CountWidth'(Reserve * NumVcs)) : '0;
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    a_conserved :
    assert property (SumWidth'(used_i[v])
        == SumWidth'(flight_i[v]) + SumWidth'(buffered_i[v]) + SumWidth'(lane_i[v]));
    a_count_bound :
    assert property (used_i[v] <= depth_i);
  end

  a_receiver_fits :
  assert property (buffered_total <= SumWidth'(depth_i));
  a_receiver_pool :
  assert property (pool_used <= pool_size);
  for (genvar c = 0; c < 2; c++) begin : g_class
    a_receiver_class :
    assert property (class_used[c] <= SumWidth'(class_cap_i[c]));
  end

endmodule
