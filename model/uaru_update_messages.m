-- SIZES
const
  NumBlock: 3;
  PipeDepth: 3;          -- keys and bubbles in flight
  MaxKeys: 2;
  QueueDepth: 2;         -- ordered access queue
  ReclaimDepth: 1;
  SeqCount: 8;

  -- Fault switches, all false here. Each one is turned on in a copy and its
  -- outcome recorded (Update visibility protocol, section Results).
  FaultNoGrace: false;          -- reclaim releases without waiting for retire
  FaultPushEarly: false;        -- detached blocks pushed before the commit perf
  FaultNoAbortFree: false;      -- an aborted insert keeps its first block

-- TYPES
type
  block_t: 0..NumBlock-1;
  seq_t: 0..SeqCount-1;
  blockset_t: array[block_t] of boolean;

  block_state_e: enum {BlockFree, BlockFresh, BlockLive, BlockDetached, BlockQueued};
  item_e: enum {ItemKey, ItemBubble};
  engine_e: enum {EngIdle, EngWalkPost, EngWalkWait, EngAllocFirst, EngAllocSecond,
                  EngAbort, EngAbortWait, EngFill, EngCommit, EngCommitWait, EngPush};
  op_e: enum {OpInsert, OpDelete};

  item_t: record
    kind: item_e;
    seq: seq_t;          -- bubbles
    refs: blockset_t;    -- keys, blocks the key may still read
  end;

  req_t: record
    write: boolean;
    commit: boolean;
    blk: block_t;        -- fill target
  end;

  done_t: record         -- perf, with read data for a walk
    commit: boolean;
    read: boolean;
    seq: seq_t;
    live: blockset_t;
  end;

  alloc_rsp_t: record
    ok: boolean;
    blk: block_t;
  end;

  entry_t: record
    blk: block_t;
    seq: seq_t;
  end;

-- STATE
var
  pipe: array[0..PipeDepth-1] of item_t;   -- index 0 is the oldest
  pipe_count: 0..PipeDepth;
  next_seq: seq_t;
  retired_seq: seq_t;

  live: blockset_t;                        -- blocks the table reaches
  block_state: array[block_t] of block_state_e;

  queue: array[0..QueueDepth-1] of req_t;
  queue_count: 0..QueueDepth;

  -- channels, one message each
  done_valid: boolean;
  done_msg: done_t;
  alloc_req_valid: boolean;
  alloc_rsp_valid: boolean;
  alloc_rsp_msg: alloc_rsp_t;
  engine_free_valid: boolean;
  engine_free_blk: block_t;
  push_valid: boolean;
  push_msg: entry_t;
  reclaim_free_valid: boolean;
  reclaim_free_blk: block_t;

  reclaim: array[0..ReclaimDepth-1] of entry_t;
  reclaim_count: 0..ReclaimDepth;

  engine: engine_e;
  op: op_e;
  outstanding: 0..QueueDepth+1;
  first_blk: block_t;
  second_blk: block_t;
  fills_posted: 0..2;
  old_live: blockset_t;
  commit_seq: seq_t;
  commit_seen: boolean;

-- HELPERS
function seq_ge(a: seq_t; b: seq_t): boolean;
begin
  return ((a + SeqCount - b) % SeqCount) < SeqCount / 2;
end;

function keys_in_flight(): 0..PipeDepth;
var n: 0..PipeDepth;
begin
  n := 0;
  for i: 0..PipeDepth-1 do
    if i < pipe_count then
      if pipe[i].kind = ItemKey then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function key_holds(b: block_t): boolean;
begin
  for i: 0..PipeDepth-1 do
    if i < pipe_count then
      if pipe[i].kind = ItemKey then
        if pipe[i].refs[b] then return true; endif;
      endif;
    endif;
  endfor;
  return false;
end;

function any_set(s: blockset_t): boolean;
begin
  return exists b: block_t do s[b] endexists;
end;

function first_set(s: blockset_t): block_t;
begin
  for b: block_t do
    if s[b] then return b; endif;
  endfor;
  error "empty block set";
end;

procedure post(r: req_t);
begin
  assert queue_count < QueueDepth "post into full queue";
  queue[queue_count] := r;
  queue_count := queue_count + 1;
  outstanding := outstanding + 1;
end;

procedure finish_command();
begin
  engine := EngIdle;
  undefine op; undefine first_blk; undefine second_blk; undefine old_live;
  undefine commit_seq;
  fills_posted := 0;
  commit_seen := false;
end;

-- RULES

-- Intake: a key reads the table as it enters and may use those blocks until it retires.
rule "key enters"
  pipe_count < PipeDepth & keys_in_flight() < MaxKeys
==>
begin
  undefine pipe[pipe_count];
  pipe[pipe_count].kind := ItemKey;
  pipe[pipe_count].refs := live;
  pipe_count := pipe_count + 1;
end;

-- A bubble may perform the queue head as it enters. Responses have no
-- backpressure, and the engine takes one every cycle, so a bubble performs
-- nothing while the previous response is still untaken.
ruleset perform: boolean do
rule "bubble enters"
  pipe_count < PipeDepth
