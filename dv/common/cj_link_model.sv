// Behavioral link layer on one router port
module cj_link_model
  import cj_pkg::*;
  import cj_link_pkg::*;
#(
    parameter int PortIndex = 0
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    link_up_i,
    output flit_t   flit_o,
    input  credit_t credit_i,
    input  flit_t   flit_i,
    output credit_t credit_o,
    input  logic    sleep_req_i,
    output logic    sleep_ack_o
);

  // Receive direction, toward the router input buffer
  int occupancy[MaxVcs];
  int delivered[MaxVcs];
  int returned[MaxVcs];
  int open_vc;
  int position;
  int pause_left;
  longint flit_due[$];
  flit_t flit_wire[$];
  cj_packet packet_wire[$];
  int index_wire[$];
  longint credit_in_due[$];
  int credit_in_vc[$];
  cj_packet pin_packet;
  int pin_index;

  // Transmit direction, from the router output
  int out_occupancy[MaxVcs];
  int buffered[MaxVcs];
  longint credit_out_due[$];
  int credit_out_vc[$];
  int hold_left;

  // Sleep handshake
  bit ack_armed;
  longint ack_due;
  bit wake_armed;
  longint wake_due;
  bit req_seen;
  bit link_seen;

  // Pins while the link is down
  int noise_left;

  function automatic void clear_receive();
    for (int v = 0; v < MaxVcs; v++) begin
      occupancy[v] = 0;
      delivered[v] = 0;
      returned[v]  = 0;
    end

    // The rest of a packet cut by the restart is never sent
    if (open_vc >= 0) void'(feed[PortIndex][open_vc].pop_front());
    open_vc = -1;
    position = 0;
    pause_left = 0;
    flit_due.delete();
    flit_wire.delete();
    packet_wire.delete();
    index_wire.delete();
    credit_in_due.delete();
    credit_in_vc.delete();
    pin_packet = null;
  endfunction

  function automatic void clear_transmit();
    for (int v = 0; v < MaxVcs; v++) begin
      out_occupancy[v] = 0;
      buffered[v] = 0;
    end
    credit_out_due.delete();
    credit_out_vc.delete();
    hold_left  = 0;
    ack_armed  = 0;
    wake_armed = 0;
  endfunction

  function automatic flit_t noise_flit();
    flit_t flit;
    flit.valid  = $urandom % 4 != 0;
    flit.head   = 1'($urandom);
    flit.tail   = 1'($urandom);
    flit.poison = 1'($urandom);
    flit.vc     = VcWidth'($urandom);
    for (int i = 0; i < FlitWidth / 32; i++) flit.data[i*32+:32] = $urandom;
    return flit;
  endfunction

  function automatic string name();
    return $sformatf("link %0d", PortIndex);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    cj_link_setting s;
    int candidates[$];
    int vc;
    int length;
    cj_packet packet;
    head_t head;

    s = setting[PortIndex];
    if (!rst_ni) begin
      open_vc = -1;
      clear_receive();
      clear_transmit();
      req_seen  <= 1'b0;
      link_seen <= 1'b0;
      noise_left = 0;
      flit_o <= '0;
      credit_o <= '0;
      sleep_ack_o <= 1'b0;
    end else begin
      link_seen <= link_up_i;

      // Link restart
      if (link_seen && !link_up_i) begin
        monitor.link_down(PortIndex, cycle);
        clear_receive();
        clear_transmit();
      end

      // Credits from the router input
      if (credit_i.valid) begin
        // The router registers link up, so a credit in the first cycle of link down is discarded
        if (!link_up_i) begin
          if (!link_seen)
            monitor.error($sformatf("%s: credit returned on VC %0d while link down", name(), credit_i.vc));
        end else begin
          returned[credit_i.vc]++;
          if (returned[credit_i.vc] > delivered[credit_i.vc])
            monitor.error($sformatf(
                          "%s: %0d credits returned on VC %0d for %0d flits sent",
                          name(),
                          returned[credit_i.vc],
                          credit_i.vc,
                          delivered[credit_i.vc]
                          ));
          credit_in_due.push_back(cycle + longint'(s.credit_delay));
          credit_in_vc.push_back(int'(credit_i.vc));
        end
      end
      while (credit_in_due.size() > 0 && credit_in_due[0] <= cycle) begin
        void'(credit_in_due.pop_front());
        vc = credit_in_vc.pop_front();
        occupancy[vc]--;
      end

      // Flit taken by the router at this edge
      if (flit_o.valid && link_up_i && pin_packet != null) begin
        delivered[flit_o.vc]++;
        monitor.rx_flit(PortIndex, pin_packet, pin_index, cycle);
      end

      // Cable toward the router
      if (flit_due.size() > 0 && flit_due[0] <= cycle) begin
        void'(flit_due.pop_front());
        flit_o <= flit_wire.pop_front();
        pin_packet = packet_wire.pop_front();
        pin_index  = index_wire.pop_front();
      end else begin
        flit_o <= '0;
        pin_packet = null;
      end

      // Start a packet on a VC whose credits cover all of its flits
      if (link_up_i && !s.paused && ($urandom % 100) < s.send_percent) begin
        if (open_vc < 0) begin
          candidates.delete();
          for (int v = 0; v < s.num_vcs; v++)
          if (feed[PortIndex][v].size() > 0 && packet_allows(
                  occupancy, s.num_vcs, s.depth, s.class_cap, v, feed[PortIndex][v][0].flits.size()
              ))
            candidates.push_back(v);
          if (candidates.size() > 0) begin
            open_vc = candidates[$urandom%candidates.size()];
            occupancy[open_vc] += feed[PortIndex][open_vc][0].flits.size();
            position   = 0;
            pause_left = 0;
          end
        end

        // Next flit of the open packet, after any programmed pause
        if (open_vc >= 0) begin
          packet = feed[PortIndex][open_vc][0];
          if (pause_left > 0) pause_left--;
          else begin
            flit_due.push_back(cycle + longint'(s.cable_delay));
            flit_wire.push_back(packet.flits[position]);
            packet_wire.push_back(packet);
            index_wire.push_back(position);
            position++;
            if (position == packet.flits.size()) begin
              void'(feed[PortIndex][open_vc].pop_front());
              open_vc = -1;
            end else if (packet.pause.exists(position)) begin
              pause_left = packet.pause[position];
            end
          end
        end
      end

      // Flit from the router output, whose head draws the credits of its whole packet
      if (flit_i.valid) begin
        if (!link_up_i) begin
          if (!link_seen) monitor.error($sformatf("%s: flit sent while link down", name()));
        end else begin
          if (sleep_req_i || sleep_ack_o)
            monitor.error($sformatf(
                          "%s: flit sent with sleep request %0b acknowledge %0b", name(), sleep_req_i, sleep_ack_o));
          if (flit_i.head) begin
            head   = head_t'(flit_i.data);
            length = int'(head.length);
            if (!packet_allows(out_occupancy, s.num_vcs, s.out_depth, s.out_class_cap, int'(flit_i.vc), length))
              monitor.error($sformatf(
                            "%s: %0d-flit packet sent on VC %0d without credits (VC counts %p)",
                            name(),
                            length,
                            flit_i.vc,
                            out_occupancy
                            ));
            out_occupancy[flit_i.vc] += length;
          end
          buffered[flit_i.vc]++;
          monitor.tx_flit(PortIndex, flit_i, cycle);
        end
      end

      // Downstream buffer releases with backpressure
      if (hold_left > 0) hold_left--;
      else if (s.hold_cycles > 0 && $urandom % 200 == 0) hold_left = 1 + $urandom % s.hold_cycles;
      else if (($urandom % 100) < s.release_percent) begin
        candidates.delete();
        for (int v = 0; v < s.num_vcs; v++) if (buffered[v] > 0) candidates.push_back(v);
        if (candidates.size() > 0) begin
          vc = candidates[$urandom%candidates.size()];
          buffered[vc]--;
          credit_out_due.push_back(cycle + longint'(s.credit_delay));
          credit_out_vc.push_back(vc);
        end
      end

      // Credit lane toward the router, one per cycle
      if (credit_out_due.size() > 0 && credit_out_due[0] <= cycle) begin
        void'(credit_out_due.pop_front());
        vc = credit_out_vc.pop_front();
        out_occupancy[vc]--;
        credit_o <= '{valid: 1'b1, vc: VcWidth'(vc)};
      end else begin
        credit_o <= '0;
      end

      // Credit at the fall edge, then noise. These override the lanes above, which carry nothing
      // real by then, except that a flit still due at the fall edge keeps the flit lane.
      if (s.fall_armed) begin
        s.fall_armed = 0;
        noise_left   = s.noise_cycles;
        credit_o <= '{valid: 1'b1, vc: VcWidth'(s.fall_credit_vc)};
        if (pin_packet == null) flit_o <= noise_flit();
      end else if (!link_up_i && noise_left > 0) begin
        noise_left--;
        credit_o <= '{valid: 1'($urandom), vc: VcWidth'($urandom)};
        flit_o   <= noise_flit();
      end

      rx_idle[PortIndex] = flit_due.size() == 0 && credit_in_due.size() == 0;
      tx_idle[PortIndex] = credit_out_due.size() == 0;
      for (int v = 0; v < MaxVcs; v++) begin
        if (occupancy[v] != 0) rx_idle[PortIndex] = 0;
        if (out_occupancy[v] != 0) tx_idle[PortIndex] = 0;
      end

      // Sleep acknowledge
      req_seen <= sleep_req_i;
      if (sleep_req_i && !req_seen && sleep_ack_o)
        monitor.error($sformatf("%s: sleep request raised again before acknowledge fell", name()));
      if (!link_up_i) begin
        sleep_ack_o <= 1'b0;
        ack_armed  = 0;
        wake_armed = 0;
      end else if (!sleep_ack_o) begin
        if (!sleep_req_i) ack_armed = 0;
        else if (!ack_armed) begin
          ack_armed = 1;
          ack_due   = cycle + 1 + longint'($urandom % s.ack_delay_max);
        end else if (cycle >= ack_due) begin
          sleep_ack_o <= 1'b1;
          ack_armed = 0;
          sleeps[PortIndex]++;
        end
      end else begin
        if (!sleep_req_i && !wake_armed) begin
          wake_armed = 1;
          wake_due   = cycle + (s.wake_worst ? longint'(s.wake_latency) - 1 : longint'($urandom % s.wake_latency));
        end
        if (wake_armed && cycle >= wake_due) begin
          sleep_ack_o <= 1'b0;
          wake_armed = 0;
        end
      end
    end
  end

endmodule
