// Tag uniqueness and response reservation of the tracking table
module track_tags (
    input logic                clk,
    input logic                alloc_valid,
    input cj_pkg::ep_line_t    alloc_line,
    input logic                alloc_held,
    input logic                release_valid,
    input logic          [3:0] release_index,
    input cj_pkg::flit_t       rx_flit,
    input logic          [1:0] free_valid,
    input logic          [1:0][3:0] free_index,
    input cj_pkg::ep_deliver_t [1:0] free_info,
    input logic          [1:0] ready_pop,
    input logic          [1:0] line_read,
    input logic          [1:0][3:0] line_index
);

  import cj_pkg::*;

  localparam cfg_t Cfg = cj_test_cfg_pkg::TrackCfg;
  localparam int unsigned Entries = Cfg.track_entries;
  localparam int unsigned IndexWidth = $clog2(Entries);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TagGenWidth-1:0] generation_t;

  // Reset in the first cycle, then a fixed configuration
  logic                rst_n = 1'b0;
  router_cfg_t         cfg_q;
  logic [19:0]         timeout_q;
  logic [IncarnationWidth-1:0] incarnation_q;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    timeout_q <= timeout_q;
    incarnation_q <= incarnation_q;
  end

  always_comb begin
    cfg_q = '0;
    cfg_q.timeout = timeout_q;
    cfg_q.incarnation = incarnation_q;
  end

  logic                alloc_ready;
  index_t              alloc_index;
  generation_t         alloc_generation;
  logic                write_valid;
  index_t              write_index;
  logic [1:0]          ready_valid;
  logic [1:0]          free_ready;
  logic                event_late;

  cj_ep_track #(
      .Cfg(Cfg)
  ) u_track (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg_q),
      .alloc_valid_i     (alloc_valid),
      .alloc_ready_o     (alloc_ready),
      .alloc_line_i      (alloc_line),
      .alloc_held_i      (alloc_held),
      .alloc_index_o     (alloc_index),
      .alloc_generation_o(alloc_generation),
      .release_valid_i   (release_valid),
      .release_index_i   (release_index),
      .complete_valid_o  (),
      .complete_index_o  (),
      .rx_flit_i         (rx_flit),
      .next_write_valid_o(),
      .next_write_index_o(),
      .next_write_word_o (),
      .write_valid_o     (write_valid),
      .write_index_o     (write_index),
      .write_word_o      (),
      .write_data_o      (),
      .ready_valid_o     (ready_valid),
      .ready_pop_i       (ready_pop),
      .ready_index_o     (),
      .line_read_i       (line_read),
      .line_index_i      (line_index),
      .line_info_o       (),
      .line_next_o       (),
      .line_resp_o       (),
      .free_valid_i      (free_valid),
      .free_ready_o      (free_ready),
      .free_index_i      (free_index),
      .free_info_i       (free_info),
      .event_timeout_o   (),
      .event_late_o      (event_late),
      .empty_o           (),
      .active_o          ()
  );

  // Shadow of every request from allocation to free
  logic        [Entries-1:0] live_q;
  logic        [Entries-1:0] used_q;
  logic        [Entries-1:0] write_q;
  generation_t               generation_q [Entries];

  // Response packet as the check sees it one cycle later
  flit_t                     r1_flit_q;
  head_t                     r1_head;
  logic                      in_packet_q;
  logic                      owner_valid_q;
  index_t                    owner_q;

  logic                      alloc_fire;
  logic        [1:0]         free_fire;
  logic                      head_taken;
  index_t                    head_index;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign free_fire = free_valid & free_ready;
  assign r1_head = head_t'(r1_flit_q.data);
  assign head_index = IndexWidth'(r1_head.tag.index);
  assign head_taken = rst_n && r1_flit_q.valid && r1_flit_q.head && !event_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      used_q <= '0;
      in_packet_q <= 1'b0;
      owner_valid_q <= 1'b0;
      r1_flit_q <= '0;
    end else begin
      r1_flit_q <= rx_flit;
      if (rx_flit.valid) in_packet_q <= !rx_flit.tail;

      for (int d = 0; d < 2; d++) begin
        if (free_fire[d]) live_q[free_index[d]] <= 1'b0;
      end
      if (alloc_fire) begin
        live_q[alloc_index] <= 1'b1;
        used_q[alloc_index] <= 1'b1;
        write_q[alloc_index] <= alloc_line.write;
        generation_q[alloc_index] <= alloc_generation;
      end

      // The slot belongs to the accepted packet until its tail
      if (r1_flit_q.valid && r1_flit_q.head) begin
        owner_valid_q <= head_taken && !r1_flit_q.tail;
        owner_q <= head_index;
      end else if (r1_flit_q.valid && r1_flit_q.tail) begin
        owner_valid_q <= 1'b0;
      end
    end
  end

  // Driver rules
  // The response side frees only a line whose response is complete, once, with the generation it
  // was allocated with. Response flits come as whole packets.
  always_comb begin
    if (rst_n) begin
      if (rx_flit.valid) assume (rx_flit.head == !in_packet_q);
      for (int d = 0; d < 2; d++) begin
        if (free_valid[d]) begin
          assume (u_track.state_q[free_index[d]] == 2'd3);
          assume (live_q[free_index[d]] && write_q[free_index[d]] == 1'(d));
          assume (free_info[d].generation == generation_q[free_index[d]]);
        end
      end
      if (free_valid[0] && free_valid[1]) assume (free_index[0] != free_index[1]);
      // The request side holds only counted writes and releases a held entry alone in its cycle
      if (alloc_valid && alloc_held) assume (alloc_line.write && !alloc_line.decerr);
      if (release_valid) begin
        assume (!alloc_valid);
        assume (u_track.held_q[release_index] && u_track.state_q[release_index] == 2'd1);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // No two live requests share an index, so no two share a tag
      if (alloc_fire) assert (!live_q[alloc_index]);
      if (alloc_fire) assert (32'(alloc_index) < Entries);

      // Each use of an entry takes the next generation, so a response to an earlier use never matches
      if (alloc_fire) begin
        assert (alloc_generation == (used_q[alloc_index] ? generation_q[alloc_index] + 1'b1 : '0));
      end

      // A response head is taken only by the live request with its tag
      if (head_taken) begin
        assert (live_q[head_index]);
        assert (r1_head.tag.generation == generation_q[head_index]);
        assert (r1_head.tag.incarnation == incarnation_q);
      end

      // Reorder slot writes belong to the taken packet of a live request
      if (write_valid) begin
        assert (owner_valid_q && write_index == owner_q);
        assert (live_q[write_index]);
      end

      // A live entry keeps its slot until the response side frees it
      for (int i = 0; i < Entries; i++) begin
        if (live_q[i]) assert (u_track.state_q[i] != 2'd0);
      end
    end
  end

endmodule
