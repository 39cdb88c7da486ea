// Bellow memory driven against a last-write-wins memory model
module bellow_env #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 64
) (
    input logic clk_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Half = Depth / 2;

  localparam int TrafficRandom = 0;
  localparam int TrafficSameBank = 1;
  localparam int TrafficInPhase = 2;
  localparam int TrafficStream = 3;

  logic                 rst_n;
  logic                 wr_valid;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Width-1:0] wr_data;
  logic                 rd_valid;
  logic [AddrWidth-1:0] rd_addr;
  logic [    Width-1:0] rd_data;
  logic                 next_wr_valid;
  logic                 next_wr_bank;
  logic                 avoid_valid;
  logic                 avoid_bank;
  logic                 conflict;

  cj_bellow_mem #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_valid_i     (wr_valid),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .rd_valid_i     (rd_valid),
      .rd_addr_i      (rd_addr),
      .rd_data_o      (rd_data),
      .next_wr_valid_i(next_wr_valid),
      .next_wr_bank_i (next_wr_bank),
      .avoid_valid_o  (avoid_valid),
      .avoid_bank_o   (avoid_bank),
      .conflict_o     (conflict)
  );

  // Model and bookkeeping
  logic        [Width-1:0] model        [Depth];
  bit                      written      [Depth];
  int unsigned             errors;
  int unsigned             checks;
  int unsigned             conflicts;
  int unsigned             avoids;

  // Planned accesses for the next cycle
  bit                      plan_wr;
  int unsigned             plan_wr_addr;
  bit                      plan_rd;
  int unsigned             plan_rd_addr;
  bit                      expect_valid;
  logic        [Width-1:0] expect_data;
  int unsigned             expect_addr;

  // Stream bookkeeping: slot queues per VC, free slots per bank, write cycle per slot
  int unsigned             free_slots   [    2] [$];
  int unsigned             vc_queue     [    2] [$];
  int unsigned             written_at   [Depth];
  bit                      next_bank    [    2];
  int unsigned             cycle;
  int unsigned             write_history[    $];

  // Stream data per VC in write order, and the read under check
  logic        [Width-1:0] vc_written   [    2] [$];
  int unsigned             plan_wr_vc;
  bit                      plan_rd_stream;
  bit                      order_valid;
  logic        [Width-1:0] order_expect;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("bellow Depth=%0d: %s", Depth, what);
    end
  endtask

  function automatic void stream_reset();
    for (int b = 0; b < 2; b++) begin
      free_slots[b].delete();
      vc_queue[b].delete();
      vc_written[b].delete();
      next_bank[b] = 0;
      for (int i = 0; i < Half; i++) free_slots[b].push_back(unsigned'(i * 2 + b));
    end
  endfunction

  // Slot for the next flit of a VC: alternate banks, the other one when full
  function automatic int stream_alloc(int unsigned vc);
    int unsigned bank;
    bank = next_bank[vc];
    if (free_slots[bank].size() == 0) bank = 1 - bank;
    if (free_slots[bank].size() == 0) return -1;
    next_bank[vc] = !bank;
    return int'(free_slots[bank].pop_front());
  endfunction

  task automatic do_reset(input int unsigned cycles);
    rst_n = 1'b0;
    wr_valid = 1'b0;
    rd_valid = 1'b0;
    next_wr_valid = 1'b0;
    next_wr_bank = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    plan_wr = 0;
    plan_rd = 0;
    plan_rd_stream = 0;
    expect_valid = 0;
    order_valid = 0;
    write_history.delete();
    // Slot contents survive a reset but a write still in the bellow does not
    for (int i = 0; i < Depth; i++) written[i] = 0;
    stream_reset();
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  // One phase of traffic. Reads obey avoid, writes never wait.
  task automatic run(input int traffic, input int unsigned cycles, input int unsigned hold,
                     input int unsigned read_delay, output real rate);
    int unsigned reads;
    int unsigned stream_cycles;
    int unsigned start;
    start = 0;
    reads = 0;
    stream_cycles = 0;
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk_i);
      cycle++;

      // Check last cycle's read
      if (expect_valid) begin
        check(rd_data === expect_data, $sformatf(
              "read of slot %0d returned %h, expected %h", expect_addr, rd_data, expect_data));
      end

      // Apply the planned accesses
      wr_valid = plan_wr;
      wr_addr = AddrWidth'(plan_wr_addr);
      wr_data = random_word();
      rd_valid = plan_rd;
      rd_addr = AddrWidth'(plan_rd_addr);
      expect_valid = plan_rd;
      expect_addr = plan_rd_addr;
      if (plan_rd) begin
        check(written[plan_rd_addr], "read of a slot never written");
        expect_data = model[plan_rd_addr];
      end
      order_valid = plan_rd && plan_rd_stream;
      if (order_valid) order_expect = vc_written[1].pop_front();
      if (plan_wr && traffic == TrafficStream) vc_written[plan_wr_vc].push_back(wr_data);
      if (plan_wr) begin
        model[plan_wr_addr] = wr_data;
        written[plan_wr_addr] = 1;
        written_at[plan_wr_addr] = cycle;
      end
      write_history.push_back(plan_wr ? plan_wr_addr : Depth);
      if (write_history.size() > 2) void'(write_history.pop_front());

      // Plan the next write and announce it
      plan_wr = 0;
      case (traffic)
        TrafficRandom: begin
          plan_wr = $urandom_range(99) < 70;
          plan_wr_addr = $urandom_range(Depth - 1);
        end
        TrafficSameBank: begin
          plan_wr = $urandom_range(99) < 90;
          plan_wr_addr = $urandom_range(Half - 1) * 2;
        end
        TrafficInPhase: begin
          plan_wr = 1;
          plan_wr_addr = $urandom_range(Half - 1) * 2 + (cycle + 1) % 2;
        end
        TrafficStream: begin
          int slot;
          // VC 0 fills up to `hold` flits and is never read, VC 1 streams
          if (vc_queue[0].size() < hold) begin
            slot = stream_alloc(0);
            if (slot >= 0) vc_queue[0].push_back(unsigned'(slot));
            plan_wr_vc = 0;
          end else begin
            slot = stream_alloc(1);
            if (slot >= 0) vc_queue[1].push_back(unsigned'(slot));
            plan_wr_vc = 1;
          end
          plan_wr = slot >= 0;
          plan_wr_addr = unsigned'(slot);
          if (plan_wr) written_at[plan_wr_addr] = cycle + 1;
        end
        default: ;
      endcase
      next_wr_valid = plan_wr;
      next_wr_bank  = plan_wr_addr[0];

      // Plan the next read under this cycle's avoid
      #1;
      if (avoid_valid) avoids++;
      if (conflict) conflicts++;
      plan_rd = 0;
      plan_rd_stream = 0;
      case (traffic)
        TrafficRandom: begin
          if ($urandom_range(99) < 70) begin
            plan_rd_addr = $urandom_range(Depth - 1);
            plan_rd = written[plan_rd_addr];
            if (avoid_valid && plan_rd_addr[0] == avoid_bank) plan_rd = 0;
          end
        end
        TrafficSameBank: begin
          plan_rd_addr = $urandom_range(Half - 1) * 2;
          plan_rd = written[plan_rd_addr] && !(avoid_valid && !avoid_bank);
        end
        TrafficInPhase: begin
          // Read the slot written two cycles earlier, which has the same bank
          plan_rd_addr = write_history[0];
          plan_rd = plan_rd_addr < Depth && written[plan_rd_addr];
          if (avoid_valid && plan_rd_addr[0] == avoid_bank) plan_rd = 0;
          if (n > 4) begin
            stream_cycles++;
            if (plan_rd) reads++;
          end
        end
        TrafficStream: begin
          if (vc_queue[0].size() >= hold) begin
            if (start == 0) start = n;
            stream_cycles++;
          end
          if (vc_queue[1].size() > 0) begin
            int unsigned slot;
            slot = vc_queue[1][0];
            // The port reads a flit at the earliest read_delay cycles after its write
            if (cycle + 1 >= written_at[slot] + read_delay
                && !(avoid_valid && slot[0] == avoid_bank)) begin
              plan_rd = 1;
              plan_rd_stream = 1;
              plan_rd_addr = slot;
              void'(vc_queue[1].pop_front());
              free_slots[slot%2].push_back(slot);
              reads++;
            end
          end
        end
        default: ;
      endcase
    end
    rate = (stream_cycles == 0) ? 0.0 : real'(reads) / real'(stream_cycles);
    // Let the last planned accesses finish without new ones
    plan_wr = 0;
    plan_rd_stream = 0;
    next_wr_valid = 0;
  endtask

  // The streaming VC reads its flits in the order it wrote them
  a_vc_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) order_valid |=> rd_data == $past(order_expect));

  initial begin
    errors = 0;
    checks = 0;
    conflicts = 0;
    avoids = 0;
    cycle = 0;
    rst_n = 1'b0;
  end

endmodule
