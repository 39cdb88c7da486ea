// Endpoint reference model of bursts, line requests and expected memory
package ep_ref_pkg;
  import cj_pkg::*;

  localparam int NumEndpoints = 3;
  localparam logic [GroupWidth-1:0] OwnGroup = 8'd2;
  localparam logic [RouterWidth-1:0] OwnRouter = 4'd1;
  localparam int GroupCount = 4;
  localparam int RouterCount = 4;
  localparam int InjectDepth = 64;
  localparam int EjectDepth = 50;
  localparam int EjectCap = 16;
  localparam int TrackEntries = 512;
  localparam int TargetEntries = 64;
  localparam int NumVcs = 6;

  // Offset bits that steer the models, from region down to the window of one ID
  localparam int RegionLsb = 28;
  localparam int ActionLsb = 26;
  localparam int EpochLsb = 22;
  localparam int MasterLsb = 19;
  localparam int SlotLsb = 14;
  localparam int SharedSlot = 31;

  typedef enum int {
    ActNormal = 0,
    ActDrop   = 1,
    ActLate   = 2,
    ActStale  = 3
  } action_e;

  // Error reporting, so that one run lists several failures before it stops
  int error_count = 0;
  int check_count = 0;
  int print_limit = 40;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= print_limit) $display("ERROR [%0t] %s", $time, message);
  endfunction

  function automatic void pass_check();
    check_count++;
  endfunction

  function automatic int term_of(int endpoint);
    case (endpoint)
      0: return 1;
      1: return 4;
      default: return 6;
    endcase
  endfunction

  function automatic int endpoint_of_term(int term);
    for (int e = 0; e < NumEndpoints; e++) if (term_of(e) == term) return e;
    return -1;
  endfunction

  function automatic node_id_t node_of(int endpoint);
    node_id_t node;
    node.group  = OwnGroup;
    node.router = OwnRouter;
    node.term   = TermWidth'(term_of(endpoint));
    return node;
  endfunction

  // Memory answers by offset region: E is SLVERR, D is DECERR, C is SLVERR on the upper half only
  function automatic resp_e region_resp(logic [31:0] offset, int half);
    case (offset[31:28])
      4'hE: return RespSlverr;
      4'hD: return RespDecerr;
      4'hC: return (half == 1) ? RespSlverr : RespOkay;
      default: return RespOkay;
    endcase
  endfunction

  function automatic int resp_rank(resp_e resp);
    case (resp)
      RespSlverr: return 1;
      RespDecerr: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic resp_e worse(resp_e a, resp_e b);
    return (resp_rank(b) > resp_rank(a)) ? b : a;
  endfunction

  function automatic action_e region_action(logic [31:0] offset);
    return action_e'(int'(offset[27:26]));
  endfunction

  // Content of a byte never written, shared by the memory models and the reference
  function automatic logic [7:0] init_byte(int target, logic [31:0] offset);
    logic [31:0] x;
    x = offset * 32'h9E3779B1 ^ (32'(target + 1) * 32'h85EBCA6B);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    return x[7:0];
  endfunction

  // Decode of the node field
  function automatic bit decode_error(logic [AxiAddrWidth-1:0] addr);
    node_id_t node;
    node = node_id_t'(addr[47:32]);
    if (int'(node.group) >= GroupCount || int'(node.router) >= RouterCount) return 1;
    if (node.term >= 8 && node.term <= 14) return 1;
    if (node.term == LoopTerm && (node.group != OwnGroup || node.router != OwnRouter)) return 1;
    return 0;
  endfunction

  typedef class ep_burst;

  class ep_line;
    ep_burst burst;
    int index;
    logic [LineAddrWidth-1:0] line;
    logic [MaskWidth-1:0] mask;
    logic [7:0] data[64];
    logic [MaskWidth-1:0] raced;
    bit registered;

    // What the network saw
    bit sent;
    longint sent_time;
    tag_t tag;
    bit response_seen;
    bit dropped;
    bit delivered;
    longint delivered_time;
    resp_e net_resp;
    int observed_resp;
    int sent_age;
    int arrival_age;
    longint arrival_head_time;
    longint arrived_time;

    // What the memory port saw
    bit executed;
    longint executed_time;
    longint answered_time;

    // Values a read of each byte may return
    logic [7:0] allowed[64][$];

    function new(ep_burst burst, int index, logic [LineAddrWidth-1:0] line);
      this.burst = burst;
      this.index = index;
      this.line = line;
      mask = '0;
      raced = '0;
      observed_resp = -1;
      arrived_time = -1;
      executed_time = -1;
      for (int b = 0; b < 64; b++) data[b] = '0;
    endfunction

    function logic [31:0] offset();
      return {line[25:0], 6'd0};
    endfunction

    // Code the memory gives this line: both halves for reads, the written halves for writes
    function resp_e memory_resp(bit write);
      resp_e result;
      result = RespOkay;
      if (!write || mask[31:0] != 0 || mask == 0) result = worse(result, region_resp(offset(), 0));
      if (!write || mask[63:32] != 0) result = worse(result, region_resp(offset(), 1));
      return result;
    endfunction
  endclass

  class ep_burst;
    int master;
    bit write;
    axi_ax_t ax;
    int target;
    bit decerr;
    int epoch;
    bit shared;
    logic [AxiDataWidth-1:0] wdata[$];
    logic [AxiStrbWidth-1:0] wstrb[$];
    longint beat_addr[$];
    int beat_line[$];
    ep_line lines[$];
    bit issued;
    longint issue_time;
    longint data_time;
    longint done_time;
    int write_order;
    bit done;
    int beats_done;
    int w_beats_done;

    function int beats();
      return int'(ax.len) + 1;
    endfunction

    // Beat addresses and line requests
    function void split();
      longint start, aligned, wrap_bytes, wrap_low, address;
      int nbytes;
      nbytes = 1 << ax.size;
      start = longint'(ax.addr);
      aligned = start & ~longint'(nbytes - 1);
      wrap_bytes = longint'(nbytes) * beats();
      wrap_low = start & ~(wrap_bytes - 1);
      beat_addr.delete();
      beat_line.delete();
      lines.delete();
      for (int i = 0; i < beats(); i++) begin
        logic [LineAddrWidth-1:0] line;
        case (ax.burst)
          BurstFixed: address = start;
          BurstWrap: address = wrap_low + ((start - wrap_low + longint'(i) * nbytes) % wrap_bytes);
          default: address = (i == 0) ? start : aligned + longint'(i) * nbytes;
        endcase
        line = LineAddrWidth'(address >> 6);
        if (ax.burst == BurstFixed || lines.size() == 0 || lines[$].line != line) begin
          ep_line request;
          request = new(this, lines.size(), line);
          lines.push_back(request);
        end
        beat_addr.push_back(address);
        beat_line.push_back(lines.size() - 1);
      end

    endfunction

    // Byte masks and data of write lines
    function void fill_masks();
      int nbytes;
      nbytes = 1 << ax.size;
      for (int i = 0; i < beats(); i++) begin
        ep_line request;
        request = lines[beat_line[i]];
        for (longint a = beat_addr[i]; a <= (beat_addr[i] | longint'(nbytes - 1)); a++) begin
          int lane, byte_index;
          lane = int'(a % 32);
          byte_index = int'(a % 64);
          if (wstrb[i][lane]) begin
            request.mask[byte_index] = 1'b1;
            request.data[byte_index] = wdata[i][8*lane+:8];
          end
        end
      end
    endfunction

    function bit is_active_lane(int beat, int lane);
      longint low, high;
      int nbytes;
      nbytes = 1 << ax.size;
      low = beat_addr[beat];
      high = beat_addr[beat] | longint'(nbytes - 1);
      return (int'(low % 32) <= lane) && (lane <= int'(high % 32));
    endfunction
  endclass

  class ep_line_state;
    logic [7:0] values[64][$];
    ep_line pending[$];
  endclass

  // Expected memory contents as sets of possible values per byte
  class ep_memory_ref;
    ep_line_state lines[NumEndpoints][longint];
    ep_burst reads[$];
    int timeout;

    function ep_line_state state(int target, logic [LineAddrWidth-1:0] line);
      longint key;
      key = longint'(line[25:0]);
      if (!lines[target].exists(key)) begin
        ep_line_state fresh;
        fresh = new();
        for (int b = 0; b < 64; b++) fresh.values[b].push_back(init_byte(target, {line[25:0], 6'(b)}));
        lines[target][key] = fresh;
      end
      return lines[target][key];
    endfunction

    static function void add_value(ref logic [7:0] set[$], input logic [7:0] value);
      foreach (set[i]) if (set[i] == value) return;
      set.push_back(value);
    endfunction

    // Snapshot of what each byte may return, taken when the read is accepted
    function void on_read_issue(ep_burst burst);
      if (burst.decerr) return;
      foreach (burst.lines[l]) begin
        ep_line_state s;
        ep_line request;
        request = burst.lines[l];
        s = state(burst.target, request.line);
        for (int b = 0; b < 64; b++) begin
          request.allowed[b] = s.values[b];
          foreach (s.pending[p]) if (s.pending[p].mask[b]) add_value(request.allowed[b], s.pending[p].data[b]);
        end
      end
      reads.push_back(burst);
    endfunction

    function void on_read_done(ep_burst burst);
      foreach (reads[i])
      if (reads[i] == burst) begin
        reads.delete(i);
        break;
      end
    endfunction

    // Write line that may land from now on
    function void on_write_line(ep_burst burst, ep_line request);
      ep_line_state s;
      if (burst.decerr || request.registered) return;
      request.registered = 1;
      s = state(burst.target, request.line);
      foreach (s.pending[p]) begin
        ep_line other;
        other = s.pending[p];
        if (other.burst.master != burst.master || other.burst.ax.id != burst.ax.id) begin
          logic [MaskWidth-1:0] overlap;
          overlap = other.mask & request.mask;
          other.raced |= overlap;
          request.raced |= overlap;
        end
      end
      s.pending.push_back(request);
      foreach (reads[r]) begin
        if (reads[r].target != burst.target) continue;
        foreach (reads[r].lines[l]) begin
          if (reads[r].lines[l].line != request.line) continue;
          for (int b = 0; b < 64; b++) if (request.mask[b]) add_value(reads[r].lines[l].allowed[b], request.data[b]);
        end
      end
    endfunction

    // Settle each byte of a completed write, exactly only when no other ID raced it
    function void on_write_done(ep_burst burst, bit landed);
      if (burst.decerr) return;
      foreach (burst.lines[l]) begin
        ep_line request;
        ep_line_state s;
        request = burst.lines[l];
        if (!request.registered) continue;
        s = state(burst.target, request.line);
        foreach (s.pending[p])
        if (s.pending[p] == request) begin
          s.pending.delete(p);
          break;
        end
        for (int b = 0; b < 64; b++) begin
          if (!request.mask[b]) continue;
          if (landed && !request.raced[b]) begin
            s.values[b].delete();
            s.values[b].push_back(request.data[b]);
          end else begin
            add_value(s.values[b], request.data[b]);
          end
        end
      end
    endfunction

    // Writes in flight across a reset may or may not have landed
    function void on_reset(ep_burst outstanding[$]);
      foreach (outstanding[i]) if (outstanding[i].write) on_write_done(outstanding[i], 0);
      reads.delete();
    endfunction
  endclass

endpackage