==>
var r: req_t; s: seq_t;
begin
  s := next_seq;
  next_seq := (next_seq + 1) % SeqCount;
  undefine pipe[pipe_count];
  pipe[pipe_count].kind := ItemBubble;
  pipe[pipe_count].seq := s;
  pipe_count := pipe_count + 1;

  if perform & queue_count > 0 & !done_valid then
    r := queue[0];
    for i: 0..QueueDepth-2 do queue[i] := queue[i+1]; endfor;
    undefine queue[QueueDepth-1];
    queue_count := queue_count - 1;
    undefine done_msg;
    done_msg.read := !r.write;
    done_msg.commit := r.commit;
    done_msg.seq := s;
    if !r.write then
      done_msg.live := live;
    elsif r.commit then
      for b: block_t do
        if live[b] then block_state[b] := BlockDetached; endif;
      endfor;
      for b: block_t do
        live[b] := false;
        if op = OpInsert & (b = first_blk | b = second_blk) then
          assert block_state[b] = BlockFresh "commit links a block the engine does not own";
          block_state[b] := BlockLive;
          live[b] := true;
        endif;
      endfor;
    else
      assert block_state[r.blk] = BlockFresh "fill into a block the engine does not own";
    endif;
    done_valid := true;
  endif;
end;
end;

rule "oldest retires"
  pipe_count > 0
==>
begin
  if pipe[0].kind = ItemBubble then retired_seq := pipe[0].seq; endif;
  for i: 0..PipeDepth-2 do pipe[i] := pipe[i+1]; endfor;
  undefine pipe[PipeDepth-1];
  pipe_count := pipe_count - 1;
end;

-- Engine takes a perf or a read response.
rule "engine takes done"
  done_valid
==>
begin
  if outstanding = 0 then error "unexpected done message"; endif;
  outstanding := outstanding - 1;
  if done_msg.read then
    if engine != EngWalkWait then error "unexpected read response"; endif;
    old_live := done_msg.live;
    if op = OpDelete & !any_set(old_live) then
      finish_command();
    elsif op = OpDelete then
      engine := EngCommit;
    else
      engine := EngAllocFirst;
      alloc_req_valid := true;
    endif;
  elsif done_msg.commit then
    if engine != EngCommitWait then error "unexpected commit perf"; endif;
    commit_seq := done_msg.seq;
    commit_seen := true;
    if any_set(old_live) then engine := EngPush; else finish_command(); endif;
  else
    if engine != EngFill & engine != EngCommit & engine != EngCommitWait then
      error "unexpected fill perf";
    endif;
  endif;
  done_valid := false;
  undefine done_msg;
end;

ruleset o: op_e do
rule "engine starts a command"
  engine = EngIdle
==>
begin
  op := o;
  engine := EngWalkPost;
end;
end;

rule "engine posts the walk"
  engine = EngWalkPost & queue_count < QueueDepth
==>
var r: req_t;
begin
  undefine r;
  r.write := false; r.commit := false;
  post(r);
  engine := EngWalkWait;
end;

rule "allocator answers"
  alloc_req_valid
==>
var b: block_t; found: boolean;
begin
  if alloc_rsp_valid then error "allocator response not taken"; endif;
  found := false;
  for i: block_t do
    if !found & block_state[i] = BlockFree then
      b := i; found := true;
    endif;
  endfor;
  undefine alloc_rsp_msg;
  alloc_rsp_msg.ok := found;
  if found then
    assert !key_holds(b) & !live[b] "allocator hands out a reachable block";
    block_state[b] := BlockFresh;
    alloc_rsp_msg.blk := b;
  endif;
  alloc_req_valid := false;
  alloc_rsp_valid := true;
end;

rule "engine takes allocation"
  alloc_rsp_valid
==>
begin
  if engine = EngAllocFirst then
    if alloc_rsp_msg.ok then
      first_blk := alloc_rsp_msg.blk;
      engine := EngAllocSecond;
      alloc_req_valid := true;
    else
      finish_command();
    endif;
  elsif engine = EngAllocSecond then
    if alloc_rsp_msg.ok then
      second_blk := alloc_rsp_msg.blk;
      engine := EngFill;
    else
      engine := EngAbort;
    endif;
  else
    error "unexpected allocator response";
  endif;
  alloc_rsp_valid := false;
  undefine alloc_rsp_msg;
end;

-- The engine holds its free until the allocator takes it, as valid waits for ready.
rule "engine returns an aborted block"
  engine = EngAbort & !engine_free_valid
==>
begin
  if !FaultNoAbortFree then
    engine_free_valid := true;
    engine_free_blk := first_blk;
  endif;
  engine := EngAbortWait;
end;

rule "engine sees its free taken"
  engine = EngAbortWait & !engine_free_valid
==>
begin
  finish_command();
end;

rule "engine posts a fill"
  engine = EngFill & queue_count < QueueDepth
