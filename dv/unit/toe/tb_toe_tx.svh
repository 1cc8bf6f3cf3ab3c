  // TRANSMIT PATH TESTS
  // The host posts a stream per connection into its send ring and rings
  // SEND_TAIL. A receiver in the testbench takes every segment at the MAC
  // port, checks it against a frame built by flt_ref_tx_pkg with both
  // checksums summed in full, and ACKs what it holds. Every ACK it releases
  // is also applied to the connection's sender model, so cwnd and ssthresh
  // can be compared with what RETRIEVE writes back.
  localparam logic [15:0] RegSendTail = 16'h4000;
  localparam logic [15:0] RegRtoInitial = 16'h074;
  localparam logic [15:0] RegRtoMin = 16'h078;
  localparam logic [15:0] RegRtoMax = 16'h07C;
  localparam host_addr_t  SendRingArea = 64'h0000_0030_0000_0000;
  localparam int unsigned TxFirstFrameCycles = 200_000;  // doorbell to first segment, before giving up
  localparam int unsigned TxWireOverhead = 20;           // preamble and inter-frame gap per frame
  localparam int unsigned TxProgressCycles = 100_000;

  typedef enum int unsigned {
    TX_ACK_EACH,     // one ACK per segment
    TX_ACK_SECOND    // every second in-order segment, at once on anything else
  } tx_ack_policy_e;

  typedef struct {
    int unsigned    number;
    int unsigned    port;
    int unsigned    seed;
    logic [31:0]    start_seq;      // snd_una at install, stream offset 0
    logic [31:0]    peer_seq;       // sequence of the peer's ACKs
    longint         ring_bytes;
    host_addr_t     ring_base;
    int unsigned    mss;
    longint         posted;         // stream bytes behind SEND_TAIL
    longint         sent_end;       // highest offset seen on the wire
    longint         delivered;      // in order at the receiver
    longint         acked;          // last ACK released to the engine
    longint         right_edge;     // highest acked + window offered so far
    longint         offered_edge;   // acked + window of the latest ACK
    longint         fixed_edge;     // ACKs offer a window up to here, -1 for the full field
    longint         cwnd_edge;      // highest snd_una + cwnd of the model so far
    longint         drop_from;      // first transmissions at or above this offset are lost
    int unsigned    in_order_count; // segments since the last ACK
    int unsigned    data_frames;
    int unsigned    retransmits;
    int unsigned    retransmits_due; // announced by the model and not yet seen
    logic [15:0]    last_ip_id[2];  // by path, new data and retransmission
    bit [1:0]       id_seen;
    logic [31:0]    last_ts_val;
    bit             hold;           // ACKs are queued, not sent
    logic [15:0]    window_field;
    int unsigned    probes;
    int unsigned    fast_retransmits; // due by three duplicates or a partial ACK
    int unsigned    timeouts;         // RTOs that moved snd_nxt back
    int unsigned    duplicates_sent;  // duplicate ACKs by RFC 5681 released to the engine
    int unsigned    segments_in;      // segments the peer sent to the engine
    longint         bytes_in;         // payload bytes of those, all in order
    bit             error_expected; // a send-ring read error is injected
    int unsigned    error_completions;
    logic [31:0]    error_stop;     // first byte not sent, from the error completion
    logic [7:0]     error_response;
    longint unsigned recovery_cycle; // the ACK that entered recovery was released
    flt_ref_tx_pkg::tx_header_t fields;     // header of every segment but seq, flags, ID and TSval
  } tx_conn_t;

  bit                             transmit_on = 1'b0;
  tx_conn_t                       tx_conns[int unsigned];
  flt_ref_tx_pkg::tx_sender       tx_models[int unsigned];
  int unsigned                    tx_by_tuple[string];
  int unsigned                    tx_numbers[$];
  longint                         tx_held[int unsigned][$];   // ACK offsets waiting for release
  longint                         tx_island_end[longint];     // out-of-order data, by (number << 40) + start
  bit                             tx_drop_once[longint];      // segments lost on their first arrival
  longint                         tx_retx_log[int unsigned][$];
  longint unsigned                tx_retx_start[int unsigned][$];  // first beat of each, by cycle
  longint                         tx_none[$];                 // no retransmission expected
  tx_ack_policy_e                 tx_policy = TX_ACK_EACH;
  flt_pcap_pkg::pcap_writer       tx_pcap;
  bit                             tx_pcap_on = 1'b0;
  bytes_t                         tx_wire[Ports];
  longint unsigned                tx_wire_start[Ports];

  // Rate figures
  longint unsigned                tx_first_cycle = 0;
  longint unsigned                tx_last_cycle = 0;
  longint unsigned                tx_wire_bytes = 0;
  longint unsigned                tx_payload_bytes = 0;
  longint unsigned                tx_frames_total = 0;
  int unsigned                    tx_pure_acks = 0;
  int unsigned                    tx_report_limit = 30;
  longint                         tx_reported[int unsigned];       // snd_una of the last completion
  longint unsigned                tx_last_frame_cycle = 0;
  longint unsigned                tx_last_ack_cycle = 0;
  longint unsigned                tx_rto_cycles = 0;
  counters_t                      tx_counter_base;
  real                            tx_ca_rounds = 0.0;          // round trips in congestion avoidance
  bit                             tx_counters_strict = 1'b1;  // counter differences fail the run

  // Resends and ring reads against what the peer and the completions have acknowledged
  bit                             tx_stale_check = 1'b0;      // no resend of bytes the peer acknowledged
  bit                             tx_ring_check = 1'b0;       // no ring read below a reported snd_una
  bit                             tx_timer_check = 1'b0;      // no timeout within RTO of the timer's start
  longint                         tx_timer_floor = 0;         // cycles from that start to a timeout resend
  longint unsigned                tx_new_ack_cycle[int unsigned];  // last ACK of new data released
  longint                         tx_ack_offsets[int unsigned][$];  // ACKs of new data released, in order
  longint unsigned                tx_ack_cycles[int unsigned][$];   // and their cycles
  longint unsigned                tx_flight_cycle[int unsigned];   // first beat of a segment sent with nothing outstanding
  longint                         tx_ring_beat[longint];      // stream offset held by each ring beat, by tx_key
  int unsigned                    tx_stale_resends = 0;
  int unsigned                    tx_stale_reads = 0;
  int unsigned                    tx_early_timeouts = 0;
  longint                         tx_rto_cycles_set = 0;
  longint                         tx_race_cycles = 0;         // a resend may start this long after an ACK that covers it
  bit                             tx_timer_timeouts = 1'b0;   // timeouts come from the test's timer, not from resends
  int unsigned                    tx_raced = 0;
  longint unsigned                tx_retx_path_cycle[Ports][$];  // retransmission-path segments started on each port
  longint                         tx_retx_path_words[Ports][$];
  longint unsigned                tx_path_start[Ports];       // last data segment checked on each port
  bit                             tx_path_retx[Ports];        // and whether it took the retransmission path

  function automatic bit tx_active();
    return transmit_on;
  endfunction

  function automatic void tx_fail(string message);
    if (errors < tx_report_limit) $display("[%0d] ERROR %s", cycle, message);
    errors++;
  endfunction

  function automatic longint tx_key(int unsigned number, longint offset);
    return (longint'(number) << 40) + offset;
  endfunction

  function automatic logic [31:0] tx_seq(int unsigned number, longint offset);
    return tx_conns[number].start_seq + 32'(offset);
  endfunction

  function automatic longint tx_offset(int unsigned number, logic [31:0] value, longint near);
    logic [31:0] delta;
    delta = value - tx_seq(number, near);
    return near + longint'($signed(delta));
  endfunction

  byte unsigned tx_patch[longint];  // stream bytes a test chooses, by tx_key

  function automatic byte unsigned tx_byte(int unsigned number, longint offset);
    if (tx_patch.exists(tx_key(number, offset))) return tx_patch[tx_key(number, offset)];
    return payload_byte(tx_conns[number].seed, 32'(offset));
  endfunction

  // CONNECTIONS
  // The receive side of each connection stays idle, so its ACK number is
  // always IRS + 1 and its window the whole receive ring.
  function automatic void tx_plan(int unsigned number, int unsigned port, int unsigned ring_log2,
                                  int unsigned mss, bit ipv6, int unsigned vlans, bit ts_on);
    tx_conn_t c;
    host_block_t b;
    plan_connection(number, port, 16, 0, ipv6, vlans);
    b = conns[number].block;
    b.flags[1] = ts_on;
    b.mss = 16'(mss);
    b.snd_wscale = 8'd8;
    b.peer_window = 32'hFFFF << 8;
    b.cwnd = 32'd4_000_000;
    b.ssthresh = 32'd8_000_000;
    b.ts_recent = ts_on ? 32'h1000_0000 + 32'(number) : 32'h0;
    b.ts_offset = 32'h0;
    b.tx_ring_base = SendRingArea + (host_addr_t'(number) << 24);
    b.tx_ring_log2 = 8'(ring_log2);
    b.send_tail = b.snd_una;
    conns[number].block = b;

    c = '{default: '0};
    c.number = number;
    c.port = port;
    c.seed = $urandom;
    c.start_seq = b.snd_una;
    c.peer_seq = b.rcv_nxt;
    c.ring_bytes = longint'(1) << ring_log2;
    c.ring_base = b.tx_ring_base;
    c.mss = mss;
    c.right_edge = longint'(b.peer_window);
    c.offered_edge = c.right_edge;
    c.fixed_edge = -1;
    c.cwnd_edge = longint'(b.cwnd);
    c.drop_from = -1;
    c.window_field = 16'hFFFF;

    c.fields = '{default: '0};
    c.fields.ipv6 = ipv6;
    c.fields.vlans = vlans;
    c.fields.outer_tpid = (vlans >= 1) ? b.outer_tpid : 16'h0;
    c.fields.outer_tci = (vlans >= 1) ? b.outer_tci : 16'h0;
    c.fields.inner_tpid = (vlans == 2) ? b.inner_tpid : 16'h0;
    c.fields.inner_tci = (vlans == 2) ? b.inner_tci : 16'h0;
    c.fields.dst_mac = b.peer_mac;
    c.fields.src_mac = b.local_mac;
    c.fields.tos = b.tos;
    c.fields.ttl = b.ttl;
    c.fields.flow_label = ipv6 ? b.flow_label[19:0] : 20'h0;
    c.fields.src_ip = b.local_ip;
    c.fields.dst_ip = b.remote_ip;
    c.fields.src_port = b.local_port;
    c.fields.dst_port = b.remote_port;
    c.fields.ack = b.rcv_nxt;
    c.fields.window = ((conns[number].ring_bytes >> b.rcv_wscale) > 64'hFFFF) ? 16'hFFFF :
                      16'(conns[number].ring_bytes >> b.rcv_wscale);
    c.fields.ts_on = ts_on;
    c.fields.ts_ecr = b.ts_recent;
    tx_conns[number] = c;
    tx_models[number] = new(b.snd_una, b.snd_nxt, longint'(b.peer_window), 8, mss, longint'(b.cwnd),
                            longint'(b.ssthresh));
    tx_models[number].tail(b.send_tail);
    tx_by_tuple[tuple_key(port, b.remote_ip, b.local_ip, b.remote_port, b.local_port)] = number;
    tx_numbers.push_back(number);
  endfunction

  // Moves the start of the send stream close below 2^32, so the stream wraps.
  function automatic void tx_near_wrap(int unsigned number, int unsigned below);
    tx_set_start(number, 32'hFFFF_FFFF - 32'(below));
  endfunction

  // Stream offset 0 at this sequence number, before install
  function automatic void tx_set_start(int unsigned number, logic [31:0] start);
    conns[number].block.iss = start - 32'd1;
    conns[number].block.snd_una = start;
    conns[number].block.snd_nxt = start;
    conns[number].block.send_tail = start;
    tx_conns[number].start_seq = start;
    tx_models[number] = new(start, start, longint'(conns[number].block.peer_window), 8,
                            tx_conns[number].mss, longint'(conns[number].block.cwnd),
                            longint'(conns[number].block.ssthresh));
    tx_models[number].tail(start);
  endfunction

  // Peer window in bytes at install, before install
  function automatic void tx_set_peer_window(int unsigned number, longint bytes);
    conns[number].block.peer_window = 32'(bytes);
    tx_conns[number].right_edge = bytes;
    tx_conns[number].offered_edge = bytes;
    tx_models[number] = new(tx_seq(number, 0), tx_seq(number, 0), bytes, 8, tx_conns[number].mss,
                            longint'(conns[number].block.cwnd), longint'(conns[number].block.ssthresh));
    tx_models[number].tail(tx_seq(number, 0));
  endfunction

  // HOST SIDE
  // Writes stream bytes [posted, posted + bytes) into the send ring, beat by
  // beat, and then the doorbell. Without reuse ring space is never reused, so
  // a test posts at most one ring of data per connection. With reuse the
  // host may write over bytes below the snd_una of the last completion.
  task automatic tx_post(int unsigned number, longint bytes, bit reuse = 1'b0);
    longint from;
    longint stop;
    longint limit;
    from = tx_conns[number].posted;
    stop = from + bytes;
    limit = tx_conns[number].ring_bytes;
    if (reuse && tx_reported.exists(number)) limit += tx_reported[number];
    if (stop > limit) begin
      tx_fail($sformatf("conn %0d: testbench posts %0d bytes into a ring of %0d with %0d reusable", number, stop,
                        tx_conns[number].ring_bytes, limit - tx_conns[number].ring_bytes));
      return;
    end
    for (longint beat = from & ~longint'(31); beat < stop; beat += 32) begin
      logic [255:0] data;
      logic [31:0]  strobes;
      data = '0;
      strobes = '0;
      for (int i = 0; i < 32; i++) begin
        if (beat + i >= from && beat + i < stop) begin
          data[8*i+:8] = tx_byte(number, beat + i);
          strobes[i] = 1'b1;
        end
      end
      host.memory.write_beat(tx_conns[number].ring_base + host_addr_t'(beat % tx_conns[number].ring_bytes), data,
                             strobes);
      tx_ring_beat[tx_key(number, beat % tx_conns[number].ring_bytes)] = beat;
    end
    tx_conns[number].posted = stop;
    tx_models[number].tail(tx_seq(number, stop));
    reg_write(RegSendTail + 16'(4 * number), tx_seq(number, stop));
  endtask

  // Receive completions report snd_una, which may only follow released ACKs.
  localparam int unsigned TxCompletionError = 4;  // TX_ERROR flag
  always @(negedge clk) begin
    if (transmit_on) begin
      while (host.rx_completions.size() != 0) begin
        host_rx_done_t entry;
        int unsigned number;
        longint offset;
        entry = host.rx_completions.pop_front();
        number = entry.conn;
        if (!tx_conns.exists(number)) continue;

        // send-ring read error, a record of its own
        if (entry.flags[TxCompletionError]) begin
          $display("[%0d] conn %0d: transmit error completion, flags %02h, first byte not sent %08h, response %0d",
                   cycle, number, entry.flags, entry.confirmed, entry.digest[0]);
          if (!tx_conns[number].error_expected) tx_fail($sformatf("conn %0d: transmit error completion", number));
          if (entry.flags != 8'h10 || entry.snd_una != 0 || entry.digest[0][31:8] != 0 ||
              entry.digest_end[0] != 0 || entry.digest[1] != 0 || entry.digest_end[1] != 0)
            tx_fail($sformatf("conn %0d: transmit error completion with flags %02h and other fields not zero", number,
                              entry.flags));
          if (entry.gen != conns[number].gen)
            tx_fail($sformatf("conn %0d: transmit error completion of generation %0d, installed as %0d", number,
                              entry.gen, conns[number].gen));
          tx_conns[number].error_completions++;
          tx_conns[number].error_stop = entry.confirmed;
          tx_conns[number].error_response = entry.digest[0][7:0];
          continue;
        end
        if (entry.flags[HostRcError]) tx_fail($sformatf("conn %0d: error completion", number));
        offset = tx_offset(number, entry.snd_una, tx_reported.exists(number) ? tx_reported[number] : 0);
        if (offset > tx_conns[number].acked)
          tx_fail($sformatf("conn %0d: completion reports snd_una %0d, the peer acknowledged %0d", number,
                            offset, tx_conns[number].acked));
        if (tx_reported.exists(number) && offset < tx_reported[number])
          tx_fail($sformatf("conn %0d: completion (flags %02h, confirmed %08h, digest 0 %08h) moves snd_una back from %0d to %0d (%08h)",
                            number, entry.flags, entry.confirmed, entry.digest[0], tx_reported[number], offset,
                            entry.snd_una));
        tx_reported[number] = offset;
      end
    end
  end

  // SEND-RING READS
  // Every beat of a read must hold a stream byte at or above the snd_una that
  // the host last saw in a completion, or share a beat with one.
  always @(posedge clk) begin
    if (transmit_on && tx_ring_check && arvalid && arready && host_addr_t'(araddr) >= SendRingArea) begin
      int unsigned number;
      number = int'((host_addr_t'(araddr) - SendRingArea) >> 24);
      if (tx_conns.exists(number) && tx_reported.exists(number)) begin
        for (int unsigned k = 0; k <= arlen; k++) begin
          longint ring_offset;
          ring_offset = longint'(host_addr_t'(araddr) - tx_conns[number].ring_base + 32 * k) %
                        tx_conns[number].ring_bytes;
          if (tx_ring_beat.exists(tx_key(number, ring_offset)) &&
              tx_ring_beat[tx_key(number, ring_offset)] + 32 <= tx_reported[number]) begin
            tx_stale_reads++;
            tx_fail($sformatf("conn %0d: send-ring read of stream bytes [%0d, %0d) after a completion reported snd_una %0d",
                              number, tx_ring_beat[tx_key(number, ring_offset)],
                              tx_ring_beat[tx_key(number, ring_offset)] + 32, tx_reported[number]));
            break;
          end
        end
      end
    end
  end

  // PEER RECEIVER
  function automatic void tx_release_ack(int unsigned number, longint offset);
    flt_ref_tx_pkg::tx_header_t     h;
    flt_ref_tx_pkg::tx_ack_result_t result;
    flt_ref_tx_pkg::tx_sender       model;
    bytes_t                         payload;
    bytes_t                         frame;
    effect_t                        effect;
    int unsigned                    id;
    tx_conn_t                       c;
    bit                             band;
    c = tx_conns[number];
    model = tx_models[number];

    h = c.fields;
    h.dst_mac = c.fields.src_mac;
    h.src_mac = c.fields.dst_mac;
    h.src_ip = c.fields.dst_ip;
    h.dst_ip = c.fields.src_ip;
    h.src_port = c.fields.dst_port;
    h.dst_port = c.fields.src_port;
    h.ip_id = 16'h0;
    if (c.fixed_edge >= 0)
      c.window_field = (((c.fixed_edge - offset) >> 8) > 64'hFFFF) ? 16'hFFFF : 16'((c.fixed_edge - offset) >> 8);
    h.seq = c.peer_seq;
    h.ack = tx_seq(number, offset);
    h.flags = 8'h10;
    h.window = c.window_field;
    h.ts_val = c.fields.ts_ecr;
    h.ts_ecr = c.last_ts_val;
    frame = flt_ref_tx_pkg::build_segment(h, payload);
    flt_ref_tx_pkg::finish_frame(frame);

    tx_last_ack_cycle = cycle;
    id = next_id++;
    effect = '0;
    effect[CTR_RX_FRAMES] = 1'b1;
    frame_effect[id] = effect;
    port_queue[c.port].push_back(frame);
    port_error_queue[c.port].push_back(1'b0);
    port_id_queue[c.port].push_back(id);

    // Each ACK of new data in congestion avoidance is acked / cwnd of a round trip
    if (!model.in_recovery && model.cwnd >= model.ssthresh && model.cwnd != 0 &&
        flt_ref_tx_pkg::seq_lt(model.snd_una, h.ack))
      tx_ca_rounds += real'(h.ack - model.snd_una) / real'(model.cwnd);
    band = rcut_in_band(number, offset);
    result = model.ack(h.ack, h.window, 1'b1);
    c.segments_in++;
    if (result.retransmit) c.retransmits_due++;
    if (result.duplicate) c.duplicates_sent++;
    if (result.entered) c.recovery_cycle = cycle;
    c.retransmits_due = rcut_ack_taken(number, result, band, c.retransmits_due);
    if (offset > c.acked) begin
      tx_new_ack_cycle[number] = cycle;
      if (tx_stale_check || tx_race_cycles != 0) begin
        tx_ack_offsets[number].push_back(offset);
        tx_ack_cycles[number].push_back(cycle);
      end
    end
    if (offset > c.acked) c.acked = offset;
    c.offered_edge = offset + (longint'(c.window_field) << 8);
    if (offset + (longint'(c.window_field) << 8) > c.right_edge)
      c.right_edge = offset + (longint'(c.window_field) << 8);
    if (tx_offset(number, model.snd_una, c.acked) + longint'(model.cwnd) + tx_limited(model) > c.cwnd_edge)
      c.cwnd_edge = tx_offset(number, model.snd_una, c.acked) + longint'(model.cwnd) + tx_limited(model);
    tx_conns[number] = c;
  endfunction

  // Room that limited transmit adds to cwnd outside recovery
  function automatic longint tx_limited(flt_ref_tx_pkg::tx_sender model);
    return model.in_recovery ? 0 : longint'(model.dupacks) * longint'(model.mss);
  endfunction

  function automatic void tx_queue_ack(int unsigned number, longint offset);
    if (tx_conns[number].hold) tx_held[number].push_back(offset);
    else tx_release_ack(number, offset);
  endfunction

  function automatic void tx_release_held(int unsigned number);
    tx_conns[number].hold = 1'b0;
    while (tx_held.exists(number) && tx_held[number].size() != 0) tx_release_ack(number, tx_held[number].pop_front());
  endfunction

  // One segment arrives at the peer. First transmissions can be lost,
  // duplicated or held back behind the next segment as the test asks. Data
  // above the in-order point is held and answered with a duplicate ACK, and
  // data beyond the window last offered is dropped and answered at once.
  typedef struct {
    int unsigned number;
    longint      offset;
    longint      stop;
    bit          push;
  } tx_arrival_t;

  bit          tx_duplicate_once[longint];  // first transmissions that arrive twice
  bit          tx_reorder_once[longint];    // first transmissions that arrive after the next segment
  tx_arrival_t tx_stash[int unsigned][$];

  function automatic void tx_arrive(int unsigned number, longint offset, longint stop, bit push);
    tx_conn_t c;
    bit       ack_now;
    c = tx_conns[number];
    ack_now = push || tx_policy == TX_ACK_EACH;
    if (stop > c.offered_edge) begin
      ack_now = 1'b1;
    end else if (offset <= c.delivered) begin
      if (stop > c.delivered) begin
        c.delivered = stop;
        while (tx_island_end.exists(tx_key(number, c.delivered))) begin
          longint island_stop;
          island_stop = tx_island_end[tx_key(number, c.delivered)];
          tx_island_end.delete(tx_key(number, c.delivered));
          if (island_stop > c.delivered) c.delivered = island_stop;
          ack_now = 1'b1;
        end
        c.in_order_count++;
        if (c.in_order_count >= 2) ack_now = 1'b1;
      end else ack_now = 1'b1;
    end else begin
      if (!tx_island_end.exists(tx_key(number, offset)) || tx_island_end[tx_key(number, offset)] < stop)
        tx_island_end[tx_key(number, offset)] = stop;
      ack_now = 1'b1;
    end
    if (ack_now) c.in_order_count = 0;
    tx_conns[number] = c;
    if (ack_now) tx_queue_ack(number, c.delivered);
  endfunction

  function automatic void tx_flush_stash(int unsigned number);
    while (tx_stash.exists(number) && tx_stash[number].size() != 0) begin
      tx_arrival_t a;
      a = tx_stash[number].pop_front();
      tx_arrive(a.number, a.offset, a.stop, a.push);
    end
  endfunction

  function automatic void tx_receive(int unsigned number, longint offset, longint stop, bit first, bit push);
    tx_conn_t c;
    c = tx_conns[number];
    if (first && c.drop_from >= 0 && offset >= c.drop_from) return;
    if (first && tx_drop_once.exists(tx_key(number, offset))) begin
      tx_drop_once.delete(tx_key(number, offset));
      return;
    end
    if (first && tx_reorder_once.exists(tx_key(number, offset))) begin
      tx_reorder_once.delete(tx_key(number, offset));
      tx_stash[number].push_back('{number, offset, stop, push});
      return;
    end
    tx_arrive(number, offset, stop, push);
    if (first && tx_duplicate_once.exists(tx_key(number, offset))) begin
      tx_duplicate_once.delete(tx_key(number, offset));
      tx_arrive(number, offset, stop, push);
    end
    tx_flush_stash(number);
  endfunction

  // Release cycle of the first ACK above offset, 0 for none
  function automatic longint unsigned tx_ack_cycle_above(int unsigned number, longint offset);
    if (!tx_ack_offsets.exists(number)) return 0;
    foreach (tx_ack_offsets[number][i]) if (tx_ack_offsets[number][i] > offset) return tx_ack_cycles[number][i];
    return 0;
  endfunction

  // EGRESS CHECKS
  bit              tx_csum_watch[longint];
  logic [15:0]     tx_csum_seen[longint];
  longint unsigned tx_probe_cycles[int unsigned][$];
  longint unsigned tx_rto_log[int unsigned];   // cycle of the timeout retransmission
  longint          tx_retx_delay = -1;         // first due retransmission after its ACK was released
  function automatic void tx_check_segment(int unsigned number, bytes_t frame,
                                           flt_ref_tx_pkg::tx_parsed_t parsed, longint unsigned start);
    tx_conn_t                   c;
    flt_ref_tx_pkg::tx_sender   model;
    flt_ref_tx_pkg::tx_header_t h;
    bytes_t                     payload;
    bytes_t                     expected;
    longint                     offset;
    longint                     stop;
    int unsigned                length;
    bit                         again;
    bit                         push;
    bit                         probe;
    bit                         retx_path;
    logic [15:0]                id_step;
    c = tx_conns[number];
    model = tx_models[number];
    length = parsed.payload_length;
    offset = tx_offset(number, parsed.h.seq, c.sent_end);
    stop = offset + length;
    again = offset < c.sent_end;
    push = parsed.h.flags == 8'h18;
    probe = length == 1 && offset == c.acked && c.right_edge <= c.acked;
    if (!again && c.acked >= c.sent_end) tx_flight_cycle[number] = start;

    // sequence, size and flags
    if (offset < 0 || stop > c.posted)
      tx_fail($sformatf("conn %0d: segment [%0d, %0d) outside the %0d bytes posted", number, offset, stop,
                        c.posted));
    if (offset > c.sent_end)
      tx_fail($sformatf("conn %0d: segment at %0d skips bytes from %0d", number, offset, c.sent_end));
    if (length > c.mss) tx_fail($sformatf("conn %0d: %0d payload bytes, MSS %0d", number, length, c.mss));
    if (parsed.h.flags == 8'h10 && length != c.mss && !cut_trimmed(number, offset, c.sent_end))
      tx_fail($sformatf("conn %0d: segment of %0d bytes at %0d without PSH, MSS %0d", number, length,
                        offset, c.mss));
    if (parsed.h.flags != 8'h10 && parsed.h.flags != 8'h18)
      tx_fail($sformatf("conn %0d: segment flags %02h", number, parsed.h.flags));

    // windows, for bytes sent the first time
    if (stop > c.sent_end && !probe) begin
      if (stop > c.right_edge)
        tx_fail($sformatf("conn %0d: segment ends at %0d, beyond the peer's right edge %0d", number, stop,
                          c.right_edge));
      if (stop > c.cwnd_edge)
        tx_fail($sformatf("conn %0d: segment ends at %0d, beyond snd_una + cwnd of the model, %0d", number,
                          stop, c.cwnd_edge));
    end

    // timestamps
    if (c.fields.ts_on) begin
      if (!parsed.h.ts_on) tx_fail($sformatf("conn %0d: segment without the timestamps option", number));
      else if (c.data_frames != 0 && flt_ref_tx_pkg::seq_lt(parsed.h.ts_val, c.last_ts_val))
        tx_fail($sformatf("conn %0d: TSval went back from %08h to %08h", number, c.last_ts_val,
                          parsed.h.ts_val));
      c.last_ts_val = parsed.h.ts_val;
    end

    // the whole frame, byte for byte
    h = c.fields;
    h.seq = parsed.h.seq;
    h.flags = parsed.h.flags;
    h.ip_id = c.fields.ipv6 ? 16'h0 : parsed.h.ip_id;
    h.ts_val = parsed.h.ts_val;
    for (int unsigned i = 0; i < length; i++) payload.push_back(tx_byte(number, offset + i));
    expected = flt_ref_tx_pkg::build_segment(h, payload);
    flt_ref_tx_pkg::finish_frame(expected);
    if (expected.size() != frame.size()) begin
      tx_fail($sformatf("conn %0d: segment at %0d is %0d bytes, expected %0d", number, offset, frame.size(),
                        expected.size()));
    end else begin
      foreach (expected[i]) begin
        if (expected[i] != frame[i]) begin
          tx_fail($sformatf("conn %0d: segment at %0d differs at frame byte %0d (%s): %02h, expected %02h",
                            number, offset, i, (i < parsed.payload_start) ? "header" : "payload", frame[i],
                            expected[i]));
          break;
        end
      end
    end

    // TCP checksum of segments a test watches
    if (tx_csum_watch.exists(tx_key(number, offset))) begin
      int unsigned l4;
      l4 = parsed.payload_start - parsed.tcp_header;
      tx_csum_seen[tx_key(number, offset)] = {frame[l4+16], frame[l4+17]};
    end

    // zero-window probes
    retx_path = probe;
    if (probe) begin
      c.probes++;
      tx_probe_cycles[number].push_back(cycle);
      model.probe(!again);
    end

    // retransmissions
    // Each one must be due by the model: a fast or partial-ACK retransmission
    // at snd_una, a timeout at snd_una with everything sent, the go-back
    // after a timeout, or a window probe sent again.
    if (again) begin
      longint una;
      longint next;
      una = tx_offset(number, model.snd_una, c.acked);
      next = tx_offset(number, model.snd_nxt, c.sent_end);
      if (tx_stale_check && offset < c.acked) begin
        longint covered;
        longint unsigned since;
        covered = c.acked;
        since = 0;
        foreach (tx_ack_offsets[number][i]) begin
          if (tx_ack_offsets[number][i] > offset) begin
            covered = tx_ack_offsets[number][i];
            since = cycle - tx_ack_cycles[number][i];
            break;
          end
        end
        tx_stale_resends++;
        tx_fail($sformatf("conn %0d: segment [%0d, %0d) sent again %0d cycles after the peer acknowledged %0d",
                          number, offset, stop, since, covered));
      end
      c.retransmits++;
      tx_retx_log[number].push_back(offset);
      tx_retx_start[number].push_back(start);
      c.retransmits_due = rcut_due_left(number, offset, una, start, c.retransmits_due);
      if (c.retransmits_due != 0) begin
        retx_path = 1'b1;
        c.retransmits_due--;
        c.fast_retransmits++;
        if (c.recovery_cycle != 0 && tx_retx_delay < 0) begin
          tx_retx_delay = longint'(cycle - c.recovery_cycle);
          tx_queued_at_retx = 0;
          foreach (tx_numbers[i])
            if (tx_numbers[i] != number)
              tx_queued_at_retx += tx_conns[tx_numbers[i]].posted - tx_conns[tx_numbers[i]].sent_end;
        end
        if (offset != una && !rcut_below_una(number, offset, una))
          tx_fail($sformatf("conn %0d: retransmission at %0d, snd_una is %0d", number, offset, una));
      end else if (tx_timer_timeouts) begin
        // A go-back segment. One that starts behind the ACK covering it is
        // allowed while that ACK is on its way in.
        if (c.timeouts == 0)
          tx_fail($sformatf("conn %0d: segment at %0d sent again before any timeout", number, offset));
        if (offset < una) begin
          tx_raced++;
          if (tx_ack_cycle_above(number, offset) == 0 ||
              start >= tx_ack_cycle_above(number, offset) + tx_race_cycles)
            tx_fail($sformatf("conn %0d: go-back segment at %0d leaves %0d cycles after the peer acknowledged it",
                              number, offset, start - tx_ack_cycle_above(number, offset)));
        end
      end else if (next == c.sent_end && offset == una && !probe) begin
        if (tx_timer_check) begin
          longint unsigned begun;
          begun = tx_flight_cycle.exists(number) ? tx_flight_cycle[number] : 0;
          if (tx_new_ack_cycle.exists(number) && tx_new_ack_cycle[number] > begun) begun = tx_new_ack_cycle[number];
          if (longint'(start - begun) < tx_timer_floor) begin
            tx_early_timeouts++;
            tx_fail($sformatf("conn %0d: timeout resend at %0d leaves %0d cycles after the timer's start at cycle %0d, RTO %0d cycles",
                              number, offset, start - begun, begun, tx_rto_cycles_set));
          end
        end
        void'(model.timeout());
        c.timeouts++;
        tx_rto_cycles = cycle - tx_last_ack_cycle;
        tx_rto_log[number] = cycle;
        if (tx_numbers.size() <= 16)
          $display("[%0d] FIGURE conn %0d retransmission timeout %0d cycles after the last ACK released", cycle,
                   number, tx_rto_cycles);
      end else if (cut_below_una(number, offset, una)) begin
        // a go-back segment below the peer's ACK, judged by the tx_cut checks
      end else if (!probe && !(offset == next && next < c.sent_end)) begin
        tx_fail($sformatf("conn %0d: retransmission at %0d that the model does not expect (snd_una %0d, snd_nxt %0d)",
                          number, offset, una, next));
      end
    end

    tx_path_start[c.port] = start;
    tx_path_retx[c.port] = retx_path;
    if (retx_path) begin
      tx_retx_path_cycle[c.port].push_back(start);
      tx_retx_path_words[c.port].push_back((frame.size() + PortBytes - 1) / PortBytes);
    end

    // IPv4 ID
    // Each path cuts a connection's segments in ID order, so the IDs rise as
    // the segments leave, with gaps where a segment was dropped before.
    id_step = parsed.h.ip_id - c.last_ip_id[retx_path];
    if (!c.fields.ipv6 && c.id_seen[retx_path] && (id_step == 0 || id_step >= 16'h8000))
      tx_fail($sformatf("conn %0d: %s segment at %0d has IP ID %04h after %04h", number,
                        retx_path ? "retransmission path" : "new-data path", offset, parsed.h.ip_id,
                        c.last_ip_id[retx_path]));
    c.last_ip_id[retx_path] = parsed.h.ip_id;
    c.id_seen[retx_path] = 1'b1;

    if (flt_ref_tx_pkg::seq_lt(model.snd_nxt, tx_seq(number, stop))) model.snd_nxt = tx_seq(number, stop);
    if (stop > c.sent_end) c.sent_end = stop;
    c.data_frames++;
    tx_conns[number] = c;

    // rate
    if (tx_first_cycle == 0) tx_first_cycle = start;
    tx_last_cycle = cycle;
    tx_frames_total++;
    tx_wire_bytes += frame.size() + TxWireOverhead;
    tx_payload_bytes += length;
    if (!again) tx_log_frame(number, frame.size() + TxWireOverhead);

    tx_receive(number, offset, stop, !again, push);
  endfunction

  function automatic void tx_frame_seen(int unsigned port, bytes_t frame, longint unsigned start);
    flt_ref_tx_pkg::tx_parsed_t parsed;
    string key;
    tx_last_frame_cycle = cycle;
    if (tx_pcap_on) tx_pcap.write(frame, cycle);
    parsed = flt_ref_tx_pkg::parse_segment(frame);
    if (!parsed.ok) begin
      tx_fail($sformatf("port %0d: egress frame of %0d bytes: %s", port, frame.size(), parsed.problem));
      return;
    end
    key = tuple_key(port, parsed.h.dst_ip, parsed.h.src_ip, parsed.h.dst_port, parsed.h.src_port);
    if (!tx_by_tuple.exists(key)) begin
      tx_fail($sformatf("port %0d: egress segment for no connection of the test (%s)", port, key));
      return;
    end
    if (parsed.payload_length == 0) begin
      tx_pure_acks++;
      if (!parsed.h.ipv6 && parsed.h.ip_id != 16'h0)
        tx_fail($sformatf("port %0d: pure ACK with IP ID %04h", port, parsed.h.ip_id));
      if (tx_dack_watch && tx_dack_cycle == 0 && parsed.h.ack == tx_dack_wanted) tx_dack_cycle = cycle;
      return;
    end
    tx_check_segment(tx_by_tuple[key], frame, parsed, start);
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !transmit_on) tx_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        if (tx_wire[p].size() == 0) tx_wire_start[p] = cycle;
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) tx_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          tx_frame_seen(p, tx_wire[p], tx_wire_start[p]);
          tx_wire[p].delete();
        end
      end
    end
  end

  // START, WAITS AND FINAL CHECKS
  task automatic tx_start(string name, int unsigned tick_cycles = 533, int unsigned rto_ticks = 0,
                          int unsigned rto_max_ticks = 0);
    string path;
    transmit_on = 1'b1;
    set_rate(PortGbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    tx_conns.delete();
    tx_models.delete();
    tx_by_tuple.delete();
    tx_numbers.delete();
    tx_held.delete();
    tx_island_end.delete();
    tx_drop_once.delete();
    tx_duplicate_once.delete();
    tx_reorder_once.delete();
    tx_stash.delete();
    tx_patch.delete();
    tx_csum_watch.delete();
    tx_csum_seen.delete();
    tx_probe_cycles.delete();
    tx_rto_log.delete();
    tx_retx_delay = -1;
    tx_retx_log.delete();
    tx_retx_start.delete();
    tx_reported.delete();
    tx_stale_check = 1'b0;
    tx_ring_check = 1'b0;
    tx_timer_check = 1'b0;
    tx_new_ack_cycle.delete();
    tx_ack_offsets.delete();
    tx_ack_cycles.delete();
    tx_flight_cycle.delete();
    tx_ring_beat.delete();
    tx_stale_resends = 0;
    tx_race_cycles = 0;
    tx_timer_timeouts = 1'b0;
    tx_raced = 0;
    for (int p = 0; p < Ports; p++) begin
      tx_retx_path_cycle[p].delete();
      tx_retx_path_words[p].delete();
      tx_path_start[p] = 0;
    end
    tx_stale_reads = 0;
    tx_early_timeouts = 0;
    tx_rto_cycles_set = longint'(rto_ticks) * tick_cycles;
    tx_first_cycle = 0;
    tx_last_cycle = 0;
    tx_wire_bytes = 0;
    tx_payload_bytes = 0;
    tx_frames_total = 0;
    tx_pure_acks = 0;
    host.setup_rings();
    if (tick_cycles != 533) reg_write(RegTickCycles, tick_cycles);
    if (rto_max_ticks != 0) reg_write(RegRtoMax, rto_max_ticks);
    if (rto_ticks != 0) begin
      reg_write(RegRtoMin, rto_ticks);
      reg_write(RegRtoInitial, rto_ticks);
    end
    enable_engine();
    host.polling = 1'b1;
    clear_model();
    read_counters(tx_counter_base);
    tx_counters_strict = !$test$plusargs("tx_counters_report");
    flt_ref_tx_pkg::tx_sender::byte_counting = !$test$plusargs("tx_ratio_form");
    tx_ca_rounds = 0.0;

    path = capture_path({name, "_egress.pcap"});
    tx_pcap = new(path, ClockMhz);
    tx_pcap_on = tx_pcap.is_open();
    if (!tx_pcap_on) tx_fail($sformatf("%s: capture %s did not open", name, path));
  endtask

  task automatic tx_install_all();
    foreach (tx_numbers[i]) install(tx_numbers[i]);
  endtask

  function automatic bit tx_conn_delivered(int unsigned number);
    return tx_conns[number].delivered >= tx_conns[number].posted &&
           tx_conns[number].acked >= tx_conns[number].posted;
  endfunction

  function automatic bit tx_all_delivered();
    foreach (tx_numbers[i]) if (!tx_conn_delivered(tx_numbers[i])) return 1'b0;
    return 1'b1;
  endfunction

  // Progress line with the wall-clock time, for runs that take minutes
  task automatic tx_progress(string label, int unsigned done);
    $display("[%0d] %s: %0d of %0d connections delivered, %0d segments, %0d payload bytes", cycle, label, done,
             tx_numbers.size(), tx_frames_total, tx_payload_bytes);
    $fflush();
    void'($system("date '+  wall clock %T'"));
  endtask

  // Waits until the peer holds and has acknowledged every posted byte. A
  // transmit path that sends nothing ends the wait early.
  task automatic tx_wait_delivered(string label, longint unsigned timeout);
    longint unsigned begun;
    int unsigned     done;
    begun = cycle;
    done = 0;

    // Delivery only moves forward, so the scan resumes where it stopped
    // instead of walking every connection each cycle.
    forever begin
      while (done < tx_numbers.size() && tx_conn_delivered(tx_numbers[done])) done++;
      if (done == tx_numbers.size()) begin
        if (tx_all_delivered()) break;
        done = 0;
      end
      @(negedge clk);
      if (tx_numbers.size() > 1 && (cycle - begun) % TxProgressCycles == 0) tx_progress(label, done);
      if (tx_frames_total == 0 && cycle - begun > TxFirstFrameCycles) begin
        tx_fail($sformatf("%s: no segment at the MAC port %0d cycles after the doorbells", label,
                          TxFirstFrameCycles));
        return;
      end
      if (cycle - begun > timeout) begin
        tx_fail($sformatf("%s: streams not delivered after %0d cycles", label, timeout));
        foreach (tx_numbers[i]) begin
          tx_conn_t c;
          c = tx_conns[tx_numbers[i]];
          if (c.delivered < c.posted || c.acked < c.posted)
            $display("  conn %0d: posted %0d, sent to %0d, delivered %0d, acknowledged %0d, %0d retransmissions",
                     c.number, c.posted, c.sent_end, c.delivered, c.acked, c.retransmits);
        end
        return;
      end
    end
  endtask

  task automatic tx_wait_quiet(int unsigned quiet_cycles);
    longint unsigned begun;
    begun = cycle;
    while (cycle - tx_last_frame_cycle < quiet_cycles || cycle - begun < quiet_cycles) @(negedge clk);
  endtask

  // Waits until every posted byte has been on the wire once.
  task automatic tx_wait_sent(string label, longint unsigned timeout);
    longint unsigned begun;
    bit done;
    begun = cycle;
    do begin
      @(negedge clk);
      done = 1'b1;
      foreach (tx_numbers[i]) if (tx_conns[tx_numbers[i]].sent_end < tx_conns[tx_numbers[i]].posted) done = 1'b0;
    end while (!done && cycle - begun < timeout);
    if (!done) tx_fail($sformatf("%s: posted data not sent after %0d cycles", label, timeout));
  endtask

  // RETRIEVE writes the send state back into the block.
  task automatic tx_retrieve(int unsigned number, bit window_check = 1'b1);
    host_cmd_done_t done;
    logic [31:0] snd_una;
    logic [31:0] snd_nxt;
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    flt_ref_tx_pkg::tx_sender model;
    model = tx_models[number];
    run_command(HostOpRetrieve, number, done);
    conns[number].active = 1'b0;
    snd_una = host.peek32(conns[number].block_addr + 76);
    snd_nxt = host.peek32(conns[number].block_addr + 80);
    cwnd = host.peek32(conns[number].block_addr + 100);
    ssthresh = host.peek32(conns[number].block_addr + 104);
    $display("[%0d] conn %0d retrieved: snd_una %08h snd_nxt %08h cwnd %0d ssthresh %0d; model cwnd %0d ssthresh %0d",
             cycle, number, snd_una, snd_nxt, cwnd, ssthresh, model.cwnd, model.ssthresh);
    if (snd_una != tx_seq(number, tx_conns[number].posted) || snd_nxt != snd_una)
      tx_fail($sformatf("conn %0d: RETRIEVE wrote snd_una %08h and snd_nxt %08h, expected %08h for both", number,
                        snd_una, snd_nxt, tx_seq(number, tx_conns[number].posted)));
    if (!window_check) return;
    if (longint'(cwnd) != model.cwnd)
      tx_fail($sformatf("conn %0d: RETRIEVE wrote cwnd %0d, the model holds %0d", number, cwnd, model.cwnd));
    if (longint'(ssthresh) != model.ssthresh)
      tx_fail($sformatf("conn %0d: RETRIEVE wrote ssthresh %0d, the model holds %0d", number, ssthresh,
                        model.ssthresh));
  endtask

  // Retransmissions of a connection must be exactly these offsets, in order.
  function automatic void tx_expect_retransmissions(int unsigned number, longint offsets[$]);
    string seen;
    string wanted;
    bit same;
    seen = "";
    wanted = "";
    if (tx_retx_log.exists(number)) foreach (tx_retx_log[number][i]) seen = {seen, $sformatf(" %0d", tx_retx_log[number][i])};
    foreach (offsets[i]) wanted = {wanted, $sformatf(" %0d", offsets[i])};
    same = seen == wanted;
    if (!same)
      tx_fail($sformatf("conn %0d: retransmissions at [%s ], expected [%s ]", number, seen, wanted));
  endfunction

  // tshark over the capture, allowing the retransmissions the test expects
  task automatic tx_check_capture(string label, int unsigned retransmissions);
    int    status;
    int    file;
    string report;
    string line;
    bit    passed;
    passed = 1'b0;
    tx_pcap_on = 1'b0;
    tx_pcap.close();
    if (tx_pcap.records == 0) begin
      tx_fail($sformatf("%s: capture %s holds no record", label, tx_pcap.path));
      return;
    end

    // The verdict is read back from a file, so a checker that never ran cannot pass.
    report = {tx_pcap.path, ".check"};
    void'($system($sformatf("rm -f %s", report)));
    status = $system($sformatf("scripts/pcap_check.sh -r %0d %s > %s 2>&1", retransmissions, tx_pcap.path,
                               report));
    file = $fopen(report, "r");
    if (file == 0) begin
      tx_fail($sformatf("%s: pcap_check left no verdict in %s (status %0d)", label, report, status));
      return;
    end
    while ($fgets(line, file) != 0) begin
      $write("%s", line);
      if (line.len() >= 15 && line.substr(0, 14) == "PASS pcap_check") passed = 1'b1;
    end
    $fclose(file);
    if (status != 0 || !passed)
      tx_fail($sformatf("%s: pcap_check over %s failed (status %0d)", label, tx_pcap.path, status));
  endtask

  function automatic int unsigned tx_total_retransmissions();
    int unsigned total;
    total = 0;
    foreach (tx_numbers[i]) total += tx_conns[tx_numbers[i]].retransmits;
    return total;
  endfunction

  // Per-connection counters 3, 4 and 5 against what the peer saw: data
  // segments, segments of the retransmission path (fast and partial-ACK
  // retransmissions and window probes) plus timeouts, and duplicate ACKs.
  localparam logic [15:0] RegConnCounterSelect = 16'h180;
  localparam logic [15:0] RegConnCounterData = 16'h184;

  // Per-connection counters 0 to 7 of a transmit test: the peer's segments
  // are pure ACKs, in order data (tx_dack) or nothing else, so none is dropped
  // or held, and no placement fails.
  task automatic tx_check_counters(int unsigned number);
    logic [31:0] value;
    longint      wanted[8];
    string       names[8] = '{"segments received", "payload bytes received", "segments dropped", "data segments",
                              "retransmissions and timeouts", "duplicate ACKs", "placement errors",
                              "out-of-order segments held"};
    tx_conn_t    c;
    c = tx_conns[number];
    wanted = '{c.segments_in, c.bytes_in, 0, c.data_frames, c.fast_retransmits + c.probes + c.timeouts,
               c.duplicates_sent, 0, 0};
    for (int k = 0; k < 8; k++) begin
      reg_write(RegConnCounterSelect, {12'h0, 4'(k), 4'h0, 12'(number)});
      reg_read(RegConnCounterData, value);
      if (value != 32'(wanted[k])) begin
        if ((k >= 3 && k <= 5) || tx_counters_strict)
          tx_fail($sformatf("conn %0d: per-connection counter %0d (%s) reads %0d, expected %0d", number, k,
                            names[k], value, wanted[k]));
        else
          $display("[%0d] conn %0d: per-connection counter %0d (%s) reads %0d, expected %0d", cycle, number, k,
                   names[k], value, wanted[k]);
      end
    end
  endtask

  // Global counters against the frames the peer sent and the segments and
  // ACKs seen at the MAC ports
  task automatic tx_check_globals(string label);
    counters_t seen;
    int unsigned retransmissions;
    retransmissions = 0;
    foreach (tx_numbers[i])
      retransmissions += tx_conns[tx_numbers[i]].fast_retransmits + tx_conns[tx_numbers[i]].probes +
                         tx_conns[tx_numbers[i]].timeouts;
    expected[CTR_TX_FRAMES] = 32'(tx_frames_total);
    expected[CTR_TX_ACKS] = tx_pure_acks;
    expected[CTR_TX_RETRANSMITS] = retransmissions;
    read_counters(seen);
    for (int i = 0; i < GlobalCounters; i++) begin
      if (background_counter(i) || seen[i] - tx_counter_base[i] == expected[i]) continue;
      if (tx_counters_strict)
        tx_fail($sformatf("%s: %s expected %0d, seen %0d", label, counter_name(i), expected[i],
                          seen[i] - tx_counter_base[i]));
      else
        $display("[%0d] %s: %s expected %0d, seen %0d", cycle, label, counter_name(i), expected[i],
                 seen[i] - tx_counter_base[i]);
    end
    $write("[%0d] %s counters:", cycle, label);
    for (int i = 0; i < GlobalCounters; i++)
      if (seen[i] - tx_counter_base[i] != 0 || expected[i] != 0)
        $write(" %s=%0d", counter_name(i), seen[i] - tx_counter_base[i]);
    $write("\n");
  endtask

  task automatic tx_finish(string label, int unsigned retransmissions, bit window_check = 1'b1);
    tx_wait_quiet(2000);
    foreach (tx_numbers[i]) tx_check_counters(tx_numbers[i]);
    tx_check_globals(label);
    foreach (tx_numbers[i]) tx_retrieve(tx_numbers[i], window_check);
    $display("[%0d] %s: %0d segments, %0d payload bytes, %0d retransmissions, %0d pure ACKs", cycle, label,
             tx_frames_total, tx_payload_bytes, tx_total_retransmissions(), tx_pure_acks);
    tx_check_capture(label, retransmissions);
    transmit_on = 1'b0;
  endtask

  // TEST: STREAMS ON FOUR CONNECTIONS
  // IPv4 and IPv6 with 0 to 2 tags, timestamps on two, MSS from 536 to 8,920,
  // posts of 1 byte to 30 KiB, one stream across the sequence wrap.
  task automatic test_tx_basic();
    int unsigned plan_mss[4] = '{1460, 536, 8920, 1220};
    int unsigned plan_ring[4] = '{18, 16, 20, 17};
    int unsigned numbers[4] = '{3, 9, 20, 33};
    tx_start("tx_basic");
    for (int i = 0; i < 4; i++)
      tx_plan(numbers[i], i % Ports, plan_ring[i], plan_mss[i], i >= 2, (i == 1) ? 1 : (i == 2) ? 2 : 0,
              i == 1 || i == 3);
    tx_near_wrap(9, 20_000);
    tx_install_all();

    for (int round = 0; round < 8; round++) begin
      foreach (numbers[i]) begin
        int unsigned number;
        longint bytes;
        number = numbers[i];
        case (round)
          0: bytes = 1;
          1: bytes = 63;
          2: bytes = tx_conns[number].mss - 1;
          3: bytes = tx_conns[number].mss;
          4: bytes = tx_conns[number].mss + 1;
          5: bytes = 2 * tx_conns[number].mss + 17;
          default: bytes = 1 + $urandom_range(30_000);
        endcase
        if (tx_conns[number].posted + bytes > tx_conns[number].ring_bytes)
          bytes = tx_conns[number].ring_bytes - tx_conns[number].posted;
        if (bytes != 0) tx_post(number, bytes);
      end
      repeat ($urandom_range(3000)) @(negedge clk);
    end
    tx_wait_delivered("tx_basic", 1_000_000);
    foreach (numbers[i]) tx_expect_retransmissions(numbers[i], tx_none);
    tx_finish("tx_basic", 0);
  endtask

  // TEST: RETRANSMISSION TIMEOUT
  // The last two segments are lost on their first transmission, so no
  // duplicate ACK follows and only the timer can recover them. Ticks of 32
  // cycles and an RTO floor of 200 ticks bring the timeout within 7,000 cycles.
  localparam int unsigned TxRtoTicks = 200;
  localparam int unsigned TxTickCycles = 32;

  task automatic test_tx_rto();
    longint total;
    longint mss;
    tx_start("tx_rto", TxTickCycles, TxRtoTicks);
    tx_plan(5, 0, 16, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    mss = 1460;
    total = 20 * mss + 100;
    tx_conns[5].drop_from = 19 * mss;
    tx_post(5, total);
    tx_wait_delivered("tx_rto", 2_000_000);
    tx_expect_retransmissions(5, {19 * mss, 20 * mss});
    if (tx_rto_cycles < (TxRtoTicks - 1) * TxTickCycles)
      tx_fail($sformatf("tx_rto: retransmission %0d cycles after the last ACK, RTO_MIN is %0d cycles", tx_rto_cycles,
                        TxRtoTicks * TxTickCycles));
    tx_finish("tx_rto", 2);
  endtask

  // TEST: THREE DUPLICATE ACKS
  // ACKs are held until all 30 segments have arrived, with the sixth lost,
  // so every ACK meets the same snd_nxt and the model sees the same FlightSize.
  task automatic tx_loss_test(string label, longint lost[$]);
    longint mss;
    mss = 1460;
    tx_start(label);
    tx_plan(7, 0, 17, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_conns[7].hold = 1'b1;
    foreach (lost[i]) tx_drop_once[tx_key(7, lost[i])] = 1'b1;
    tx_post(7, 30 * mss);
    tx_wait_sent(label, 200_000);
    tx_wait_quiet(2000);
    tx_release_held(7);
    tx_wait_delivered(label, 400_000);
    tx_expect_retransmissions(7, lost);
    tx_finish(label, lost.size());
  endtask

  task automatic test_tx_dupack();
    tx_loss_test("tx_dupack", {5 * 1460});
  endtask

  // TEST: PARTIAL ACK IN NEWRENO
  // Two segments are lost, so the ACK of the first retransmission is partial
  // and must bring the second one without a timeout.
  task automatic test_tx_partial();
    tx_loss_test("tx_partial", {5 * 1460, 9 * 1460});
  endtask

  // TEST: 100 GB/S TSO TRANSMIT
  // Host reads return after exactly 533 cycles with every ready high.
  task automatic tx_slow_reads();
    host.memory.min_latency = 533;
    host.memory.max_latency = 533;
    host.memory.valid_percent = 100;
    host.memory.ready_percent = 100;
  endtask

  task automatic tx_rate_setup(string label);
    tx_start(label);
    tx_slow_reads();
    tx_policy = TX_ACK_SECOND;
  endtask

  function automatic real tx_gbps(longint unsigned bytes, longint unsigned cycles);
    return real'(bytes) * 8.0 * ClockMhz / 1000.0 / real'(cycles);
  endfunction

  localparam logic [15:0] RegTxQuantum = 16'h054;

  longint unsigned tx_frame_end[$];    // cycle in which each first transmission ended
  int unsigned     tx_frame_wire[$];   // its bytes on the wire
  int unsigned     tx_frame_conn[$];
  longint unsigned tx_conn_first[int unsigned];
  longint unsigned tx_conn_last[int unsigned];
  bit              tx_log_frames = 1'b0;

  function automatic void tx_log_frame(int unsigned number, int unsigned wire_bytes);
    if (!tx_log_frames) return;
    tx_frame_end.push_back(cycle);
    tx_frame_wire.push_back(wire_bytes);
    tx_frame_conn.push_back(number);
    if (!tx_conn_first.exists(number)) tx_conn_first[number] = cycle;
    tx_conn_last[number] = cycle;
  endfunction

  // One connection per port, 3 MB in all. Each port must carry its line
  // rate and the engine 100 Gb/s over the whole run.
  localparam longint TxRateBytes = 3_000_000;

  task automatic test_tx_rate1();
    real gbps;
    real payload_gbps;
    longint unsigned port_bytes[Ports];
    longint unsigned port_first[Ports];
    longint unsigned port_last[Ports];
    tx_rate_setup("tx_rate1");
    tx_frame_end.delete();
    tx_frame_wire.delete();
    tx_frame_conn.delete();
    tx_log_frames = 1'b1;
    for (int p = 0; p < Ports; p++) tx_plan(p, p, 22, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    for (int p = 0; p < Ports; p++) tx_post(p, TxRateBytes / Ports);
    tx_wait_delivered("tx_rate1", 3_000_000);
    tx_log_frames = 1'b0;

    gbps = tx_gbps(tx_wire_bytes, tx_last_cycle - tx_first_cycle + 1);
    payload_gbps = tx_gbps(tx_payload_bytes, tx_last_cycle - tx_first_cycle + 1);
    $display("[%0d] FIGURE tx_rate1_wire_gbps %.1f (%0d frames, %0d payload bytes in %0d cycles, payload %.1f Gb/s)",
             cycle, gbps, tx_frames_total, tx_payload_bytes, tx_last_cycle - tx_first_cycle + 1, payload_gbps);
    if (tx_frames_total != 0 && gbps < 100.0) tx_fail($sformatf("tx_rate1: %.1f Gb/s on the wire, below 100 Gb/s", gbps));

    // per port, first transmissions from the end of the port's first frame
    for (int p = 0; p < Ports; p++) begin
      port_bytes[p] = 0;
      port_first[p] = 0;
      port_last[p] = 0;
    end
    foreach (tx_frame_end[i]) begin
      int unsigned p;
      p = tx_frame_conn[i];
      if (port_first[p] == 0) port_first[p] = tx_frame_end[i];
      else port_bytes[p] += tx_frame_wire[i];
      port_last[p] = tx_frame_end[i];
    end
    if (Ports > 1) begin
      for (int p = 0; p < Ports; p++) begin
        real port_rate;
        if (port_last[p] <= port_first[p]) begin
          tx_fail($sformatf("tx_rate1: port %0d sent fewer than two frames", p));
          continue;
        end
        port_rate = tx_gbps(port_bytes[p], port_last[p] - port_first[p]);
        $display("[%0d] FIGURE tx_rate1 port %0d wire_gbps %.1f (%0d cycles from %0d)", cycle, p, port_rate,
                 port_last[p] - port_first[p], port_first[p]);
        if (port_rate < PortGbps)
          tx_fail($sformatf("tx_rate1: port %0d carried %.1f Gb/s, below its %.0f Gb/s", p, port_rate, PortGbps));
      end
    end
    for (int p = 0; p < Ports; p++) tx_expect_retransmissions(p, tx_none);
    tx_finish("tx_rate1", 0);
  endtask

  // Every connection posts two segments, so the scheduler serves each of
  // them in two rounds of one-segment grants at a quantum of 2,048 bytes. The
  // rate is taken over the middle half of the frames, where nearly every
  // connection still has data queued.
  task automatic test_tx_rate_many(int unsigned count);
    string           label;
    int unsigned     quantum;
    longint          bytes;
    int unsigned     ring_log2;
    longint unsigned window_start;
    longint unsigned window_end;
    longint unsigned window_bytes;
    int unsigned     window_frames;
    int unsigned     per_conn[int unsigned];
    int unsigned     fewest;
    int unsigned     most;
    real             gbps;
    label = $sformatf("tx_rate%0d", count);
    if (!$value$plusargs("tx_quantum=%d", quantum)) quantum = 2048;
    if (!$value$plusargs("tx_bytes=%d", bytes)) bytes = 2 * 1460;
    ring_log2 = 12;
    while ((longint'(1) << ring_log2) < bytes) ring_log2++;
    // Installs read their blocks at the default latency, because 4,096
    // block reads at 533 cycles each would take longer than the transfer.
    tx_start(label);
    tx_policy = TX_ACK_SECOND;
    reg_write(RegTxQuantum, quantum);
    tx_frame_end.delete();
    tx_frame_wire.delete();
    tx_frame_conn.delete();
    tx_conn_first.delete();
    tx_conn_last.delete();
    tx_log_frames = 1'b1;

    for (int n = 0; n < count; n++) tx_plan(n, n % Ports, ring_log2, 1460, 1'b0, 0, 1'b0);
    tx_progress({label, " planned"}, 0);
    install_all(tx_numbers);
    tx_progress({label, " installed"}, 0);
    tx_slow_reads();
    foreach (tx_numbers[i]) tx_post(tx_numbers[i], bytes);
    tx_progress({label, " posted"}, 0);
    tx_wait_delivered(label, longint'(count) * bytes / 8 + 200_000);
    tx_log_frames = 1'b0;

    // Steady-state window: the middle half of the frames, while most
    // connections still hold data. Each frame counts from the end of the one
    // before the window to its own end.
    foreach (tx_numbers[i])
      if (!tx_conn_first.exists(tx_numbers[i])) tx_fail($sformatf("%s: conn %0d sent nothing", label, tx_numbers[i]));
    window_bytes = 0;
    window_frames = 0;
    if (tx_frame_end.size() >= 8) begin
      int unsigned first;
      int unsigned last;
      first = tx_frame_end.size() / 4;
      last = 3 * tx_frame_end.size() / 4;
      window_start = tx_frame_end[first-1];
      window_end = tx_frame_end[last-1];
      for (int unsigned i = first; i < last; i++) begin
        window_bytes += tx_frame_wire[i];
        window_frames++;
        if (per_conn.exists(tx_frame_conn[i])) per_conn[tx_frame_conn[i]]++;
        else per_conn[tx_frame_conn[i]] = 1;
      end
    end
    fewest = '1;
    most = 0;
    foreach (per_conn[number]) begin
      if (per_conn[number] < fewest) fewest = per_conn[number];
      if (per_conn[number] > most) most = per_conn[number];
    end
    if (window_frames == 0 || window_end <= window_start) begin
      tx_fail($sformatf("%s: %0d frames, too few for a steady window", label, tx_frame_end.size()));
    end else begin
      gbps = tx_gbps(window_bytes, window_end - window_start);
      $display("[%0d] FIGURE %s_wire_gbps %.1f (middle half of the frames, %0d cycles from %0d, %0d frames of %0d connections, %0d to %0d per connection)",
               cycle, label, gbps, window_end - window_start, window_start, window_frames, per_conn.size(), fewest,
               most);
      $display("[%0d] %s: whole run %.1f Gb/s on the wire, %0d frames, %0d payload bytes in %0d cycles", cycle,
               label, tx_gbps(tx_wire_bytes, tx_last_cycle - tx_first_cycle + 1), tx_frames_total,
               tx_payload_bytes, tx_last_cycle - tx_first_cycle + 1);
      if (gbps < 100.0) tx_fail($sformatf("%s: %.1f Gb/s on the wire, below 100 Gb/s", label, gbps));
    end

    foreach (tx_numbers[i]) tx_expect_retransmissions(tx_numbers[i], tx_none);
    tx_wait_quiet(2000);
    tx_check_capture(label, 0);
    transmit_on = 1'b0;
  endtask

  // TEST: ZERO WINDOW
  // The peer offers a right edge of 16 segments and holds it, so its window
  // closes when those are acknowledged. It drops every probe byte, answers
  // with a zero window and opens the window after the third probe. The
  // probe byte is then sent again at the head of the next grant.
  localparam logic [15:0] RegPersistTicks = 16'h058;
  localparam int unsigned TxPersistTicks = 100;
  localparam int unsigned TxProbesBeforeOpen = 3;

  task automatic tx_wait_probes(int unsigned number, int unsigned count, longint unsigned timeout);
    longint unsigned begun;
    begun = cycle;
    while (tx_conns[number].probes < count && cycle - begun < timeout) @(negedge clk);
    if (tx_conns[number].probes < count)
      tx_fail($sformatf("conn %0d: %0d window probes after %0d cycles, %0d expected", number,
                        tx_conns[number].probes, timeout, count));
  endtask

  task automatic test_tx_zero_window();
    int unsigned     number;
    longint          mss;
    longint          closing_edge;
    longint unsigned closed_cycle;
    longint unsigned previous;
    longint          low;
    longint          high;
    longint          resent[$];
    number = 11;
    mss = 1024;
    closing_edge = 16 * mss;
    tx_start("tx_zero_window", TxTickCycles, TxRtoTicks);
    reg_write(RegPersistTicks, TxPersistTicks);
    tx_plan(number, Ports - 1, 16, 1024, 1'b0, 0, 1'b0);
    tx_set_peer_window(number, closing_edge);
    tx_conns[number].fixed_edge = closing_edge;
    tx_install_all();
    tx_post(number, 32 * mss);

    // window closes
    begin
      longint unsigned begun;
      begun = cycle;
      while (tx_conns[number].acked < closing_edge && cycle - begun < 200_000) @(negedge clk);
    end
    closed_cycle = tx_last_ack_cycle;
    if (tx_conns[number].acked != closing_edge)
      tx_fail($sformatf("conn %0d: acknowledged %0d, the window closes at %0d", number, tx_conns[number].acked, closing_edge));
    tx_wait_probes(number, TxProbesBeforeOpen, 20 * TxPersistTicks * TxTickCycles);

    // window opens
    tx_conns[number].fixed_edge = -1;
    tx_conns[number].window_field = 16'hFFFF;
    tx_release_ack(number, tx_conns[number].acked);
    tx_wait_delivered("tx_zero_window", 400_000);

    // probe spacing, doubled after every probe (RTO_MAX is far above)
    previous = closed_cycle;
    foreach (tx_probe_cycles[number][i]) begin
      longint gap;
      string  since;
      low = (longint'(TxPersistTicks << i) - 1) * TxTickCycles;
      high = (longint'(TxPersistTicks << i) + 1) * TxTickCycles + 2000;
      gap = longint'(tx_probe_cycles[number][i] - previous);
      if (i == 0) since = "zero-window ACK";
      else since = "previous probe";
      $display("[%0d] FIGURE conn %0d window probe %0d, %0d cycles after the %s", cycle, number, i + 1, gap, since);
      if (gap < low || gap > high)
        tx_fail($sformatf("conn %0d: probe %0d came %0d cycles after the %s, expected %0d to %0d", number, i + 1,
                          gap, since, low, high));
      previous = tx_probe_cycles[number][i];
    end
    if (tx_conns[number].probes != TxProbesBeforeOpen)
      tx_fail($sformatf("conn %0d: %0d probes, the window opened after %0d", number, tx_conns[number].probes,
                        TxProbesBeforeOpen));

    // later probes and the first segment after the opening resend the probe byte
    for (int i = 1; i < TxProbesBeforeOpen; i++) resent.push_back(closing_edge);
    resent.push_back(closing_edge);
    tx_expect_retransmissions(number, resent);
    tx_finish("tx_zero_window", resent.size());
  endtask

  // TEST: SEND-RING READ ERROR
  // One beat of A's send ring answers SLVERR once, in the middle of its first
  // grant. A stops before the segment that needs the beat and reports the
  // error, B streams on, and MODIFY with TX_RESUME sends the rest of A.
  localparam logic [31:0] HostModifyTxResume = 32'h8;
  localparam longint TxErrorOffset = 32_768;

  task automatic test_tx_slverr();
    int unsigned     a;
    int unsigned     b;
    longint          failed_segment;
    longint          b_at_error;
    longint unsigned begun;
    longint unsigned last_a;
    host_cmd_done_t  done;
    a = 14;
    b = 15;
    tx_start("tx_slverr");
    tx_plan(a, 0, 17, 1460, 1'b0, 0, 1'b0);
    tx_plan(b, Ports - 1, 17, 1460, 1'b0, 0, 1'b0);
    tx_conns[a].error_expected = 1'b1;
    failed_segment = (TxErrorOffset / 1460) * 1460;
    host.memory.add_error_range(tx_conns[a].ring_base + host_addr_t'(TxErrorOffset),
                                tx_conns[a].ring_base + host_addr_t'(TxErrorOffset + 31), 2'b10, 1'b0, 1'b1, 1);
    tx_install_all();
    tx_post(a, 100_000);
    tx_post(b, 100_000);

    // A stops, B goes on
    begun = cycle;
    last_a = cycle;
    b_at_error = -1;
    while (cycle - begun < 400_000) begin
      longint sent;
      sent = tx_conns[a].sent_end;
      @(negedge clk);
      if (tx_conns[a].sent_end != sent) last_a = cycle;
      if (b_at_error < 0 && tx_conns[a].sent_end >= failed_segment - 1460 && cycle - last_a > 5000)
        b_at_error = tx_conns[b].sent_end;
      if (tx_conn_delivered(b) && cycle - last_a > 20_000) break;
    end
    $display("[%0d] conn %0d stopped at %0d (failed segment at %0d), conn %0d sent %0d of %0d, %0d error completions",
             cycle, a, tx_conns[a].sent_end, failed_segment, b, tx_conns[b].sent_end, tx_conns[b].posted,
             tx_conns[a].error_completions);
    if (tx_conns[a].sent_end > failed_segment)
      tx_fail($sformatf("conn %0d: sent up to %0d after a read error in the segment at %0d", a,
                        tx_conns[a].sent_end, failed_segment));
    if (tx_conns[a].sent_end < failed_segment)
      tx_fail($sformatf("conn %0d: stopped at %0d, before the failed segment at %0d", a, tx_conns[a].sent_end,
                        failed_segment));
    if (!tx_conn_delivered(b)) tx_fail($sformatf("conn %0d: stream not delivered while conn %0d is paused", b, a));
    if (b_at_error >= 0 && b_at_error >= tx_conns[b].posted)
      tx_fail($sformatf("conn %0d had sent everything before conn %0d stopped, so the test shows nothing", b, a));
    if (tx_conns[a].error_completions != 1)
      tx_fail($sformatf("conn %0d: %0d transmit error completions for one send-ring read error", a,
                        tx_conns[a].error_completions));
    else if (tx_conns[a].error_stop != tx_seq(a, failed_segment) || tx_conns[a].error_response != 8'd2)
      tx_fail($sformatf("conn %0d: error completion gives %08h and response %0d, expected %08h and 2 (SLVERR)", a,
                        tx_conns[a].error_stop, tx_conns[a].error_response, tx_seq(a, failed_segment)));

    // resume
    run_command(HostOpModify, a, done, HostModifyTxResume);
    tx_wait_delivered("tx_slverr", 400_000);
    tx_expect_retransmissions(a, tx_none);
    tx_expect_retransmissions(b, tx_none);
    tx_finish("tx_slverr", 0);
  endtask

  // TEST: RFC 1624 AT THE TOP
  // Two one-segment grants carry the example of RFC 1624 section 4 in their
  // TCP checksums: the low half of the sequence number is m, 0x5555 in the
  // first and 0x3285 in the second, and the last payload word is chosen so
  // that every other word of the checksum sums to 0xCD7A. The engine must
  // send 0xDD2F and then 0x0000, as the model's eqn. 3 gives, where eqn. 2
  // would give 0xFFFF. Both frames are also compared with a full recomputation.
  localparam int unsigned Rfc1624Bytes = 1000;
  localparam logic [15:0] Rfc1624Rest = 16'hCD7A;

  // Sets the last two payload bytes of [offset, offset + bytes) so that the
  // checksum words other than the low sequence half sum to Rfc1624Rest.
  function automatic void tx_tune_rest(int unsigned number, longint offset, int unsigned bytes);
    flt_ref_tx_pkg::tx_header_t h;
    bytes_t      payload;
    bytes_t      segment;
    logic [15:0] rest;
    logic [15:0] word;
    int unsigned l4;
    h = tx_conns[number].fields;
    h.seq = tx_seq(number, offset);
    h.flags = 8'h18;
    tx_patch[tx_key(number, offset + bytes - 2)] = 8'h00;
    tx_patch[tx_key(number, offset + bytes - 1)] = 8'h00;
    for (int unsigned i = 0; i < bytes; i++) payload.push_back(tx_byte(number, offset + i));
    segment = flt_ref_tx_pkg::build_segment(h, payload);
    l4 = segment.size() - bytes - flt_ref_tx_pkg::tcp_header_bytes(h);
    segment[l4+16] = 8'h00;
    segment[l4+17] = 8'h00;
    rest = flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::pseudo_sum(h, segment.size() - l4) +
                                     flt_ref_tx_pkg::ones_sum(segment, l4, segment.size()));
    rest = flt_ref_tx_pkg::ones_add(rest, ~h.seq[15:0]);
    word = flt_ref_tx_pkg::ones_add(Rfc1624Rest, ~rest);
    tx_patch[tx_key(number, offset + bytes - 2)] = word[15:8];
    tx_patch[tx_key(number, offset + bytes - 1)] = word[7:0];
  endfunction

  task automatic test_tx_rfc1624();
    int unsigned number;
    longint      second;
    logic [15:0] first_sum;
    logic [15:0] second_sum;
    logic [15:0] expected_first;
    logic [15:0] expected_second;
    string       problem;
    number = 13;
    second = longint'(16'(16'h3285 - 16'h5555));
    tx_start("tx_rfc1624");
    tx_plan(number, Ports - 1, 17, 1460, 1'b0, 0, 1'b0);
    tx_set_start(number, {16'hA001, 16'h5555});
    tx_tune_rest(number, 0, Rfc1624Bytes);
    tx_tune_rest(number, second, Rfc1624Bytes);
    tx_csum_watch[tx_key(number, 0)] = 1'b1;
    tx_csum_watch[tx_key(number, second)] = 1'b1;
    tx_install_all();

    // one grant each, with filler between them
    tx_post(number, Rfc1624Bytes);
    tx_wait_delivered("tx_rfc1624", 200_000);
    tx_post(number, second - Rfc1624Bytes);
    tx_wait_delivered("tx_rfc1624", 200_000);
    tx_post(number, Rfc1624Bytes);
    tx_wait_delivered("tx_rfc1624", 200_000);

    problem = flt_ref_tx_pkg::rfc1624_example();
    if (problem != "") tx_fail($sformatf("tx_rfc1624: reference model: %s", problem));
    expected_first = flt_ref_tx_pkg::csum_full(Rfc1624Rest, 16'h5555);
    expected_second = flt_ref_tx_pkg::csum_update(expected_first, 16'h5555, 16'h3285);
    if (!tx_csum_seen.exists(tx_key(number, 0)) || !tx_csum_seen.exists(tx_key(number, second))) begin
      tx_fail("tx_rfc1624: a segment of the example was not seen");
    end else begin
      first_sum = tx_csum_seen[tx_key(number, 0)];
      second_sum = tx_csum_seen[tx_key(number, second)];
      $display("[%0d] RFC 1624 example: TCP checksums %04h and %04h, model %04h and %04h", cycle, first_sum,
               second_sum, expected_first, expected_second);
      if (first_sum != expected_first || second_sum != expected_second)
        tx_fail($sformatf("tx_rfc1624: checksums %04h and %04h, the model gives %04h and %04h", first_sum,
                          second_sum, expected_first, expected_second));
    end
    tx_expect_retransmissions(number, tx_none);
    tx_finish("tx_rfc1624", 0);
  endtask

  // TEST: IMPAIRED PEER
  // In each round the connection posts what its cwnd allows, up to 30
  // segments, and the peer holds its ACKs until everything posted has been
  // sent once. First transmissions are lost, duplicated or held behind the
  // next segment at random. Holding the ACKs gives the engine and the model
  // the same snd_nxt for every ACK, so cwnd and ssthresh can be compared at
  // the end. No loss falls in the last three segments of a round, so three
  // duplicate ACKs always follow a hole. The first segment of a round is
  // never lost, because snd_una must pass the last round's recover point
  // before a new recovery can start.
  localparam int unsigned TxImpairRounds = 24;
  localparam int unsigned TxImpairPercent = 8;
  localparam int unsigned TxImpairRtoTicks = 2000;

  task automatic test_tx_impair();
    int unsigned number;
    longint      mss;
    int unsigned losses;
    int unsigned duplicates;
    int unsigned reorders;
    number = 16;
    mss = 1460;
    losses = 0;
    duplicates = 0;
    reorders = 0;
    tx_start("tx_impair", TxTickCycles, TxImpairRtoTicks);
    tx_plan(number, Ports - 1, 21, 1460, 1'b0, 0, 1'b0);
    conns[number].block.cwnd = 32'(30 * mss);
    conns[number].block.ssthresh = 32'(64 * mss);
    tx_set_start(number, conns[number].block.snd_una);
    tx_install_all();
    for (int round = 0; round < TxImpairRounds; round++) begin
      longint from;
      longint segments;
      from = tx_conns[number].posted;
      segments = longint'(tx_models[number].cwnd) / mss;
      if (segments > 30) segments = 30;
      for (longint k = 0; k + 3 < segments; k++) begin
        longint offset;
        offset = from + k * mss;
        case ($urandom_range(99) / TxImpairPercent)
          0: if (k != 0) begin
            tx_drop_once[tx_key(number, offset)] = 1'b1;
            losses++;
          end
          1: begin
            tx_duplicate_once[tx_key(number, offset)] = 1'b1;
            duplicates++;
          end
          2: begin
            tx_reorder_once[tx_key(number, offset)] = 1'b1;
            reorders++;
          end
          default: ;
        endcase
      end
      tx_conns[number].hold = 1'b1;
      tx_post(number, segments * mss);
      tx_wait_sent("tx_impair", 200_000);
      tx_wait_quiet(2000);
      tx_flush_stash(number);
      tx_release_held(number);
      tx_wait_delivered("tx_impair", 600_000);
      $display("[%0d] round %0d: %0d segments, model cwnd %0d ssthresh %0d", cycle, round, segments,
               tx_models[number].cwnd, tx_models[number].ssthresh);
    end
    $display("[%0d] tx_impair: %0d losses, %0d duplicates, %0d reorders, %0d retransmissions", cycle, losses,
             duplicates, reorders, tx_conns[number].retransmits);
    if (losses == 0) tx_fail("tx_impair: no segment was lost, so recovery was not exercised");
    tx_finish("tx_impair", tx_conns[number].retransmits);
  endtask

  // TEST: RETRANSMISSION AHEAD OF QUEUED NEW DATA
  // Nineteen connections with three quanta each fill the scheduler and the
  // segmentation queues with new-data grants. Connection B loses one segment
  // and its ACKs are held until it has sent everything, so its third
  // duplicate ACK meets queues still holding more than a megabyte. Its
  // retransmission must leave long before that data could drain.
  localparam int unsigned TxBusyConns = 19;
  localparam longint TxBusyBytes = 3 * 65_536;
  localparam longint TxRetxBound = 4000;   // cycles from the third duplicate ACK to the retransmission
  localparam longint TxQueuedFloor = 512 * 1024;

  longint tx_queued_at_retx = -1;

  task automatic test_tx_retx_first();
    int unsigned b;
    longint      mss;
    longint      lost;
    b = 60;
    mss = 1460;
    lost = 5 * mss;
    tx_start("tx_retx_first");
    for (int n = 0; n < TxBusyConns; n++) tx_plan(40 + n, n % Ports, 18, 1460, 1'b0, 0, 1'b0);
    tx_plan(b, 0, 17, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    for (int n = 0; n < TxBusyConns; n++) tx_post(40 + n, TxBusyBytes);
    tx_conns[b].hold = 1'b1;
    tx_drop_once[tx_key(b, lost)] = 1'b1;
    tx_post(b, 20 * mss);
    begin
      longint unsigned begun;
      begun = cycle;
      while (tx_conns[b].sent_end < tx_conns[b].posted && cycle - begun < 400_000) @(negedge clk);
      if (tx_conns[b].sent_end < tx_conns[b].posted) tx_fail("tx_retx_first: conn B did not send its data");
    end
    tx_retx_delay = -1;
    tx_release_held(b);
    tx_wait_delivered("tx_retx_first", 1_000_000);

    $display("[%0d] FIGURE tx_retx_first retransmission %0d cycles after the third duplicate ACK, %0d bytes of new data queued",
             cycle, tx_retx_delay, tx_queued_at_retx);
    if (tx_retx_delay < 0) tx_fail("tx_retx_first: no fast retransmission seen");
    else if (tx_retx_delay > TxRetxBound)
      tx_fail($sformatf("tx_retx_first: retransmission %0d cycles after the third duplicate ACK, bound %0d",
                        tx_retx_delay, TxRetxBound));
    if (tx_queued_at_retx < TxQueuedFloor)
      tx_fail($sformatf("tx_retx_first: only %0d bytes queued behind the retransmission, the test needs %0d",
                        tx_queued_at_retx, TxQueuedFloor));
    tx_expect_retransmissions(b, {lost});
    for (int n = 0; n < TxBusyConns; n++) tx_expect_retransmissions(40 + n, tx_none);
    tx_finish("tx_retx_first", 1);
  endtask

  // TEST: DELAYED ACK
  // The connection has data in flight with an RTO 100,000 ticks away when
  // the peer sends 100 bytes without PSH, so the delayed ACK is armed far
  // ahead of the connection's timer entry. The ACK must leave within
  // 8 cycles per connection of the build, plus the time to place and
  // confirm the bytes, and acknowledge exactly them. The ACK gate releases
  // delayed ACKs on its own sweep, so DACK_TICKS is not visible here.
  localparam logic [15:0] RegDackTicks = 16'h05C;
  localparam int unsigned TxDackTicks = 100;
  localparam int unsigned TxFarRtoTicks = 100_000;
  localparam int unsigned TxPeerBytes = 100;
  localparam int unsigned TxConfirmCycles = 2000;  // peer segment in, bytes placed and confirmed

  longint unsigned tx_dack_cycle = 0;
  logic [31:0]     tx_dack_wanted = '0;
  bit              tx_dack_watch = 1'b0;

  task automatic test_tx_dack();
    int unsigned                number;
    flt_ref_tx_pkg::tx_header_t h;
    bytes_t                     payload;
    bytes_t                     frame;
    effect_t                    effect;
    int unsigned                id;
    longint unsigned            sent_cycle;
    longint                     delay;
    longint                     bound;
    bit                         idle;
    string                      label;
    number = 17;
    idle = $test$plusargs("dack_idle");
    if (idle) label = "tx_dack_idle";
    else label = "tx_dack";
    tx_start(label, TxTickCycles, TxFarRtoTicks);
    reg_write(RegDackTicks, TxDackTicks);
    tx_plan(number, Ports - 1, 16, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_conns[number].hold = 1'b1;

    // +dack_idle leaves out the data in flight, so the delayed ACK is the only timer
    if (!idle) begin
      tx_post(number, 4 * 1460);
      tx_wait_sent(label, 100_000);
    end
    tx_wait_quiet(1000);

    // 100 bytes from the peer
    h = tx_conns[number].fields;
    h.dst_mac = tx_conns[number].fields.src_mac;
    h.src_mac = tx_conns[number].fields.dst_mac;
    h.src_ip = tx_conns[number].fields.dst_ip;
    h.dst_ip = tx_conns[number].fields.src_ip;
    h.src_port = tx_conns[number].fields.dst_port;
    h.dst_port = tx_conns[number].fields.src_port;
    h.ip_id = 16'h0;
    h.seq = tx_conns[number].peer_seq;
    h.ack = tx_seq(number, 0);
    h.flags = 8'h10;
    h.window = tx_conns[number].window_field;
    for (int i = 0; i < TxPeerBytes; i++) payload.push_back(8'(i * 7 + 1));
    frame = flt_ref_tx_pkg::build_segment(h, payload);
    flt_ref_tx_pkg::finish_frame(frame);
    id = next_id++;
    effect = '0;
    effect[CTR_RX_FRAMES] = 1'b1;
    frame_effect[id] = effect;
    tx_dack_wanted = h.seq + TxPeerBytes;
    tx_dack_cycle = 0;
    tx_dack_watch = 1'b1;
    void'(tx_models[number].ack(h.ack, h.window, 1'b0));
    sent_cycle = cycle;
    port_queue[tx_conns[number].port].push_back(frame);
    port_error_queue[tx_conns[number].port].push_back(1'b0);
    port_id_queue[tx_conns[number].port].push_back(id);
    tx_conns[number].segments_in++;
    tx_conns[number].bytes_in += TxPeerBytes;

    bound = 8 * MaxConns + TxConfirmCycles;
    while (tx_dack_cycle == 0 && cycle - sent_cycle < 2 * bound) @(negedge clk);
    delay = longint'(tx_dack_cycle) - longint'(sent_cycle);
    if (tx_dack_cycle == 0)
      tx_fail($sformatf("tx_dack: no ACK of the peer's %0d bytes within %0d cycles", TxPeerBytes, 2 * bound));
    else begin
      $display("[%0d] FIGURE tx_dack delayed ACK %0d cycles after the peer's segment (bound %0d)", cycle, delay,
               bound);
      if (delay > bound)
        tx_fail($sformatf("tx_dack: delayed ACK after %0d cycles, bound %0d", delay, bound));
    end

    // the peer's later ACKs follow its data
    tx_conns[number].peer_seq += TxPeerBytes;
    tx_conns[number].fields.ack += TxPeerBytes;
    tx_release_held(number);
    tx_wait_delivered(label, 200_000);
    tx_expect_retransmissions(number, tx_none);
    tx_finish(label, 0);
  endtask

  // TEST: EVERY CONNECTION ON THE TIMER WHEEL
  // All 4,096 connections send one segment, every first transmission is
  // lost, and the RTO is longer than the time the first transmissions take,
  // so every retransmission timer is armed at once. Each connection must be
  // retransmitted exactly once, no earlier than its RTO, and in the order
  // the timers were armed, where connections armed more than two ticks apart
  // must not swap.
  localparam int unsigned TxWheelRtoTicks = 2500;
  localparam int unsigned TxArmToWire = 1000;  // the timer starts at the grant, a read latency before the wire
  localparam int unsigned TxWheelBytes = 200;

  task automatic test_tx_wheel(int unsigned count);
    int unsigned     rto_ticks;
    longint unsigned retx_order[$];
    longint unsigned first_last;
    longint unsigned retx_first;
    longint unsigned slowest;
    int unsigned     inversions;
    int unsigned     sample[4];
    if (!$value$plusargs("wheel_rto=%d", rto_ticks)) rto_ticks = TxWheelRtoTicks;
    tx_start("tx_wheel", TxTickCycles, rto_ticks);
    tx_conn_first.delete();
    tx_conn_last.delete();
    tx_frame_end.delete();
    tx_frame_wire.delete();
    tx_frame_conn.delete();
    tx_log_frames = 1'b1;
    for (int n = 0; n < count; n++) begin
      tx_plan(n, n % Ports, 12, 1460, 1'b0, 0, 1'b0);
      tx_conns[n].drop_from = 0;
    end
    install_all(tx_numbers);
    foreach (tx_numbers[i]) tx_post(tx_numbers[i], TxWheelBytes);
    tx_progress("tx_wheel posted", 0);
    tx_wait_delivered("tx_wheel", longint'(rto_ticks) * TxTickCycles * 4 + 400_000);
    tx_log_frames = 1'b0;

    // every timer armed before the first expiry
    first_last = 0;
    retx_first = '1;
    slowest = 0;
    foreach (tx_numbers[i]) begin
      int unsigned n;
      n = tx_numbers[i];
      if (!tx_conn_first.exists(n) || !tx_rto_log.exists(n)) begin
        tx_fail($sformatf("tx_wheel: conn %0d has no %s", n, tx_conn_first.exists(n) ? "timeout" : "first segment"));
        continue;
      end
      if (tx_conn_first[n] > first_last) first_last = tx_conn_first[n];
      if (tx_rto_log[n] < retx_first) retx_first = tx_rto_log[n];
      if (tx_rto_log[n] - tx_conn_first[n] > slowest) slowest = tx_rto_log[n] - tx_conn_first[n];
      if (tx_rto_log[n] - tx_conn_first[n] < longint'(rto_ticks - 1) * TxTickCycles - TxArmToWire)
        tx_fail($sformatf("tx_wheel: conn %0d retransmitted %0d cycles after its first segment, RTO %0d cycles", n,
                          tx_rto_log[n] - tx_conn_first[n], rto_ticks * TxTickCycles));
      tx_expect_retransmissions(n, {longint'(0)});
    end
    if (first_last >= retx_first)
      tx_fail($sformatf("tx_wheel: the first timeout at %0d came before the last first segment at %0d", retx_first,
                        first_last));

    // order of expiry against order of arming
    foreach (tx_numbers[i]) if (tx_rto_log.exists(tx_numbers[i])) retx_order.push_back((tx_rto_log[tx_numbers[i]] << 20) | tx_numbers[i]);
    retx_order.sort();
    inversions = 0;
    for (int i = 1; i < retx_order.size(); i++) begin
      int unsigned earlier;
      int unsigned later;
      earlier = retx_order[i-1] & 20'hFFFFF;
      later = retx_order[i] & 20'hFFFFF;
      if (tx_conn_first[earlier] > tx_conn_first[later] + 2 * TxTickCycles) begin
        if (inversions < 5)
          tx_fail($sformatf("tx_wheel: conn %0d (armed at %0d) expired before conn %0d (armed at %0d)", earlier,
                            tx_conn_first[earlier], later, tx_conn_first[later]));
        inversions++;
      end
    end
    $display("[%0d] FIGURE tx_wheel %0d timers armed by cycle %0d, first expiry at %0d, longest first segment to retransmission %0d cycles, %0d order inversions",
             cycle, retx_order.size(), first_last, retx_first, slowest, inversions);

    // RETRIEVE of a few connections
    tx_wait_quiet(2000);
    sample = '{0, 1, count / 2, count - 1};
    foreach (sample[i]) tx_retrieve(sample[i]);
    tx_check_capture("tx_wheel", count);
    transmit_on = 1'b0;
  endtask

  // TEST: CONGESTION AVOIDANCE OVER MANY ROUND TRIPS
  // One connection installed at cwnd = ssthresh = 2 SMSS, so every ACK of new
  // data is in congestion avoidance, with an ACK for each segment and no loss.
  // RETRIEVE must write the model's cwnd after at least TxCaRounds round trips.
  localparam int unsigned TxCaMss = 536;
  localparam int unsigned TxCaRounds = 100;
  localparam longint      TxCaBytes = 3_600_000;

  task automatic test_tx_ca();
    int unsigned number;
    string       label;
    number = 44;
    label = "tx_ca";
    tx_start(label);
    tx_policy = TX_ACK_EACH;
    tx_plan(number, 0, 22, TxCaMss, 1'b0, 0, 1'b0);
    conns[number].block.cwnd = 32'(2 * TxCaMss);
    conns[number].block.ssthresh = 32'(2 * TxCaMss);
    tx_set_peer_window(number, longint'(conns[number].block.peer_window));
    tx_conns[number].cwnd_edge = 2 * TxCaMss;
    tx_install_all();
    for (longint posted = 0; posted < TxCaBytes; posted += 500_000)
      tx_post(number, (TxCaBytes - posted < 500_000) ? TxCaBytes - posted : 500_000);
    tx_wait_delivered(label, 3_000_000);
    tx_expect_retransmissions(number, tx_none);
    $display("[%0d] FIGURE tx_ca %.1f round trips in congestion avoidance, model cwnd %0d, %s", cycle, tx_ca_rounds,
             tx_models[number].cwnd, flt_ref_tx_pkg::tx_sender::byte_counting ? "byte counting" : "ratio form");
    if (tx_ca_rounds < real'(TxCaRounds))
      tx_fail($sformatf("tx_ca: %.1f round trips in congestion avoidance, at least %0d wanted", tx_ca_rounds,
                        TxCaRounds));
    tx_finish(label, 0);
  endtask

  // TEST: RECOVERY POINT OF FAST RECOVERY
  // Reads answered after 300 to 533 cycles keep the grants far ahead of the
  // wire when the third duplicate ACK comes in. Recovery ends at the first
  // ACK that covers what had been sent when it began (RFC 6582 section 3.2),
  // so the lost segment is the only one sent twice, and no segment goes
  // out again after the peer has acknowledged it. The stream ends at the
  // highest snd_una + cwnd the model reaches before the loss, so new data
  // never waits on the model's cwnd after recovery. The peer answers at
  // once, so the model's FlightSize at the third duplicate ACK lacks the
  // segments that left while that ACK was on its way in, and RETRIEVE is
  // not compared with the model's cwnd and ssthresh.
  task automatic test_tx_recover();
    int unsigned number;
    longint      mss;
    number = 12;
    mss = 1460;
    tx_start("tx_recover");
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    tx_plan(number, 0, 17, 1460, 1'b0, 0, 1'b0);
    conns[number].block.cwnd = 32'd58_400;
    tx_set_peer_window(number, 262_144);
    tx_conns[number].window_field = 16'd1024;  // 256 KiB at scale 8
    tx_conns[number].cwnd_edge = 58_400;
    tx_install_all();
    tx_stale_check = 1'b1;
    tx_drop_once[tx_key(number, 3 * mss)] = 1'b1;
    tx_post(number, 48 * mss);
    tx_wait_delivered("tx_recover", 600_000);
    $display("[%0d] FIGURE tx_recover %0d retransmissions, %0d of them of bytes the peer had acknowledged", cycle,
             tx_conns[number].retransmits, tx_stale_resends);
    tx_expect_retransmissions(number, {3 * mss});
    tx_finish("tx_recover", 1, 1'b0);
  endtask

  // TEST: SEND RING REUSED BEHIND A TIMEOUT
  // The peer takes every segment but holds its ACK until the retransmission
  // timer has fired, then sends one cumulative ACK 0 to 1,500 cycles later.
  // The timer starts with the flight's first segment, or with the last ACK
  // when that ACK left bytes unacknowledged, so it has fired by a deadline
  // the bench computes. The model takes the timeout there, because its
  // go-back segment is dropped when the ACK passes it in the queue. The
  // host refills the ring as soon as a completion reports the new snd_una,
  // so a go-back read after that report would fetch the host's next bytes.
  // The byte check of every segment and the ring-read check catch that.
  localparam int unsigned TxReuseRingLog2 = 15;
  localparam int unsigned TxReuseRings = 2;
  localparam int unsigned TxReuseTickCycles = 10;
  localparam longint      TxReuseRace = 300;    // ingress and pipeline latency of an ACK
  localparam longint      TxReuseFiring = 128;  // tick rounding, arm and firing latency of the timer

  // timeout at its deadline
  function automatic void tx_timeout_due(int unsigned number);
    if (!tx_models[number].timeout()) return;
    tx_conns[number].timeouts++;
    tx_rto_log[number] = cycle;
  endfunction

  task automatic test_tx_reuse();
    int unsigned     number;
    int unsigned     rto_ticks;
    longint          ring;
    longint          total;
    longint unsigned flight_seen;
    longint unsigned deadline;
    longint unsigned release_at;
    longint unsigned released;
    longint unsigned begun;
    number = 21;
    ring = longint'(1) << TxReuseRingLog2;
    total = TxReuseRings * ring;
    rto_ticks = $urandom_range(600, 300);
    tx_start("tx_reuse", TxReuseTickCycles, rto_ticks, rto_ticks);
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    tx_plan(number, Ports - 1, TxReuseRingLog2, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_ring_check = 1'b1;
    tx_race_cycles = TxReuseRace;
    tx_timer_timeouts = 1'b1;
    tx_conns[number].hold = 1'b1;
    tx_post(number, ring);

    flight_seen = 0;
    deadline = 0;
    release_at = 0;
    released = 0;
    begun = cycle;
    while ((tx_conns[number].posted < total || !tx_conn_delivered(number)) && cycle - begun < 1_000_000) begin
      @(negedge clk);

      // timer of a flight
      if (tx_flight_cycle.exists(number) && tx_flight_cycle[number] != flight_seen) begin
        flight_seen = tx_flight_cycle[number];
        deadline = flight_seen;
        if (released != 0 && released + TxReuseRace > deadline) deadline = released + TxReuseRace;
        deadline += rto_ticks * TxReuseTickCycles + TxReuseFiring;
      end

      // one cumulative ACK after each timeout
      if (deadline != 0 && cycle >= deadline) begin
        deadline = 0;
        tx_timeout_due(number);
        release_at = cycle + $urandom_range(1500);
      end
      // An ACK with nothing new is skipped, because the engine may count it as a duplicate where the model does not
      if (release_at != 0 && cycle >= release_at) begin
        release_at = 0;
        if (tx_held.exists(number)) tx_held[number].delete();
        if (tx_conns[number].delivered > tx_conns[number].acked) begin
          tx_release_ack(number, tx_conns[number].delivered);
          released = cycle;
          // an ACK below the highest byte sent restarts the timer
          if (tx_conns[number].sent_end > tx_conns[number].acked)
            deadline = released + TxReuseRace + rto_ticks * TxReuseTickCycles + TxReuseFiring;
        end
      end

      // refill up to one ring above the reported snd_una
      if (tx_reported.exists(number) && tx_conns[number].posted < total &&
          tx_reported[number] + ring > tx_conns[number].posted) begin
        longint bytes;
        bytes = tx_reported[number] + ring - tx_conns[number].posted;
        if (bytes > total - tx_conns[number].posted) bytes = total - tx_conns[number].posted;
        tx_post(number, bytes, 1'b1);
      end
    end
    if (tx_conns[number].posted < total || !tx_conn_delivered(number))
      tx_fail($sformatf("tx_reuse: %0d of %0d bytes acknowledged after %0d cycles", tx_conns[number].acked, total,
                        cycle - begun));
    $display("[%0d] FIGURE tx_reuse RTO %0d ticks: %0d timeouts (%0d go-backs behind their ACK), %0d retransmissions, %0d stale ring reads",
             cycle, rto_ticks, tx_conns[number].timeouts, tx_raced, tx_conns[number].retransmits, tx_stale_reads);
    if (tx_conns[number].timeouts == 0) tx_fail("tx_reuse: no timeout, so no go-back ran beside a refill");

    // a timer that fired as the last ACK went in still resends
    tx_wait_quiet(2000);
    tx_finish("tx_reuse", tx_conns[number].retransmits);
  endtask

  // TEST: TIMER OF A FLIGHT THAT HAS NOT LEFT
  // RTO_INITIAL, RTO_MIN and RTO_MAX are all 63 ticks of 16 cycles, and the
  // peer acknowledges each segment at once. The timer starts when a segment
  // leaves (RFC 6298 5.1) and each ACK of new data restarts it (5.3), so no
  // timeout may come sooner than one RTO after either, and nothing the
  // peer has acknowledged may be sent again.
  localparam int unsigned TxFlightRtoTicks = 63;
  localparam int unsigned TxFlightTickCycles = 16;
  localparam longint      TxFlightSlack = 96;  // egress latency of a first beat and two ticks of rounding

  task automatic test_tx_rto_flight();
    int unsigned number;
    number = 31;
    tx_start("tx_rto_flight", TxFlightTickCycles, TxFlightRtoTicks, TxFlightRtoTicks);
    tx_plan(number, 0, 18, 4000, 1'b0, 0, 1'b0);
    conns[number].block.cwnd = 32'd40_000;
    tx_set_peer_window(number, longint'(conns[number].block.peer_window));
    tx_conns[number].cwnd_edge = 40_000;
    tx_install_all();
    tx_stale_check = 1'b1;
    tx_timer_check = 1'b1;
    tx_timer_floor = longint'(TxFlightRtoTicks * TxFlightTickCycles) - TxFlightSlack;
    tx_post(number, 200_000);
    tx_wait_delivered("tx_rto_flight", 1_000_000);
    $display("[%0d] FIGURE tx_rto_flight %0d timeouts, %0d early, %0d retransmissions, %0d of them of acknowledged bytes",
             cycle, tx_conns[number].timeouts, tx_early_timeouts, tx_conns[number].retransmits, tx_stale_resends);
    tx_finish("tx_rto_flight", tx_conns[number].retransmits);
  endtask

  // DISPATCH
  localparam string TransmitTests[17] = '{"tx_basic", "tx_rto", "tx_dupack", "tx_partial", "tx_rate1",
                                          "tx_rate4096", "tx_zero_window", "tx_slverr", "tx_rfc1624",
                                          "tx_impair", "tx_retx_first", "tx_dack", "tx_wheel", "tx_ca",
                                          "tx_recover", "tx_reuse", "tx_rto_flight"};

  function automatic bit is_transmit_test(string test);
    foreach (TransmitTests[i]) if (TransmitTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned tx_code = 0;
  bit          tx_done = 1'b0;

  task automatic run_transmit_test(string test);
    foreach (TransmitTests[i]) if (TransmitTests[i] == test) tx_code = i + 1;
    wait (tx_done);
  endtask

  initial begin
    wait (tx_code == 1);
    test_tx_basic();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 2);
    test_tx_rto();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 3);
    test_tx_dupack();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 4);
    test_tx_partial();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 5);
    test_tx_rate1();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 6);
    test_tx_rate_many(MaxConns);
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 7);
    test_tx_zero_window();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 8);
    test_tx_slverr();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 9);
    test_tx_rfc1624();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 10);
    test_tx_impair();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 11);
    test_tx_retx_first();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 12);
    test_tx_dack();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 13);
    test_tx_wheel(MaxConns);
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 14);
    test_tx_ca();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 15);
    test_tx_recover();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 16);
    test_tx_reuse();
    tx_done = 1'b1;
  end

  initial begin
    wait (tx_code == 17);
    test_tx_rto_flight();
    tx_done = 1'b1;
  end
