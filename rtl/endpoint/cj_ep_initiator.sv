// Endpoint initiator side: request path, tracking table and reorder buffer.
// Request flits leave with their head filled in except lookahead, route state and VC, which the
// network interface sets. Response packets must arrive whole, their flits back to back.
module cj_ep_initiator #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter type axi_req_t = cj_pkg::axi_req_t,
    parameter type axi_resp_t = cj_pkg::axi_resp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  cj_pkg::router_cfg_t                         cfg_i,
    input  logic                [cj_pkg::TermWidth-1:0] terminal_i,
    input  axi_req_t                                    axi_req_i,
    output axi_resp_t                                   axi_resp_o,
    output cj_pkg::flit_t                               req_flit_o,
    input  logic                                        req_ready_i,
    input  cj_pkg::flit_t                               resp_flit_i,
    output logic                                        resp_ready_o,
    output logic                                        event_request_o,
    output logic                                        event_timeout_o,
    output logic                                        event_late_o,
    output logic                                        event_decerr_o,
    output logic                                        drained_o,
    input  logic                                        started_i
);

  import cj_pkg::*;

  localparam int unsigned IndexWidth = $clog2(Cfg.track_entries);

  typedef logic [IndexWidth-1:0] index_t;

  logic                       alloc_valid;
  logic                       alloc_ready;
  ep_line_t                   alloc_line;
  logic                       alloc_held;
  index_t                     alloc_index;
  logic     [TagGenWidth-1:0] alloc_generation;
  logic                       release_valid;
  index_t                     release_index;
  logic                       complete_valid;
  index_t                     complete_index;
  logic                       request_idle;
  logic                       request_clk;
  logic                       track_clk;
  logic                       reorder_clk;

  cj_ep_request #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t)
  ) u_request (
      .clk_i             (request_clk),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .terminal_i        (terminal_i),
      .axi_req_i         (axi_req_i),
      .aw_ready_o        (axi_resp_o.aw_ready),
      .ar_ready_o        (axi_resp_o.ar_ready),
      .w_ready_o         (axi_resp_o.w_ready),
      .alloc_valid_o     (alloc_valid),
      .alloc_ready_i     (alloc_ready),
      .alloc_line_o      (alloc_line),
      .alloc_held_o      (alloc_held),
      .alloc_index_i     (alloc_index),
      .alloc_generation_i(alloc_generation),
      .release_valid_o   (release_valid),
      .release_index_o   (release_index),
      .complete_valid_i  (complete_valid),
      .complete_index_i  (complete_index),
      .req_flit_o        (req_flit_o),
      .req_ready_i       (req_ready_i),
      .event_request_o   (event_request_o),
      .event_decerr_o    (event_decerr_o),
      .idle_o            (request_idle)
  );

  flit_t                       rx_flit;
  logic                        next_write_valid;
  index_t                      next_write_index;
  logic                        next_write_word;
  logic                        write_valid;
  index_t                      write_index;
  logic                        write_word;
  logic        [FlitWidth-1:0] write_data;
  logic        [          1:0] ready_valid;
  logic        [          1:0] ready_pop;
  index_t      [          1:0] ready_index;
  logic        [          1:0] line_read;
  index_t      [          1:0] line_index;
  ep_deliver_t [          1:0] line_info;
  index_t      [          1:0] line_next;
  resp_e       [          1:0] line_resp;
  logic        [          1:0] free_valid;
  logic        [          1:0] free_ready;
  index_t      [          1:0] free_index;
  ep_deliver_t [          1:0] free_info;
  logic                        track_empty;
  logic                        reorder_idle;
  logic                        track_active;
  logic                        reorder_active;

  cj_ep_track #(
      .Cfg(Cfg)
  ) u_track (
      .clk_i             (track_clk),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .alloc_valid_i     (alloc_valid),
      .alloc_ready_o     (alloc_ready),
      .alloc_line_i      (alloc_line),
      .alloc_held_i      (alloc_held),
      .alloc_index_o     (alloc_index),
      .alloc_generation_o(alloc_generation),
      .release_valid_i   (release_valid),
      .release_index_i   (release_index),
      .complete_valid_o  (complete_valid),
      .complete_index_o  (complete_index),
      .rx_flit_i         (rx_flit),
      .next_write_valid_o(next_write_valid),
      .next_write_index_o(next_write_index),
      .next_write_word_o (next_write_word),
      .write_valid_o     (write_valid),
      .write_index_o     (write_index),
      .write_word_o      (write_word),
      .write_data_o      (write_data),
      .ready_valid_o     (ready_valid),
      .ready_pop_i       (ready_pop),
      .ready_index_o     (ready_index),
      .line_read_i       (line_read),
      .line_index_i      (line_index),
      .line_info_o       (line_info),
      .line_next_o       (line_next),
      .line_resp_o       (line_resp),
      .free_valid_i      (free_valid),
      .free_ready_o      (free_ready),
      .free_index_i      (free_index),
      .free_info_i       (free_info),
      .event_timeout_o   (event_timeout_o),
      .event_late_o      (event_late_o),
      .empty_o           (track_empty),
      .active_o          (track_active)
  );

  cj_ep_reorder #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_reorder (
      .clk_i             (reorder_clk),
      .rst_ni            (rst_ni),
      .resp_flit_i       (resp_flit_i),
      .resp_ready_o      (resp_ready_o),
      .rx_flit_o         (rx_flit),
      .next_write_valid_i(next_write_valid),
      .next_write_index_i(next_write_index),
      .next_write_word_i (next_write_word),
      .write_valid_i     (write_valid),
      .write_index_i     (write_index),
      .write_word_i      (write_word),
      .write_data_i      (write_data),
      .ready_valid_i     (ready_valid),
      .ready_pop_o       (ready_pop),
      .ready_index_i     (ready_index),
      .line_read_o       (line_read),
      .line_index_o      (line_index),
      .line_info_i       (line_info),
      .line_next_i       (line_next),
      .line_resp_i       (line_resp),
      .free_valid_o      (free_valid),
      .free_ready_i      (free_ready),
      .free_index_o      (free_index),
      .free_info_o       (free_info),
      .axi_req_i         (axi_req_i),
      .r_o               (axi_resp_o.r),
      .r_valid_o         (axi_resp_o.r_valid),
      .b_o               (axi_resp_o.b),
      .b_valid_o         (axi_resp_o.b_valid),
      .idle_o            (reorder_idle),
      .active_o          (reorder_active)
  );

  assign drained_o = request_idle && track_empty && reorder_idle;

  // Section clock gates
  // Each enable is the section's own work plus the valids that start new work, in the cycle they
  // are presented, so the edge that takes a transfer is never gated. The gates stay open through
  // reset and the first cycle after it, which lets the ready flags of every section come up. The
  // start flop that marks that first cycle is the parent's.
  logic request_enable;
  logic track_enable;
  logic reorder_enable;

  assign request_enable = !rst_ni || !started_i || !request_idle || axi_req_i.aw_valid
      || axi_req_i.ar_valid || complete_valid;
  assign track_enable = !rst_ni || !started_i || track_active || alloc_valid || release_valid
      || rx_flit.valid
      || ready_pop != '0 || line_read != '0 || free_valid != '0;
  assign reorder_enable = !rst_ni || !started_i || reorder_active || resp_flit_i.valid
      || write_valid || ready_valid != '0 || (axi_resp_o.r_valid && axi_req_i.r_ready)
      || (axi_resp_o.b_valid && axi_req_i.b_ready);

  cj_clock_gate u_request_gate (
      .clk_i    (clk_i),
      .en_i     (request_enable),
      .test_en_i(1'b0),
      .clk_o    (request_clk)
  );

  cj_clock_gate u_track_gate (
      .clk_i    (clk_i),
      .en_i     (track_enable),
      .test_en_i(1'b0),
      .clk_o    (track_clk)
  );

  cj_clock_gate u_reorder_gate (
      .clk_i    (clk_i),
      .en_i     (reorder_enable),
      .test_en_i(1'b0),
      .clk_o    (reorder_clk)
  );

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_drained_quiet :
  assert property (drained_o |-> !req_flit_o.valid && !axi_resp_o.r_valid && !axi_resp_o.b_valid);
`endif

endmodule
