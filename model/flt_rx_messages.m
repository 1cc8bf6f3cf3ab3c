-- SIZES
const
  STREAM: 4;          -- units in the peer's stream, one write burst each
  FRAMES: 2;          -- frames between header phase and commit
  JOBS: 4;            -- ring-data job queue entries
  BURSTS: 2;          -- outstanding write bursts
  ISLANDS: 2;
  ABORTS: 0;          -- reinstalls under traffic, the second generation runs fault free

-- RULE SELECTION
-- False selects the simpler rule of each pair, which fails
  SPECULATION_CHAIN: true;
  READ_FAIL_ROLLS_BACK: true;
  DIGEST_WITH_BURST: true;
  ACK_GATE_THRESHOLD: true;

type
  seq_t: 0..STREAM;
  unit_t: 0..STREAM-1;
  frame_index_t: 0..FRAMES-1;
  frame_count_t: 0..FRAMES;
  job_index_t: 0..JOBS-1;
  job_count_t: 0..JOBS;
  burst_index_t: 0..BURSTS-1;
  burst_count_t: 0..BURSTS;
  island_index_t: 0..ISLANDS-1;
  island_count_t: 0..ISLANDS;
  gen_t: 0..1;

  data_t: enum { GOOD, BAD };
  event_t: enum { EV_NONE, EV_PLACE_FAIL, EV_READ_FAIL };

  frame_t: record
    first: unit_t;
    last: seq_t;        -- one past the final unit
    corrupt: boolean;
    speculated: boolean;  -- its speculative job is still live
    gen: gen_t;
  end;

  job_t: record
    first: seq_t;
    last: seq_t;
    next: seq_t;
    speculative: boolean;
    committed: boolean;
    data_ok: boolean;
    halted: boolean;    -- read error in a speculative job, frame fails at commit
  end;

  burst_t: record
    first: unit_t;
    live: boolean;
    committed: boolean;
    data_ok: boolean;
    gen: gen_t;
    job_first: seq_t;   -- saved digest start, kept only without DIGEST_WITH_BURST
  end;

  island_t: record
    first: seq_t;
    last: seq_t;
  end;

var
  -- PEER AND INGRESS
  frame: array [frame_index_t] of frame_t;
  frame_count: frame_count_t;
  corrupt_budget: 0..1;
  fault_budget: 0..1;
  abort_budget: 0..1;
  gen: gen_t;

  -- FLT_CONN
  rcv_nxt: seq_t;
  island: array [island_index_t] of island_t;
  island_count: island_count_t;
  paused: boolean;
  event: event_t;
  event_seq: seq_t;

  -- FLT_PLACE
  spec: seq_t;
  committed: seq_t;
  written: seq_t;
  failing: boolean;     -- error seen, rollback not yet back from flt_conn
  job: array [job_index_t] of job_t;
  job_count: job_count_t;
  crc_run: seq_t;       -- stream position the running digest covers
  crc_lost: boolean;
  crc_committed: seq_t;
  gate_valid: boolean;
  gate_threshold: seq_t;
  gate_newest: seq_t;

  -- AXI AND HOST MEMORY
  burst: array [burst_index_t] of burst_t;
  burst_count: burst_count_t;
  ring: array [unit_t] of data_t;

  -- PEER VIEW AND CHECKS
  acked: seq_t;
  request_newest: seq_t;  -- 0 when every request is served
  request_deadline: seq_t;  -- 0 until latched

-- POINTERS

function confirmed(): seq_t;
begin
  if committed < written then
    return committed;
  end;
  return written;
end;

function min_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a < b then
    return a;
  end;
  return b;
end;

function max_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a > b then
    return a;
  end;
  return b;
end;

-- ACK GATE

procedure send_ack(number: seq_t);
begin
  assert number <= confirmed() "ACK beyond the confirmed pointer";
  if number > acked then
    acked := number;
  end;
  if request_newest != 0 & acked >= request_newest then
    request_newest := 0;
  end;
  request_deadline := 0;
end;

procedure gate_check();
var
  level: seq_t;
