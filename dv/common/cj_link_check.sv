// Cut-through link rule checker for one direction of a link
//
// Connect it at the sender's pins or at the receiver's: the receiver's side is never stricter, because
// flits reach it later and credits leave it earlier. depth_i and class_cap_i describe the receiving
// buffer. A head is checked against the counts before a credit on the same edge, which the sender
// could not have seen yet.
module cj_link_check
  import cj_pkg::*;
#(
    parameter int unsigned NumVcs = 6,
    parameter string Name = "link"
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         link_up_i,
    input  flit_t                                        flit_i,
    input  credit_t                                      credit_i,
    input  logic        [CountWidth-1:0]                 depth_i,
    input  logic        [           1:0][CountWidth-1:0] class_cap_i,
    output int unsigned                                  packets_o,
    output int unsigned                                  filled_o
);

  int used[NumVcs];
  bit open;
  int open_vc;
  int open_length;
  int open_count;
  bit open_filler;

  function automatic void clear();
    for (int v = 0; v < NumVcs; v++) used[v] = 0;
    open = 0;
    open_vc = 0;
    open_length = 0;
    open_count = 0;
    open_filler = 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    int vc;
    int total;
    int caps[2];
    head_t head;

    if (!rst_ni) begin
      clear();
      packets_o <= 0;
      filled_o  <= 0;
    end else if (link_up_i !== 1'b1) begin
      clear();
    end else begin

      // Credit owed
      if (credit_i.valid === 1'b1) begin
        assert (int'(credit_i.vc) < NumVcs)
        else $error("%s: credit on VC %0d", Name, credit_i.vc);
        if (int'(credit_i.vc) < NumVcs)
          assert (used[credit_i.vc] > 0)
          else $error("%s: credit on VC %0d, which owes none", Name, credit_i.vc);
      end

      if (flit_i.valid === 1'b1) begin
        vc = int'(flit_i.vc);
        assert (vc < NumVcs)
        else $error("%s: flit on VC %0d", Name, vc);

        // Head: draws its whole packet
        if (flit_i.head && vc < NumVcs) begin
          head = head_t'(flit_i.data);
          caps = '{int'(class_cap_i[0]), int'(class_cap_i[1])};
          assert (!open)
          else
            $error(
                "%s: head on VC %0d inside a packet on VC %0d after %0d of %0d flits",
                Name,
                vc,
                open_vc,
                open_count,
                open_length
            );
          assert (head.length != 0)
          else $error("%s: head on VC %0d with length 0", Name, vc);
          assert (!flit_i.poison)
          else $error("%s: poisoned head on VC %0d", Name, vc);
          assert (cj_link_pkg::packet_allows(used, NumVcs, int'(depth_i), caps, vc, int'(head.length)))
          else
            $error(
                "%s: %0d-flit head on VC %0d breaks the credit rule, used %p, B %0d, caps %0d %0d",
                Name,
                head.length,
                vc,
                used,
                depth_i,
                class_cap_i[0],
                class_cap_i[1]
            );
          used[vc] += int'(head.length);
          open = 1;
          open_vc = vc;
          open_length = int'(head.length);
          open_count = 1;
          open_filler = 0;

          // Body: same packet and VC, fillers only at the end
        end else if (vc < NumVcs) begin
          assert (open)
          else $error("%s: body flit on VC %0d outside a packet", Name, vc);
          if (open) begin
            assert (vc == open_vc)
            else $error("%s: flit on VC %0d inside a packet on VC %0d", Name, vc, open_vc);
            open_count++;
            if (flit_i.poison) begin
              assert (flit_i.data == '0)
              else $error("%s: filler flit on VC %0d with data", Name, vc);
              open_filler = 1;
            end else begin
              assert (!open_filler)
              else $error("%s: flit on VC %0d after a filler flit", Name, vc);
            end
          end
        end

        // Tail exactly at the head's length
        if (open) begin
          assert (flit_i.tail == (open_count == open_length))
          else
            $error(
                "%s: tail %0b at flit %0d of a %0d-flit packet on VC %0d",
                Name,
                flit_i.tail,
                open_count,
                open_length,
                open_vc
            );
          if (flit_i.tail || open_count >= open_length) begin
            packets_o <= packets_o + 1;
            if (open_filler) filled_o <= filled_o + 1;
            open = 0;
          end
        end
      end

      // Credit returned
      if (credit_i.valid === 1'b1 && int'(credit_i.vc) < NumVcs && used[credit_i.vc] > 0) used[credit_i.vc]--;

      total = 0;
      for (int v = 0; v < NumVcs; v++) total += used[v];
      assert (total <= int'(depth_i))
      else $error("%s: %0d flits owed against a %0d-flit buffer", Name, total, depth_i);
    end
  end

endmodule
