package tb_rtx_model_pkg;

  import flt_pkg::*;
  import flt_rtx_pkg::*;

  localparam int unsigned MaxSampleTicks = 32'h07FF_FFFF;
  localparam int unsigned HistoryValues = 4096;

  // Wheel steps a firing may wait behind a request that changed its timer
  int unsigned race_ticks = 3;

  typedef struct {
    bit          valid;
    gen_t        gen;
    bit          sampled;
    logic [31:0] srtt8;
    logic [31:0] rttvar4;
    logic [31:0] rto;
    int unsigned persist_doublings;  // for the next persist re-arm
    bit          timing;
    seq_t        time_end;
    logic [31:0] time_start;
  } rtt_t;

  typedef struct {
    bit          valid;
    gen_t        gen;
    scoreboard_t board;
  } sack_t;

  typedef struct {
    gen_t        gen;
    bit [2:0]    armed;
    logic [31:0] deadline[3];
  } timers_t;

  // One expected firing of one timer
  typedef struct {
    int          conn;
    gen_t        gen;
    int          timer;
    logic [31:0] deadline;
    bit          required;
  } firing_t;

  // MODEL STATE
  rtt_t rtt[int];
  sack_t sack[int];
  timers_t timers[int];
  firing_t firings[int][$];
  logic [31:0] ts_start[int];  // tick at the start of each timestamp value
  logic [31:0] rto_initial;
  logic [31:0] rto_min;
  logic [31:0] rto_max;

  function automatic void reset_model();
    rtt.delete();
    sack.delete();
    timers.delete();
    firings.delete();
    ts_start.delete();
  endfunction

  function automatic logic [31:0] clamp_interval(logic [31:0] interval);
    if (interval > MaxInterval) return MaxInterval;
    if (interval == 0) return 1;
    return interval;
  endfunction

  function automatic bit after_or_at(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) >= 0;
  endfunction

  // RTT AND RTO
  function automatic void apply_rtt(int conn, rtx_req_t req, logic [31:0] now, logic [31:0] ts_now,
                                    int unsigned span);
    rtt_t        e;
    bit          ts_ok;
    bit          acked;
    bit          sample;
    bit          timing_next;
    logic [31:0] r;
    logic [31:0] err;
    logic [31:0] abs_err;
    logic [31:0] rto;
    logic [32:0] doubled;
    logic [31:0] age;
    e = rtt.exists(conn) ? rtt[conn] : '{default: 0};
    if (!e.valid || e.gen != req.conn.gen) begin
      e = '{default: 0};
      e.rto = rto_initial;
    end
    e.valid = 1;
    e.gen = req.conn.gen;
    age = ts_now - req.ts_echo;
    ts_ok = req.ts_valid && age <= span;
    acked = req.ack_valid && e.timing && after_or_at(req.ack, e.time_end);
    sample = !req.backoff && (ts_ok || acked);
    if (ts_ok) r = now - ts_start[int'(req.ts_echo)];
    else r = now - e.time_start;
    if (r > MaxSampleTicks) r = MaxSampleTicks;
    timing_next = e.timing && !acked && !req.retransmit && !req.backoff;
    if (!timing_next && req.time_valid) begin
      e.time_end   = req.time_end;
      e.time_start = now;
    end
    e.timing = timing_next || req.time_valid;
    if (req.backoff) begin
      doubled = {e.rto, 1'b0};
      e.rto   = (doubled > {1'b0, rto_max}) ? rto_max : doubled[31:0];
    end else if (sample) begin
      if (!e.sampled) begin
        e.srtt8   = r << 3;
        e.rttvar4 = r << 1;
      end else begin
        err       = r - (e.srtt8 >> 3);
        abs_err   = err[31] ? -err : err;
        e.srtt8   = e.srtt8 + err;
        e.rttvar4 = e.rttvar4 + (abs_err - (e.rttvar4 >> 2));
      end
      rto = (e.srtt8 >> 3) + ((e.rttvar4 == 0) ? 32'd1 : e.rttvar4);
      if (rto < rto_min) rto = rto_min;
      if (rto > rto_max) rto = rto_max;
      e.rto     = rto;
      e.sampled = 1;
    end
    rtt[conn] = e;
  endfunction

  // SACK SCOREBOARD
  function automatic bit overlaps(sack_block_t a, sack_block_t b);
    return $signed(a.right - b.left) >= 0 && $signed(b.right - a.left) >= 0;
  endfunction

  function automatic scoreboard_t read_board(int conn, gen_t gen);
    if (sack.exists(conn) && sack[conn].valid && sack[conn].gen == gen) return sack[conn].board;
    return '0;
  endfunction

  function automatic void apply_sack(int conn, rtx_req_t req);
    scoreboard_t old_board;
    scoreboard_t board;
    sack_block_t kept      [$];
    bit          new_live  [4];
    old_board = read_board(conn, req.conn.gen);
    board = '0;
    if (!req.backoff) begin
      for (int i = 0; i < 4; i++) begin
        new_live[i] = i < req.sack_count && $signed(req.sack[i].right - req.sack[i].left) > 0 &&
            (!req.ack_valid || $signed(req.sack[i].right - req.ack) > 0);
        if (new_live[i]) kept.push_back(req.sack[i]);
      end
      for (int j = 0; j < old_board.count; j++) begin
        bit keep;
        keep = !req.ack_valid || $signed(old_board.block[j].right - req.ack) > 0;
        for (int i = 0; i < 4; i++) begin
          if (new_live[i] && overlaps(req.sack[i], old_board.block[j])) keep = 0;
        end
        if (keep) kept.push_back(old_board.block[j]);
      end
      foreach (kept[k]) begin
        if (k < 4) begin
          board.block[k] = kept[k];
          board.count++;
        end
      end
    end
    sack[conn] = '{valid: 1, gen: req.conn.gen, board: board};
  endfunction

  function automatic rtx_answer_t answer(rtx_query_t q);
    rtx_answer_t        a;
    scoreboard_t        board;
    seq_t               start;
    seq_t               stop;
    logic        [31:0] best;
    board = read_board(int'(q.conn.id), q.conn.gen);
    start = q.seq;
    for (int i = board.count - 1; i >= 0; i--) begin
      if ($signed(
              q.seq - board.block[i].left
          ) >= 0 && $signed(
              board.block[i].right - q.seq
          ) > 0) begin
        start = board.block[i].right;
      end
    end
    stop = q.end_seq;
    best = q.end_seq - start;
    for (int i = 0; i < board.count; i++) begin
      logic [31:0] offset;
      offset = board.block[i].left - start;
      if (!offset[31] && offset != 0 && offset < best) begin
        best = offset;
        stop = board.block[i].left;
      end
    end
    if ($signed(q.end_seq - start) <= 0) begin
      start = q.end_seq;
      stop  = q.end_seq;
    end
    a.conn = q.conn;
    a.seq = start;
    a.end_seq = stop;
    a.board = board;
    return a;
  endfunction

  // TIMERS
  function automatic void retire(int conn, int timer, logic [31:0] now);
    timers_t t;
    t = timers[conn];
    if (!t.armed[timer]) return;
    foreach (firings[conn][k]) begin
      if (firings[conn][k].timer == timer && firings[conn][k].gen == t.gen
          && firings[conn][k].deadline == t.deadline[timer] && firings[conn][k].required) begin
        if (after_or_at(now + race_ticks, t.deadline[timer])) begin
          firings[conn][k].required = 0;
        end else begin
          firings[conn].delete(k);
        end
        break;
      end
    end
    timers[conn].armed[timer] = 0;
  endfunction

  // RFC 9293 section 3.8.6.1: each re-arm after a probe doubles the interval, up to the RTO maximum
  // or the configured interval if that is larger
  function automatic logic [31:0] persist_interval(int conn, rtx_req_t req);
    longint unsigned base;
    longint unsigned limit;
    longint unsigned interval;
    int unsigned     doublings;
    base = longint'(clamp_interval(req.persist_interval));
    limit = base > longint'(rto_max) ? base : longint'(rto_max);
    doublings = req.persist_backoff ? rtt[conn].persist_doublings : 0;
    interval = base;
    for (int i = 0; i < doublings && interval < limit; i++) interval = interval * 2;
    if (interval > limit) interval = limit;
    rtt[conn].persist_doublings = doublings < 31 ? doublings + 1 : 31;
    return 32'(interval);
  endfunction

  function automatic void apply_timers(int conn, rtx_req_t req, logic [31:0] now);
    if (!timers.exists(conn)) timers[conn] = '{gen: 0, armed: 0, deadline: '{0, 0, 0}};
    if (!firings.exists(conn)) firings[conn] = {};
    if (timers[conn].gen != req.conn.gen) begin
      for (int timer = 0; timer < 3; timer++) retire(conn, timer, now);
      timers[conn].gen = req.conn.gen;
    end
    for (int timer = 0; timer < 3; timer++) begin
      logic [31:0] deadline;
      if (req.timer_op[timer] == TOP_ARM ||
          (timer == TimerRto && req.timer_op[timer] == TOP_START && !timers[conn].armed[timer])) begin
        retire(conn, timer, now);
        case (timer)
          TimerRto:  deadline = now + rtt[conn].rto;
          TimerDack: deadline = now + clamp_interval(req.dack_interval);
          default:   deadline = now + persist_interval(conn, req);
        endcase
        timers[conn].armed[timer] = 1;
        timers[conn].deadline[timer] = deadline;
        firings[conn].push_back('{conn: conn, gen: req.conn.gen, timer: timer,
                                deadline: deadline, required: 1});
      end else if (req.timer_op[timer] == TOP_CANCEL) begin
        retire(conn, timer, now);
      end
    end
  endfunction

  // One request, at the cycle it is accepted
  function automatic void process(rtx_req_t req, logic [31:0] now, logic [31:0] ts_now,
                                  int unsigned span);
    int conn;
    conn = int'(req.conn.id);
    apply_rtt(conn, req, now, ts_now, span);
    apply_sack(conn, req);
    apply_timers(conn, req, now);
  endfunction

  // Matches a timer event against the expected firings. Returns an empty string when it fits.
  function automatic string take_event(rtx_event_t ev, logic [31:0] now, output int late);
    int          conn;
    logic [31:0] group;
    bit          have_group;
    conn = int'(ev.conn.id);
    late = 0;
    have_group = 0;
    if (ev.expired == 0) return "event with no timer";
    for (int timer = 0; timer < 3; timer++) begin
      int found;
      if (!ev.expired[timer]) continue;
      found = -1;
      if (firings.exists(conn)) begin
        foreach (firings[conn][k]) begin
          // the armed timer first, else the latest optional firing
          if (firings[conn][k].timer == timer && firings[conn][k].gen == ev.conn.gen && after_or_at(
                  now, firings[conn][k].deadline
              ) && (!have_group || firings[conn][k].deadline == group)) begin
            if (found < 0) begin
              found = k;
            end else if (firings[conn][k].required != firings[conn][found].required) begin
              if (firings[conn][k].required) found = k;
            end else if (after_or_at(
                    firings[conn][k].deadline, firings[conn][found].deadline
                )) begin
              found = k;
            end
          end
        end
      end
      if (found < 0) begin
        return $sformatf(
            "unexpected firing of timer %0d on connection %0d gen %0d at tick %0d",
            timer,
            conn,
            ev.conn.gen,
            now
        );
      end
      group = firings[conn][found].deadline;
      have_group = 1;
      if (int'(now - group) > late) late = int'(now - group);
      if (timers.exists(
              conn
          ) && timers[conn].gen == ev.conn.gen && timers[conn].armed[timer] &&
              timers[conn].deadline[timer] == group) begin
        timers[conn].armed[timer] = 0;
      end
      firings[conn].delete(found);
    end
    return "";
  endfunction

  // Optional firings that can no longer come
  function automatic void purge(logic [31:0] now, int unsigned slack);
    foreach (firings[conn]) begin
      for (int k = firings[conn].size() - 1; k >= 0; k--) begin
        if (!firings[conn][k].required && $signed(
                now - firings[conn][k].deadline
            ) > $signed(
                slack
            )) begin
          firings[conn].delete(k);
        end
      end
    end
  endfunction

  // Required firings whose deadline passed more than slack ticks ago
  function automatic int overdue(logic [31:0] now, int unsigned slack, output string first);
    int count;
    count = 0;
    first = "";
    foreach (firings[conn]) begin
      foreach (firings[conn][k]) begin
        if (firings[conn][k].required && $signed(
                now - firings[conn][k].deadline
            ) > $signed(
                slack
            )) begin
          if (count == 0) begin
            first = $sformatf(
                "connection %0d timer %0d deadline %0d",
                conn,
                firings[conn][k].timer,
                firings[conn][k].deadline
            );
          end
          count++;
        end
      end
    end
    return count;
  endfunction

endpackage
