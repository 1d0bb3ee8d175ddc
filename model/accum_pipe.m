const
  NBANK: 2;
  NWORD: 2;
  SATURATE: 3;
  NEVENT: 4;
  NBOUNDARY: 2;
  NFAULT: 1;
  -- true keeps only the draining bank's write port on the engine, as before the map stages,
  -- which must fail with them; the read port then goes to the readout where the router's
  -- registered select takes the new role, two cycles after the boundary rule
  WRITE_ONLY_DRAIN: false;
  HANDOVER_DELAY: 2;
  -- stage ages in cycles after the input register, write history after the write
  MAP_STAGES: 2;
  READ_AGE: MAP_STAGES + 1;
  READ_LATENCY: 3;
  SELECT_AGE: READ_AGE + READ_LATENCY + 2;
  WRITE_AGE: SELECT_AGE + 2;
  WRITE_VISIBLE: 1;
  WINDOW: WRITE_AGE + WRITE_VISIBLE - READ_AGE - 1;
  HISTORY: WINDOW - (WRITE_AGE - SELECT_AGE);
  LAST_AGE: WRITE_AGE + HISTORY;

type
  bank_t: 0..NBANK - 1;
  word_t: 0..NWORD - 1;
  value_t: 0..SATURATE;
  age_t: 0..LAST_AGE;
  count_t: 0..NEVENT;
  state_t: enum { CLEAN, CORRECTED, UNCORRECTABLE, POISONED };
  error_t: enum { NO_ERROR, SINGLE, DOUBLE };

  word_data: record
    value: value_t;
    state: state_t;
  end;

  stored_word: record
    value: value_t;
    poisoned: boolean;
    flips: error_t;
  end;

  entry: record
    busy: boolean;
    bank: bank_t;
    word: word_t;
    data: word_data;
    result: word_data;
    expect: word_data;
  end;

  bank_ghost: record
    accepted: count_t;
    counted: count_t;
    poisoned_hits: count_t;
    pending: count_t;
    hits: array [word_t] of count_t;
    poisoned: array [word_t] of boolean;
  end;

var
  pipe: array [age_t] of entry;
  memory: array [bank_t] of array [word_t] of stored_word;
  tag: bank_t;
  draining: bank_t;
  -- bank ports held by the accumulate engine, the rest by the readout
  read_port: array [bank_t] of boolean;
  write_port: array [bank_t] of boolean;
  handover: 1..HANDOVER_DELAY;
  events_left: count_t;
  boundaries_left: 0..NBOUNDARY;
  faults_left: 0..NFAULT;
  ghost: array [bank_t] of bank_ghost;

function decode(w: stored_word): word_data;
var d: word_data;
begin
  undefine d;
  if w.poisoned then
    if w.flips = NO_ERROR then
      d.state := POISONED;
    else
      d.state := UNCORRECTABLE;
    end;
  elsif w.flips = DOUBLE then
    d.state := UNCORRECTABLE;
  elsif w.flips = SINGLE then
    d.state := CORRECTED;
    d.value := w.value;
  else
    d.state := CLEAN;
    d.value := w.value;
  end;
  return d;
end;

-- saturating increment, poison carried with the word
function increment(d: word_data): word_data;
var r: word_data;
begin
  undefine r;
  if d.state = UNCORRECTABLE | d.state = POISONED then
    r.state := POISONED;
  else
    r.state := CLEAN;
    if d.value < SATURATE then
      r.value := d.value + 1;
    else
      r.value := SATURATE;
    end;
  end;
  return r;
end;

function same_data(x: word_data; y: word_data): boolean;
begin
  if x.state != y.state then
    return false;
  end;
  if x.state = POISONED | x.state = UNCORRECTABLE then
    return true;
  end;
  return x.value = y.value;
end;

function collision(): boolean;
begin
  return pipe[READ_AGE].busy & pipe[WRITE_AGE].busy
    & pipe[READ_AGE].bank = pipe[WRITE_AGE].bank & pipe[READ_AGE].word = pipe[WRITE_AGE].word;
end;

-- the engine reports drain done when no write to the old bank is still to be issued
function drain_done(): boolean;
begin
  if isundefined(draining) then
    return false;
  end;
  return forall k: age_t do
    k <= WRITE_AGE -> !(pipe[k].busy & pipe[k].bank = draining)
  endforall;
