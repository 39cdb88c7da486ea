// Crossbar stimulus and scoreboard for one configuration
module xbar_env #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o
);
  import cj_pkg::*;

  localparam int NumPorts = Cfg.num_ports;
  localparam int RowPorts = Cfg.subswitch;
  localparam int NumRows = NumPorts / RowPorts;
  localparam int Depth = Cfg.column_depth;
  localparam int Delay = 2;

  xbar_grant_t [NumRows-1:0][NumPorts-1:0] grant;
  logic [NumRows-1:0][NumPorts-1:0] col_free;
  flit_t [NumPorts-1:0] row_flit;
  flit_t [NumPorts-1:0] out_flit;
  logic [NumPorts-1:0] out_ready;
  logic [NumPorts-1:0] pending;
  logic [NumPorts-1:0] column_clk;
  logic [NumPorts-1:0] column_active;

  // Parent gates as the router's power manager makes them
  for (genvar o = 0; o < NumPorts; o++) begin : g_column_gate
    cj_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (column_active[o] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (column_clk[o])
    );
  end

  cj_crossbar #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .grant_i     (grant),
      .col_free_o  (col_free),
      .row_flit_i  (row_flit),
      .out_flit_o  (out_flit),
      .out_ready_i (out_ready),
      .pending_o   (pending),
      .column_clk_i(column_clk),
      .active_o    (column_active)
  );

  // Reference state. Every packet is listed at its output in head-grant order, with the cycle
  // each of its flits reaches the column buffer.
  typedef struct {
    flit_t  flits[$];
    longint ready_cycle[$];
    int     row;
  } packet_t;

  typedef struct {
    bit    active;
    int    output_port;
    int    left;
    flit_t flits[$];
    int    slot;
  } sender_t;

  packet_t expected       [NumPorts] [       $];
  int      done_packets   [NumPorts];
  int      reserved       [ NumRows] [NumPorts];
  sender_t sender         [NumPorts];
  flit_t   in_flight      [ Delay+1] [NumPorts];
  bit      in_flight_valid[ Delay+1] [NumPorts];
  longint  cycle;
  int      errors;
  int      flits_in;
  int      flits_out;
  int      packets_in;
  int      length_count   [     1:3];
  int      full_seen;
  int      multi_row_seen;
  int      gap_seen;
  int      serial;

  task automatic error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic flit_t make_flit(bit head, bit tail, logic [VcWidth-1:0] vc);
    flit_t flit;
    flit.valid = 1'b1;
    flit.head = head;
    flit.tail = tail;
    flit.poison = 1'($urandom);
    flit.vc = vc;
    for (int w = 0; w < FlitWidth / 32; w++) begin
      flit.data[w*32+:32] = $urandom;
    end
    flit.data[31:0] = serial;
    serial++;
    return flit;
  endfunction

  function automatic flit_t junk_flit();
    flit_t flit;
    for (int w = 0; w < FlitWidth / 32; w++) begin
      flit.data[w*32+:32] = $urandom;
    end
    flit.valid = 1'b0;
    flit.head = 1'($urandom);
    flit.tail = 1'($urandom);
    flit.poison = 1'($urandom);
    flit.vc = 3'($urandom);
    return flit;
  endfunction

  // (row, output) is held by the input of that row whose packet is still being granted
  function automatic bit locked(int row, int output_port);
    for (int k = 0; k < RowPorts; k++) begin
      int input_port = row * RowPorts + k;
      if (sender[input_port].active && sender[input_port].output_port == output_port) return 1;
    end
    return 0;
  endfunction

  // One cycle of checks and stimulus, run at the falling edge
  task automatic step(input int head_percent, input int body_percent, input int ready_percent,
                      input int hot_output);
    int heads_to[NumPorts];

    // Registered outputs against the reference
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (col_free[r][o] !== (reserved[r][o] <= Depth - MaxPacketFlits)) begin
          error($sformatf(
                "col_free[%0d][%0d]=%b with %0d reserved", r, o, col_free[r][o], reserved[r][o]));
        end
        if (reserved[r][o] > Depth - MaxPacketFlits) full_seen++;
        if (reserved[r][o] > Depth) error($sformatf("column %0d,%0d overbooked", r, o));
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      int total = 0;
      for (int r = 0; r < NumRows; r++) total += reserved[r][o];
      if (pending[o] !== (total != 0)) begin
        error($sformatf("pending[%0d]=%b with %0d reserved", o, pending[o], total));
      end
    end

    // Grants: one per (row, output) and one per input, body flits of open packets first
    foreach (heads_to[o]) heads_to[o] = 0;
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        grant[r][o] = '0;
      end
    end
    for (int i = 0; i < NumPorts; i++) begin
      in_flight_valid[0][i] = 0;
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int k = 0; k < RowPorts; k++) begin
        int input_port = r * RowPorts + k;
        if (sender[input_port].active) begin
          int o = sender[input_port].output_port;
          if ($urandom_range(0, 99) >= body_percent) continue;
          grant[r][o].valid = 1'b1;
          grant[r][o].head = 1'b0;
          grant[r][o].length = 2'($urandom);
          grant[r][o].offset = 2'(k);
          in_flight[0][input_port] = sender[input_port].flits.pop_front();
          in_flight_valid[0][input_port] = 1;
          expected[o][sender[input_port].slot-done_packets[o]].ready_cycle.push_back(
              cycle + Delay + 1);
          sender[input_port].left--;
          if (sender[input_port].left == 0) sender[input_port].active = 0;
        end
      end
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int k = 0; k < RowPorts; k++) begin
        int o;
        int length;
        int input_port = r * RowPorts + k;
        logic [VcWidth-1:0] vc;
        packet_t packet;
        if (sender[input_port].active || in_flight_valid[0][input_port]) continue;
        if ($urandom_range(0, 99) >= head_percent) continue;
        o = (hot_output >= 0 && $urandom_range(0, 1) == 0) ? hot_output :
            $urandom_range(0, NumPorts - 1);
        if (grant[r][o].valid || !col_free[r][o] || locked(r, o)) continue;
        length = $urandom_range(1, 3);
        vc = VcWidth'($urandom_range(0, 5));
        grant[r][o].valid = 1'b1;
        grant[r][o].head = 1'b1;
        grant[r][o].length = 2'(length);
        grant[r][o].offset = 2'(k);
        reserved[r][o] += length;
        heads_to[o]++;
        packet.row = r;
        for (int f = 0; f < length; f++) begin
          packet.flits.push_back(make_flit(f == 0, f == length - 1, vc));
        end
        packet.ready_cycle.push_back(cycle + Delay + 1);
        in_flight[0][input_port] = packet.flits[0];
        in_flight_valid[0][input_port] = 1;
        if (length > 1) begin
          sender[input_port].active = 1;
          sender[input_port].output_port = o;
          sender[input_port].left = length - 1;
          sender[input_port].flits = packet.flits[1:$];
          sender[input_port].slot = done_packets[o] + expected[o].size();
        end
        expected[o].push_back(packet);
        packets_in++;
        length_count[length]++;
        flits_in += length;
      end
    end
    foreach (heads_to[o]) if (heads_to[o] > 1) multi_row_seen++;

    // Row buses carry the flits granted two cycles ago
    for (int i = 0; i < NumPorts; i++) begin
      row_flit[i] = in_flight_valid[Delay][i] ? in_flight[Delay][i] : junk_flit();
    end
    for (int s = Delay; s > 0; s--) begin
      in_flight[s] = in_flight[s-1];
      in_flight_valid[s] = in_flight_valid[s-1];
    end

    foreach (out_ready[o]) out_ready[o] = $urandom_range(0, 99) < ready_percent;

    // Outputs send whole packets in head-grant order, idling while the next flit of the open
    // packet has not reached its column
    #1;
    for (int o = 0; o < NumPorts; o++) begin
      bit expect_valid;
      flit_t expect_flit;
      expect_valid = 0;
      if (expected[o].size() != 0) begin
        expect_flit = expected[o][0].flits[0];
        expect_valid = expected[o][0].ready_cycle.size() != 0
            && expected[o][0].ready_cycle[0] <= cycle;
        if (!expect_valid && !expect_flit.head) gap_seen++;
      end
      if (out_flit[o].valid !== expect_valid) begin
        error($sformatf("output %0d valid=%b, expected %b", o, out_flit[o].valid, expect_valid));
      end else if (expect_valid) begin
        if (out_flit[o] !== expect_flit) begin
          error($sformatf(
                "output %0d sent serial %0d, expected serial %0d",
                o,
                out_flit[o].data[31:0],
                expect_flit.data[31:0]
                ));
        end
        if (out_ready[o]) begin
          reserved[expected[o][0].row][o]--;
          void'(expected[o][0].flits.pop_front());
          void'(expected[o][0].ready_cycle.pop_front());
          flits_out++;
          if (expected[o][0].flits.size() == 0) begin
            void'(expected[o].pop_front());
            done_packets[o]++;
          end
        end
      end
    end
    cycle++;
  endtask

  initial begin
    int phases;
    int cycles;
    done_o = 1'b0;
    errors = 0;
    flits_in = 0;
    flits_out = 0;
    packets_in = 0;
    full_seen = 0;
    multi_row_seen = 0;
    gap_seen = 0;
    serial = 0;
    cycle = 0;
    grant = '0;
    out_ready = '0;
    foreach (length_count[l]) length_count[l] = 0;
    foreach (done_packets[o]) done_packets[o] = 0;
    foreach (sender[i]) sender[i].active = 0;
    foreach (row_flit[i]) row_flit[i] = junk_flit();
    foreach (reserved[r, o]) reserved[r][o] = 0;
    foreach (in_flight_valid[s, i]) in_flight_valid[s][i] = 0;
    wait (start_i);
    if (!$value$plusargs("phases=%d", phases)) phases = 12;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400;
    $display("crossbar %0d ports, %0d rows, column depth %0d", NumPorts, NumRows, Depth);

    // Traffic phases with changing load, body gaps, backpressure and hot spots
    for (int p = 0; p < phases; p++) begin
      int head_percent;
      int body_percent;
      int ready_percent;
      int hot_output;
      head_percent = (p % 3 == 1) ? $urandom_range(60, 100) : $urandom_range(10, 100);
      body_percent = (p % 4 == 2) ? $urandom_range(20, 60) : $urandom_range(70, 100);
      ready_percent = (p % 3 == 1) ? $urandom_range(0, 5) : $urandom_range(30, 100);
      hot_output = (p % 2 == 1) ? $urandom_range(0, NumPorts - 1) : -1;
      $display("phase %0d heads %0d%% bodies %0d%% ready %0d%% hot output %0d", p, head_percent,
               body_percent, ready_percent, hot_output);
      for (int c = 0; c < cycles; c++) begin
        @(negedge clk_i);
        step(head_percent, body_percent, ready_percent, hot_output);
      end
    end

    // Drain: open packets finish, no new heads
    for (int c = 0; c < NumRows * Depth * 2 + 20; c++) begin
      @(negedge clk_i);
      step(0, 100, 100, -1);
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (expected[o].size() != 0)
        error($sformatf("output %0d still owes %0d packets", o, expected[o].size()));
      if (pending[o]) error($sformatf("output %0d pending after drain", o));
    end
    if (full_seen == 0) error("no column buffer was ever full");
    if (multi_row_seen == 0) error("no output took heads from several rows in one cycle");
    if (gap_seen == 0) error("no packet waited for a body flit at its output");
    if (length_count[1] == 0 || length_count[2] == 0 || length_count[3] == 0) begin
      error("not every packet length was sent");
    end
    if (flits_in != flits_out)
      error($sformatf("sent %0d flits, received %0d", flits_in, flits_out));
    $display("%0d packets (%0d, %0d, %0d flits), %0d flits in, %0d out", packets_in,
             length_count[1], length_count[2], length_count[3], flits_in, flits_out);
    $display("%0d cycles a column was full, %0d multi-row head cycles, %0d gaps inside packets",
             full_seen, multi_row_seen, gap_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    done_o = 1'b1;
  end

endmodule
