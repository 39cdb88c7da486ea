// Tag uniqueness and response reservation of the tracking table
module cj_track_check #(
    parameter int unsigned Entries = 512,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned GenerationWidth = cj_pkg::TagGenWidth
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 alloc_fire,
    input logic           [   IndexWidth-1:0]   alloc_index,
    input logic           [GenerationWidth-1:0] alloc_generation,
    input logic                                 free_fire,
    input logic           [   IndexWidth-1:0]   free_index,
    input logic                                 accept_valid,
    input logic           [   IndexWidth-1:0]   accept_index,
    input logic           [GenerationWidth-1:0] accept_generation,
    input logic                                 write_valid,
    input logic           [   IndexWidth-1:0]   write_index,
    input logic           [      Entries-1:0][1:0] state
);

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateReceiving = 2'd2;

  // Requests from allocation to free
  logic [        Entries-1:0] live_q;
  logic [        Entries-1:0] used_q;
  logic [GenerationWidth-1:0] generation_q[Entries];
  logic [        Entries-1:0] holds_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      used_q <= '0;
    end else begin
      if (free_fire) live_q[free_index] <= 1'b0;
      if (alloc_fire) begin
        live_q[alloc_index] <= 1'b1;
        used_q[alloc_index] <= 1'b1;
        generation_q[alloc_index] <= alloc_generation;
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    assign holds_entry[i] = !live_q[i] || state[i] != StateFree;
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_tag_unique :
  assert property (alloc_fire |-> !live_q[alloc_index]);
  a_next_generation :
  assert property (alloc_fire |-> alloc_generation
      == (used_q[alloc_index] ? generation_q[alloc_index] + 1'b1 : '0));
  a_accept_own_tag :
  assert property (accept_valid |-> live_q[accept_index]
      && accept_generation == generation_q[accept_index]);
  a_write_own_slot :
  assert property (write_valid |-> live_q[write_index] && state[write_index] == StateReceiving);
  a_live_holds_entry :
  assert property (&holds_entry);

endmodule

bind cj_ep_track cj_track_check #(
    .Entries(Entries)
) u_tag_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_fire       (alloc_fire),
    .alloc_index      (alloc_index),
    .alloc_generation (alloc_generation_o),
    .free_fire        (free_fire),
    .free_index       (free_index),
    .accept_valid     (accept_valid),
    .accept_index     (accept_index),
    .accept_generation(u_check.r1_head.tag.generation),
    .write_valid      (write_valid_o),
    .write_index      (write_index_o),
    .state            (state_q)
);