end;

procedure clear_bank(b: bank_t);
begin
  for w: word_t do
    memory[b][w].value := 0;
    memory[b][w].poisoned := false;
    memory[b][w].flips := NO_ERROR;
    ghost[b].hits[w] := 0;
    ghost[b].poisoned[w] := false;
  end;
  ghost[b].accepted := 0;
  ghost[b].counted := 0;
  ghost[b].poisoned_hits := 0;
  ghost[b].pending := 0;
end;

-- what the readout would see once the bank has drained
procedure check_bank(b: bank_t);
var d: word_data;
begin
  assert ghost[b].pending = 0 "bank read before its last write is visible";
  assert ghost[b].accepted = ghost[b].counted + ghost[b].poisoned_hits
    "accepted event not counted exactly once";
  for w: word_t do
    d := decode(memory[b][w]);
    if d.state = CLEAN | d.state = CORRECTED then
      assert !ghost[b].poisoned[w] "poisoned word valid again";
      if ghost[b].hits[w] < SATURATE then
        assert d.value = ghost[b].hits[w] "bin count wrong";
      else
        assert d.value = SATURATE "bin count wrong at saturation";
      end;
    end;
  end;
end;

startstate
begin
  undefine pipe;
  for k: age_t do
    pipe[k].busy := false;
  end;
  tag := 0;
  undefine draining;
  undefine handover;
  for b: bank_t do
    read_port[b] := b = 0;
    write_port[b] := b = 0;
  end;
  events_left := NEVENT;
  boundaries_left := NBOUNDARY;
  faults_left := NFAULT;
  for b: bank_t do
    clear_bank(b);
  end;
end;

-- one clock cycle; event 0 is none, event w + 1 hits word w; fault 0 is none,
-- fault 2w + 1 flips one bit and 2w + 2 two bits of word w in the accumulate bank
ruleset event: 0..NWORD; boundary: boolean; fault: 0..NWORD * 2 do
rule "cycle"
  (event != 0 -> events_left > 0)
  & (boundary -> boundaries_left > 0 & isundefined(draining)
                & forall k: age_t do !(pipe[k].busy & pipe[k].bank != tag) endforall)
  & (fault != 0 -> faults_left > 0)
==>
var
  old: array [age_t] of entry;
  old_memory: array [bank_t] of array [word_t] of stored_word;
  source: word_data;
  collide: boolean;
  found: boolean;
  b: bank_t;
  w: word_t;
  f: 0..NWORD * 2;
