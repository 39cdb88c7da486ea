// Event counters of the node and the interrupt events they raise. Port counters count flits and
// wakes, and sleep cycles are measured from a time base that runs only while some port sleeps.
// Endpoint and router counters add every pulse of their sources.
module cj_regs_counters #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumTerms = Cfg.num_terminals,
    localparam int unsigned MaxPorts = 32,
    localparam int unsigned MaxTerms = 8,
    localparam int unsigned PortCounters = 4,
    localparam int unsigned EpCounters = 6,
    localparam int unsigned RouterCounters = 4,
    localparam int unsigned IntBits = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Port events and sleep handshake
    input logic [NumPorts-1:0] flit_in_i,
    input logic [NumPorts-1:0] flit_out_i,
    input logic [NumPorts-1:0] sleep_req_i,
    input logic [NumPorts-1:0] sleep_ack_i,

    // Router events
    input logic [2*NumPorts-1:0] route_drop_i,
    input logic [NumPorts-1:0] bellow_conflict_i,
    input logic [NumPorts-1:0] progressive_i,

    // Endpoint events
    input logic [NumTerms-1:0][1:0] ep_route_drop_i,
    input logic [NumTerms-1:0] nonminimal_i,
    input logic [NumTerms-1:0] request_i,
    input logic [NumTerms-1:0] timeout_i,
    input logic [NumTerms-1:0] late_response_i,
    input logic [NumTerms-1:0] decode_error_i,
    input logic [NumTerms-1:0] lifetime_drop_i,
    input logic [NumTerms-1:0] cut_packet_i,

    // Counts and interrupt events
    output logic [      MaxPorts-1:0][PortCounters-1:0][31:0] port_count_o,
    output logic [      MaxTerms-1:0][  EpCounters-1:0][31:0] ep_count_o,
    output logic [RouterCounters-1:0][            31:0]       router_count_o,
    output logic [       IntBits-1:0]                         int_set_o
);

  // Sleep time base
  // The base advances only while some port sleeps. Every cycle of a sleep on one port is
  // therefore counted, and the base is quiet while all links are awake.
  logic [31:0] sleep_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_time_q <= '0;
    end else if (|sleep_ack_i) begin
      sleep_time_q <= sleep_time_q + 1'b1;
    end
  end

  // Port counters

  for (genvar p = 0; p < MaxPorts; p++) begin : g_port_count
    if (p < NumPorts) begin : g_used
      logic        sleep_req_q;
      logic        sleep_ack_q;
      logic        sleep_start;
      logic        sleep_end;
      logic        wake;
      logic [31:0] sleep_offset_q;
      logic [31:0] sleep_cycles_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sleep_req_q <= 1'b0;
          sleep_ack_q <= 1'b0;
        end else begin
          if (sleep_req_q != sleep_req_i[p]) begin
            sleep_req_q <= sleep_req_i[p];
          end
          if (sleep_ack_q != sleep_ack_i[p]) begin
            sleep_ack_q <= sleep_ack_i[p];
          end
        end
      end

      assign sleep_start = sleep_ack_i[p] && !sleep_ack_q;
      assign sleep_end = !sleep_ack_i[p] && sleep_ack_q;
      // The acknowledge is taken in the cycle of the fall, so one that rises as the request
      // falls makes a wake
      assign wake = sleep_req_q && !sleep_req_i[p] && sleep_ack_i[p];

      // We keep count minus the base at the start of a sleep, so the end of the sleep costs
      // one add instead of a subtract followed by an add.
      always_ff @(posedge clk_i) begin
        if (sleep_start) begin
          sleep_offset_q <= sleep_cycles_q - sleep_time_q;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sleep_cycles_q <= '0;
        end else if (sleep_end) begin
          sleep_cycles_q <= sleep_offset_q + sleep_time_q;
        end
      end

      cj_event_counter u_flits_in (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .events_i(flit_in_i[p]),
          .count_o (port_count_o[p][0])
      );

      cj_event_counter u_flits_out (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .events_i(flit_out_i[p]),
          .count_o (port_count_o[p][1])
      );

      cj_event_counter u_wakes (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .events_i(wake),
          .count_o (port_count_o[p][3])
      );

      assign port_count_o[p][2] = sleep_cycles_q;

    end else begin : g_absent
      assign port_count_o[p] = '0;
    end
  end

  // Endpoint counters
  logic [MaxTerms-1:0][EpCounters-1:0] ep_events;

  for (genvar k = 0; k < MaxTerms; k++) begin : g_ep_count
    if (k < NumTerms) begin : g_used
      assign ep_events[k] = {
        cut_packet_i[k],
        lifetime_drop_i[k],
        decode_error_i[k],
        late_response_i[k],
        timeout_i[k],
        request_i[k]
      };

      for (genvar c = 0; c < EpCounters; c++) begin : g_counter
        cj_event_counter u_counter (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .events_i(ep_events[k][c]),
            .count_o (ep_count_o[k][c])
        );
      end
    end else begin : g_absent
      assign ep_events[k]  = '0;
      assign ep_count_o[k] = '0;
    end
  end

  // Router counters
  logic route_drop_counted;

  cj_event_counter #(
      .Inputs(NumTerms)
  ) u_nonminimal (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(nonminimal_i),
      .count_o (router_count_o[0])
  );

  cj_event_counter #(
      .Inputs(NumPorts)
  ) u_progressive (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(progressive_i),
      .count_o (router_count_o[1])
  );

  cj_event_counter #(
      .Inputs(NumPorts)
  ) u_bellow_conflicts (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(bellow_conflict_i),
      .count_o (router_count_o[2])
  );

  cj_event_counter #(
      .Inputs(2 * NumPorts + 2 * NumTerms)
  ) u_route_drops (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i({ep_route_drop_i, route_drop_i}),
      .count_o (router_count_o[3])
  );

  // Matches the counter's own sum register, so ROUTE_DROP is set in the cycle the count moves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_drop_counted <= 1'b0;
    end else if (route_drop_counted || |{ep_route_drop_i, route_drop_i}) begin
      route_drop_counted <= |{ep_route_drop_i, route_drop_i};
    end
  end

  // Interrupt sources
  always_comb begin
    int_set_o = '0;
    for (int unsigned k = 0; k < MaxTerms; k++) begin
      int_set_o[4:1] |= ep_events[k][4:1];
    end
    int_set_o[0] = route_drop_counted;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_sleep_base_runs :
  assert property (|sleep_ack_i |=> sleep_time_q == $past(sleep_time_q) + 1'b1);
  a_int_set_counted :
  assert property (|int_set_o[4:1] |-> |{timeout_i, late_response_i, decode_error_i, lifetime_drop_i});
`endif

endmodule
