const
  -- pipeline stages per signal group, chosen per run at the start, up to this many
  STAGES_MAX: 2;
  -- the block's drain window is set from the stage counts of the run: the request's and the
  -- acknowledge's stages and this margin; 1 is the shortest window that passes, and 0 fails
  -- with a stale acknowledge
  DRAIN_MARGIN: 1;
  DRAIN_CYCLES: 2 * STAGES_MAX + DRAIN_MARGIN;
  -- true ends the window at once, as before the review, which must fail: an acknowledge
  -- still in its stages from a withdrawn request then starts the next test
  NO_DRAIN: false;
  -- true lets the wrapper take the request as it finds it after its own reset, as before the
  -- review, which must fail: a request from before the reset is granted a second time
  NO_RESET_WAIT: false;

type
  stage_t: 0..STAGES_MAX - 1;
  depth_t: 0..STAGES_MAX;
  epoch_t: 0..1;
  drain_t: 0..DRAIN_CYCLES;
  step_t: 0..2;

  -- test operations of the program; a stage without an operation holds an undefined kind
  kind_t: enum { PATTERN, RESTORE, RELEASE_KEEP, RELEASE_LOST };

  block_phase_t: enum { B_IDLE, B_REQUEST, B_TEST, B_RELEASED, B_DRAIN };
  wrapper_phase_t: enum { W_WAIT, W_IDLE, W_GRANT };

  -- the epoch is a ghost field: the parity of the block request that a level or an
  -- operation belongs to, defined only while the level is high or the operation valid
  level_t: record
    high: boolean;
    epoch: epoch_t;
  end;

  op_t: record
    kind: kind_t;
    epoch: epoch_t;
  end;

var
  -- stage counts of this run
  own_depth: depth_t;
  op_depth: depth_t;
  ack_depth: depth_t;

  -- block: request register, operation register, acknowledge input register
  phase: block_phase_t;
  own: level_t;
  epoch: epoch_t;
  march: boolean;
  step: step_t;
  drain: drain_t;
  op_out: op_t;
  ack_in: level_t;

  -- stages between them
  own_pipe: array [stage_t] of level_t;
  op_pipe: array [stage_t] of op_t;
  ack_pipe: array [stage_t] of level_t;

  -- wrapper: input registers, ownership, output register
  w_phase: wrapper_phase_t;
  w_own: level_t;
  w_op: op_t;
  w_epoch: epoch_t;
  w_owned: boolean;
  w_written: boolean;
  w_lost: boolean;
  w_ack: level_t;
  req: boolean;

  -- user
  u_ack: boolean;

  -- ghosts: the array differs from what the user last had, a release with keep in the last
  -- cycle, the block requests that the wrapper has granted, and the resets used
  altered: boolean;
  granted: array [epoch_t] of boolean;
  kept: boolean;
  block_resets: 0..1;
  wrapper_resets: 0..1;

function low(): level_t;
var l: level_t;
begin
  l.high := false;
  undefine l.epoch;
  return l;
end;

function raised(e: epoch_t): level_t;
var l: level_t;
begin
  l.high := true;
  l.epoch := e;
  return l;
end;

function operation(k: kind_t; e: epoch_t): op_t;
var o: op_t;
begin
  o.kind := k;
  o.epoch := e;
  return o;
end;

function valid(o: op_t): boolean;
begin
  return !isundefined(o.kind);
end;

procedure block_rest();
begin
  phase := B_IDLE;
  own := low();
  undefine march;
  undefine step;
  undefine drain;
  undefine op_out;
end;

procedure block_drain();
begin
  own := low();
  undefine march;
  undefine step;
  undefine op_out;
  if NO_DRAIN then
    phase := B_IDLE;
    undefine drain;
  else
    phase := B_DRAIN;
    drain := own_depth + ack_depth + DRAIN_MARGIN;
  end;
end;

-- the wrapper's reset: the request reads as high so that only a real low ends the wait
procedure wrapper_rest();
begin
  if NO_RESET_WAIT then
    w_phase := W_IDLE;
    w_own := low();
  else
    w_phase := W_WAIT;
    w_own.high := true;
    undefine w_own.epoch;
  end;
  undefine w_op;
  undefine w_epoch;
  w_owned := false;
  w_written := false;
  w_lost := true;
  w_ack := low();
  req := false;
