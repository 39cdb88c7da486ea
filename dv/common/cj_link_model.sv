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
  int position[MaxVcs];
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

  function automatic void clear_receive();
    for (int v = 0; v < MaxVcs; v++) begin
      occupancy[v] = 0;
      delivered[v] = 0;
      returned[v]  = 0;
      if (position[v] != 0) begin
        void'(feed[PortIndex][v].pop_front());
        position[v] = 0;
      end
    end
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

  function automatic string name();
    return $sformatf("link %0d", PortIndex);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    cj_link_setting s;
    int candidates[$];
    int vc;
    cj_packet packet;
    flit_t flit;

    s = setting[PortIndex];
    if (!rst_ni) begin
      for (int v = 0; v < MaxVcs; v++) position[v] = 0;
      clear_receive();
      clear_transmit();
      req_seen <= 1'b0;
      link_seen <= 1'b0;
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
        if (!link_up_i) monitor.error($sformatf("%s: credit returned on VC %0d while link down", name(), credit_i.vc));
        else begin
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

      // Launch one flit, choosing among the VCs that hold a credit
      candidates.delete();
      if (link_up_i && !s.paused && ($urandom % 100) < s.send_percent) begin
        for (int v = 0; v < s.num_vcs; v++)
        if (feed[PortIndex][v].size() > 0 && credit_allows(occupancy, s.num_vcs, s.depth, s.pool_cap, v))
          candidates.push_back(v);
        if (candidates.size() > 0) begin
          vc = candidates[$urandom%candidates.size()];
          packet = feed[PortIndex][vc][0];
          flit = packet.flits[position[vc]];
          occupancy[vc]++;
          flit_due.push_back(cycle + longint'(s.cable_delay));
          flit_wire.push_back(flit);
          packet_wire.push_back(packet);
          index_wire.push_back(position[vc]);
          position[vc]++;
          if (position[vc] == packet.flits.size()) begin
            void'(feed[PortIndex][vc].pop_front());
            position[vc] = 0;
          end
        end
      end

      // Flit from the router output
      if (flit_i.valid) begin
        if (!link_up_i) monitor.error($sformatf("%s: flit sent while link down", name()));
        if (sleep_req_i || sleep_ack_o)
          monitor.error($sformatf(
                        "%s: flit sent with sleep request %0b acknowledge %0b", name(), sleep_req_i, sleep_ack_o));
        if (!credit_allows(out_occupancy, s.num_vcs, s.out_depth, s.out_pool_cap, int'(flit_i.vc)))
          monitor.error($sformatf(
                        "%s: flit sent on VC %0d without a credit (VC counts %p)", name(), flit_i.vc, out_occupancy));
        out_occupancy[flit_i.vc]++;
        buffered[flit_i.vc]++;
        monitor.tx_flit(PortIndex, flit_i, cycle);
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
