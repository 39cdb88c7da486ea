// Credit counts of one output port against a receiving buffer of B flits.
// Every VC owns MaxPacketFlits reserved flits and shares a pool of B - 3 * NumVcs, which each class
// may fill only up to its cap, and a head draws all the flits of its packet at once. ready_o says
// whether a 3-flit packet would fit and is registered, so we work out next cycle's ready bits for
// every draw the allocator could make (VC and length) and let the draw only pick one at the end.
module cj_credit_mgr #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    localparam int unsigned NumVcs = Cfg.num_vcs,
    localparam int unsigned CountWidth = cj_pkg::CountWidth
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  cj_pkg::link_state_e                                  state_i,
    input  logic                [CountWidth-1:0]                 depth_i,
    input  logic                [           1:0][CountWidth-1:0] class_cap_i,
    input  logic                [    NumVcs-1:0]                 draw_i,
    input  logic                [           1:0]                 draw_length_i,
    input  cj_pkg::credit_t                                      credit_i,
    output logic                [    NumVcs-1:0]                 ready_o,
    output logic                [    NumVcs-1:0][CountWidth-1:0] used_o,
    output logic                                                 idle_o,
    output logic                                                 active_o
);

  import cj_pkg::*;

  localparam int unsigned Reserve = MaxPacketFlits;
  localparam int unsigned Reserved = Reserve * NumVcs;
  localparam int unsigned MaxStep = 2 * Reserve;
  localparam int unsigned StepWidth = $clog2(MaxStep + 1);
  localparam int unsigned FreeWidth = CountWidth + 2;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic signed [FreeWidth-1:0] free_t;

  logic [    NumVcs-1:0][CountWidth-1:0]                used_q;
  logic [           1:0][CountWidth-1:0]                pool_q;
  logic [CountWidth-1:0]                                pool_size_q;
  logic [           1:0][CountWidth-1:0]                cap_q;
  logic [    NumVcs-1:0]                                ready_q;
  logic [CountWidth-1:0]                                pool_size_d;
  logic                                                 live;
  logic [    NumVcs-1:0]                                vc_class;
  logic [    NumVcs-1:0]                                credit_hit;
  logic [    NumVcs-1:0]                                pool_give;
  logic [    NumVcs-1:0][CountWidth-1:0]                after_credit;
  logic [    NumVcs-1:0][ StepWidth-1:0]                held;
  logic [    NumVcs-1:0][           2:0][StepWidth-1:0] draw_step;
  logic [           1:0][CountWidth-1:0]                pool_left;
  logic [     MaxStep:0]                                fits_pool;
  logic [           1:0][     MaxStep:0]                fits_class;
  logic [    NumVcs-1:0]                                ready_idle;
  logic [    NumVcs-1:0]                                ready_plain;
  logic [    NumVcs-1:0][ StepWidth-1:0]                held_plain;
  logic [     MaxStep:0]                                fits_pool_plain;
  logic [           1:0][     MaxStep:0]                fits_class_plain;
  logic [    NumVcs-1:0][           2:0][   NumVcs-1:0] ready_after;
  logic [    NumVcs-1:0]                                ready_drawn;
  logic [    NumVcs-1:0]                                ready_d;
  logic [           2:0]                                length_hot;
  logic                                                 drawing;
  logic [           1:0][ StepWidth-1:0]                pool_take;
  logic                                                 change;
  logic                                                 config_change;

  assign live = state_i == LinkUp;

  for (genvar v = 0; v < NumVcs; v++) begin : g_class
    assign vc_class[v] = class_of_vc(VcWidth'(v));
  end

  // Credit returns
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      credit_hit[v] = live && credit_i.valid && 32'(credit_i.vc) == v && used_q[v] != '0;
      pool_give[v] = credit_hit[v] && used_q[v] > CountWidth'(Reserve);
      after_credit[v] = used_q[v] - CountWidth'(credit_hit[v]);
    end
    for (int c = 0; c < 2; c++) begin
      pool_left[c] = pool_q[c];
      for (int v = 0; v < NumVcs; v++) begin
        if (pool_give[v] && vc_class[v] == c[0]) begin
          pool_left[c] = pool_left[c] - 1'b1;
        end
      end
    end
  end

  // Pool flits each VC would take. A VC holding n flits takes min(n, 3) more pool flits for
  // another 3-flit packet, and max(n + L, 3) - max(n, 3) for an L-flit draw. The credit input
  // arrives late, so we work both out for the count with and without its credit and let the
  // credit select.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [1:0][StepWidth-1:0] held_either;
      logic [1:0][2:0][StepWidth-1:0] step_either;
      for (int a = 0; a < 2; a++) begin
        logic [CountWidth-1:0] count;
        logic [CountWidth-1:0] above;
        count = (a == 1 && used_q[v] != '0) ? used_q[v] - 1'b1 : used_q[v];
        above = (count > CountWidth'(Reserve)) ? count : CountWidth'(Reserve);
        held_either[a] = (count < CountWidth'(Reserve)) ? StepWidth'(count) : StepWidth'(Reserve);
        for (int l = 1; l <= 3; l++) begin
          logic [CountWidth-1:0] grown;
          grown = count + CountWidth'(l);
          step_either[a][l-1] = (grown > CountWidth'(Reserve)) ? StepWidth'(grown - above) : '0;
        end
      end
      held[v] = held_either[credit_hit[v]];
      held_plain[v] = held_either[0];
      draw_step[v] = step_either[credit_hit[v]];
    end
  end

  // Room left in the pool and in each class. A credit that frees a pool flit moves every
  // compare by one, so the compares are made on the registers and the credit picks the
  // neighbouring one.
  always_comb begin
    free_t pool_base;
    free_t [1:0] class_base;
    logic [1:0] class_give;
    class_give = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (pool_give[v]) class_give[vc_class[v]] = 1'b1;
    end
    pool_base = free_t'(pool_size_q) - free_t'(pool_q[0]) - free_t'(pool_q[1]);
    for (int c = 0; c < 2; c++) begin
      class_base[c] = free_t'(cap_q[c]) - free_t'(pool_q[c]);
    end
    for (int k = 0; k <= MaxStep; k++) begin
      fits_pool_plain[k] = pool_base >= free_t'(k);
      fits_pool[k] = (class_give != '0) ? pool_base >= free_t'(k - 1) : fits_pool_plain[k];
      for (int c = 0; c < 2; c++) begin
        fits_class_plain[c][k] = class_base[c] >= free_t'(k);
        fits_class[c][k] = class_give[c] ? class_base[c] >= free_t'(k - 1) : fits_class_plain[c][k];
      end
    end
  end

  // Next ready bits without a draw and for every possible draw
  always_comb begin
    for (int w = 0; w < NumVcs; w++) begin
      ready_idle[w] = fits_pool[held[w]] && fits_class[vc_class[w]][held[w]];
      ready_plain[w] = fits_pool_plain[held_plain[w]]
          && fits_class_plain[vc_class[w]][held_plain[w]];
    end
    for (int d = 0; d < NumVcs; d++) begin
      for (int l = 1; l <= 3; l++) begin
        for (int w = 0; w < NumVcs; w++) begin
          step_t pool_step;
          step_t class_step;
          if (w == d) begin
            pool_step  = step_t'(l) + held[d];
            class_step = pool_step;
          end else begin
            pool_step  = draw_step[d][l-1] + held[w];
            class_step = (vc_class[w] == vc_class[d]) ? pool_step : held[w];
          end
          ready_after[d][l-1][w] = fits_pool[pool_step] && fits_class[vc_class[w]][class_step];
        end
      end
    end
  end

  // The draw arrives late, so it only selects
  assign length_hot = {draw_length_i == 2'd3, draw_length_i == 2'd2, draw_length_i == 2'd1};
  assign drawing = live && draw_i != '0;

  always_comb begin
    ready_drawn = '0;
    for (int d = 0; d < NumVcs; d++) begin
      for (int l = 0; l < 3; l++) begin
        if (draw_i[d] && length_hot[l]) begin
          ready_drawn = ready_drawn | ready_after[d][l];
        end
      end
    end
  end

  always_comb begin
    if (!live) begin
      ready_d = '1;
    end else if (drawing) begin
      ready_d = ready_drawn;
    end else begin
      ready_d = ready_idle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '1;
    end else begin
      ready_q <= ready_d;
    end
  end

  always_comb begin
    unique case (state_i)
      LinkDown:  ready_o = '1;
      LinkFlush: ready_o = '0;
      default:   ready_o = ready_q;
    endcase
  end

  // Count updates
  always_comb begin
    pool_take = '0;
    for (int d = 0; d < NumVcs; d++) begin
      for (int l = 0; l < 3; l++) begin
        if (draw_i[d] && length_hot[l]) begin
          pool_take[vc_class[d]] = pool_take[vc_class[d]] | draw_step[d][l];
        end
      end
    end
  end

  assign change = live ? (drawing || credit_hit != '0) : (used_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      pool_q <= '0;
    end else if (change) begin
      if (!live) begin
        used_q <= '0;
        pool_q <= '0;
      end else begin
        for (int v = 0; v < NumVcs; v++) begin
          used_q[v] <= after_credit[v] + (draw_i[v] ? CountWidth'(draw_length_i) : '0);
        end
        for (int c = 0; c < 2; c++) begin
          pool_q[c] <= pool_left[c] + CountWidth'(pool_take[c]);
        end
      end
    end
  end

  // Buffer size and caps, loaded only when they change
  assign pool_size_d   = (depth_i > CountWidth'(Reserved)) ? depth_i - CountWidth'(Reserved) : '0;
  assign config_change = pool_size_d != pool_size_q || class_cap_i != cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_size_q <= '0;
      cap_q       <= '0;
    end else if (config_change) begin
      pool_size_q <= pool_size_d;
      cap_q       <= class_cap_i;
    end
  end

  assign used_o   = used_q;
  assign idle_o   = used_q == '0;

  // Clock enable. The draw is left out because it settles at the end of the cycle, too late
  // for a clock gate, so whoever draws must also open the gate in that cycle (the router does
  // so with the VC allocator's draw_valid_o). The ready bits without a credit keep the credit
  // input off the compare, since a credit opens the gate anyway.
  assign active_o = (live ? credit_hit != '0 : used_q != '0) || config_change
      || (live ? ready_plain : '1) != ready_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [CountWidth-1:0] depth_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (config_change || depth_i != depth_q) begin
      depth_q <= depth_i;
    end
  end

  // Pool use and ready bits recomputed from the counts
  logic [1:0][CountWidth-1:0] pool_check;
  logic [NumVcs-1:0] ready_check;
  always_comb begin
    pool_check = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (used_q[v] > CountWidth'(Reserve)) begin
        pool_check[vc_class[v]] = pool_check[vc_class[v]] + used_q[v] - CountWidth'(Reserve);
      end
    end
    for (int v = 0; v < NumVcs; v++) begin
      logic [CountWidth+1:0] total;
      logic [CountWidth+1:0] same;
      logic [CountWidth+1:0] step;
      step = (used_q[v] < CountWidth'(Reserve)) ? (CountWidth + 2)'(used_q[v])
          : (CountWidth + 2)'(Reserve);
      total = (CountWidth + 2)'(pool_check[0]) + (CountWidth + 2)'(pool_check[1]) + step;
      same = (CountWidth + 2)'(pool_check[vc_class[v]]) + step;
      ready_check[v] = total <= (CountWidth + 2)'(pool_size_q)
          && same <= (CountWidth + 2)'(cap_q[vc_class[v]]);
    end
  end

  a_draw_one_hot :
  assert property ($onehot0(draw_i));
  a_draw_length :
  assert property (draw_i != '0 |-> draw_length_i != 2'd0);
  a_draw_ready :
  assert property (live |-> (draw_i & ~ready_o) == '0);
  a_no_draw_in_flush :
  assert property (state_i == LinkFlush |-> draw_i == '0);
  a_ready_exact :
  assert property (live && $stable(pool_size_q) && $stable(cap_q) |-> ready_o == ready_check);
  a_pool_tracks :
  assert property (pool_q == pool_check);
  a_pool_bound :
  assert property (pool_q[0] + pool_q[1] <= pool_size_q);
  for (genvar c = 0; c < 2; c++) begin : g_check_class
    a_class_bound :
    assert property (pool_q[c] <= cap_q[c]);
  end
  for (genvar v = 0; v < NumVcs; v++) begin : g_check_vc
    a_count_bound :
    assert property (used_q[v] <= depth_q);
  end
  a_credit_owed :
  assert property (live && credit_i.valid |-> 32'(credit_i.vc) < NumVcs
      && used_q[credit_i.vc] != '0);
  a_zero_unless_up :
  assert property (!live |=> used_q == '0);
`endif

endmodule
