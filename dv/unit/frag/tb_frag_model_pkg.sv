package tb_frag_model_pkg;

  import flt_pkg::*;
  import flt_frag_pkg::*;

  typedef struct {
    int unsigned buffer;
    int unsigned start;
    int unsigned stop;       // byte after the last
    int unsigned l4_offset;
    int unsigned length;
  } piece_t;

  class datagram_c;
    frag_key_t   key;
    piece_t      pieces                                                   [$];
    bit          total_known;
    int unsigned total;
    bit          owner_known;
    owner_t      owner;
    longint      born;  // tick count when the first fragment was accepted
    frag_head_t  head;
    int unsigned serial;
  endclass

  typedef struct {
    frag_outcome_e outcome;
    datagram_c     datagram;         // the datagram the fragment went to, or null
    bit            free_buffer;
    bit            walk;             // the datagram's held buffers are released
    int unsigned   walk_buffers[$];
    bit            complete;
  } expect_t;

  int unsigned contexts = 64;
  int unsigned hole_limit = 8;
  datagram_c live[$];
  int unsigned serial_next;

  function automatic void reset_model();
    live.delete();
  endfunction

  function automatic datagram_c find(frag_key_t key);
    foreach (live[i]) if (live[i].key == key) return live[i];
    return null;
  endfunction

  function automatic void retire(datagram_c d);
    foreach (live[i]) begin
      if (live[i] == d) begin
        live.delete(i);
        return;
      end
    end
  endfunction

  // Pieces sorted by start
  function automatic void sorted(datagram_c d, output piece_t out[$]);
    out = d.pieces;
    out.sort(p) with (p.start);
  endfunction

  function automatic bit covered(datagram_c d, int unsigned start, int unsigned stop);
    piece_t      s     [$];
    int unsigned reach;
    sorted(d, s);
    reach = start;
    foreach (s[i]) begin
      if (s[i].start <= reach && s[i].stop > reach) reach = s[i].stop;
    end
    return reach >= stop;
  endfunction

  function automatic bit touches(datagram_c d, int unsigned start, int unsigned stop);
    foreach (d.pieces[i]) begin
      if (d.pieces[i].start < stop && d.pieces[i].stop > start) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned reach_end(datagram_c d);
    int unsigned x;
    x = 0;
    foreach (d.pieces[i]) if (d.pieces[i].stop > x) x = d.pieces[i].stop;
    return x;
  endfunction

  // Gaps in [0, total), or in [0, infinity) while the total is unknown
  function automatic int unsigned count_holes(datagram_c d);
    piece_t      s     [$];
    int unsigned at;
    int unsigned holes;
    sorted(d, s);
    at = 0;
    holes = 0;
    foreach (s[i]) begin
      if (s[i].start > at) holes++;
      if (s[i].stop > at) at = s[i].stop;
    end
    if (!d.total_known || at < d.total) holes++;
    return holes;
  endfunction

  function automatic void release_all(datagram_c d, inout expect_t x);
    x.walk = 1;
    foreach (d.pieces[i]) x.walk_buffers.push_back(d.pieces[i].buffer);
    retire(d);
  endfunction

  function automatic expect_t predict(frag_req_t r, longint tick);
    expect_t   x;
    datagram_c d;
    piece_t    p;
    int unsigned start, stop;
    bit more, malformed;
    start = int'(r.frag_offset) * 8;
    stop = start + int'(r.payload_len);
    more = r.more_frags;
    malformed = r.payload_len == 0 || stop > 65535 || (more && r.payload_len % 8 != 0);
    p = '{
        buffer: r.buffer,
        start: start,
        stop: stop,
        l4_offset: r.head.l4_offset,
        length: r.payload_len
    };
    d = find(r.key);
    x.datagram = d;
    x.free_buffer = 0;
    x.walk = 0;
    x.complete = 0;
    x.outcome = FRAG_ACCEPTED;

    if (malformed) begin
      x.outcome = FRAG_MALFORMED;
      x.free_buffer = 1;
      if (d != null) release_all(d, x);
      return x;
    end

    if (d == null) begin
      if (live.size() >= contexts) begin
        x.outcome = FRAG_NO_CONTEXT;
        x.free_buffer = 1;
        return x;
      end
      d = new();
      d.key = r.key;
      d.born = tick;
      d.serial = serial_next++;
      live.push_back(d);
      x.datagram = d;
    end else begin
      if (!more && d.total_known && stop != d.total || !more && !d.total_known && start < reach_end(
              d
          ) || more && d.total_known && stop > d.total) begin
        x.outcome = FRAG_DROPPED;
        x.free_buffer = 1;
        release_all(d, x);
        return x;
      end
      if (covered(d, start, stop)) begin
        x.outcome = FRAG_DUPLICATE;
        x.free_buffer = 1;
        return x;
      end
      if (touches(d, start, stop)) begin
        x.outcome = FRAG_DROPPED;
        x.free_buffer = 1;
        release_all(d, x);
        return x;
      end
    end

    d.pieces.push_back(p);
    if (!more) begin
      d.total_known = 1;
      d.total = stop;
    end
    if (start == 0) d.head = r.head;
    if (count_holes(d) > hole_limit) begin
      void'(d.pieces.pop_back());
      x.outcome = FRAG_DROPPED;
      x.free_buffer = 1;
      release_all(d, x);
      return x;
    end
    if (d.total_known && count_holes(d) == 0) begin
      x.outcome  = FRAG_COMPLETE;
      x.complete = 1;
      retire(d);
    end
    return x;
  endfunction

  // Folded one's-complement sum of a byte array, high byte first
  function automatic logic [15:0] full_sum(byte unsigned data[], int unsigned length);
    longint unsigned acc;
    acc = 0;
    for (int unsigned i = 0; i < length; i += 2) begin
      acc += {data[i], (i + 1 < length) ? data[i+1] : 8'h00};
    end
    while (acc >> 16 != 0) acc = (acc & 64'hFFFF) + (acc >> 16);
    return 16'(acc);
  endfunction

endpackage
