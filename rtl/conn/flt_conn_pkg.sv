// Types private to the connection pipeline.
package flt_conn_pkg;

  // Event as it travels down the pipeline
  typedef struct packed {
    flt_pkg::event_kind_e kind;
    flt_pkg::conn_ref_t conn;
    flt_pkg::seq_t seq;
    flt_pkg::seq_t ack;
    logic [31:0] word4;
    logic ts_valid;
    logic [31:0] ts_val;
    flt_pkg::frame_len_t payload_len;
    logic [7:0] payload_offset;
    logic verdict_ok;
    logic ip_csum_ok;
    logic l4_csum_ok;
    logic len_ok;
    flt_pkg::frame_len_t frame_len;
    flt_pkg::port_t port;
    flt_pkg::alloc_result_t buffer;
    logic [31:0] tick;
    logic [31:0] ts_ecr;
    logic [2:0] sack_count;
    flt_pkg::sack_block_t [flt_rtx_pkg::SackBlocks-1:0] sack;
    logic retx;  // grant request for a retransmission
    logic [16:0] budget;  // grant request
    flt_rtx_pkg::timer_mask_t expired;  // timer firing
    logic tx_error;  // send-ring read error, stop sequence in seq
    logic sent;  // segment handed to egress, its end in seq and its start in ack
    logic datagram;  // reassembled datagram, its payload in a buffer chain
  } conn_event_t;

  // Comparisons made in the check stage against the merged state
  typedef struct packed {
    flt_pkg::seq_t       end_seq;
    logic                seq_match;
    logic                ack_zero;
    logic                ack_ahead;
    logic                ack_within;
    logic                ack_within_recover;  // ack at or below recover
    logic                ack_within_max;      // ack at or below snd_max
    logic                ack_floor_ok;        // ack at or above snd_una less MAX.SND.WND
    logic                paws_ok;
    logic                seq_acked;
    logic [31:0]         room_new;
    logic [31:0]         room_now;
    logic                wnd_zero;            // room_now zero or negative
    logic                seq_below_limit;     // segment starts below rcv_limit
    logic                wl1_ok;              // segment not older than SND.WL1
    logic                wnd_larger;          // window field above max_wnd
    logic                full_plain;          // untrimmed payload full-sized
    logic                full_left;           // payload less the left trim full-sized
    logic                full_right;          // payload less the right trim full-sized
    logic [31:0]         ts_val;
    flt_pkg::seq_t       new_limit;
    logic                seq_ahead;           // segment starts above rcv_nxt
    logic                end_old;             // segment ends at or below rcv_nxt
    logic                seq_behind;          // segment starts below rcv_nxt
    flt_pkg::frame_len_t trim;                // bytes below rcv_nxt
    flt_pkg::frame_len_t len_left;            // payload from rcv_nxt to the end
    flt_pkg::frame_len_t len_right;           // payload from seq to rcv_limit
    logic [31:0]         credit_growth;       // new limit less the old one
    logic [31:0]         credit_room;         // new limit less rcv_nxt
    logic [31:0]         credit_step;         // least growth worth an ACK
  } conn_checks_t;

  // ARITHMETIC
  // The flow maps a plain add or compare to a ripple carry chain, about 1.4 ns for 32 bits at the
  // slow corner. Adds in the check stage and compares behind an input port take their carries
  // from a prefix tree instead.
  function automatic logic [31:0] add_prefix(logic [31:0] a, logic [31:0] b, logic carry_in);
    logic [31:0] generated;
    logic [31:0] propagated;
    logic [31:0] carry;
    generated    = a & b;
    propagated   = a ^ b;
    generated[0] = generated[0] | propagated[0] & carry_in;
    for (int unsigned span = 1; span < 32; span *= 2) begin
      for (int unsigned i = 31; i >= span; i--) begin
        generated[i]  = generated[i] | propagated[i] & generated[i-span];
        propagated[i] = propagated[i] & propagated[i-span];
      end
    end
    carry = {generated[30:0], carry_in};
    return a ^ b ^ carry;
  endfunction

  // a + b + c + low_in + carry_in, one carry-save row ahead of the prefix adder
  function automatic logic [31:0] add_three(logic [31:0] a, logic [31:0] b, logic [31:0] c,
                                            logic low_in, logic carry_in);
    logic [31:0] sum;
    logic [30:0] kept;
    sum  = a ^ b ^ c;
    kept = a[30:0] & b[30:0] | a[30:0] & c[30:0] | b[30:0] & c[30:0];
    return add_prefix(sum, {kept, low_in}, carry_in);
  endfunction

  // a + b + c + d + low_in + carry_in, two carry-save rows ahead of the prefix adder
  function automatic logic [31:0] add_four(logic [31:0] a, logic [31:0] b, logic [31:0] c,
                                           logic [31:0] d, logic low_in, logic carry_in);
    logic [31:0] sum;
    logic [30:0] kept;
    sum  = a ^ b ^ c;
    kept = a[30:0] & b[30:0] | a[30:0] & c[30:0] | b[30:0] & c[30:0];
    return add_three(sum, {kept, low_in}, d, 1'b0, carry_in);
  endfunction

  // Unsigned a < b, from 4-bit compares joined by a tree
  function automatic logic below(logic [31:0] a, logic [31:0] b);
    logic [7:0] less;
    logic [7:0] same;
    for (int unsigned g = 0; g < 8; g++) begin
      less[g] = a[4*g+:4] < b[4*g+:4];
      same[g] = a[4*g+:4] == b[4*g+:4];
    end
    for (int unsigned span = 1; span < 8; span *= 2) begin
      for (int unsigned g = 2 * span - 1; g < 8; g += 2 * span) begin
        less[g] = less[g] || same[g] && less[g-span];
        same[g] = same[g] && same[g-span];
      end
    end
    return less[7];
  endfunction

endpackage