end;

procedure start(own_stages: depth_t; op_stages: depth_t; ack_stages: depth_t);
begin
  own_depth := own_stages;
  op_depth := op_stages;
  ack_depth := ack_stages;
  block_rest();
  epoch := 0;
  ack_in := low();
  for i: stage_t do
    if i < own_depth then
      own_pipe[i] := low();
    else
      undefine own_pipe[i];
    end;
    undefine op_pipe[i];
    if i < ack_depth then
      ack_pipe[i] := low();
    else
      undefine ack_pipe[i];
    end;
  end;
  wrapper_rest();
  w_own := low();
  w_phase := W_IDLE;
  u_ack := false;
  altered := false;
  for e: epoch_t do
    granted[e] := false;
  end;
  kept := false;
  block_resets := 0;
  wrapper_resets := 0;
end;

ruleset own_stages: depth_t; op_stages: depth_t; ack_stages: depth_t do
startstate "stages"
begin
  start(own_stages, op_stages, ack_stages);
end;
end;

-- one clock cycle; every decision reads the registered state at its start. The user's next
-- acknowledge, its access and wipe, the block's choice and the resets are the inputs of the
-- cycle. Choice: in idle 1 asks for a march and 2 for a transparent test; in request 1
-- withdraws; in test 1 sends the next operation and 2 aborts with a release without keep.
ruleset ack_next: boolean; access: boolean; wipe: boolean; choice: 0..2;
        wrapper_reset: boolean; block_reset: boolean do
rule "cycle"
  (wipe -> w_lost & !req & !u_ack & !access & !wrapper_reset)
  & (wrapper_reset -> wrapper_resets = 0)
  & (block_reset -> block_resets = 0)
  & (choice != 0 -> phase = B_IDLE | phase = B_REQUEST | phase = B_TEST)
==>
var
  performed: boolean;
  op: op_t;
  writes: boolean;
  releases: boolean;
  keep: boolean;
  user_done: boolean;
  n_phase: wrapper_phase_t;
  owned_next: boolean;
  leave: boolean;
  lost_set: boolean;
  own_end: level_t;
  op_end: op_t;
  ack_end: level_t;