==>
var r: req_t;
begin
  undefine r;
  r.write := true; r.commit := false;
  if fills_posted = 0 then r.blk := first_blk; else r.blk := second_blk; endif;
  post(r);
  fills_posted := fills_posted + 1;
  if fills_posted = 2 then engine := EngCommit; endif;
end;

rule "engine posts the commit"
  engine = EngCommit & queue_count < QueueDepth
==>
var r: req_t;
begin
  undefine r;
  r.write := true; r.commit := true;
  post(r);
  if FaultPushEarly & any_set(old_live) then
    commit_seq := (next_seq + SeqCount - 1) % SeqCount;
    engine := EngPush;
  else
    engine := EngCommitWait;
  endif;
end;

rule "engine pushes a detached block"
  engine = EngPush & !push_valid
==>
var b: block_t;
begin
  b := first_set(old_live);
  if !FaultPushEarly then
    assert block_state[b] = BlockDetached "pushed block is not detached";
  endif;
  push_valid := true;
  push_msg.blk := b;
  push_msg.seq := commit_seq;
  old_live[b] := false;
  if !any_set(old_live) then
    if FaultPushEarly & !commit_seen then
      engine := EngCommitWait;
      old_live[b] := false;
    else
      finish_command();
    endif;
  endif;
end;

rule "reclaim takes a push"
  push_valid & reclaim_count < ReclaimDepth
==>
begin
  block_state[push_msg.blk] := BlockQueued;
  reclaim[reclaim_count] := push_msg;
  reclaim_count := reclaim_count + 1;
  push_valid := false;
  undefine push_msg;
end;

rule "reclaim releases its head"
  reclaim_count > 0 & !reclaim_free_valid &
  (FaultNoGrace | seq_ge(retired_seq, reclaim[0].seq))
==>
begin
  reclaim_free_valid := true;
  reclaim_free_blk := reclaim[0].blk;
  for i: 0..ReclaimDepth-1 do
    if i < ReclaimDepth - 1 then reclaim[i] := reclaim[i+1]; endif;
  endfor;
  undefine reclaim[ReclaimDepth-1];
  reclaim_count := reclaim_count - 1;
end;

-- One free port, the engine's aborted blocks first.
rule "allocator takes a free"
  engine_free_valid | reclaim_free_valid
==>
var b: block_t;
begin
  if engine_free_valid then
    b := engine_free_blk;
    engine_free_valid := false;
    undefine engine_free_blk;
    if block_state[b] != BlockFresh then error "engine frees a block it does not own"; endif;
  else
    b := reclaim_free_blk;
    reclaim_free_valid := false;
    undefine reclaim_free_blk;
    if block_state[b] != BlockQueued then error "reclaim frees a block it does not hold"; endif;
  endif;
  block_state[b] := BlockFree;
end;

startstate
begin
  undefine pipe;
  pipe_count := 0;
  next_seq := 1;
  retired_seq := 0;
  for b: block_t do live[b] := false; block_state[b] := BlockFree; endfor;
  live[0] := true;
  block_state[0] := BlockLive;
  undefine queue;
  queue_count := 0;
  done_valid := false;
  undefine done_msg;
  alloc_req_valid := false;
  alloc_rsp_valid := false;
  undefine alloc_rsp_msg;
  engine_free_valid := false;
  undefine engine_free_blk;
  push_valid := false;
  undefine push_msg;
  reclaim_free_valid := false;
  undefine reclaim_free_blk;
  undefine reclaim;
  reclaim_count := 0;
  engine := EngIdle;
  outstanding := 0;
  fills_posted := 0;
  commit_seen := false;
  undefine op; undefine first_blk; undefine second_blk; undefine old_live;
  undefine commit_seq;
end;

-- PROPERTIES
invariant "keys never hold a free or fresh block"
  forall b: block_t do
    key_holds(b) -> (block_state[b] != BlockFree & block_state[b] != BlockFresh)
  endforall;

invariant "table reaches only live blocks"
  forall b: block_t do live[b] = (block_state[b] = BlockLive) endforall;

-- The agents here may wait without bound, which the hardware does not. Paths on
-- which a waiting seq would fall half the range behind are dropped; the slot
-- model checks the bound itself.
function recent(s: seq_t): boolean;
begin
  return seq_ge((next_seq + SeqCount - 1) % SeqCount, s);
end;

assume "waiting seq numbers are recent"
  recent(retired_seq) &
  (isundefined(commit_seq) | recent(commit_seq)) &
  (!push_valid | recent(push_msg.seq)) &
  forall i: 0..ReclaimDepth-1 do
    i < reclaim_count -> recent(reclaim[i].seq)
  endforall;

invariant "an idle engine owns no block"
  engine = EngIdle -> forall b: block_t do block_state[b] != BlockFresh endforall;

liveness "every block comes back"
  engine = EngIdle & reclaim_count = 0 & !push_valid & !reclaim_free_valid &
  !engine_free_valid & queue_count = 0 &
  forall b: block_t do block_state[b] != BlockFresh endforall;
