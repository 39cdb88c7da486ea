// Register block testbench against a register model of the interface specification
module tb;
  import cj_pkg::*;

  localparam int unsigned NumPorts = 32;
  localparam int unsigned NumTerms = 8;
  localparam int unsigned MaxCycles = 400_000;

  typedef enum {
    KindUnmapped,
    KindRw,
    KindRwd,
    KindRo,
    KindW1c,
    KindCounter
  } reg_kind_e;

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Device under test behind the top-level reset synchronizer
  logic                       rst_sync_n;
  apb_req_t                   apb_req;
  apb_resp_t                  apb_resp;
  logic                       irq;
  router_cfg_t                cfg;
  logic                       router_drained;
  logic        [NumTerms-1:0] ep_drained;
  logic        [NumPorts-1:0] flit_in;
  logic        [NumPorts-1:0] flit_out;
  logic        [NumPorts-1:0] sleep_req;
  logic        [NumPorts-1:0] sleep_ack;
  logic        [2*NumPorts-1:0] route_drop;
  logic        [NumPorts-1:0] bellow_conflict;
  logic        [NumPorts-1:0] progressive;
  logic        [NumTerms-1:0][1:0] ep_route_drop;
  logic        [NumTerms-1:0] nonminimal;
  logic        [NumTerms-1:0] request;
  logic        [NumTerms-1:0] timeout;
  logic        [NumTerms-1:0] late_response;
  logic        [NumTerms-1:0] decode_error;
  logic        [NumTerms-1:0] lifetime_drop;
  logic        [NumTerms-1:0] cut_packet;

  cj_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  cj_regs dut (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .apb_req_i        (apb_req),
      .apb_resp_o       (apb_resp),
      .irq_o            (irq),
      .cfg_o            (cfg),
      .router_drained_i (router_drained),
      .ep_drained_i     (ep_drained),
      .flit_in_i        (flit_in),
      .flit_out_i       (flit_out),
      .sleep_req_i      (sleep_req),
      .sleep_ack_i      (sleep_ack),
      .route_drop_i     (route_drop),
      .bellow_conflict_i(bellow_conflict),
      .progressive_i    (progressive),
      .ep_route_drop_i  (ep_route_drop),
      .nonminimal_i     (nonminimal),
      .request_i        (request),
      .timeout_i        (timeout),
      .late_response_i  (late_response),
      .decode_error_i   (decode_error),
      .lifetime_drop_i  (lifetime_drop),
      .cut_packet_i     (cut_packet)
  );

  // Register model
  logic [31:0] mirror[1024];
  logic [4:0] model_int;
  logic [31:0] model_router[4];
  logic [31:0] model_ep[NumTerms][6];
  logic [31:0] model_port[NumPorts][4];
  int unsigned sleep_run[NumPorts];
  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Register map as listed in the specification
  function automatic void spec_reg(input int unsigned addr, output reg_kind_e kind,
                                   output logic [31:0] mask, output logic [31:0] reset);
    kind  = KindUnmapped;
    mask  = '0;
    reset = '0;
    if (addr[1:0] != 0 || addr > 12'hFFC) return;
    case (addr)
      12'h000: begin
        kind = KindRw;
        mask = 32'h1;
      end
      12'h004: kind = KindRo;
      12'h008: begin
        kind = KindRwd;
        mask = 32'hFFF;
      end
      12'h00C: begin
        kind = KindRwd;
        mask = 32'h1FF;
      end
      12'h010: begin
        kind = KindRwd;
        mask = 32'h1F;
      end
      12'h014: begin
        kind = KindRwd;
        mask = 32'hFF;
      end
      12'h018: begin
        kind = KindRw;
        mask = 32'hF;
      end
      12'h01C: begin
        kind = KindRw;
        mask = 32'hFF;
      end
      12'h020: begin
        kind  = KindRw;
        mask  = 32'h3FF;
        reset = 32'h20;
      end
      12'h024: begin
        kind = KindRw;
        mask = 32'hFFFF;
      end
      12'h028: begin
        kind  = KindRw;
        mask  = 32'hFFFF;
        reset = 32'h40;
      end
      12'h02C: begin
        kind  = KindRw;
        mask  = 32'hFFFF;
        reset = 32'h4000;
      end
      12'h030: begin
        kind  = KindRw;
        mask  = 32'hFFFFF;
        reset = 32'h10000;
      end
      12'h034: begin
        kind  = KindRwd;
        mask  = 32'h03FF03FF;
        reset = 32'h00220022;
      end
      12'h038: begin
        kind  = KindRwd;
        mask  = 32'h03FF03FF;
        reset = 32'h01720172;
      end
      12'h03C: begin
        kind = KindW1c;
        mask = 32'h1F;
      end
      12'h040: begin
        kind = KindRw;
        mask = 32'h1F;
      end
      default: begin
        if (addr >= 12'h080 && addr < 12'h100) begin
          kind = KindRwd;
          mask = 32'h7F07;
        end else if (addr >= 12'h100 && addr < 12'h200) begin
          kind = KindRwd;
          mask = 32'h1F1F1F1F;
        end else if (addr >= 12'h200 && addr < 12'h400) begin
          kind = KindRwd;
          mask = 32'hF1F;
        end else if (addr >= 12'h400 && addr <= 12'h40C) begin
          kind = KindCounter;
        end else if (addr >= 12'h500 && addr < 12'h600 && addr[4:0] <= 5'h14) begin
          kind = KindCounter;
        end else if (addr >= 12'h600 && addr < 12'h800) begin
          kind = KindCounter;
        end
      end
    endcase
  endfunction

  function automatic logic role_allowed(int unsigned port, int unsigned role);
    if (role == 0) return 1'b1;
    if (port < 8) return role == 1;
    if (port < 23) return role == 2;
    if (port < 31) return role == 2 || role == 3;
    return role == 4;
  endfunction

  function automatic logic model_drained();
    return router_drained && &ep_drained;
  endfunction

  function automatic logic [31:0] model_counter(int unsigned addr);
    if (addr < 12'h500) return model_router[addr[3:2]];
    if (addr < 12'h600) return model_ep[(addr-12'h500)/32][addr[4:2]];
    return model_port[(addr-12'h600)/16][addr[3:2]];
  endfunction

  function automatic logic [31:0] model_read(int unsigned addr);
    reg_kind_e kind;
    logic [31:0] mask;
    logic [31:0] reset;
    spec_reg(addr, kind, mask, reset);
    case (kind)
      KindUnmapped: return '0;
      KindCounter: return model_counter(addr);
      KindW1c: return 32'(model_int);
      KindRo: return {16'b0, ep_drained, 6'b0, router_drained, model_drained()};
      default: return mirror[addr/4];
    endcase
  endfunction

  function automatic logic model_refuses(int unsigned addr, logic [31:0] data);
    reg_kind_e kind;
    logic [31:0] mask;
    logic [31:0] reset;
    spec_reg(addr, kind, mask, reset);
    if (kind == KindUnmapped || kind == KindRo || kind == KindCounter) return 1'b1;
    if (kind == KindRwd && (mirror[0][0] || !model_drained())) return 1'b1;
    if (addr >= 12'h080 && addr < 12'h100 && !role_allowed((addr - 12'h080) / 4, data[2:0]))
      return 1'b1;
    if (addr == 12'h00C && data[8:0] > 129) return 1'b1;
    if (addr == 12'h010 && data[4:0] > 16) return 1'b1;
    return 1'b0;
  endfunction

  task automatic model_reset();
    reg_kind_e kind;
    logic [31:0] mask;
    logic [31:0] reset;
    for (int unsigned word = 0; word < 1024; word++) begin
      spec_reg(word * 4, kind, mask, reset);
      mirror[word] = reset;
    end
    model_int = '0;
    foreach (model_router[i]) model_router[i] = '0;
    foreach (model_ep[k, c]) model_ep[k][c] = '0;
    foreach (model_port[p, c]) model_port[p][c] = '0;
    foreach (sleep_run[p]) sleep_run[p] = 0;
  endtask

  // APB master
  // Every task starts and ends just after a falling edge. A new access called straight after
  // another follows it back to back.
  logic first_after_reset = 1'b0;

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    int unsigned waits;
    router_cfg_t cfg_before;
    cfg_before      = cfg;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = write ? data : $urandom;
    apb_req.pstrb   = 4'($urandom);
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits = 0;
    // A write takes effect from the cycle after PREADY, so the configuration holds until then
    while (!apb_resp.pready) begin
      check(cfg == cfg_before, $sformatf("configuration changed before the access to 0x%03h", addr));
      @(negedge clk);
      waits++;
      if (waits > 20) $fatal(1, "APB access to 0x%03h never completes", addr);
    end
    check(cfg == cfg_before, $sformatf("configuration changed with PREADY of 0x%03h", addr));
    rdata = apb_resp.prdata;
    error = apb_resp.pslverr;
    if (!first_after_reset)
      check(waits <= 2, $sformatf("0x%03h took %0d wait states", addr, waits));
    first_after_reset = 1'b0;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.paddr   = 12'($urandom);
    apb_req.pwrite  = 1'($urandom);
    apb_req.pwdata  = $urandom;
  endtask

  task automatic apb_idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Write through the DUT and the model together, checking PSLVERR
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    logic refused;
    reg_kind_e kind;
    logic [31:0] mask;
    logic [31:0] reset;
    refused = model_refuses(addr, data);
    spec_reg(addr, kind, mask, reset);
    apb_access(1'b1, addr, data, rdata, error);
    check(error == refused, $sformatf(
          "write 0x%08h to 0x%03h: PSLVERR %0b, expected %0b", data, addr, error, refused));
    if (!refused) begin
      if (kind == KindW1c) model_int &= ~data[4:0];
      else mirror[addr/4] = data & mask;
    end
  endtask

  task automatic reg_read_check(input logic [11:0] addr);
    logic [31:0] rdata;
    logic error;
    reg_kind_e kind;
    logic [31:0] mask;
    logic [31:0] reset;
    spec_reg(addr, kind, mask, reset);
    apb_access(1'b0, addr, '0, rdata, error);
    check(error == (kind == KindUnmapped), $sformatf("read 0x%03h: PSLVERR %0b", addr, error));
    check(rdata == model_read(addr), $sformatf(
          "read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, model_read(addr)));
  endtask

  task automatic check_all_registers();
    for (int unsigned addr = 0; addr < 32'h1000; addr += 4) begin
      reg_read_check(12'(addr));
    end
  endtask

  // Configuration struct against the registers
  task automatic check_cfg();
    check(cfg.enable == mirror[0][0], "cfg enable");
    check(cfg.group_id == mirror[2][7:0] && cfg.router_id == mirror[2][11:8], "cfg IDs");
    check(cfg.num_groups == mirror[3][8:0], "cfg num_groups");
    check(cfg.num_routers == mirror[4][4:0], "cfg num_routers");
    check(cfg.incarnation == mirror[5][7:0], "cfg incarnation");
    check(cfg.mode[0] == mode_e'(mirror[6][1:0]) && cfg.mode[1] == mode_e'(mirror[6][3:2]),
          "cfg mode");
    check(cfg.ugal_threshold == mirror[7][7:0], "cfg ugal_threshold");
    check(cfg.sleep_penalty == mirror[8][9:0], "cfg sleep_penalty");
    check(cfg.idle_time == mirror[9][15:0], "cfg idle_time");
    check(cfg.wake_latency == mirror[10][15:0], "cfg wake_latency");
    check(cfg.lifetime == mirror[11][15:0], "cfg lifetime");
    check(cfg.timeout == mirror[12][19:0], "cfg timeout");
    for (int unsigned c = 0; c < 2; c++) begin
      check(cfg.class_cap_local[c] == mirror[13][16*c+:10], "cfg class_cap_local");
      check(cfg.class_cap_global[c] == mirror[14][16*c+:10], "cfg class_cap_global");
    end
    for (int unsigned p = 0; p < 32; p++) begin
      check(cfg.port[p].role == role_e'(mirror[32+p][2:0]), $sformatf("cfg port %0d role", p));
      check(cfg.port[p].neighbour == mirror[32+p][14:8], $sformatf("cfg port %0d neighbour", p));
    end
    for (int unsigned a = 0; a < 16; a++) begin
      for (int unsigned b = 0; b < 16; b++) begin
        check(cfg.localport[a][b] == mirror[64+4*a+b/4][8*(b%4)+:5], $sformatf(
              "cfg localport[%0d][%0d]", a, b));
      end
    end
    for (int unsigned j = 0; j < 128; j++) begin
      check(cfg.owner[j].port == mirror[128+j][4:0] && cfg.owner[j].router == mirror[128+j][11:8],
            $sformatf("cfg owner[%0d]", j));
    end
  endtask

  task automatic check_irq();
    check(irq == |(model_int & mirror[16][4:0]), $sformatf(
          "irq_o %0b with INT_STATUS 0x%02h INT_MASK 0x%02h", irq, model_int, mirror[16][4:0]));
  endtask

  // Event sources
  // Each cycle the driver picks the pulses for the next cycle and adds them to the model. The
  // sleep handshake of every port follows the link rules: the acknowledge rises only while the
  // request is high, or in the cycle the request falls, and stays high at least one cycle after
  // the request falls. A test can take the handshake levels over with manual_sleep.
  logic events_on = 1'b0;
  logic sleep_drain = 1'b0;
  logic manual_sleep = 1'b0;
  logic [NumPorts-1:0] manual_req = '0;
  logic [NumPorts-1:0] manual_ack = '0;
  logic [4:0] single_event;
  int unsigned event_percent = 20;

  function automatic logic [31:0] pulses(int unsigned width);
    logic [31:0] value = '0;
    for (int unsigned i = 0; i < width; i++) value[i] = ($urandom % 100) < event_percent;
    return value;
  endfunction

  // The driver runs one time step after the falling edge, after the test sequence has acted.
  int pulse_delay = -1;

  always @(negedge clk) begin
    logic [NumPorts-1:0] next_req;
    logic [NumPorts-1:0] next_ack;
    logic [4:0] int_set;
    #1;
    if (!rst_n) begin
      {flit_in, flit_out, route_drop, bellow_conflict, progressive} = '0;
      {ep_route_drop, nonminimal, request, timeout, late_response, decode_error,
       lifetime_drop, cut_packet} = '0;
      sleep_req = '0;
      sleep_ack = '0;
      single_event = '0;
      pulse_delay = -1;
    end else begin
      int_set = '0;
      if (events_on) begin
        flit_in = pulses(NumPorts);
        flit_out = pulses(NumPorts);
        route_drop = {pulses(NumPorts), pulses(NumPorts)};
        bellow_conflict = pulses(NumPorts);
        progressive = pulses(NumPorts);
        ep_route_drop = (2 * NumTerms)'(pulses(2 * NumTerms));
        nonminimal = NumTerms'(pulses(NumTerms));
        request = NumTerms'(pulses(NumTerms));
        timeout = NumTerms'(pulses(NumTerms));
        late_response = NumTerms'(pulses(NumTerms));
        decode_error = NumTerms'(pulses(NumTerms));
        lifetime_drop = NumTerms'(pulses(NumTerms));
        cut_packet = NumTerms'(pulses(NumTerms));
      end else begin
        {flit_in, flit_out, route_drop, bellow_conflict, progressive} = '0;
        {ep_route_drop, nonminimal, request, timeout, late_response, decode_error,
         lifetime_drop, cut_packet} = '0;
      end
      if (pulse_delay == 0) timeout[$urandom%NumTerms] = 1'b1;
      if (pulse_delay >= 0) pulse_delay--;
      if (single_event[0]) route_drop[$urandom%(2*NumPorts)] = 1'b1;
      if (single_event[1]) timeout[$urandom%NumTerms] = 1'b1;
      if (single_event[2]) late_response[$urandom%NumTerms] = 1'b1;
      if (single_event[3]) decode_error[$urandom%NumTerms] = 1'b1;
      if (single_event[4]) lifetime_drop[$urandom%NumTerms] = 1'b1;
      single_event = '0;

      model_router[0] += $countones(nonminimal);
      model_router[1] += $countones(progressive);
      model_router[2] += $countones(bellow_conflict);
      model_router[3] += $countones(route_drop) + $countones(ep_route_drop);
      for (int unsigned k = 0; k < NumTerms; k++) begin
        model_ep[k][0] += 32'(request[k]);
        model_ep[k][1] += 32'(timeout[k]);
        model_ep[k][2] += 32'(late_response[k]);
        model_ep[k][3] += 32'(decode_error[k]);
        model_ep[k][4] += 32'(lifetime_drop[k]);
        model_ep[k][5] += 32'(cut_packet[k]);
      end
      int_set[0] = |{route_drop, ep_route_drop};
      int_set[1] = |timeout;
      int_set[2] = |late_response;
      int_set[3] = |decode_error;
      int_set[4] = |lifetime_drop;
      model_int |= int_set;

      for (int unsigned p = 0; p < NumPorts; p++) begin
        model_port[p][0] += 32'(flit_in[p]);
        model_port[p][1] += 32'(flit_out[p]);
        next_req[p] = sleep_req[p];
        next_ack[p] = sleep_ack[p];
        if (manual_sleep) begin
          next_req[p] = manual_req[p];
          next_ack[p] = manual_ack[p];
        end else if (sleep_req[p] && !sleep_ack[p]) begin
          if (sleep_drain || $urandom % 8 == 0) next_req[p] = 1'b0;
          else if (events_on && $urandom % 3 == 0) next_ack[p] = 1'b1;
          // The acknowledge may rise in the very cycle the request falls
          if (events_on && !sleep_drain && $urandom % 4 == 0) begin
            next_req[p] = 1'b0;
            next_ack[p] = 1'b1;
          end
        end else if (sleep_req[p] && sleep_ack[p]) begin
          if (sleep_drain || $urandom % 6 == 0) next_req[p] = 1'b0;
        end else if (!sleep_req[p] && sleep_ack[p]) begin
          if (sleep_drain || $urandom % 3 == 0) next_ack[p] = 1'b0;
        end else if (events_on && !sleep_drain && $urandom % 10 == 0) begin
          next_req[p] = 1'b1;
        end
        // A wake is a fall of the request with the acknowledge high in the cycle of the fall
        if (sleep_req[p] && !next_req[p] && next_ack[p]) model_port[p][3] += 1;
        if (next_ack[p]) sleep_run[p]++;
        if (sleep_ack[p] && !next_ack[p]) begin
          model_port[p][2] += sleep_run[p];
          sleep_run[p] = 0;
        end
      end
      sleep_req = next_req;
      sleep_ack = next_ack;
    end
  end

  // Reset with an access in the first cycle after the release
  task automatic reset_and_access(input logic write, input logic [11:0] addr,
                                  input logic [31:0] data);
    @(negedge clk);
    rst_n = 1'b0;
    events_on = 1'b0;
    sleep_drain = 1'b0;
    apb_req = '0;
    repeat (2 + $urandom % 5) begin
      @(negedge clk);
      check(!apb_resp.pready && !irq, "PREADY and irq_o low during reset");
    end
    model_reset();
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    if (write) begin
      reg_write(addr, data);
    end else begin
      reg_read_check(addr);
    end
  endtask

  // Tests
  task automatic test_rw();
    logic [11:0] rw_regs[$] = '{
        12'h000,
        12'h018,
        12'h01C,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h040
    };
    for (int round = 0; round < 4; round++) begin
      foreach (rw_regs[i]) begin
        reg_write(rw_regs[i], (rw_regs[i] == 12'h000) ? 32'($urandom) & ~32'h1 : $urandom);
        reg_read_check(rw_regs[i]);
      end
    end
    check_cfg();
  endtask

  task automatic program_routing(input int unsigned count);
    logic [11:0] addr;
    for (int unsigned n = 0; n < count; n++) begin
      case ($urandom % 6)
        0: addr = 12'h008 + 12'(4 * ($urandom % 4));
        1: addr = 12'h034 + 12'(4 * ($urandom % 2));
        2: addr = 12'h080 + 12'(4 * ($urandom % 32));
        3: addr = 12'h100 + 12'(4 * ($urandom % 64));
        default: addr = 12'h200 + 12'(4 * ($urandom % 128));
      endcase
      if (addr >= 12'h080 && addr < 12'h100 && ($urandom % 4 != 0)) begin
        reg_write(addr, ($urandom & ~32'h7) | 32'($urandom % 5));
      end else if (addr == 12'h00C) begin
        reg_write(addr, ($urandom & ~32'h1FF) | 32'($urandom % 140));
      end else if (addr == 12'h010) begin
        reg_write(addr, ($urandom & ~32'h1F) | 32'($urandom % 20));
      end else begin
        reg_write(addr, $urandom);
      end
    end
  endtask

  task automatic test_rwd();
    // Accepted while disabled and drained
    router_drained = 1'b1;
    ep_drained = '1;
    for (int unsigned p = 0; p < 32; p++) reg_write(12'h080 + 12'(4 * p), $urandom);
    for (int unsigned i = 0; i < 64; i++) reg_write(12'h100 + 12'(4 * i), $urandom);
    for (int unsigned j = 0; j < 128; j++) reg_write(12'h200 + 12'(4 * j), $urandom);
    foreach (mirror[w]) if (w >= 2 && w <= 5 || w == 13 || w == 14) reg_write(12'(4 * w), $urandom);
    program_routing(200);
    check_cfg();

    // Refused while enabled
    reg_write(12'h000, 32'h1);
    program_routing(60);
    reg_write(12'h000, 32'h0);

    // Refused while the router or one endpoint is busy
    router_drained = 1'b0;
    program_routing(40);
    reg_read_check(12'h004);
    router_drained = 1'b1;
    for (int unsigned k = 0; k < NumTerms; k++) begin
      ep_drained = ~(NumTerms'(1) << k);
      program_routing(6);
      reg_read_check(12'h004);
    end
    ep_drained = '1;
    reg_read_check(12'h004);
    program_routing(80);
    check_cfg();
  endtask

  task automatic test_values();
    router_drained = 1'b1;
    ep_drained = '1;
    for (int unsigned p = 0; p < 32; p++) begin
      for (int unsigned role = 0; role < 8; role++) begin
        reg_write(12'h080 + 12'(4 * p), {17'($urandom), 7'($urandom), 5'($urandom), 3'(role)});
        reg_read_check(12'h080 + 12'(4 * p));
      end
    end
    foreach (mirror[w])
      if (w == 3 || w == 4) begin
        for (int unsigned value = 0; value < 512; value += 1 + (value > 140 ? 37 : 0)) begin
          reg_write(12'(4 * w), value | ($urandom & ~32'h1FF));
          reg_read_check(12'(4 * w));
        end
      end
    check_cfg();
  endtask

  task automatic test_unmapped();
    logic [11:0] mapped[$] = '{
        12'h000,
        12'h008,
        12'h020,
        12'h03C,
        12'h080,
        12'h17C,
        12'h3FC,
        12'h400,
        12'h514,
        12'h7FC
    };
    // Misaligned offsets of mapped registers
    foreach (mapped[i]) begin
      for (int unsigned low = 1; low < 4; low++) begin
        reg_write(mapped[i] | 12'(low), $urandom);
        reg_read_check(mapped[i] | 12'(low));
      end
    end
    // Holes in the map
    for (int unsigned n = 0; n < 300; n++) begin
      logic [11:0] addr;
      case (n % 5)
        0: addr = 12'h044 + 12'(4 * ($urandom % 15));
        1: addr = 12'h410 + 12'(4 * ($urandom % 60));
        2: addr = 12'h518 + 12'(32 * ($urandom % 8)) + 12'(4 * ($urandom % 2));
        3: addr = 12'h800 + 12'(4 * ($urandom % 512));
        default: addr = 12'($urandom);
      endcase
      reg_write(addr, $urandom);
      reg_read_check(addr);
    end
    // Read-only registers
    for (int unsigned n = 0; n < 60; n++) begin
      logic [11:0] addr;
      case (n % 4)
        0: addr = 12'h004;
        1: addr = 12'h400 + 12'(4 * ($urandom % 4));
        2: addr = 12'h500 + 12'(32 * ($urandom % 8)) + 12'(4 * ($urandom % 6));
        default: addr = 12'h600 + 12'(4 * ($urandom % 128));
      endcase
      reg_write(addr, $urandom);
    end
  endtask

  task automatic read_counters();
    reg_read_check(12'h03C);
    for (int unsigned addr = 12'h400; addr < 12'h410; addr += 4) reg_read_check(12'(addr));
    for (int unsigned addr = 12'h500; addr < 12'h600; addr += 4) reg_read_check(12'(addr));
    for (int unsigned addr = 12'h600; addr < 12'h800; addr += 4) reg_read_check(12'(addr));
  endtask

  task automatic quiesce();
    events_on   = 1'b0;
    sleep_drain = 1'b1;
    apb_idle(12);
    sleep_drain = 1'b0;
  endtask

  task automatic test_counters(input int unsigned cycles, input int unsigned percent);
    logic [31:0] rdata;
    logic error;
    event_percent = percent;
    events_on = 1'b1;
    for (int unsigned n = 0; n < cycles / 4; n++) begin
      // Reads during traffic may see the count before or after an increment
      apb_access(1'b0, 12'h400 + 12'(4 * ($urandom % 4)), '0, rdata, error);
      check(!error, "counter read during traffic");
    end
    quiesce();
    read_counters();
    check_irq();
    begin
      int unsigned sleeping_ports = 0;
      int unsigned waking_ports = 0;
      foreach (model_port[p]) begin
        if (model_port[p][2] != 0) sleeping_ports++;
        if (model_port[p][3] != 0) waking_ports++;
      end
      check(sleeping_ports == NumPorts && waking_ports == NumPorts, "every port slept and woke");
    end
  endtask

  // Counter wrap
  // Counting 2^32 events takes too long, so the test loads counts just below the wrap into
  // the counter registers and lets the events carry them over.
  task automatic test_wrap();
    logic [31:0] base;
    quiesce();
    base = 32'hFFFF_FFFF - 32'($urandom % 40);
    $assertoff(0, dut);
    dut.u_counters.u_route_drops.count_q = base;
    model_router[3] = base;
    dut.u_counters.u_bellow_conflicts.count_q = base;
    model_router[2] = base;
    dut.u_counters.g_ep_count[3].g_used.g_counter[0].u_counter.count_q = base;
    model_ep[3][0] = base;
    dut.u_counters.g_port_count[5].g_used.u_flits_out.count_q = base;
    model_port[5][1] = base;
    dut.u_counters.g_port_count[9].g_used.sleep_cycles_q = base;
    model_port[9][2] = base;
    apb_idle(2);
    $asserton(0, dut);
    test_counters(600, 60);
    check(model_router[3] < base && model_router[2] < base, "wrap test carried the counts over");
  endtask

  // WAKES at the edges of the rule: an acknowledge that rises in the cycle the request falls
  // makes a wake, a request that falls while the acknowledge stays low does not. Each step
  // gives the request and acknowledge levels of one cycle.
  task automatic test_wake_rule();
    int unsigned ports[3];
    logic [31:0] wakes_before[3];
    logic [31:0] sleep_before[3];
    logic [31:0] rdata;
    logic error;
    logic [1:0] steps[$] = '{
        2'b10, 2'b10, 2'b01, 2'b01, 2'b00,  // acknowledge rises as the request falls: a wake
        2'b10, 2'b10, 2'b00, 2'b00,  // cancelled sleep: no wake
        2'b10, 2'b11, 2'b11, 2'b01, 2'b00,  // ordinary sleep and wake
        2'b10, 2'b00, 2'b10, 2'b01, 2'b01, 2'b01, 2'b00  // cancel, then the corner again
    };
    quiesce();
    ports[0] = 8 + $urandom % 15;
    ports[1] = 23 + $urandom % 8;
    ports[2] = $urandom % 8;
    foreach (ports[i]) begin
      apb_access(1'b0, 12'h60C + 12'(16 * ports[i]), '0, wakes_before[i], error);
      apb_access(1'b0, 12'h608 + 12'(16 * ports[i]), '0, sleep_before[i], error);
    end
    manual_req   = '0;
    manual_ack   = '0;
    manual_sleep = 1'b1;
    foreach (steps[n]) begin
      foreach (ports[i]) begin
        manual_req[ports[i]] = steps[n][1];
        manual_ack[ports[i]] = steps[n][0];
      end
      @(negedge clk);
    end
    apb_idle(2);
    manual_sleep = 1'b0;
    foreach (ports[i]) begin
      apb_access(1'b0, 12'h60C + 12'(16 * ports[i]), '0, rdata, error);
      check(rdata == wakes_before[i] + 3, $sformatf(
            "port %0d: WAKES went from %0d to %0d, expected three wakes", ports[i], wakes_before[i], rdata));
      apb_access(1'b0, 12'h608 + 12'(16 * ports[i]), '0, rdata, error);
      check(rdata == sleep_before[i] + 8, $sformatf(
            "port %0d: SLEEP_CYCLES went from %0d to %0d, expected 8 more", ports[i], sleep_before[i],
            rdata));
    end
    read_counters();
  endtask

  // Idle window: with no APB access and no event, PREADY, the interrupt registers and the write
  // strobe must not load, whatever level they hold. Every port sleeps, which only the sleep-time
  // base may follow.
  task automatic test_idle_loads();
    int unsigned loads = 0;
    quiesce();
    reg_write(12'h040, 32'h1F);
    single_event = 5'b00110;
    apb_idle(4);
    check(irq, "irq_o high before the idle window");
    manual_req   = '1;
    manual_ack   = '0;
    manual_sleep = 1'b1;
    apb_idle(2);
    manual_ack = '1;
    apb_idle(4);
    repeat (500) begin
      @(negedge clk);
      if (dut.pready_load || dut.irq_load || dut.int_status_load || dut.write_ok_load) loads++;
    end
    check(loads == 0, $sformatf("%0d register loads in an idle window of 500 cycles", loads));
    manual_req = '0;
    apb_idle(2);
    manual_ack = '0;
    apb_idle(2);
    manual_sleep = 1'b0;
    read_counters();
    check_irq();
    reg_write(12'h03C, 32'h1F);
    check_irq();
  endtask

  task automatic test_interrupts();
    logic [4:0] mask;
    quiesce();
    reg_write(12'h03C, 32'h1F);
    reg_read_check(12'h03C);
    check_irq();

    // Each source alone, with and without its mask bit
    for (int unsigned bit_index = 0; bit_index < 5; bit_index++) begin
      mask = 5'($urandom);
      reg_write(12'h040, 32'(mask));
      single_event = 5'(1 << bit_index);
      apb_idle(5);
      check(model_int == 5'(1 << bit_index), "one interrupt source");
      check_irq();
      reg_read_check(12'h03C);
      reg_read_check(12'h500 + 12'h4);
      reg_write(12'h03C, 32'(1 << bit_index) | ($urandom & ~32'h1F));
      reg_read_check(12'h03C);
      check_irq();
    end

    // A clear that meets an event leaves the bit set. We sweep one TIMEOUT pulse across the
    // clearing write. At the offset where the two meet, irq_o never falls and the bit stays set.
    reg_write(12'h040, 32'h2);
    begin
      logic held_somewhere = 1'b0;
      for (int offset = 0; offset < 6; offset++) begin
        logic irq_fell = 1'b0;
        single_event = 5'b00010;
        apb_idle(3);
        check(irq && model_int == 5'b00010, "TIMEOUT set before the clear");
        pulse_delay = offset;
        fork
          reg_write(12'h03C, 32'h2);
          repeat (7) begin
            @(negedge clk);
            if (!irq) irq_fell = 1'b1;
          end
        join
        apb_idle(3);
        model_int[1] = 1'b1;
        if (!irq_fell) held_somewhere = 1'b1;
        // The bit ends clear only if the pulse came before the clear took effect
        if (irq_fell && !irq) model_int[1] = 1'b0;
        reg_read_check(12'h03C);
        check_irq();
        reg_write(12'h03C, 32'h1F);
        apb_idle(2);
      end
      check(held_somewhere, "no offset where the event beat the clear");
    end
    check(model_int == '0, "interrupt status clear after the sweep");
  endtask

  initial begin
    rst_n   = 1'b1;
    apb_req = '0;
    #1 rst_n = 1'b0;
    router_drained = 1'b1;
    ep_drained = '1;
    model_reset();
    @(negedge clk);

    // First access straight after reset, then every reset value
    reset_and_access(1'b0, 12'h020, '0);
    check_cfg();
    check_all_registers();
    check_irq();

    test_rw();
    test_rwd();
    test_values();
    test_unmapped();
    check_all_registers();
    check_cfg();

    test_counters(3000, 20);
    test_counters(2000, 70);
    test_wrap();
    test_wake_rule();
    test_idle_loads();
    test_interrupts();
    test_counters(1500, 10);
    check_all_registers();

    // Reset in mid-traffic with a write in the first cycle after it
    reg_write(12'h040, 32'h1F);
    events_on = 1'b1;
    apb_idle(50);
    reset_and_access(1'b1, 12'h01C, $urandom);
    reg_read_check(12'h01C);
    check_all_registers();
    check_cfg();
    check_irq();
    test_rwd();
    test_counters(1000, 30);

    // Back-to-back accesses after a reset with a read first
    reset_and_access(1'b0, 12'h604, '0);
    for (int unsigned n = 0; n < 40; n++) reg_write(12'h024, $urandom);
    check_cfg();

    $display("regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
