// Allocator pair against a model of the input ports, credit managers and column buffers
module alloc_env #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o
);
  import cj_pkg::*;

  localparam int NumPorts = Cfg.num_ports;
  localparam int NumVcs = Cfg.num_vcs;
  localparam int Subswitch = Cfg.subswitch;
  localparam int NumRows = NumPorts / Subswitch;
  localparam int ColumnDepth = Cfg.column_depth;
  localparam int Reserved = MaxPacketFlits;

  // Cycles with an open path, a readable bank and a free input, twice in a row, after
  // which an allocated head must have been granted
  localparam int LivenessBound = 64;

  // Packets queued per VC at most
  localparam int QueueCap = 3;

  // Cycles from a switch grant until the flit can leave its column buffer
  localparam int ColumnLatency = 2;

  typedef struct packed {
    int               id;
    int               length;
    int               port;
    int               out_vc;
    int               rank;
    logic [2:0][31:0] arrive;
    logic [2:0]       bank;
  } packet_s;

  typedef struct packed {
    int id;
    int index;
    int out_vc;
    int ready_at;
  } column_flit_s;

  typedef struct packed {
    int id;
    int row;
    int length;
    int sent;
  } drain_s;

  typedef struct packed {
    int due;
    int vc;
  } credit_s;

  // DUT connections
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] next;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0][1:0] va_cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] sa_cand;
  vc_cand_t    [NumPorts-1:0][  NumVcs-1:0] sa_next;
  logic        [NumPorts-1:0][  NumVcs-1:0] ready;
  send_t       [NumPorts-1:0]               send;
  logic        [NumPorts-1:0]               avoid_valid;
  logic        [NumPorts-1:0]               avoid_bank;
  logic        [ NumRows-1:0][NumPorts-1:0] col_free;
  in_grant_t   [NumPorts-1:0]               va_offer;
  in_grant_t   [NumPorts-1:0]               va_grant;
  in_grant_t   [NumPorts-1:0]               va_refuse;
  logic        [NumPorts-1:0][  NumVcs-1:0] draw;
  logic        [NumPorts-1:0][         1:0] draw_length;
  logic        [NumPorts-1:0]               draw_valid;
  in_grant_t   [NumPorts-1:0]               sa_grant;
  xbar_grant_t [ NumRows-1:0][NumPorts-1:0] xbar_grant;
  logic                                     dut_rst_n;
  logic        [NumPorts-1:0]               slice_clk;
  logic        [NumPorts-1:0]               va_active;
  logic        [NumPorts-1:0]               sa_active;

  assign dut_rst_n = rst_ni && start_i;

  // Slice clocks gated as in the router, so a missing enable loses state here
  for (genvar p = 0; p < NumPorts; p++) begin : g_slice_gate
    cj_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (va_active[p] || sa_active[p] || !dut_rst_n),
        .test_en_i(1'b0),
        .clk_o    (slice_clk[p])
    );
  end

  cj_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i         (clk_i),
      .rst_ni        (dut_rst_n),
      .cand_i        (va_cand),
      .ready_i       (ready),
      .va_offer_o    (va_offer),
      .va_grant_o    (va_grant),
      .va_refuse_o   (va_refuse),
      .draw_o        (draw),
      .draw_length_o (draw_length),
      .draw_valid_o  (draw_valid),
      .slice_clk_i   (slice_clk),
      .slice_active_o(va_active)
  );

  // As in the router, switch allocation sees a head as allocated from its VC grant on. The
  // grant goes to the first committed head that has not drawn, which is the head behind the
  // switch candidate when the candidate has drawn already.
  always_comb begin
    sa_cand = cand;
    sa_next = next;
    for (int i = 0; i < NumPorts; i++) begin
      if (va_grant[i].valid) begin
        if (!cand[i][va_grant[i].vc].allocated) sa_cand[i][va_grant[i].vc].allocated = 1'b1;
        else sa_next[i][va_grant[i].vc].allocated = 1'b1;
      end
    end
  end

  cj_switch_alloc #(
      .Cfg(Cfg)
  ) u_switch_alloc (
      .clk_i         (clk_i),
      .rst_ni        (dut_rst_n),
      .cand_i        (sa_cand),
      .next_i        (sa_next),
      .send_i        (send),
      .avoid_valid_i (avoid_valid),
      .avoid_bank_i  (avoid_bank),
      .col_free_i    (col_free),
      .va_offer_i    (va_offer),
      .va_grant_i    (va_grant),
      .sa_grant_o    (sa_grant),
      .xbar_grant_o  (xbar_grant),
      .slice_clk_i   (slice_clk),
      .slice_active_o(sa_active)
  );

  // Input port model
  packet_s      queue           [NumPorts] [  NumVcs] [$];
  int           popped          [NumPorts] [  NumVcs];
  int           committed       [NumPorts] [  NumVcs];
  int           drawn           [NumPorts] [  NumVcs];
  int           offer_index     [NumPorts];
  bit           shown_last      [NumPorts] [  NumVcs] [2];
  int           shown_id_last   [NumPorts] [  NumVcs] [2];
  bit           shown_ok_last   [NumPorts] [  NumVcs] [2];
  int           shown_rank_last [NumPorts] [  NumVcs] [2];
  bit           send_active     [NumPorts];
  int           send_vc         [NumPorts];

  // Credit manager model
  int           used            [NumPorts] [  NumVcs];
  int           depth           [NumPorts];
  int           class_cap       [NumPorts] [       2];
  bit           ready_q         [NumPorts] [  NumVcs];
  credit_s      credits         [NumPorts] [       $];

  // Column buffer and drain model
  int           reserved        [ NumRows] [NumPorts];
  bit           col_free_q      [ NumRows] [NumPorts];
  column_flit_s column          [ NumRows] [NumPorts] [$];
  drain_s       drain_order     [NumPorts] [       $];
  int           path_owner      [ NumRows] [NumPorts];

  // Last cycle's draws, offers and VC-allocation candidates
  int           draw_vc_last    [NumPorts];
  int           draw_length_last[NumPorts];
  bit           offer_last      [NumPorts];
  int           offer_vc_last   [NumPorts];
  int           offer_port_last [NumPorts];
  int           offer_rank_last [NumPorts];

  // Liveness
  bit           live_last       [NumPorts] [  NumVcs];
  int           live_wait       [NumPorts] [  NumVcs];

  // Per-packet event cycles for the directed cases
  int           va_cycle        [int];
  int           head_cycle      [int];
  int           tail_cycle      [int];

  int           cycle;
  int           next_packet;
  int           errors;
  int           flits_made;
  int           flits_granted;
  int           flits_delivered;
  int           spec_grants;
  int           worst_wait;
  int           window_start;
  int           window_flits;

  // Directed holds: an output's ready bits low, or a column full, in one cycle
  int           block_ready_cycle;
  int           block_ready_port;
  int           block_column_cycle;
  int           block_column_row;
  int           block_column_port;
  int           refusals;

  // Stimulus knobs, in percent
  int           new_rate;
  int           credit_rate;
  int           drain_rate;
  int           avoid_rate;
  int           gap_rate;
  int           hot_ports;

  function automatic int pct(int rate);
    return ($urandom_range(99) < rate) ? 1 : 0;
  endfunction

  function automatic int row_of(int input_port);
    return input_port / Subswitch;
  endfunction

  function automatic int out_vc_for(int vc, int port);
    // Ports in the upper quarter stand for global ports, which step the VC
    if (port >= NumPorts - NumPorts / 4 && port != NumPorts - 1 && (vc % 3) != 2) return vc + 1;
    return vc;
  endfunction

  // Reservation rule of the link: with the packet counted whole, the shared pool
  // and the class cap must still hold
  function automatic bit allowed(int port, int vc, int length);
    int pool;
    int per_class[2];
    pool = 0;
    per_class[0] = 0;
    per_class[1] = 0;
    for (int w = 0; w < NumVcs; w++) begin
      int count;
      int excess;
      count  = used[port][w] + ((w == vc) ? length : 0);
      excess = (count > Reserved) ? count - Reserved : 0;
      pool += excess;
      per_class[(w>=VcsPerClass)?1 : 0] += excess;
    end
    return pool <= depth[port] - Reserved * NumVcs && per_class[0] <= class_cap[port][0]
        && per_class[1] <= class_cap[port][1];
  endfunction

  // Terminal, local at reset caps, and a tight buffer whose pool binds
  task automatic set_profiles(bit roomy);
    for (int o = 0; o < NumPorts; o++) begin
      if (roomy) begin
        depth[o] = 512;
        class_cap[o][0] = 370;
        class_cap[o][1] = 370;
      end else begin
        case (o % 3)
          0: begin
            depth[o] = 50;
            class_cap[o][0] = 16;
            class_cap[o][1] = 16;
          end
          1: begin
            depth[o] = 64;
            class_cap[o][0] = 34;
            class_cap[o][1] = 34;
          end
          default: begin
            depth[o] = 24;
            class_cap[o][0] = 4;
            class_cap[o][1] = 3;
          end
        endcase
      end
    end
  endtask

  task automatic add_packet(int input_port, int vc, int length, int port, int out_vc, int rank,
                            int first_arrive, int gap);
    packet_s packet;
    int      arrive;
    packet = '0;
    packet.id = next_packet;
    packet.length = length;
    packet.port = port;
    packet.out_vc = out_vc;
    packet.rank = rank;
    arrive = first_arrive;
    for (int k = 0; k < length; k++) begin
      packet.arrive[k] = arrive;
      packet.bank[k]   = 1'($urandom_range(1));
      arrive += (gap >= 0) ? gap + 1 : 1 + ((pct(gap_rate) != 0) ? $urandom_range(1, 4) : 0);
    end
    queue[input_port][vc].push_back(packet);
    flits_made += length;
    next_packet++;
  endtask

  function automatic int last_arrival(int input_port, int vc);
    packet_s packet;
    if (queue[input_port][vc].size() == 0) return cycle;
    packet = queue[input_port][vc][$];
    return packet.arrive[packet.length-1];
  endfunction

  task automatic make_traffic();
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        int port;
        int start;
        if (queue[i][v].size() >= QueueCap || pct(new_rate) == 0) continue;
        port  = (hot_ports > 0) ? $urandom_range(hot_ports - 1) : $urandom_range(NumPorts - 1);
        start = last_arrival(i, v) + 1;
        if (start <= cycle) start = cycle + 1;
        add_packet(i, v, $urandom_range(1, 3), port, out_vc_for(v, port), $urandom_range(15), start,
                   -1);
      end
    end
  endtask

  // Next head not yet popped: behind the open packet while that packet is being sent
  function automatic int head_index(int input_port, int vc);
    return (popped[input_port][vc] > 0) ? 1 : 0;
  endfunction

  // Heads counted from the switch candidate. The port shows a head only once every head in
  // front of it has arrived.
  function automatic bit shown_at(int input_port, int vc, int offset);
    int index;
    index = head_index(input_port, vc) + offset;
    for (int k = head_index(input_port, vc); k <= index; k++) begin
      if (queue[input_port][vc].size() <= k || queue[input_port][vc][k].arrive[0] > cycle) return 0;
    end
    return 1;
  endfunction

  function automatic packet_s head_at(int input_port, int vc, int offset);
    return queue[input_port][vc][head_index(input_port, vc)+offset];
  endfunction

  function automatic bit head_visible(int input_port, int vc);
    return shown_at(input_port, vc, 0);
  endfunction

  function automatic packet_s head_of(int input_port, int vc);
    return head_at(input_port, vc, 0);
  endfunction

  // Heads offered so far. A refusal rolls the count back to the drawn heads, and the port shows
  // the rolled-back position already in the refusal cycle.
  function automatic int offered(int input_port, int vc);
    if (va_refuse[input_port].valid && int'(va_refuse[input_port].vc) == vc) return drawn[input_port][vc];
    return committed[input_port][vc];
  endfunction

  function automatic vc_cand_t cand_for(int input_port, int vc, int offset, bit allocated);
    vc_cand_t c;
    c = vc_cand_t'($urandom);
    c.valid = 1'b0;
    if (shown_at(input_port, vc, offset)) begin
      packet_s head;
      head = head_at(input_port, vc, offset);
      c.valid = 1'b1;
      c.allocated = allocated;
      c.length = 2'(head.length);
      c.port = PortWidth'(head.port);
      c.out_vc = VcWidth'(head.out_vc);
      c.rank = RankWidth'(head.rank);
      c.bank = head.bank[0];
    end
    return c;
  endfunction

  // Input ports, credit managers and column buffers as seen in this cycle
  task automatic drive();
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        cand[i][v] = cand_for(i, v, 0, drawn[i][v] >= 1);
        next[i][v] = cand_for(i, v, 1, drawn[i][v] >= 2);
        for (int k = 0; k < 2; k++) va_cand[i][v][k] = cand_for(i, v, offered(i, v) + k, 1'b0);
      end

      send[i] = send_t'($urandom);
      send[i].active = 1'b0;
      if (send_active[i]) begin
        packet_s packet;
        int      index;
        packet = queue[i][send_vc[i]][0];
        index = popped[i][send_vc[i]];
        send[i].active = 1'b1;
        send[i].vc = VcWidth'(send_vc[i]);
        send[i].flit_valid = packet.arrive[index] <= cycle;
        send[i].flit_tail = index == packet.length - 1;
        send[i].flit_bank = packet.bank[index];
      end

      avoid_valid[i] = pct(avoid_rate) != 0;
      avoid_bank[i]  = 1'($urandom_range(1));
    end

    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) ready[o][v] = ready_q[o][v] && !(cycle == block_ready_cycle && o == block_ready_port);
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++)
        col_free[r][o] = col_free_q[r][o]
            && !(cycle == block_column_cycle && r == block_column_row && o == block_column_port);
    end
  endtask

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Check this cycle's outputs against the model, then advance the model
  task automatic check();
    bit          va_now      [NumPorts] [  NumVcs];
    bit          head_now    [NumPorts] [  NumVcs];
    int          draw_vc_now [NumPorts];
    int          draw_len_now[NumPorts];
    bit          draw_used   [NumPorts];
    bit          granted_to  [NumPorts];
    int          granted_rank[NumPorts];
    xbar_grant_t expect_xbar [ NumRows] [NumPorts];
    bit          live_now    [NumPorts] [  NumVcs];

    for (int i = 0; i < NumPorts; i++) begin
      draw_used[i] = 0;
      granted_to[i] = 0;
      granted_rank[i] = -1;
      for (int v = 0; v < NumVcs; v++) begin
        va_now[i][v]   = 0;
        head_now[i][v] = 0;
      end
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) expect_xbar[r][o] = '0;
    end

    // Credit draws of this cycle's output pick
    for (int o = 0; o < NumPorts; o++) begin
      draw_vc_now[o]  = -1;
      draw_len_now[o] = 0;
      if (draw_valid[o] !== (draw[o] != '0))
        fail($sformatf("draw_valid[%0d] is %0b with draw %b", o, draw_valid[o], draw[o]));
      if (draw[o] == '0) continue;
      if (!$onehot(draw[o])) begin
        fail($sformatf("draw of output %0d is %b", o, draw[o]));
        continue;
      end
      for (int v = 0; v < NumVcs; v++) if (draw[o][v]) draw_vc_now[o] = v;
      draw_len_now[o] = int'(draw_length[o]);
      if (draw_len_now[o] < 1) fail($sformatf("draw of output %0d with length 0", o));
      if (!ready[o][draw_vc_now[o]])
        fail($sformatf("draw on (%0d,%0d) without ready", o, draw_vc_now[o]));
      if (!allowed(o, draw_vc_now[o], draw_len_now[o]))
        fail($sformatf(
             "draw of %0d on (%0d,%0d) overdraws the buffer", draw_len_now[o], o, draw_vc_now[o]));
      used[o][draw_vc_now[o]] += draw_len_now[o];
      if (used[o][draw_vc_now[o]] > depth[o])
        fail($sformatf("count of (%0d,%0d) above the buffer", o, draw_vc_now[o]));
    end

    // VC grants, which report last cycle's output pick. Heads draw in queue order, so the grant
    // belongs to the first committed head that has not drawn, which is the head offered then.
    for (int i = 0; i < NumPorts; i++) begin
      packet_s head;
      int      v;
      if (!va_grant[i].valid) continue;
      v = int'(va_grant[i].vc);
      if (v >= NumVcs || drawn[i][v] >= committed[i][v] || !shown_at(i, v, drawn[i][v])) begin
        fail($sformatf("VA grant to input %0d VC %0d without an offered head", i, v));
        continue;
      end
      head = head_at(i, v, drawn[i][v]);
      va_now[i][v] = 1;
      va_cycle[head.id] = cycle;
      if (!offer_last[i] || offer_vc_last[i] != v || offer_index[i] != head.id)
        fail($sformatf("VA grant to input %0d VC %0d that was not offered", i, v));
      if (granted_to[head.port]) fail($sformatf("two VA grants for output %0d", head.port));
      granted_to[head.port]   = 1;
      granted_rank[head.port] = head.rank;
      if (draw_vc_last[head.port] != head.out_vc || draw_length_last[head.port] != head.length)
        fail($sformatf("VA grant to input %0d without its draw on output %0d", i, head.port));
      draw_used[head.port] = 1;
    end

    // A decision that failed is reported in the next cycle, and only then
    for (int i = 0; i < NumPorts; i++) begin
      bit expect_refuse;
      expect_refuse = offer_last[i] && !va_grant[i].valid;
      if (va_refuse[i].valid !== expect_refuse
          || (expect_refuse && int'(va_refuse[i].vc) != offer_vc_last[i]))
        fail($sformatf("input %0d refusal %p, expected %0b on VC %0d", i, va_refuse[i], expect_refuse,
                       offer_vc_last[i]));
      if (expect_refuse) refusals++;
    end

    // Oldest offer first, and a grant whenever an offer could go
    for (int o = 0; o < NumPorts; o++) begin
      int top;
      top = -1;
      for (int i = 0; i < NumPorts; i++) begin
        if (offer_last[i] && offer_port_last[i] == o && offer_rank_last[i] > top)
          top = offer_rank_last[i];
      end
      if (top >= 0 && !granted_to[o]) fail($sformatf("output %0d granted no offer", o));
      if (granted_to[o] && granted_rank[o] != top)
        fail($sformatf("output %0d granted rank %0d with rank %0d offered", o, granted_rank[o], top
             ));
      if (draw_vc_last[o] >= 0 && !draw_used[o])
        fail($sformatf("draw on output %0d without grant", o));
    end

    // Offers under decision now. A live offer is the first head after the committed ones, and it
    // was shown to the pick in the cycle before, with its output VC ready then. No head of another
    // VC that the pick surely saw may be older.
    for (int i = 0; i < NumPorts; i++) begin
      int v;
      offer_last[i] = 0;
      v = int'(va_offer[i].vc);
      if (va_offer[i].valid) begin
        if (v >= NumVcs || !shown_at(i, v, committed[i][v])) begin
          fail($sformatf("VA offer of input %0d VC %0d without a head to offer", i, v));
        end else begin
          packet_s head;
          head = head_at(i, v, committed[i][v]);
          if (va_refuse[i].valid && int'(va_refuse[i].vc) == v)
            fail($sformatf("VA offer of input %0d VC %0d in its refusal cycle", i, v));
          if (!((shown_last[i][v][0] && shown_id_last[i][v][0] == head.id && shown_ok_last[i][v][0])
                || (shown_last[i][v][1] && shown_id_last[i][v][1] == head.id && shown_ok_last[i][v][1])))
            fail($sformatf("VA offer of input %0d VC %0d that was not eligible", i, v));
          for (int w = 0; w < NumVcs; w++) begin
            bit older;
            if (w == v) continue;
            older = 1;
            for (int k = 0; k < 2; k++)
              if (!(shown_last[i][w][k] && shown_ok_last[i][w][k] && shown_rank_last[i][w][k] > head.rank))
                older = 0;
            if (older) fail($sformatf("VA offer of input %0d VC %0d is not the oldest", i, v));
          end
          offer_last[i] = 1;
          offer_vc_last[i] = v;
          offer_index[i] = head.id;
          offer_port_last[i] = head.port;
          offer_rank_last[i] = head.rank;
        end
      end

      // What the pick sees now, for the next cycle's check
      for (int w = 0; w < NumVcs; w++) begin
        for (int k = 0; k < 2; k++) begin
          shown_last[i][w][k] = va_cand[i][w][k].valid;
          shown_ok_last[i][w][k] = 0;
          if (!va_cand[i][w][k].valid) continue;
          shown_id_last[i][w][k] = head_at(i, w, offered(i, w) + k).id;
          shown_rank_last[i][w][k] = int'(va_cand[i][w][k].rank);
          shown_ok_last[i][w][k] = ready[va_cand[i][w][k].port][va_cand[i][w][k].out_vc];
        end
      end
    end

    // Switch grants
    for (int i = 0; i < NumPorts; i++) begin
      packet_s packet;
      int      v;
      int      index;
      int      row;
      int      o;
      if (!sa_grant[i].valid) continue;
      v   = int'(sa_grant[i].vc);
      row = row_of(i);
      if (send_active[i]) begin
        if (v != send_vc[i]) begin
          fail($sformatf("input %0d granted VC %0d inside the packet of VC %0d", i, v, send_vc[i]));
          continue;
        end
        packet = queue[i][v][0];
        index  = popped[i][v];
        if (packet.arrive[index] > cycle) begin
          fail($sformatf("input %0d granted a flit not yet received", i));
          continue;
        end
      end else begin
        if (v >= NumVcs || !head_visible(i, v)) begin
          fail($sformatf("SA grant to input %0d VC %0d without a head", i, v));
          continue;
        end
        packet = queue[i][v][0];
        index  = 0;
        if (drawn[i][v] == 0 && !va_now[i][v]) begin
          fail($sformatf("SA grant to input %0d VC %0d without VA", i, v));
          continue;
        end
        if (drawn[i][v] == 0) spec_grants++;
        head_now[i][v] = 1;
      end
      o = packet.port;
      if (avoid_valid[i] && avoid_bank[i] == packet.bank[index])
        fail($sformatf("SA grant to input %0d in the avoided bank", i));
      if (index == 0) begin
        if (!col_free_q[row][o]) fail($sformatf("head into full column (%0d,%0d)", row, o));
        if (path_owner[row][o] >= 0)
          fail($sformatf(
               "head of packet %0d into path (%0d,%0d) of packet %0d",
               packet.id,
               row,
               o,
               path_owner[row][o]
               ));
      end else if (path_owner[row][o] != packet.id) begin
        fail($sformatf(
             "body of packet %0d on path (%0d,%0d) of packet %0d",
             packet.id,
             row,
             o,
             path_owner[row][o]
             ));
      end
      if (expect_xbar[row][o].valid) fail($sformatf("two grants for path (%0d,%0d)", row, o));
      expect_xbar[row][o].valid  = 1'b1;
      expect_xbar[row][o].head   = index == 0;
      expect_xbar[row][o].length = (index == 0) ? 2'(packet.length) : 2'd0;
      expect_xbar[row][o].offset = 2'(i % Subswitch);
    end

    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        xbar_grant_t seen;
        seen = xbar_grant[r][o];
        if (seen.valid !== expect_xbar[r][o].valid || (seen.valid && (seen.head !== expect_xbar[r][o].head
            || seen.offset !== expect_xbar[r][o].offset
            || (seen.head && seen.length !== expect_xbar[r][o].length))))
          fail($sformatf(
               "crossbar grant (%0d,%0d) is %p, expected %p", r, o, seen, expect_xbar[r][o]));
      end
    end

    // Liveness of allocated heads
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        bit      holds;
        packet_s head;
        live_now[i][v] = 0;
        holds = head_visible(i, v) && (drawn[i][v] > 0 || va_now[i][v]);
        if (holds) begin
          head = head_of(i, v);
          live_now[i][v] = !send_active[i] && col_free_q[row_of(i)][head.port] && path_owner[
              row_of(i)][head.port] < 0 && !(avoid_valid[i] && avoid_bank[i] == head.bank[0]);
        end
        if (!holds || head_now[i][v]) begin
          live_wait[i][v] = 0;
        end else if (live_now[i][v] && live_last[i][v]) begin
          live_wait[i][v]++;
          if (live_wait[i][v] > worst_wait) worst_wait = live_wait[i][v];
          if (live_wait[i][v] == LivenessBound)
            fail($sformatf("allocated head of input %0d VC %0d not granted", i, v));
        end
        live_last[i][v] = live_now[i][v];
      end
    end

    // Advance the input ports: draws, refusals and live offers by the port's own rule
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (va_now[i][v]) drawn[i][v]++;
        if (va_refuse[i].valid && int'(va_refuse[i].vc) == v) committed[i][v] = drawn[i][v];
        else if (va_offer[i].valid && int'(va_offer[i].vc) == v) committed[i][v]++;
      end
    end
    for (int i = 0; i < NumPorts; i++) begin
      packet_s      packet;
      column_flit_s flit;
      int           v;
      int           index;
      int           row;
      if (!sa_grant[i].valid) continue;
      v = int'(sa_grant[i].vc);
      if (v >= NumVcs || queue[i][v].size() == 0) continue;
      if (send_active[i] && v != send_vc[i]) continue;
      packet = queue[i][v][0];
      index = popped[i][v];
      row = row_of(i);
      flits_granted++;
      window_flits++;
      flit.id = packet.id;
      flit.index = index;
      flit.out_vc = packet.out_vc;
      flit.ready_at = cycle + ColumnLatency;
      column[row][packet.port].push_back(flit);
      if (index == 0) begin
        drain_s entry;
        entry.id = packet.id;
        entry.row = row;
        entry.length = packet.length;
        entry.sent = 0;
        head_cycle[packet.id] = cycle;
        drawn[i][v]--;
        committed[i][v]--;
        reserved[row][packet.port] += packet.length;
        drain_order[packet.port].push_back(entry);
      end
      if (index == packet.length - 1) begin
        tail_cycle[packet.id] = cycle;
        void'(queue[i][v].pop_front());
        popped[i][v] = 0;
        send_active[i] = 0;
        path_owner[row][packet.port] = -1;
      end else begin
        popped[i][v] = index + 1;
        send_active[i] = 1;
        send_vc[i] = v;
        path_owner[row][packet.port] = packet.id;
      end
    end

    // Outputs drain whole packets in head-grant order
    for (int o = 0; o < NumPorts; o++) begin
      drain_s       entry;
      column_flit_s flit;
      if (drain_order[o].size() == 0 || pct(drain_rate) == 0) continue;
      entry = drain_order[o][0];
      if (column[entry.row][o].size() == 0) continue;
      flit = column[entry.row][o][0];
      if (flit.ready_at > cycle) continue;
      if (flit.id != entry.id || flit.index != entry.sent) begin
        fail($sformatf(
             "output %0d expects flit %0d of packet %0d, column holds flit %0d of %0d",
             o,
             entry.sent,
             entry.id,
             flit.index,
             flit.id
             ));
      end
      void'(column[entry.row][o].pop_front());
      reserved[entry.row][o]--;
      flits_delivered++;
      credits[o].push_back('{due: cycle + $urandom_range(3, 8), vc: flit.out_vc});
      entry.sent++;
      if (entry.sent == entry.length) void'(drain_order[o].pop_front());
      else drain_order[o][0] = entry;
    end

    // Credits return one per output and cycle
    for (int o = 0; o < NumPorts; o++) begin
      if (credits[o].size() == 0 || credits[o][0].due > cycle || pct(credit_rate) == 0) continue;
      used[o][credits[o][0].vc]--;
      if (used[o][credits[o][0].vc] < 0)
        fail($sformatf("count of (%0d,%0d) below zero", o, credits[o][0].vc));
      void'(credits[o].pop_front());
    end

    // Registered views for the next cycle
    for (int o = 0; o < NumPorts; o++) begin
      draw_vc_last[o] = draw_vc_now[o];
      draw_length_last[o] = draw_len_now[o];
      for (int v = 0; v < NumVcs; v++) ready_q[o][v] = allowed(o, v, MaxPacketFlits);
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (reserved[r][o] > ColumnDepth) fail($sformatf("column (%0d,%0d) overfilled", r, o));
        col_free_q[r][o] = reserved[r][o] <= ColumnDepth - MaxPacketFlits;
      end
    end
  endtask

  function automatic bit empty();
    for (int i = 0; i < NumPorts; i++) begin
      if (send_active[i]) return 0;
      for (int v = 0; v < NumVcs; v++) if (queue[i][v].size() != 0) return 0;
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (drain_order[o].size() != 0 || credits[o].size() != 0) return 0;
    end
    return 1;
  endfunction

  // One cycle: drive at the falling edge, check just before the rising edge
  task automatic step(bit generate_traffic);
    @(negedge clk_i);
    if (generate_traffic) make_traffic();
    drive();
    #1;
    check();
    cycle++;
  endtask

  task automatic set_knobs(int new_pct, int credit_pct, int drain_pct, int avoid_pct, int gap_pct,
                           int hot);
    new_rate = new_pct;
    credit_rate = credit_pct;
    drain_rate = drain_pct;
    avoid_rate = avoid_pct;
    gap_rate = gap_pct;
    hot_ports = hot;
  endtask

  task automatic drain(int limit);
    set_knobs(0, 100, 100, 0, 0, 0);
    for (int k = 0; k < limit && !empty(); k++) step(0);
    repeat (4) step(0);
    if (!empty()) fail("packets left after the drain");
  endtask

  // Two 3-flit packets for one output VC from rows 0 and 1. Without held output VCs
  // the second is allocated and crosses while the first is still being sent.
  task automatic run_overlap();
    int first;
    int second;
    set_knobs(0, 100, 100, 0, 0, 0);
    first = next_packet;
    add_packet(0, 0, 3, 2, 0, 8, cycle + 1, 0);
    second = next_packet;
    add_packet(Subswitch, 0, 3, 2, 0, 8, cycle + 1, 0);
    repeat (30) step(0);
    if (!tail_cycle.exists(first) || !tail_cycle.exists(second)) begin
      fail("overlap case did not finish");
    end else begin
      int early;
      int late;
      early = (head_cycle[first] <= head_cycle[second]) ? first : second;
      late  = (early == first) ? second : first;
      if (va_cycle[late] > tail_cycle[early])
        fail("second packet of one output VC allocated only after the first tail");
      if (head_cycle[late] > tail_cycle[early])
        fail("second packet of one output VC crossed only after the first tail");
    end
    drain(200);
  endtask

  // Three packets of one input, two VCs, on one output and then another. Each head
  // must follow the tail before it in the next cycle.
  task automatic run_back_to_back();
    int first;
    int last;
    set_knobs(0, 100, 100, 0, 0, 0);
    first = next_packet;
    add_packet(0, 0, 3, 1, 0, 10, cycle + 1, 0);
    add_packet(0, 1, 2, 1, 1, 5, cycle + 1, 0);
    last = next_packet;
    add_packet(0, 0, 1, 3, 0, 2, cycle + 4, 0);
    repeat (40) step(0);
    for (int id = first; id <= last; id++) begin
      if (!head_cycle.exists(id) || !tail_cycle.exists(id))
        fail("back-to-back case did not finish");
    end
    if (errors == 0) begin
      if (head_cycle[first+1] != tail_cycle[first] + 1 || head_cycle[last] != tail_cycle[first+1] + 1)
        fail($sformatf(
             "bubble between packets: heads %0d %0d %0d, tails %0d %0d",
             head_cycle[first],
             head_cycle[first+1],
             head_cycle[last],
             tail_cycle[first],
             tail_cycle[first+1]
             ));
    end
    drain(200);
  endtask

  // A young head behind three inputs of its row that keep sending old packets to its output
  task automatic run_young_head();
    int young;
    set_knobs(0, 100, 100, 0, 0, 0);
    young = next_packet;
    add_packet(0, 0, 1, 2, 0, 0, cycle + 1, 0);
    for (int k = 0; k < 60; k++) begin
      if (k >= 5 && k % 5 == 0) begin
        for (int m = 1; m < Subswitch; m++) begin
          for (int v = 0; v < 3; v++) begin
            if (queue[m][v].size() < QueueCap)
              add_packet(m, v, 3, 2, v, 15, last_arrival(m, v) + 1, 0);
          end
        end
      end
      step(0);
    end
    if (!head_cycle.exists(young)) fail("young head starved behind older packets");
    drain(1000);
  endtask

  // Six one-flit heads of one VC, one per cycle, for four outputs. Every head must cross the
  // switch two cycles after it is shown: picked, decided and confirmed without waiting for the
  // head in front of it.
  task automatic run_head_train();
    int first;
    int start;
    set_knobs(0, 100, 100, 0, 0, 0);
    first = next_packet;
    start = cycle + 1;
    for (int k = 0; k < 6; k++) add_packet(0, 0, 1, 1 + (k % 4), 0, 3, start + k, 0);
    repeat (30) step(0);
    for (int k = 0; k < 6; k++) begin
      if (!head_cycle.exists(first + k)) fail($sformatf("head train: head %0d never crossed", k + 1));
      else if (head_cycle[first+k] != start + k + 2)
        fail($sformatf("head train: head %0d crossed in cycle %0d, expected %0d", k + 1,
                       head_cycle[first+k] - start + 1, k + 3));
    end
    drain(200);
  endtask

  // The third head of a train loses its output pick, either because its output's ready bits
  // fall in that cycle or because an older head of another input wins the output. The head
  // behind it, already picked, must not draw first, and both are offered again in order.
  task automatic run_refusal(bit rival);
    int first;
    int start;
    int refused_before;
    set_knobs(0, 100, 100, 0, 0, 0);
    first = next_packet;
    start = cycle + 1;
    refused_before = refusals;
    for (int k = 0; k < 6; k++) add_packet(0, 0, 1, 1 + (k % 4), 0, 3, start + k, 0);
    if (rival) add_packet(Subswitch, 1, 1, 3, 1, 12, start + 2, 0);
    else begin
      block_ready_cycle = start + 3;
      block_ready_port  = 3;
    end
    repeat (40) step(0);
    block_ready_cycle = -1;
    for (int k = 0; k < 6; k++) begin
      if (!va_cycle.exists(first + k) || !head_cycle.exists(first + k))
        fail($sformatf("refusal case: head %0d did not finish", k + 1));
    end
    if (errors == 0) begin
      for (int k = 1; k < 6; k++) begin
        if (va_cycle[first+k] <= va_cycle[first+k-1] || head_cycle[first+k] <= head_cycle[first+k-1])
          fail($sformatf("refusal case: head %0d drew or crossed before head %0d", k + 1, k));
      end
      // The failed head is offered again in the refusal cycle and crosses two cycles late
      if (head_cycle[first+2] != start + 6)
        fail($sformatf("refusal case: head 3 crossed in cycle %0d, expected %0d", head_cycle[first+2] - start + 1,
                       7));
      if (rival && refusals == refused_before) fail("refusal case: the lost decision was never refused");
    end
    drain(200);
  endtask

  // The third head of a train wins its VC but loses its speculative switch pick, because its
  // column is full in that cycle. The full column also keeps it out of that cycle's pick, so it
  // crosses two cycles late, and the heads behind it follow one per cycle.
  task automatic run_spec_loss();
    int first;
    int start;
    set_knobs(0, 100, 100, 0, 0, 0);
    first = next_packet;
    start = cycle + 1;
    for (int k = 0; k < 6; k++) add_packet(0, 0, 1, 1 + (k % 4), 0, 3, start + k, 0);
    block_column_cycle = start + 4;
    block_column_row = 0;
    block_column_port = 3;
    repeat (30) step(0);
    block_column_cycle = -1;
    for (int k = 0; k < 6; k++) begin
      int expected;
      expected = (k < 2) ? start + k + 2 : start + k + 4;
      if (!head_cycle.exists(first + k)) fail($sformatf("speculative loss: head %0d never crossed", k + 1));
      else if (head_cycle[first+k] != expected)
        fail($sformatf("speculative loss: head %0d crossed in cycle %0d, expected %0d", k + 1,
                       head_cycle[first+k] - start + 1, expected - start + 1));
    end
    drain(200);
  endtask

  initial begin
    int  cycles;
    real throughput;
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    next_packet = 0;
    flits_made = 0;
    flits_granted = 0;
    flits_delivered = 0;
    spec_grants = 0;
    worst_wait = 0;
    for (int i = 0; i < NumPorts; i++) begin
      send_active[i] = 0;
      send_vc[i] = 0;
      draw_vc_last[i] = -1;
      draw_length_last[i] = 0;
      offer_last[i] = 0;
      for (int v = 0; v < NumVcs; v++) begin
        popped[i][v] = 0;
        drawn[i][v] = 0;
        committed[i][v] = 0;
        for (int k = 0; k < 2; k++) shown_last[i][v][k] = 0;
        used[i][v] = 0;
        live_last[i][v] = 0;
        live_wait[i][v] = 0;
      end
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) begin
        reserved[r][o]   = 0;
        path_owner[r][o] = -1;
      end
    end
    set_profiles(0);
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) ready_q[o][v] = allowed(o, v, MaxPacketFlits);
    end
    for (int r = 0; r < NumRows; r++) begin
      for (int o = 0; o < NumPorts; o++) col_free_q[r][o] = 1;
    end
    set_knobs(0, 100, 100, 0, 0, 0);
    cand = '0;
    next = '0;
    va_cand = '0;
    send = '0;
    block_ready_cycle = -1;
    block_ready_port = 0;
    block_column_cycle = -1;
    block_column_row = 0;
    block_column_port = 0;
    refusals = 0;
    avoid_valid = '0;
    avoid_bank = '0;
    ready = '0;
    col_free = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;

    wait (start_i);
    repeat (2) @(negedge clk_i);

    run_overlap();
    run_back_to_back();
    run_young_head();
    run_head_train();
    run_refusal(0);
    run_refusal(1);
    run_spec_loss();

    // Random phases: open, credit and drain pressure, hot spot, bank pressure, late bodies
    for (int phase = 0; cycle < cycles; phase++) begin
      case (phase % 5)
        0: set_knobs(20, 100, 100, 0, 10, 0);
        1: set_knobs(40, 50, 70, 20, 30, 0);
        2: set_knobs(40, 100, 90, 0, 10, 2);
        3: set_knobs(50, 40, 60, 10, 20, 3);
        default: set_knobs(40, 90, 90, 60, 50, 0);
      endcase
      repeat (400) step(1);
    end
    drain(4000);

    // Saturation with credits and outputs that never hold a packet back
    set_profiles(1);
    set_knobs(100, 100, 100, 0, 0, 0);
    repeat (100) step(1);
    window_start = cycle;
    window_flits = 0;
    repeat (1000) step(1);
    throughput = real'(window_flits) / real'((cycle - window_start) * NumPorts);
    drain(4000);

    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++)
      if (used[o][v] != 0) fail($sformatf("credits of (%0d,%0d) not all back", o, v));
      for (int r = 0; r < NumRows; r++)
      if (reserved[r][o] != 0) fail($sformatf("column (%0d,%0d) still reserved", r, o));
    end
    if (flits_granted != flits_made || flits_delivered != flits_made)
      fail($sformatf(
           "%0d flits made, %0d granted, %0d delivered", flits_made, flits_granted, flits_delivered
           ));
    if (spec_grants == 0) fail("no speculative grant seen");

    $display("alloc %0d ports: %0d flits, %0d speculative heads, %0d refusals, worst ready wait %0d",
             NumPorts, flits_granted, spec_grants, refusals, worst_wait);
    if (refusals == 0) fail("no failed VC decision seen");
    $display("alloc %0d ports: saturation throughput %0.3f flits per input and cycle", NumPorts,
             throughput);
    $display("alloc %0d ports: %0d errors", NumPorts, errors);
    if (errors == 0) $display("TEST PASSED");
    done_o = 1'b1;
  end

endmodule