begin
  -- wrapper: the array is on the test port while the ownership register is set
  performed := !wrapper_reset & w_owned & valid(w_op);
  undefine op;
  writes := false;
  releases := false;
  keep := false;
  if performed then
    op := w_op;
    writes := op.kind = PATTERN | op.kind = RESTORE;
    releases := op.kind = RELEASE_KEEP | op.kind = RELEASE_LOST;
    keep := op.kind = RELEASE_KEEP;
  end;
  user_done := access & !w_owned & !wrapper_reset;

  assert !(performed & user_done) "array driven from both sides";
  if performed then
    assert op.epoch = w_epoch "operation of an earlier request performed";
  end;

  n_phase := w_phase;
  if w_phase = W_WAIT then
    if !w_own.high then
      n_phase := W_IDLE;
    end;
  elsif w_phase = W_IDLE then
    if w_own.high & !u_ack then
      n_phase := W_GRANT;
    end;
  else
    if !w_own.high then
      n_phase := W_IDLE;
    elsif releases | (w_owned & !u_ack) then
      n_phase := W_WAIT;
    end;
  end;
  owned_next := !wrapper_reset & w_phase = W_GRANT & n_phase = W_GRANT & u_ack;
  leave := w_owned & !owned_next & !keep;
  lost_set := (releases & !keep) | (leave & (w_written | writes));

  -- contents: the array leaves the test port at the end of this cycle, and the user's read
  -- data of this cycle come with the contents-lost status of the next; a wipe is the user's
  -- answer to a status that it has seen
  if performed then
    if op.kind = PATTERN then
      altered := true;
    elsif op.kind = RESTORE then
      altered := false;
    end;
  end;
  if leave & !wrapper_reset & altered & !wipe then
    assert (lost_set | w_lost) "array leaves the test port altered without contents-lost";
  end;
  if user_done & altered then
    assert (lost_set | w_lost) "user reads test data without contents-lost";
  end;
  kept := keep;
  if wipe then
    altered := false;
  end;

  -- stage outputs, read before the shift
  if own_depth = 0 then
    own_end := own;
  else
    own_end := own_pipe[own_depth - 1];
  end;
  if op_depth = 0 then
    op_end := op_out;
  else
    op_end := op_pipe[op_depth - 1];
  end;
  if ack_depth = 0 then
    ack_end := w_ack;
  else
    ack_end := ack_pipe[ack_depth - 1];
  end;

  -- stages shift, from the last stage down so that each reads its predecessor unchanged
  for i := STAGES_MAX - 1 to 0 by -1 do
    if i < own_depth then
      if i = 0 then
        own_pipe[i] := own;
      else
        own_pipe[i] := own_pipe[i - 1];
      end;
    end;
    if i < op_depth then
      if i = 0 then
        op_pipe[i] := op_out;
      else
        op_pipe[i] := op_pipe[i - 1];
      end;
    end;
    if i < ack_depth then
      if i = 0 then
        ack_pipe[i] := w_ack;
      else
        ack_pipe[i] := ack_pipe[i - 1];
      end;
    end;
  end;

  -- wrapper registers
  if wrapper_reset then
    wrapper_rest();
    wrapper_resets := 1;
  else
    if w_phase = W_IDLE & n_phase = W_GRANT then
      assert !granted[w_own.epoch] "one block request granted twice";
      w_epoch := w_own.epoch;
      granted[w_own.epoch] := true;
    end;
    w_written := owned_next & (w_written | writes);
    w_lost := lost_set | (w_lost & !wipe);
    w_owned := owned_next;
    if owned_next then
      w_ack := raised(w_epoch);
    else
      w_ack := low();
    end;
    w_phase := n_phase;
    if n_phase != W_GRANT then
      undefine w_epoch;
    end;
    req := n_phase = W_GRANT;
    w_own := own_end;
    w_op := op_end;
  end;

  -- block, from its acknowledge input register
  if block_reset then
    block_drain();
    block_resets := 1;
  elsif phase = B_IDLE then
    if choice != 0 & !ack_in.high then
      epoch := 1 - epoch;
      own := raised(epoch);
      granted[epoch] := false;
      march := choice = 1;
      phase := B_REQUEST;
    end;
  elsif phase = B_REQUEST then
    if ack_in.high then
      assert ack_in.epoch = epoch "stale acknowledge starts a test";
      phase := B_TEST;
      step := 0;
    elsif choice = 1 then
      block_drain();
    end;
  elsif phase = B_TEST then
    undefine op_out;
    if !ack_in.high | choice = 2 then
      op_out := operation(RELEASE_LOST, epoch);
      phase := B_RELEASED;
      undefine step;
    elsif choice = 1 then
      if step = 0 then
        op_out := operation(PATTERN, epoch);
        step := 1;
      elsif march then
        op_out := operation(RELEASE_LOST, epoch);
        phase := B_RELEASED;
        undefine step;
      elsif step = 1 then
        op_out := operation(RESTORE, epoch);
        step := 2;
      else
        op_out := operation(RELEASE_KEEP, epoch);
        phase := B_RELEASED;
        undefine step;
      end;
    end;
  elsif phase = B_RELEASED then
    undefine op_out;
    if !ack_in.high then
      block_drain();
    end;
  else
    if drain = 0 then
      block_rest();
    else
      drain := drain - 1;
    end;
  end;
  ack_in := ack_end;

  -- user
  u_ack := ack_next;
end;
end;

invariant "the user's request only while the wrapper grants"
  req = (w_phase = W_GRANT);

invariant "owned only with the request to the user"
  w_owned -> req;

invariant "the acknowledge on the bus is the ownership"
  w_ack.high = w_owned;

invariant "the block asks exactly from its request to its drain"
  own.high = (phase = B_REQUEST | phase = B_TEST | phase = B_RELEASED);

liveness "a transparent test can always end with keep"
  kept;

liveness "the handshake can always return to rest"
  phase = B_IDLE & w_phase = W_IDLE & !u_ack & !own.high & !w_own.high & !ack_in.high
  & !w_ack.high;
