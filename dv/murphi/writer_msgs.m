const
  ROWS: 4;
  KEYS: 3;
  QUEUE_DEPTH: 2;
  MAX_MOVES: 2;
  MAX_OPS: 4;           -- most write ops in one command, a delete with two ripple moves
  NAIVE_CHECK: false;   -- a check corrects what it reads but leaves the shadow word as it was

type
  slot_t: 0..ROWS-1;
  count_t: 0..ROWS;
  key_t: scalarset(KEYS);
  index_t: 0..MAX_OPS;
  depth_t: 0..QUEUE_DEPTH;
  tag_t: 0..1;
  outstanding_t: 0..2;

  err_t: enum {ERR_NONE, ERR_SINGLE, ERR_DOUBLE};
  sop_t: enum {SOP_CHECK, SOP_MOVE, SOP_WRITE, SOP_INVALIDATE, SOP_REFRESH, SOP_SHADOW_FIX};
  status_t: enum {ST_OK, ST_SHADOW_ERROR};
  cmd_t: enum {CMD_INSERT, CMD_DELETE};
  phase_t: enum {ENG_IDLE, ENG_CHECK, ENG_WRITE, ENG_DONE};
  scrub_state_t: enum {SCRUB_IDLE, SCRUB_WAIT};

  row_t: record
    valid: boolean;
    key: key_t;
  end;

  word_t: record
    valid: boolean;
    key: key_t;
    err: err_t;
  end;

  op_t: record
    op: sop_t;
    dst: slot_t;
    src: slot_t;
    key: key_t;
    commit: boolean;
  end;

  resp_t: record
    op: sop_t;
    status: status_t;
  end;

  engine_t: record
    phase: phase_t;
    cmd: cmd_t;
    key: key_t;
    pos: slot_t;       -- insert position or deleted slot
    count: count_t;    -- entries when the command was accepted
    issued: index_t;
    answered: index_t;
    failed: boolean;
    committed: boolean;
    tag: tag_t;
  end;

  completion_t: record
    full: boolean;
    tag: tag_t;
    status: status_t;
  end;

var
  -- SLOT WRITER
  bank: array[slot_t] of row_t;
  shadow: array[slot_t] of word_t;
  op_queue: array[0..QUEUE_DEPTH-1] of op_t;
  op_count: depth_t;
  resp_queue: array[0..QUEUE_DEPTH-1] of resp_t;
  resp_count: depth_t;
  cmd_writes: index_t;

  -- ENGINE AND HOST
  engine: engine_t;
  view: array[slot_t] of row_t;   -- engine's own placement
  completion: completion_t;
  host_tag: tag_t;
  next_tag: tag_t;
  host_outstanding: outstanding_t;

  -- SCRUB
  scrub_state: scrub_state_t;
  scrub_req_full: boolean;
  scrub_req: op_t;
  scrub_ack_full: boolean;
  scrub_ack: status_t;

  -- FAULTS
  idle_errors: 0..1;   -- an error of either kind that lands while no command runs
  upsets: 0..1;        -- a single-bit upset at any time

  -- REFERENCE
  present: array[key_t] of boolean;
  copy_active: boolean;
  copy_key: key_t;
  copy_src: slot_t;

-- PLAN OF A COMMAND

function move_total(): count_t;
begin
  if engine.cmd = CMD_INSERT then
    return engine.count - engine.pos;
  end;
  return engine.count - 1 - engine.pos;
end;

function write_total(): index_t;
begin
  if engine.cmd = CMD_INSERT then
    return move_total() + 1;
  end;
  if move_total() = 0 then
    return 1;
  end;
  return move_total() + 2;
end;

function check_op(i: index_t): op_t;
var o: op_t;
begin
  undefine o;
  o.op := SOP_CHECK;
  o.commit := false;
  if engine.cmd = CMD_INSERT then
    o.src := engine.pos + i;
  else
    o.src := engine.pos + 1 + i;
  end;
  return o;
end;

-- Insert shifts the entries from pos down by one, last first, then writes pos.
-- Delete invalidates pos, moves the entries below it up by one, then
-- invalidates the last one.
function write_op(j: index_t): op_t;
var o: op_t;
begin
  undefine o;
  o.commit := false;
  if engine.cmd = CMD_INSERT then
    if j < move_total() then
      o.op := SOP_MOVE;
      o.src := engine.count - 1 - j;
      o.dst := engine.count - j;
    else
      o.op := SOP_WRITE;
      o.dst := engine.pos;
      o.key := engine.key;
      o.commit := true;
    end;
  else
    if j = 0 then
      o.op := SOP_INVALIDATE;
      o.dst := engine.pos;
      o.commit := true;
    elsif j <= move_total() then
      o.op := SOP_MOVE;
      o.src := engine.pos + j;
      o.dst := engine.pos + j - 1;
    else
      o.op := SOP_INVALIDATE;
      o.dst := engine.count - 1;
    end;
  end;
  return o;
