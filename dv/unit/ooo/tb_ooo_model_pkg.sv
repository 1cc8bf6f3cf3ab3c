package tb_ooo_model_pkg;

  import flt_pkg::*;
  import flt_ooo_pkg::*;

  // Held bytes of one buffer, in stream order within its island
  typedef struct {
    int unsigned buffer;
    seq_t        start;
    seq_t        end_seq;
    int unsigned offset;
  } piece_t;

  class island_c;
    seq_t   start;
    seq_t   end_seq;
    piece_t pieces  [$];
  endclass

  class conn_c;
    seq_t    rcv_nxt;
    gen_t    gen;  // generation the held buffers carry
    island_c islands[$];  // stream order
    island_c recent[$];  // most recently changed first
  endclass

  // A walk the model expects, with the buffers it must free in order
  typedef struct {
    owner_t      owner;
    int unsigned buffers[$];
  } walk_t;

  // MODEL STATE
  int unsigned limit = 4;
  conn_c conns[int];
  walk_t walks[$];

  function automatic void reset_model();
    conns.delete();
    walks.delete();
  endfunction

  function automatic conn_c conn_of(int id);
    if (!conns.exists(id)) begin
      conns[id] = new();
      conns[id].rcv_nxt = '0;
      conns[id].gen = '0;
    end
    return conns[id];
  endfunction

  // Distance from rcv_nxt, modulo 2^32
  function automatic longint offset_of(conn_c c, seq_t s);
    seq_t d;
    d = s - c.rcv_nxt;
    return longint'(d);
  endfunction

  function automatic void forget(conn_c c, island_c isl);
    foreach (c.recent[i]) begin
      if (c.recent[i] == isl) begin
        c.recent.delete(i);
        break;
      end
    end
  endfunction

  function automatic void touch_recent(conn_c c, island_c isl);
    forget(c, isl);
    c.recent.push_front(isl);
  endfunction

  // Releases whole islands as one walk, in stream order
  function automatic void release_islands(conn_c c, int id, island_c gone[$]);
    walk_t w;
    if (gone.size() == 0) return;
    w.owner = '{kind: OWN_CONN, id: conn_id_t'(id), gen: c.gen};
    foreach (gone[i]) begin
      foreach (gone[i].pieces[p]) w.buffers.push_back(gone[i].pieces[p].buffer);
      forget(c, gone[i]);
    end
    walks.push_back(w);
  endfunction

  function automatic void fill_sack(conn_c c, ref ooo_result_t r);
    r.islands = island_count_t'(c.islands.size());
    r.sack_count = c.recent.size() > 3 ? 2'd3 : 2'(c.recent.size());
    for (int b = 0; b < 3 && b < c.recent.size(); b++) begin
      r.sack[b] = '{left: c.recent[b].start, right: c.recent[b].end_seq};
    end
  endfunction

  // EVENTS
  // Returns the expected result, with fence left zero.
  function automatic ooo_result_t insert(int id, conn_ref_t conn, seq_t seq, int unsigned length,
                                         int unsigned offset, int unsigned buffer);
    conn_c       c;
    ooo_result_t r;
    longint a, b;
    int first, last, below;
    island_c left, right, merged, gone[$];
    piece_t piece;
    seq_t new_start, new_end;

    c = conn_of(id);
    r = '0;
    r.conn = conn;
    r.offset = frame_len_t'(offset);
    r.length = frame_len_t'(length);
    a = offset_of(c, seq);
    b = a + length;

    // every byte held already
    foreach (c.islands[i]) begin
      if (offset_of(c, c.islands[i].start) <= a && b <= offset_of(c, c.islands[i].end_seq)) begin
        r.outcome = OOO_DUPLICATE;
        touch_recent(c, c.islands[i]);
        c.gen = conn.gen;
        fill_sack(c, r);
        return r;
      end
    end

    first = -1;
    last  = -1;
    below = 0;
    foreach (c.islands[i]) begin
      if (a <= offset_of(c, c.islands[i].end_seq) && b >= offset_of(c, c.islands[i].start)) begin
        if (first < 0) first = i;
        last = i;
      end
      if (offset_of(c, c.islands[i].end_seq) < a) below++;
    end

    if (first < 0) begin
      if (c.islands.size() == limit) begin
        if (below == c.islands.size()) begin
          r.outcome  = OOO_REFUSED;
          r.ooo_drop = 1;
          fill_sack(c, r);
          return r;
        end
        gone.push_back(c.islands[$]);
        release_islands(c, id, gone);
        void'(c.islands.pop_back());
        r.far_dropped = 1;
        r.ooo_drop = 1;
      end
      c.gen = conn.gen;
      merged = new();
      merged.start = seq;
      merged.end_seq = seq + length;
      piece = '{buffer: buffer, start: seq, end_seq: seq + length, offset: offset};
      merged.pieces.push_back(piece);
      c.islands.insert(below, merged);
      c.recent.push_front(merged);
      r.outcome = OOO_NEW;
      r.keep = 1;
      fill_sack(c, r);
      return r;
    end

    // join, trimming what the neighbours hold
    left  = null;
    right = null;
    if (offset_of(c, c.islands[first].start) < a) left = c.islands[first];
    if (offset_of(c, c.islands[last].end_seq) > b) right = c.islands[last];
    new_start = seq;
    new_end   = seq + length;
    if (left != null) begin
      r.trim_start = offset_of(c, left.end_seq) > a;
      new_start = left.end_seq;
    end
    if (right != null) begin
      r.trim_end = offset_of(c, right.start) < b;
      new_end = right.start;
    end
    for (int i = first; i <= last; i++) begin
      if (c.islands[i] != left && c.islands[i] != right) gone.push_back(c.islands[i]);
    end
    r.replaced = gone.size() > 0;
    release_islands(c, id, gone);

    piece.buffer = buffer;
    piece.start = new_start;
    piece.end_seq = new_end;
    piece.offset = offset + int'(new_start - seq);
    merged = new();
    merged.start = left != null ? left.start : new_start;
    merged.end_seq = right != null ? right.end_seq : new_end;
    if (left != null) foreach (left.pieces[p]) merged.pieces.push_back(left.pieces[p]);
    merged.pieces.push_back(piece);
    if (right != null) foreach (right.pieces[p]) merged.pieces.push_back(right.pieces[p]);
    if (left != null) forget(c, left);
    if (right != null) forget(c, right);
    for (int i = last; i >= first; i--) c.islands.delete(i);
    c.islands.insert(first, merged);
    c.recent.push_front(merged);
    c.gen = conn.gen;

    r.outcome = OOO_JOINED;
    r.keep = 1;
    r.offset = frame_len_t'(piece.offset);
    r.length = frame_len_t'(new_end - new_start);
    fill_sack(c, r);
    return r;
  endfunction

  // In-order data up to new_end, then the island it reaches, if any
  function automatic ooo_result_t advance(int id, conn_ref_t conn, seq_t seq, int unsigned length,
                                          int unsigned offset, ref island_c drained);
    conn_c       c;
    ooo_result_t r;
    longint      b;
    island_c     gone[$];

    c = conn_of(id);
    r = '0;
    r.conn = conn;
    r.offset = frame_len_t'(offset);
    r.length = frame_len_t'(length);
    b = offset_of(c, seq + length);
    drained = null;
    while (c.islands.size() > 0 && offset_of(
        c, c.islands[0].start
    ) <= b) begin
      if (offset_of(c, c.islands[0].end_seq) > b) begin
        drained = c.islands.pop_front();
        forget(c, drained);
        break;
      end
      gone.push_back(c.islands.pop_front());
    end
    release_islands(c, id, gone);
    r.rcv_nxt = seq + length;
    r.outcome = OOO_ADVANCED;
    if (drained != null) begin
      r.outcome = OOO_DRAINED;
      r.jump = 1;
      r.rcv_nxt = drained.end_seq;
      r.drain_valid = 1;
      r.drain.destination = JOB_RING;
      r.drain.conn = '{gen: c.gen, id: conn_id_t'(id)};
      r.drain.head = buf_num_t'(drained.pieces[0].buffer);
      r.drain.seq = drained.start;
      r.drain.end_seq = drained.end_seq;
      r.drain.chain = 1;
    end
    c.rcv_nxt = r.rcv_nxt;
    fill_sack(c, r);
    return r;
  endfunction

  function automatic ooo_result_t clear(int id, conn_ref_t conn, int unsigned offset,
                                        int unsigned length);
    conn_c       c;
    ooo_result_t r;
    c = conn_of(id);
    r = '0;
    r.conn = conn;
    r.offset = frame_len_t'(offset);
    r.length = frame_len_t'(length);
    release_islands(c, id, c.islands);
    c.islands.delete();
    c.recent.delete();
    r.outcome = OOO_CLEARED;
    fill_sack(c, r);
    return r;
  endfunction

  function automatic ooo_result_t nothing(int id, conn_ref_t conn, seq_t seq, int unsigned offset,
                                          int unsigned length);
    conn_c       c;
    ooo_result_t r;
    c = conn_of(id);
    r = '0;
    r.conn = conn;
    r.offset = frame_len_t'(offset);
    r.length = frame_len_t'(length);
    fill_sack(c, r);
    return r;
  endfunction

  // STEALS
  // The last buffer of the highest island, or an empty string when there is none
  function automatic string steal(int id, int unsigned buffer, seq_t start, seq_t end_seq);
    conn_c   c;
    island_c top;
    piece_t  piece;
    c = conn_of(id);
    if (c.islands.size() == 0) return "steal from a connection without islands";
    top   = c.islands[$];
    piece = top.pieces[$];
    if (piece.buffer != buffer)
      return $sformatf("stole buffer %0d, tail is %0d", buffer, piece.buffer);
    if (piece.start != start || piece.end_seq != end_seq)
      return $sformatf(
          "stolen range %h-%h, expected %h-%h", start, end_seq, piece.start, piece.end_seq
      );
    void'(top.pieces.pop_back());
    top.end_seq = piece.start;
    if (top.pieces.size() == 0) begin
      void'(c.islands.pop_back());
      forget(c, top);
    end
    return "";
  endfunction

  function automatic bit holds(int id);
    return conns.exists(id) && conns[id].islands.size() > 0;
  endfunction

endpackage
