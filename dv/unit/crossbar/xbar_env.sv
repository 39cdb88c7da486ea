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
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .grant_i    (grant),
      .col_free_o (col_free),
      .row_flit_i (row_flit),
      .out_flit_o (out_flit),
      .out_ready_i(out_ready),
      .pending_o  (pending),
      .column_clk_i(column_clk),
      .active_o   (column_active)
  );

  // Reference state
  typedef struct {
    flit_t flit;
    int    row;
    longint ready_cycle;
  } expect_t;

  expect_t expected[NumPorts][$];
  int reserved[NumRows][NumPorts];
  flit_t in_flight[Delay+1][NumPorts];
  bit in_flight_valid[Delay+1][NumPorts];
  longint cycle;
  int errors;
  int sent;
  int received;
  int full_seen;
  int multi_row_seen;
  int serial;

  function automatic flit_t make_flit();
    flit_t flit;
    flit.valid = 1'b1;
    flit.head = 1'($urandom);
    flit.tail = 1'($urandom);
    flit.poison = 1'($urandom);
    flit.vc = 3'($urandom_range(0, 5));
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

  // One cycle of checks and stimulus, run at the falling edge
  task automatic step(input int grant_percent, input int ready_percent, input int hot_output);
    int rows_to[NumPorts];

    // Registered outputs against the reference
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (col_free[r][o] !== (reserved[r][o] < Depth)) begin
          $error("cycle %0d col_free[%0d][%0d]=%b with %0d reserved", cycle, r, o, col_free[r][o],
                 reserved[r][o]);
          errors++;
        end
        if (reserved[r][o] == Depth) full_seen++;
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      int total = 0;
      for (int r = 0; r < NumRows; r++) total += reserved[r][o];
      if (pending[o] !== (total != 0)) begin
        $error("cycle %0d pending[%0d]=%b with %0d reserved", cycle, o, pending[o], total);
        errors++;
      end
    end

    // Grants, one per (row, output) and one per input
    foreach (rows_to[o]) rows_to[o] = 0;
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
        int o;
        int input_port = r * RowPorts + k;
        if ($urandom_range(0, 99) >= grant_percent) continue;
        o = (hot_output >= 0 && $urandom_range(0, 1) == 0) ? hot_output :
            $urandom_range(0, NumPorts - 1);
        if (grant[r][o].valid || !col_free[r][o]) continue;
        grant[r][o].valid  = 1'b1;
        grant[r][o].offset = 2'(k);
        reserved[r][o]++;
        rows_to[o]++;
        in_flight[0][input_port] = make_flit();
        in_flight_valid[0][input_port] = 1;
        expected[o].push_back('{flit: in_flight[0][input_port], row: r,
                              ready_cycle: cycle + Delay + 1});
        sent++;
      end
    end
    foreach (rows_to[o]) if (rows_to[o] > 1) multi_row_seen++;

    // Row buses carry the flits granted two cycles ago
    for (int i = 0; i < NumPorts; i++) begin
      row_flit[i] = in_flight_valid[Delay][i] ? in_flight[Delay][i] : junk_flit();
    end
    for (int s = Delay; s > 0; s--) begin
      in_flight[s] = in_flight[s-1];
      in_flight_valid[s] = in_flight_valid[s-1];
    end

    foreach (out_ready[o]) out_ready[o] = $urandom_range(0, 99) < ready_percent;

    // Outputs drain in grant order
    #1;
    for (int o = 0; o < NumPorts; o++) begin
      bit expect_valid = expected[o].size() != 0 && expected[o][0].ready_cycle <= cycle;
      if (out_flit[o].valid !== expect_valid) begin
        $error("cycle %0d output %0d valid=%b, expected %b", cycle, o, out_flit[o].valid,
               expect_valid);
        errors++;
      end else if (expect_valid) begin
        if (out_flit[o] !== expected[o][0].flit) begin
          $error("cycle %0d output %0d flit serial %0d, expected serial %0d", cycle, o,
                 out_flit[o].data[31:0], expected[o][0].flit.data[31:0]);
          errors++;
        end
        if (out_ready[o]) begin
          reserved[expected[o][0].row][o]--;
          void'(expected[o].pop_front());
          received++;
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
    sent = 0;
    received = 0;
    full_seen = 0;
    multi_row_seen = 0;
    serial = 0;
    cycle = 0;
    grant = '0;
    out_ready = '0;
    foreach (row_flit[i]) row_flit[i] = junk_flit();
    foreach (reserved[r, o]) reserved[r][o] = 0;
    foreach (in_flight_valid[s, i]) in_flight_valid[s][i] = 0;
    wait (start_i);
    if (!$value$plusargs("phases=%d", phases)) phases = 12;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400;
    $display("crossbar %0d ports, %0d rows, column depth %0d", NumPorts, NumRows, Depth);

    // Traffic phases with changing load, backpressure and hot spots
    for (int p = 0; p < phases; p++) begin
      int grant_percent;
      int ready_percent;
      int hot_output;
      grant_percent = (p % 3 == 1) ? $urandom_range(60, 100) : $urandom_range(10, 100);
      ready_percent = (p % 3 == 1) ? $urandom_range(0, 5) : $urandom_range(30, 100);
      hot_output = (p % 2 == 1) ? $urandom_range(0, NumPorts - 1) : -1;
      $display("phase %0d grant %0d%% ready %0d%% hot output %0d", p, grant_percent, ready_percent,
               hot_output);
      for (int c = 0; c < cycles; c++) begin
        @(negedge clk_i);
        step(grant_percent, ready_percent, hot_output);
      end
    end

    // Drain
    for (int c = 0; c < NumRows * Depth + 10; c++) begin
      @(negedge clk_i);
      step(0, 100, -1);
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (expected[o].size() != 0) begin
        $error("output %0d still owes %0d flits", o, expected[o].size());
        errors++;
      end
      if (pending[o]) begin
        $error("output %0d pending after drain", o);
        errors++;
      end
    end
    if (full_seen == 0) begin
      $error("no column buffer was ever full");
      errors++;
    end
    if (multi_row_seen == 0) begin
      $error("no output took grants from several rows in one cycle");
      errors++;
    end
    if (sent != received) begin
      $error("sent %0d flits, received %0d", sent, received);
      errors++;
    end
    $display("sent %0d, received %0d, full buffer cycles %0d, multi-row grant cycles %0d", sent,
             received, full_seen, multi_row_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    done_o = 1'b1;
  end

endmodule