begin
  level := confirmed();
  if gate_valid & level >= gate_threshold then
    if ACK_GATE_THRESHOLD then
      send_ack(level);
      if gate_newest > level then
        gate_threshold := gate_newest;
      else
        gate_valid := false;
        undefine gate_threshold;
        undefine gate_newest;
      end;
    else
      send_ack(gate_threshold);
      gate_valid := false;
      undefine gate_threshold;
    end;
  end;

  -- latch the bound for the oldest unserved request
  if request_newest != 0 & request_deadline = 0 & level > acked then
    request_deadline := request_newest;
  end;
end;

procedure ack_request(number: seq_t);
begin
  if ACK_GATE_THRESHOLD then
    if gate_valid then
      gate_newest := max_seq(gate_newest, number);
    else
      gate_valid := true;
      gate_threshold := number;
      gate_newest := number;
    end;
  else
    gate_valid := true;
    gate_threshold := number;
  end;
  if number > acked then
    request_newest := max_seq(request_newest, number);
  end;
  gate_check();
end;

procedure gate_clear();
begin
  gate_valid := false;
  undefine gate_threshold;
  undefine gate_newest;
  request_newest := 0;
  request_deadline := 0;
end;

-- QUEUES

procedure frame_pop();
begin
  for i: frame_index_t do
    if i < FRAMES - 1 then
      frame[i] := frame[i + 1];
    end;
  end;
  undefine frame[FRAMES - 1];
  frame_count := frame_count - 1;
end;

procedure job_remove(index: job_index_t);
begin
  for i: job_index_t do
    if i >= index & i < JOBS - 1 then
      job[i] := job[i + 1];
    end;
  end;
  undefine job[JOBS - 1];
  job_count := job_count - 1;
end;

procedure job_push(first: seq_t; last: seq_t; speculative: boolean; data_ok: boolean);
begin
  assert job_count < JOBS "job queue overflow";
  job[job_count].first := first;
  job[job_count].last := last;
  job[job_count].next := first;
  job[job_count].speculative := speculative;
  job[job_count].committed := !speculative;
  job[job_count].data_ok := data_ok;
  job[job_count].halted := false;
  job_count := job_count + 1;
end;

procedure burst_pop();
begin
  for i: burst_index_t do
    if i < BURSTS - 1 then
      burst[i] := burst[i + 1];
    end;
  end;
  undefine burst[BURSTS - 1];
  burst_count := burst_count - 1;
end;

-- Index of the oldest job that still has bursts to issue, JOBS when none.
function issuing_job(): job_count_t;
begin
  for i: job_index_t do
    if i < job_count then
      if job[i].next < job[i].last then
        return i;
      end;
    end;
  end;
  return JOBS;
end;

-- A halted job holds back the younger ones until its frame is rejected
function can_issue(): boolean;
var
  index: job_count_t;
begin
  index := issuing_job();
  if index = JOBS then
    return false;
  end;
  return !job[index].halted;
end;

-- CANCEL AND ROLLBACK

-- Drop every job that has not committed and stop its outstanding bursts.
-- Written falls back to the first dropped byte, and the digest to the start
-- of the oldest dropped job that ran.
procedure cancel_speculation();
var
  index: job_count_t;
  dropped: boolean;
  level: seq_t;
begin
  level := confirmed();
  dropped := false;
  index := 0;
  while index < job_count do
    if job[index].speculative & !job[index].committed then
      if !dropped then
        written := min_seq(written, job[index].first);
        if job[index].next > job[index].first then
          crc_run := job[index].first;
        end;
        dropped := true;
      end;
      job_remove(index);
    else
      index := index + 1;
    end;
  end;

  for i: burst_index_t do
    if i < burst_count then
      if !burst[i].committed then
        burst[i].live := false;
      end;
    end;
  end;

  for i: frame_index_t do
    if i < frame_count then
      frame[i].speculated := false;
    end;
  end;

  spec := rcv_nxt;
  assert confirmed() >= level "cancel lowers the confirmed pointer";
end;

-- Digest value for a rollback point, as each rule keeps them
procedure digest_rollback(point: seq_t);
var
  found: boolean;
