-- SIZES
const
  CONNS: 2;
  TABLES: 3;          -- connection state, island record, placement context
  VALUES: 4;          -- versions a record can hold, counted modulo
  STAGES: 6;          -- read, ECC, check, update, output, write-back

-- RULE SELECTION
-- False selects the simpler rule of each pair, which fails
  FORWARD_ODD_DISTANCES: true;
  SPACE_IDLE_SLOT_OPS: true;

  READ: 0;
  ECC: 1;
  CHECK: 2;
  UPDATE: 3;
  OUTPUT: 4;
  WRITE: 5;

  STATE_TABLE: 0;
  ISLAND_TABLE: 1;
  PLACE_TABLE: 2;

type
  conn_t: 0..CONNS-1;
  table_t: 0..TABLES-1;
  value_t: 0..VALUES-1;
  stage_t: 0..STAGES-1;

  -- Events take the even slots. Steals (island record) and flt_place's own
  -- updates (placement context) take the odd ones.
  op_kind_t: enum { EVENT, STEAL, PLACE_UPDATE };

  op_t: record
    conn: conn_t;
    kind: op_kind_t;
    data: array [table_t] of value_t;
    expected: array [table_t] of value_t;  -- what a one-at-a-time engine would read
  end;

  -- next slot's operation: none, or a kind and a connection
  choice_t: 0..2 * CONNS;

var
  pipe: array [stage_t] of op_t;
  busy: array [stage_t] of boolean;
  ram: array [table_t] of array [conn_t] of value_t;
  reference: array [table_t] of array [conn_t] of value_t;
  odd_cycle: boolean;
  next_valid: boolean;  -- event issuing in the next even slot, known a cycle ahead
  next_conn: conn_t;

function touches(kind: op_kind_t; table: table_t): boolean;
begin
  switch kind
    case EVENT:
      return true;
    case STEAL:
      return table = ISLAND_TABLE;
    case PLACE_UPDATE:
      return table = PLACE_TABLE;
  end;
  return false;
end;

function increment(value: value_t): value_t;
begin
  if value = VALUES - 1 then
    return 0;
  end;
  return value + 1;
end;

procedure issue(kind: op_kind_t; conn: conn_t);
begin
  busy[READ] := true;
  pipe[READ].conn := conn;
  pipe[READ].kind := kind;
  for t: table_t do
    if touches(kind, t) then
      -- the 1R1W RAM returns the old word when the write-back hits the same cycle
      pipe[READ].data[t] := ram[t][conn];
      pipe[READ].expected[t] := reference[t][conn];
      reference[t][conn] := increment(reference[t][conn]);
    end;
  end;
end;

-- Take an older operation's result, if it is visible at this distance
procedure forward(reader: stage_t; source: stage_t);
var
  distance: 0..STAGES;
begin
  distance := source - reader;
  if busy[reader] & busy[source] & (FORWARD_ODD_DISTANCES | distance = 2 | distance = 4) then
    if pipe[reader].conn = pipe[source].conn then
      for t: table_t do
        if touches(pipe[reader].kind, t) & touches(pipe[source].kind, t) then
          pipe[reader].data[t] := pipe[source].data[t];
        end;
      end;
    end;
  end;
end;

startstate "reset"
begin
  undefine pipe;
  for s: stage_t do
    busy[s] := false;
  end;
  for t: table_t do
    for c: conn_t do
      ram[t][c] := 0;
      reference[t][c] := 0;
    end;
  end;
  odd_cycle := false;
  next_valid := false;
  undefine next_conn;
end;

-- CLOCK

ruleset slot_op: choice_t; next_event: 0..CONNS do
  rule "cycle"
    odd_cycle | (slot_op = 0 & next_event = 0)
  ==>
  var
    kind: op_kind_t;
    conn: conn_t;
    allowed: boolean;
  begin
    -- ISSUE
    if !odd_cycle then
      if next_valid then
        issue(EVENT, next_conn);
      end;
      next_valid := false;
      undefine next_conn;
    else
      if slot_op > 0 then
        if slot_op <= CONNS then
          kind := STEAL;
          conn := slot_op - 1;
        else
          kind := PLACE_UPDATE;
          conn := slot_op - 1 - CONNS;
        end;

        -- an idle-slot operation keeps one cycle away from an event of its connection
        allowed := true;
        if SPACE_IDLE_SLOT_OPS then
          if busy[ECC] then
            if pipe[ECC].conn = conn then
              allowed := false;
            end;
          end;
          if next_event > 0 then
            if next_event - 1 = conn then
              allowed := false;
            end;
          end;
        end;
        if allowed then
          issue(kind, conn);
        end;
      end;
      if next_event > 0 then
        next_valid := true;
        next_conn := next_event - 1;
      end;
    end;

    -- FORWARDING
    -- older source first, so the youngest match is applied last
    for reader: stage_t do
      if reader <= CHECK then
        forward(reader, WRITE);
        forward(reader, OUTPUT);
      end;
    end;

    -- CHECK AND UPDATE
    if busy[CHECK] then
      for t: table_t do
        if touches(pipe[CHECK].kind, t) then
          assert pipe[CHECK].data[t] = pipe[CHECK].expected[t] "operation reads a stale record";
          pipe[CHECK].data[t] := increment(pipe[CHECK].data[t]);
          undefine pipe[CHECK].expected[t];
        end;
      end;
    end;

    -- WRITE-BACK
    if busy[WRITE] then
      for t: table_t do
        if touches(pipe[WRITE].kind, t) then
          ram[t][pipe[WRITE].conn] := pipe[WRITE].data[t];
        end;
      end;
    end;

    -- ADVANCE
    for s: stage_t do
      if s < WRITE then
        pipe[WRITE - s] := pipe[WRITE - s - 1];
        busy[WRITE - s] := busy[WRITE - s - 1];
      end;
    end;
    undefine pipe[READ];
    busy[READ] := false;
    odd_cycle := !odd_cycle;
  end;
end;

-- PROPERTIES

-- With the pipeline empty the RAM holds what a one-at-a-time engine holds
invariant "RAM matches the reference when idle"
  (exists s: stage_t do busy[s] end) | ram = reference;

cover "three operations of one connection in flight"
  exists c: conn_t do
    (forall s: stage_t do !busy[s] | pipe[s].conn = c end)
    & busy[ECC] & busy[UPDATE] & busy[WRITE]
  end;

cover "steal three cycles behind an event of its connection"
  busy[OUTPUT] & busy[ECC] & pipe[OUTPUT].kind = EVENT & pipe[ECC].kind = STEAL
  & pipe[OUTPUT].conn = pipe[ECC].conn;

cover "steal in flight"
  exists s: stage_t do busy[s] & pipe[s].kind = STEAL end;