begin
  old := pipe;
  old_memory := memory;
  collide := collision();

  -- drain done exactly when the last write to the old bank is visible
  assert drain_done() = (!isundefined(draining) & ghost[draining].pending = 0)
    "drain done differs from the last visible write";
  if drain_done() then
    check_bank(draining);
    read_port[draining] := false;
    write_port[draining] := false;
    undefine draining;
  end;

  -- bank write issued, visible to reads from the next cycle
  if old[WRITE_AGE].busy then
    b := old[WRITE_AGE].bank;
    w := old[WRITE_AGE].word;
    assert write_port[b] "engine write to a bank whose write port the readout holds";
    assert same_data(old[WRITE_AGE].result, old[WRITE_AGE].expect) "written word differs from the reference";
    if ghost[b].poisoned[w] then
      assert old[WRITE_AGE].result.state = POISONED "poisoned word made valid by the accumulate path";
    end;
    memory[b][w].flips := NO_ERROR;
    if old[WRITE_AGE].result.state = POISONED then
      memory[b][w].poisoned := true;
      memory[b][w].value := 0;
      ghost[b].poisoned[w] := true;
      ghost[b].poisoned_hits := ghost[b].poisoned_hits + 1;
    else
      memory[b][w].poisoned := false;
      memory[b][w].value := old[WRITE_AGE].result.value;
      ghost[b].counted := ghost[b].counted + 1;
    end;
    ghost[b].pending := ghost[b].pending - 1;
  end;

  -- bank read issued: a write to the same word in this cycle leaves the data undefined
  if old[READ_AGE].busy then
    b := old[READ_AGE].bank;
    w := old[READ_AGE].word;
    assert read_port[b] "engine read of a bank whose read port the readout holds";
    if !collide then
      pipe[READ_AGE].data := decode(old_memory[b][w]);
    end;

    -- reference: youngest older event whose write is not yet visible, any stage
    found := false;
    for k: age_t do
      if !found & k > READ_AGE & k < READ_AGE + 1 + WINDOW then
        if old[k].busy & old[k].bank = b & old[k].word = w then
          source := old[k].expect;
          found := true;
        end;
      end;
    end;
    if !found then
      assert !collide "reference read meets a write";
      source := decode(old_memory[b][w]);
    end;
    pipe[READ_AGE].expect := increment(source);
  end;

  -- increment stage: forwarding select from the increment, encode, write and history registers
  if old[SELECT_AGE].busy then
    b := old[SELECT_AGE].bank;
    w := old[SELECT_AGE].word;
    found := false;
    for k: age_t do
      if !found & k > SELECT_AGE then
        if old[k].busy & old[k].bank = b & old[k].word = w then
          source := old[k].result;
          found := true;
        end;
      end;
    end;
    if !found then
      assert !isundefined(old[SELECT_AGE].data.state) "read data of a colliding write used";
      source := old[SELECT_AGE].data;
    end;
    pipe[SELECT_AGE].result := increment(source);
    undefine pipe[SELECT_AGE].data;
  end;
  if old[WRITE_AGE].busy then
    undefine pipe[WRITE_AGE].expect;
  end;

  -- advance one stage
  for k: age_t do
    if k < LAST_AGE then
      pipe[LAST_AGE - k] := pipe[LAST_AGE - k - 1];
    end;
  end;
  undefine pipe[0];
  pipe[0].busy := false;

  -- read port of the draining bank handed to the readout at once under the old rule
  if !isundefined(handover) then
    if handover = 1 then
      if !isundefined(draining) then
        read_port[draining] := false;
      end;
      undefine handover;
    else
      handover := handover - 1;
    end;
  end;

  -- slot boundary: the event of this cycle goes to the new bank
  if boundary then
    draining := tag;
    if WRITE_ONLY_DRAIN then
      handover := HANDOVER_DELAY;
    end;
    tag := (tag + 1) % NBANK;
    read_port[tag] := true;
    write_port[tag] := true;
    clear_bank(tag);
    boundaries_left := boundaries_left - 1;
  end;

  if event != 0 then
    pipe[0].busy := true;
    pipe[0].bank := tag;
    pipe[0].word := event - 1;
    ghost[tag].accepted := ghost[tag].accepted + 1;
    ghost[tag].pending := ghost[tag].pending + 1;
    ghost[tag].hits[event - 1] := ghost[tag].hits[event - 1] + 1;
    events_left := events_left - 1;
  end;

  -- fault injection on a stored word, after this cycle's write
  if fault != 0 then
    f := fault - 1;
    b := tag;
    w := f / 2;
    if f % 2 = 0 & memory[b][w].flips = NO_ERROR then
      memory[b][w].flips := SINGLE;
    else
      memory[b][w].flips := DOUBLE;
    end;
    faults_left := faults_left - 1;
  end;
end;
end;

-- quiet pipeline: both banks read out, then a fresh run
rule "quiet"
  events_left = 0 & isundefined(draining) & forall k: age_t do !pipe[k].busy endforall
==>
begin
  for b: bank_t do
    check_bank(b);
  end;
  tag := 0;
  for b: bank_t do
    read_port[b] := b = 0;
    write_port[b] := b = 0;
  end;
  events_left := NEVENT;
  boundaries_left := NBOUNDARY;
  faults_left := NFAULT;
  for b: bank_t do
    clear_bank(b);
  end;
end;

invariant "poisoned word stays poisoned"
  forall b: bank_t do
    forall w: word_t do
      ghost[b].poisoned[w] -> memory[b][w].poisoned
    endforall
  endforall;

invariant "the draining bank keeps both ports until its drain ends"
  !isundefined(draining) -> (read_port[draining] | WRITE_ONLY_DRAIN) & write_port[draining];

invariant "no bank holds events of two slots"
  forall k: age_t do
    (k <= WRITE_AGE & pipe[k].busy) -> (pipe[k].bank = tag | (!isundefined(draining) & pipe[k].bank = draining))
  endforall;