begin
  if DIGEST_WITH_BURST then
    crc_run := point;
  else
    found := (crc_committed = point) | (crc_run = point);
    for i: job_index_t do
      if i < job_count then
        if job[i].first = point & job[i].next > job[i].first then
          found := true;
        end;
      end;
    end;
    for i: burst_index_t do
      if i < burst_count then
        if burst[i].job_first = point then
          found := true;
        end;
      end;
    end;
    if found then
      crc_run := point;
    else
      crc_lost := true;
    end;
  end;
end;

-- A placement failure or read error stops the connection's placement and
-- tells flt_conn where to restart.
procedure start_failure(kind: event_t);
var
  point: seq_t;
begin
  point := confirmed();
  digest_rollback(point);
  while job_count > 0 do
    job_remove(0);
  end;
  for i: burst_index_t do
    if i < burst_count then
      burst[i].live := false;
    end;
  end;
  for i: frame_index_t do
    if i < frame_count then
      frame[i].speculated := false;
    end;
  end;
  written := point;
  spec := point;
  failing := true;
  gate_clear();
  assert event = EV_NONE "second failure event";
  event := kind;
  event_seq := point;
end;

-- ISLANDS

procedure island_remove(index: island_index_t);
begin
  for i: island_index_t do
    if i >= index & i < ISLANDS - 1 then
      island[i] := island[i + 1];
    end;
  end;
  undefine island[ISLANDS - 1];
  island_count := island_count - 1;
end;

-- Merge [first, last) into the islands, placed is false when it does not fit
procedure island_insert(first: seq_t; last: seq_t; var placed: boolean);
var
  low: seq_t;
  high: seq_t;
  index: island_count_t;
  slot: island_count_t;
begin
  low := first;
  high := last;

  -- absorb overlapping or touching islands
  index := 0;
  while index < island_count do
    if island[index].first <= high & low <= island[index].last then
      low := min_seq(low, island[index].first);
      high := max_seq(high, island[index].last);
      island_remove(index);
    else
      index := index + 1;
    end;
  end;

  if island_count = ISLANDS then
    placed := false;
    return;
  end;

  -- insert in order
  slot := island_count;
  while slot > 0 & island[slot - 1].first > low do
    island[slot] := island[slot - 1];
    slot := slot - 1;
  end;
  island[slot].first := low;
  island[slot].last := high;
  island_count := island_count + 1;
  placed := true;
end;

-- RESET

procedure connection_reset();
begin
  rcv_nxt := 0;
  undefine island;
  island_count := 0;
  paused := false;
  event := EV_NONE;
  undefine event_seq;
  spec := 0;
  committed := 0;
  written := 0;
  failing := false;
  undefine job;
  job_count := 0;
  crc_run := 0;
  crc_lost := false;
  if DIGEST_WITH_BURST then
    undefine crc_committed;
  else
    crc_committed := 0;
  end;
  gate_valid := false;
  undefine gate_threshold;
  undefine gate_newest;
  acked := 0;
  request_newest := 0;
  request_deadline := 0;
end;

startstate "idle"
begin
  undefine frame;
  frame_count := 0;
  corrupt_budget := 1;
  fault_budget := 1;
  abort_budget := ABORTS;
  gen := 0;
  undefine burst;
  burst_count := 0;
  for u: unit_t do
    ring[u] := BAD;
  end;
  connection_reset();
end;

-- PEER AND HEADER PHASE

ruleset first: unit_t; length: 1..2; corrupt: boolean do
  rule "peer sends a segment"
    frame_count < FRAMES & first + length <= STREAM & first + length > acked
    & (!corrupt | corrupt_budget > 0)
  ==>
  var
    speculate: boolean;
  begin
    if corrupt then
      corrupt_budget := corrupt_budget - 1;
    end;

    speculate := !paused & !failing & first = spec & spec >= confirmed() & job_count < JOBS;

    frame[frame_count].first := first;
    frame[frame_count].last := first + length;
    frame[frame_count].corrupt := corrupt;
    frame[frame_count].speculated := speculate;
    frame[frame_count].gen := gen;
    frame_count := frame_count + 1;

    if speculate then
      job_push(first, first + length, true, !corrupt);
      spec := first + length;
    end;
  end;