end;

function entry_count(): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if view[s].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function slot_of(k: key_t): slot_t;
begin
  for s: slot_t do
    if view[s].valid then
      if view[s].key = k then
        return s;
      end;
    end;
  end;
  error "key not in the engine's placement";
end;

function copies(k: key_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if bank[s].valid then
      if bank[s].key = k then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- QUEUES

procedure push_op(o: op_t);
begin
  op_queue[op_count] := o;
  op_count := op_count + 1;
end;

procedure push_resp(o: op_t; status: status_t);
begin
  resp_queue[resp_count].op := o.op;
  resp_queue[resp_count].status := status;
  resp_count := resp_count + 1;
end;

-- WRITER

-- A bank write over a live row retires that row. Only the commit of a delete
-- may remove an entry that has no copy.
procedure retire(dst: slot_t; deleting: boolean);
begin
  if bank[dst].valid then
    if copy_active & copy_src = dst then
      copy_active := false;
      undefine copy_key;
      undefine copy_src;
    elsif !deleting then
      error "write over a live entry that has no copy";
    end;
  end;
end;

procedure write_slot(dst: slot_t; k: key_t);
begin
  bank[dst].valid := true;
  bank[dst].key := k;
  shadow[dst].valid := true;
  shadow[dst].key := k;
  shadow[dst].err := ERR_NONE;
end;

procedure clear_slot(dst: slot_t);
begin
  bank[dst].valid := false;
  undefine bank[dst].key;
  shadow[dst].valid := false;
  undefine shadow[dst].key;
  shadow[dst].err := ERR_NONE;
end;

procedure execute(o: op_t; var status: status_t);
var k: key_t;
begin
  status := ST_OK;

  if o.op = SOP_CHECK then
    if shadow[o.src].err = ERR_DOUBLE then
      status := ST_SHADOW_ERROR;
    elsif shadow[o.src].err = ERR_SINGLE & !NAIVE_CHECK then
      shadow[o.src].err := ERR_NONE;
    end;

  elsif o.op = SOP_MOVE then
    if shadow[o.src].err = ERR_DOUBLE then
      status := ST_SHADOW_ERROR;
    else
      cover "move corrects its source" shadow[o.src].err = ERR_SINGLE;
      assert shadow[o.src].valid "move from an empty slot";
      k := shadow[o.src].key;
      assert !copy_active | copy_src = o.dst "second copy in flight";
      retire(o.dst, false);
      write_slot(o.dst, k);
      copy_active := true;
      copy_key := k;
      copy_src := o.src;
      cmd_writes := cmd_writes + 1;
    end;

  elsif o.op = SOP_WRITE then
    retire(o.dst, false);
    write_slot(o.dst, o.key);
    present[o.key] := true;
    cmd_writes := cmd_writes + 1;

  elsif o.op = SOP_INVALIDATE then
    assert bank[o.dst].valid "invalidate of a free slot";
    if o.commit then
      present[bank[o.dst].key] := false;
    end;
    retire(o.dst, o.commit);
    clear_slot(o.dst);
    cmd_writes := cmd_writes + 1;

  elsif o.op = SOP_REFRESH then
    cover "refresh of a slot under copy"
      copy_active & (o.dst = copy_src | bank[o.dst].valid & bank[o.dst].key = copy_key);
    if shadow[o.dst].err = ERR_DOUBLE then
      status := ST_SHADOW_ERROR;
    else
      bank[o.dst].valid := shadow[o.dst].valid;
      if shadow[o.dst].valid then
        bank[o.dst].key := shadow[o.dst].key;
      else
        undefine bank[o.dst].key;
      end;
    end;

  else
    cover "shadow fix during a command" engine.phase != ENG_IDLE & shadow[o.dst].err = ERR_SINGLE;
    if shadow[o.dst].err = ERR_DOUBLE then
      status := ST_SHADOW_ERROR;
    else
      shadow[o.dst].err := ERR_NONE;
    end;
  end;
end;

rule "writer runs engine op"
  op_count > 0 & resp_count < QUEUE_DEPTH
==>
var o: op_t; status: status_t;
begin
  o := op_queue[0];
  for i := 1 to QUEUE_DEPTH - 1 do
    op_queue[i - 1] := op_queue[i];
  end;
  undefine op_queue[QUEUE_DEPTH - 1];
  op_count := op_count - 1;

  execute(o, status);
  push_resp(o, status);
end;

rule "writer runs scrub op"
  scrub_req_full & !scrub_ack_full
==>
var status: status_t;
begin
  execute(scrub_req, status);
  scrub_req_full := false;
  undefine scrub_req;
  scrub_ack_full := true;
  scrub_ack := status;
end;

-- HOST

ruleset k: key_t; p: slot_t do
  rule "host inserts"
    engine.phase = ENG_IDLE & !present[k]
    & entry_count() < ROWS & p <= entry_count() & entry_count() - p <= MAX_MOVES
  ==>
  begin
    engine.cmd := CMD_INSERT;
    engine.key := k;
    engine.pos := p;
    engine.count := entry_count();
    engine.issued := 0;
    engine.answered := 0;
    engine.failed := false;
    engine.committed := false;
    engine.tag := next_tag;
    next_tag := 1 - next_tag;
    host_outstanding := host_outstanding + 1;
    cmd_writes := 0;
    if move_total() = 0 then
      engine.phase := ENG_WRITE;
    else
      engine.phase := ENG_CHECK;
    end;
  end;
end;

ruleset k: key_t do
  rule "host deletes"
    engine.phase = ENG_IDLE & present[k]
  ==>
  begin
    engine.cmd := CMD_DELETE;
    engine.key := k;
    engine.pos := slot_of(k);
    engine.count := entry_count();
    engine.issued := 0;
    engine.answered := 0;
    engine.failed := false;
    engine.committed := false;
    engine.tag := next_tag;
    next_tag := 1 - next_tag;
    host_outstanding := host_outstanding + 1;
    cmd_writes := 0;
    if move_total() = 0 then
      engine.phase := ENG_WRITE;
    else
      engine.phase := ENG_CHECK;
    end;
  end;
end;

rule "host takes completion"
  completion.full
==>
begin
  if host_outstanding = 0 then
    error "completion with no command outstanding";
  end;
  if completion.tag != host_tag then
    error "completion out of order";
  end;
  host_tag := 1 - host_tag;
  host_outstanding := host_outstanding - 1;
  completion.full := false;
  undefine completion.tag;
  undefine completion.status;
end;

-- ENGINE

rule "engine issues check"
  engine.phase = ENG_CHECK & engine.issued < move_total() & op_count < QUEUE_DEPTH
==>
begin
  push_op(check_op(engine.issued));
  engine.issued := engine.issued + 1;
end;

rule "engine issues write"
  engine.phase = ENG_WRITE & engine.issued < write_total() & op_count < QUEUE_DEPTH
==>
begin
  push_op(write_op(engine.issued));
  engine.issued := engine.issued + 1;
end;

rule "engine takes response"
  resp_count > 0
==>
var r: resp_t; expected: op_t;
begin
  r := resp_queue[0];
  for i := 1 to QUEUE_DEPTH - 1 do
    resp_queue[i - 1] := resp_queue[i];
  end;
  undefine resp_queue[QUEUE_DEPTH - 1];
  resp_count := resp_count - 1;

  if engine.phase = ENG_CHECK then
    if r.op != SOP_CHECK | engine.answered >= engine.issued then
      error "unexpected response while checking";
    end;
    if r.status = ST_SHADOW_ERROR then
      engine.failed := true;
    end;
    engine.answered := engine.answered + 1;
    if engine.answered = move_total() then
      engine.issued := 0;
      engine.answered := 0;
      if engine.failed then
        engine.phase := ENG_DONE;
      else
        engine.phase := ENG_WRITE;
      end;
    end;

  elsif engine.phase = ENG_WRITE then
    if engine.answered >= engine.issued then
      error "response with no write outstanding";
    end;
    expected := write_op(engine.answered);
    if r.op != expected.op then
      error "response out of order";
    end;
    if r.status != ST_OK then
      error "shadow error on a write op after its sources were checked";
    end;
    if expected.commit then
      engine.committed := true;
    end;
    engine.answered := engine.answered + 1;
    if engine.answered = write_total() then
      engine.phase := ENG_DONE;
    end;

  else
    error "response while no command runs";
  end;
end;

rule "engine completes"
  engine.phase = ENG_DONE & !completion.full
==>
var p: slot_t; n: count_t; i: count_t;
begin
  cover "command fails on a checked source" engine.failed;
  if engine.failed then
    assert cmd_writes = 0 "failed command wrote";
  else
    assert engine.committed "command finished without its commit";
  end;

  completion.full := true;
  completion.tag := engine.tag;
  if engine.failed then
    completion.status := ST_SHADOW_ERROR;
  else
    completion.status := ST_OK;
  end;

  -- placement update
  p := engine.pos;
  n := engine.count;
  if !engine.failed & engine.cmd = CMD_INSERT then
    i := n;
    while i > p do
      view[i] := view[i - 1];
      i := i - 1;
    end;
    view[p].valid := true;
    view[p].key := engine.key;
  elsif !engine.failed then
    i := p;
    while i + 1 < n do
      view[i] := view[i + 1];
      i := i + 1;
    end;
    view[n - 1].valid := false;
    undefine view[n - 1].key;
  end;

  engine.phase := ENG_IDLE;
  undefine engine.cmd;
  undefine engine.key;
  undefine engine.pos;
  undefine engine.count;
  undefine engine.issued;
  undefine engine.answered;
  undefine engine.failed;
  undefine engine.committed;
  undefine engine.tag;
end;

-- SCRUB

ruleset s: slot_t do
  rule "scrub asks for refresh"
    scrub_state = SCRUB_IDLE
  ==>
  begin
    scrub_state := SCRUB_WAIT;
    scrub_req_full := true;
    undefine scrub_req;
    scrub_req.op := SOP_REFRESH;
    scrub_req.dst := s;
  end;

  rule "scrub asks for shadow fix"
    scrub_state = SCRUB_IDLE & shadow[s].err != ERR_NONE
  ==>
  begin
    scrub_state := SCRUB_WAIT;
    scrub_req_full := true;
    undefine scrub_req;
    scrub_req.op := SOP_SHADOW_FIX;
    scrub_req.dst := s;
  end;
end;

rule "scrub takes ack"
  scrub_ack_full
==>
begin
  if scrub_state != SCRUB_WAIT then
    error "scrub ack with no request";
  end;
  scrub_state := SCRUB_IDLE;
  scrub_ack_full := false;
  undefine scrub_ack;
end;

-- FAULTS

ruleset s: slot_t; e: err_t do
  rule "shadow error while idle"
    idle_errors > 0 & engine.phase = ENG_IDLE & e != ERR_NONE
    & shadow[s].valid & shadow[s].err = ERR_NONE
  ==>
  begin
    shadow[s].err := e;
    idle_errors := 0;
  end;
end;

ruleset s: slot_t do
  rule "shadow upset"
    upsets > 0 & shadow[s].valid & shadow[s].err != ERR_DOUBLE
  ==>
  begin
    if shadow[s].err = ERR_NONE then
      shadow[s].err := ERR_SINGLE;
    else
      shadow[s].err := ERR_DOUBLE;
    end;
    upsets := 0;
  end;
end;

-- START

startstate "empty table"
begin
  undefine bank;
  undefine shadow;
  undefine view;
  for s: slot_t do
    bank[s].valid := false;
    shadow[s].valid := false;
    shadow[s].err := ERR_NONE;
    view[s].valid := false;
  end;
  undefine op_queue;
  op_count := 0;
  undefine resp_queue;
  resp_count := 0;
  cmd_writes := 0;

  undefine engine;
  engine.phase := ENG_IDLE;
  undefine completion;
  completion.full := false;
  host_tag := 0;
  next_tag := 0;
  host_outstanding := 0;

  scrub_state := SCRUB_IDLE;
  scrub_req_full := false;
  undefine scrub_req;
  scrub_ack_full := false;
  undefine scrub_ack;

  idle_errors := 1;
  upsets := 1;

  for k: key_t do
    present[k] := false;
  end;
  copy_active := false;
  undefine copy_key;
  undefine copy_src;
end;

-- PROPERTIES

invariant "no entry lost or duplicated"
  forall k: key_t do
    present[k]
      -> (copies(k) = 1 | (copies(k) = 2 & copy_active & copy_key = k))
    end
  & forall k: key_t do
    !present[k] -> copies(k) = 0
    end;

invariant "shadow equals bank"
  forall s: slot_t do
    shadow[s].err != ERR_DOUBLE
      -> (shadow[s].valid = bank[s].valid
          & (bank[s].valid -> shadow[s].key = bank[s].key))
  end;

invariant "placement equals bank when quiet"
  (engine.phase = ENG_IDLE & op_count = 0 & resp_count = 0)
    -> forall s: slot_t do
         view[s].valid = bank[s].valid
         & (view[s].valid -> view[s].key = bank[s].key)
       end;

liveness "every command completes"
  engine.phase = ENG_IDLE & host_outstanding = 0;