end;

-- COMMIT PHASE

-- Speculative jobs and speculated frames pair up in order
function speculative_job(rank: frame_count_t): job_count_t;
var
  seen: frame_count_t;
begin
  seen := 0;
  for i: job_index_t do
    if i < job_count then
      if job[i].speculative & !job[i].committed then
        if seen = rank then
          return i;
        end;
        seen := seen + 1;
      end;
    end;
  end;
  return JOBS;
end;

procedure retire_jobs();
var
  index: job_count_t;
begin
  index := 0;
  while index < job_count do
    if job[index].committed & job[index].next = job[index].last then
      job_remove(index);
    else
      index := index + 1;
    end;
  end;
end;

rule "commit"
  frame_count > 0 & job_count < JOBS - 1
==>
var
  head: frame_t;
  index: job_count_t;
  before: seq_t;
  placed: boolean;
  place: boolean;
begin
  head := frame[0];
  frame_pop();
  place := !failing;

  if head.speculated then
    index := speculative_job(0);
    if index = JOBS then
      error "speculated frame without its job";
    end;
  end;

  if head.gen != gen | paused then
    if head.speculated then
      error "live speculation on a stopped connection";
    end;

  elsif head.corrupt then
    if head.speculated then
      cancel_speculation();
    end;

  elsif head.last <= rcv_nxt | head.first > rcv_nxt then
    -- duplicate or out of order
    if head.speculated then
      cancel_speculation();
    end;
    if head.first > rcv_nxt then
      island_insert(head.first, head.last, placed);
    end;
    if place then
      ack_request(rcv_nxt);
    end;

  else
    -- in order
    before := rcv_nxt;
    rcv_nxt := head.last;
    if head.speculated then
      job[index].committed := true;
      if job[index].next = job[index].last then
        if !DIGEST_WITH_BURST then
          crc_committed := job[index].last;
        end;
      end;
      for i: burst_index_t do
        if i < burst_count then
          if burst[i].live & burst[i].first >= job[index].first & burst[i].first < job[index].last then
            burst[i].committed := true;
          end;
        end;
      end;
    elsif place then
      job_push(before, head.last, false, true);
    end;

    -- release covered islands, drain the one reached
    while island_count > 0 & island[0].first <= rcv_nxt do
      if island[0].last > rcv_nxt then
        if place then
          job_push(rcv_nxt, island[0].last, false, true);
        end;
        rcv_nxt := island[0].last;
      end;
      island_remove(0);
    end;

    -- speculation must continue exactly where the commit ended
    if SPECULATION_CHAIN & place then
      index := speculative_job(0);
      if index < JOBS then
        if job[index].first != rcv_nxt then
          cancel_speculation();
        end;
      end;
    end;

    if place then
      committed := rcv_nxt;
      spec := max_seq(spec, rcv_nxt);
      ack_request(rcv_nxt);
    end;
  end;

  retire_jobs();
end;

-- FLT_CONN ERROR EVENTS

rule "rollback event"
  event != EV_NONE
==>
begin
  assert failing "rollback without a failure";
  assert event_seq <= rcv_nxt "rollback above rcv_nxt";
  rcv_nxt := event_seq;
  if event = EV_PLACE_FAIL then
    paused := true;
  end;
  committed := event_seq;
  spec := event_seq;
  written := min_seq(written, event_seq);
  failing := false;
  gate_clear();
  event := EV_NONE;
  undefine event_seq;
end;

rule "host resumes"
  paused & event = EV_NONE
==>
begin
  paused := false;
end;

-- PLACEMENT

procedure fail_speculative_frame(index: job_index_t);
var
  rank: frame_count_t;
  seen: frame_count_t;
  found: boolean;
begin
  rank := 0;
  for i: job_index_t do
    if i < index then
      if job[i].speculative & !job[i].committed then
        rank := rank + 1;
      end;
    end;
  end;

  seen := 0;
  found := false;
  for i: frame_index_t do
    if i < frame_count then
      if frame[i].speculated then
        if seen = rank then
          frame[i].corrupt := true;
          found := true;
        end;
        seen := seen + 1;
      end;
    end;
  end;
  assert found "halted job without its frame";
end;

ruleset read_error: boolean do
  rule "issue burst"
    can_issue() & burst_count < BURSTS & !failing & (!read_error | fault_budget > 0)
  ==>
  var
    index: job_index_t;
    position: seq_t;
  begin
    index := issuing_job();
    position := job[index].next;

    if read_error then
      fault_budget := fault_budget - 1;
      if !job[index].committed then
        -- the frame fails like a bad checksum
        job[index].halted := true;
        fail_speculative_frame(index);
      elsif READ_FAIL_ROLLS_BACK then
        start_failure(EV_READ_FAIL);
      else
        -- nothing is written, the digest steps over the unit
        crc_run := job[index].last;
        job_remove(index);
      end;

    else
      -- digest runs in stream order
      assert !crc_lost "digest has no value for the rollback point";
      assert crc_run = position "digest out of stream order";
      crc_run := position + 1;

      burst[burst_count].first := position;
      burst[burst_count].live := true;
      burst[burst_count].committed := job[index].committed;
      burst[burst_count].data_ok := job[index].data_ok;
      burst[burst_count].gen := gen;
      if !DIGEST_WITH_BURST then
        burst[burst_count].job_first := job[index].first;
      end;
      burst_count := burst_count + 1;
      job[index].next := position + 1;

      if job[index].next = job[index].last & job[index].committed then
        if !DIGEST_WITH_BURST then
          crc_committed := job[index].last;
        end;
        job_remove(index);
      end;
    end;
  end;
end;

ruleset slave_error: boolean do
  rule "write response"
    burst_count > 0 & (!slave_error | fault_budget > 0)
  ==>
  var
    head: burst_t;
  begin
    head := burst[0];

    -- memory takes writes of one AXI ID in order
    if slave_error then
      fault_budget := fault_budget - 1;
      ring[head.first] := BAD;
    elsif head.data_ok & head.gen = gen then
      ring[head.first] := GOOD;
    else
      ring[head.first] := BAD;
    end;

    if head.gen != gen then
      -- stale generation, dropped

    elsif slave_error then
      if !failing & !paused then
        start_failure(EV_PLACE_FAIL);
      end;

    elsif head.live & head.first = written then
      written := head.first + 1;
      gate_check();
    end;

    burst_pop();
  end;
end;

-- The stream end is a rest state, not a deadlock
rule "stream complete"
  confirmed() = STREAM & acked = STREAM & frame_count = 0 & burst_count = 0
==>
begin
end;

-- ABORT AND REINSTALL

rule "abort and reinstall"
  abort_budget > 0
==>
begin
  abort_budget := 0;
  corrupt_budget := 0;
  fault_budget := 0;
  gen := 1 - gen;
  for i: frame_index_t do
    if i < frame_count then
      frame[i].speculated := false;
    end;
  end;
  for u: unit_t do
    ring[u] := BAD;
  end;
  connection_reset();
end;

-- PROPERTIES

invariant "ring holds the peer's bytes below the confirmed pointer"
  forall u: unit_t do
    u >= confirmed() | ring[u] = GOOD
  end;

invariant "ACK never beyond the confirmed pointer"
  acked <= confirmed();

invariant "ACK gate serves each request within one round"
  request_deadline = 0 | confirmed() < request_deadline | acked >= request_deadline;

invariant "pointers ordered"
  confirmed() <= committed & committed <= rcv_nxt & confirmed() <= spec;

liveness "peer's stream completes"
  confirmed() = STREAM & acked = STREAM;

cover "speculative burst cancelled in flight"
  exists i: burst_index_t do i < burst_count & !burst[i].live end;

cover "rollback on its way to flt_conn"
  event != EV_NONE;

cover "ACK request waits for the confirmed pointer"
  gate_valid & confirmed() < gate_threshold;
