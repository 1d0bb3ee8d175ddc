const
  NCHANNEL: 2;
  NBANK: 5;
  NQUEUE: 2 * NCHANNEL;
  NAIVE_EXCHANGE: false;

type
  channel_t: 0..NCHANNEL - 1;
  bank_t: scalarset(NBANK);
  slot_t: 0..NQUEUE - 1;
  count_t: 0..NQUEUE;
  pair_t: 0..1;
  depth_t: 0..2;

  role_t: enum { ACCUMULATE, READOUT, TESTING, READY, RETIRED };
  content_t: enum { EMPTY, OPEN, SEALED };
  result_t: enum { NO_RESULT, PASS, FAIL };

  bank_entry: record
    role: role_t;
    owner: channel_t;
    draining: boolean;
    cleared: boolean;
    content: content_t;
  end;

  channel_entry: record
    enabled: boolean;
    accumulate: bank_t;
    readout: array [pair_t] of bank_t;
    drain: array [pair_t] of bank_t;
    drains: depth_t;
  end;

  job_t: record
    bank: bank_t;
    channel: channel_t;
  end;

var
  banks: array [bank_t] of bank_entry;
  channels: array [channel_t] of channel_entry;
  queue: array [slot_t] of job_t;
  jobs: count_t;
  reading: boolean;
  march: bank_t;
  armed: bank_t;
  pick: bank_t;
  exchanged: boolean;
  resets: 0..1;

-- boundary input per channel: 0 none, 1 keep enable, 2 toggle enable
function boundary_of(code: 0..8; c: channel_t): 0..2;
begin
  if c = 0 then
    return code % 3;
  else
    return code / 3;
  end;
end;

function bit_of(mask: 0..3; c: channel_t): boolean;
begin
  if c = 0 then
    return mask % 2 = 1;
  else
    return mask / 2 = 1;
  end;
end;

function queued(q: array [slot_t] of job_t; n: count_t; b: bank_t): boolean;
begin
  for i: slot_t do
    if i < n then
      if q[i].bank = b then
        return true;
      end;
    end;
  end;
  return false;
end;

function some_ready(bk: array [bank_t] of bank_entry): boolean;
begin
  return exists b: bank_t do bk[b].role = READY endexists;
end;

-- accumulate or readout bank of any channel
function in_service(bk: array [bank_t] of bank_entry; b: bank_t): boolean;
begin
  return bk[b].role = ACCUMULATE | bk[b].role = READOUT;
end;

-- readout bank of an enabled channel, or either bank of a disabled channel
function exchangeable(bk: array [bank_t] of bank_entry; ch: array [channel_t] of channel_entry; b: bank_t): boolean;
begin
  if bk[b].role = READOUT then
    return true;
  end;
  if bk[b].role = ACCUMULATE then
    return !ch[bk[b].owner].enabled;
  end;
  return false;
end;

function idle(bk: array [bank_t] of bank_entry; q: array [slot_t] of job_t; n: count_t; b: bank_t): boolean;
begin
  return !bk[b].draining & bk[b].cleared & !queued(q, n, b);
end;

function arming(): boolean;
begin
  return isundefined(armed) & some_ready(banks);
end;

procedure push_job(b: bank_t; c: channel_t);
begin
  assert jobs < NQUEUE "readout queue overflow";
  queue[jobs].bank := b;
  queue[jobs].channel := c;
  jobs := jobs + 1;
end;

procedure push_drain(c: channel_t; b: bank_t);
begin
  assert channels[c].drains < 2 "third draining bank";
  channels[c].drain[channels[c].drains] := b;
  channels[c].drains := channels[c].drains + 1;
end;

procedure reset_state();
var n: 0..NBANK;
begin
  undefine banks;
  undefine channels;
  undefine queue;
  n := 0;
  for b: bank_t do
    if n < 2 * NCHANNEL then
      banks[b].owner := n / 2;
      if n % 2 = 0 then
        banks[b].role := ACCUMULATE;
        channels[n / 2].accumulate := b;
      else
        banks[b].role := READOUT;
        channels[n / 2].readout[0] := b;
      end;
    else
      banks[b].role := TESTING;
    end;
    banks[b].draining := false;
    banks[b].cleared := true;
    banks[b].content := EMPTY;
    n := n + 1;
  end;
  for c: channel_t do
    channels[c].enabled := true;
    channels[c].drains := 0;
  end;
  jobs := 0;
  reading := false;
  undefine march;
  undefine armed;
  undefine pick;
  exchanged := false;
end;

startstate "reset"
begin
  reset_state();
  resets := 0;
end;

-- arming input, chosen before the cycle that registers it
ruleset b: bank_t do
rule "arm"
  arming() & isundefined(pick) & in_service(banks, b)
  & (NAIVE_EXCHANGE -> banks[b].role = READOUT)
==>
begin
  pick := b;
end;
end;

-- one clock cycle: every decision reads the registered state (old_*)
ruleset boundary_code: 0..8; drain_mask: 0..3; read_done: boolean; result: result_t do
rule "cycle"
  (read_done -> reading)
  & (result != NO_RESULT -> !isundefined(march))
  & (bit_of(drain_mask, 0) -> channels[0].drains > 0)
  & (bit_of(drain_mask, 1) -> channels[1].drains > 0)
  & (arming() -> !isundefined(pick))
==>
var
  old_banks: array [bank_t] of bank_entry;
  old_channels: array [channel_t] of channel_entry;
  old_queue: array [slot_t] of job_t;
  old_jobs: count_t;
  old_reading: boolean;
  old_march: bank_t;
  old_armed: bank_t;
  boundary: array [channel_t] of 0..2;
  b: bank_t;
  a: bank_t;
  r: bank_t;
  s: bank_t;
  found: boolean;
  can_exchange: boolean;
begin
  old_banks := banks;
  old_channels := channels;
  old_queue := queue;
  old_jobs := jobs;
  old_reading := reading;
  undefine old_march;
  if !isundefined(march) then
    old_march := march;
  end;
  undefine old_armed;
  if !isundefined(armed) then
    old_armed := armed;
  end;
  exchanged := false;
  for c: channel_t do
    boundary[c] := boundary_of(boundary_code, c);
  end;

  -- drain done from each accumulate engine, oldest bank first
  for c: channel_t do
    if bit_of(drain_mask, c) then
      b := old_channels[c].drain[0];
      assert old_banks[b].role = READOUT & old_banks[b].owner = c & old_banks[b].draining
        "drain done for a bank that is not draining";
      banks[b].draining := false;
      if old_channels[c].drains = 2 then
        channels[c].drain[0] := old_channels[c].drain[1];
      else
        undefine channels[c].drain[0];
      end;
      undefine channels[c].drain[1];
      channels[c].drains := channels[c].drains - 1;
    end;
  end;

  -- readout engine
  if read_done then
    b := old_queue[0].bank;
    assert old_banks[b].role = READOUT & old_banks[b].owner = old_queue[0].channel
      "read and cleared for a bank that is not a readout bank";
    assert !old_banks[b].draining "readout of a draining bank";
    assert old_banks[b].content != OPEN "readout of an open slot";
    banks[b].cleared := true;
    banks[b].content := EMPTY;
    for i: slot_t do
      if i + 1 < NQUEUE then
        queue[i] := old_queue[i + 1];
      end;
    end;
    undefine queue[NQUEUE - 1];
    jobs := old_jobs - 1;
    reading := false;
  elsif !old_reading & old_jobs > 0 then
    if !old_banks[old_queue[0].bank].draining then
      assert old_banks[old_queue[0].bank].role = READOUT "readout job on a bank that is not readout";
      reading := true;
    end;
  end;

  -- march engine and repair allocator
  if result != NO_RESULT then
    b := old_march;
    assert old_banks[b].role = TESTING "test result for a bank not under test";
    if result = PASS then
      banks[b].role := READY;
      banks[b].cleared := true;
    else
      banks[b].role := RETIRED;
      undefine banks[b].cleared;
    end;
    undefine march;
  elsif isundefined(old_march) then
    found := false;
    for i: bank_t do
      if !found & old_banks[i].role = TESTING then
        march := i;
        found := true;
      end;
    end;
  end;

  -- slot boundaries, lowest channel first
  for c: channel_t do
    if boundary[c] != 0 then
      if isundefined(old_channels[c].accumulate) then
        -- overrun: only the older readout bank is checked again
        r := old_channels[c].readout[0];
        if old_banks[r].cleared & !old_banks[r].draining & !queued(old_queue, old_jobs, r) then
          banks[r].role := ACCUMULATE;
          channels[c].accumulate := r;
          channels[c].readout[0] := old_channels[c].readout[1];
          undefine channels[c].readout[1];
        end;
      elsif old_channels[c].enabled then
        a := old_channels[c].accumulate;
        r := old_channels[c].readout[0];
        assert old_banks[a].role = ACCUMULATE & old_banks[a].owner = c "accumulate bank mismatch";
        assert old_banks[r].role = READOUT & old_banks[r].owner = c "readout bank mismatch";
        banks[a].role := READOUT;
        banks[a].draining := true;
        banks[a].cleared := false;
        if old_banks[a].content = OPEN then
          banks[a].content := SEALED;
        end;
        push_drain(c, a);
        push_job(a, c);
        if old_banks[r].cleared & !old_banks[r].draining & !queued(old_queue, old_jobs, r) then
          banks[r].role := ACCUMULATE;
          channels[c].accumulate := r;
          channels[c].readout[0] := a;
        else
          undefine channels[c].accumulate;
          channels[c].readout[1] := a;
        end;
      end;
      if boundary[c] = 2 then
        channels[c].enabled := !old_channels[c].enabled;
      end;
    end;
  end;

  -- events, the boundary-cycle event already in the new slot
  for c: channel_t do
    if channels[c].enabled & !isundefined(channels[c].accumulate) then
      b := channels[c].accumulate;
      assert banks[b].content != SEALED "two slots mixed in one bank";
      banks[b].content := OPEN;
    end;
  end;

  -- exchange of the armed bank with a ready spare
  if !isundefined(old_armed) then
    a := old_armed;
    if NAIVE_EXCHANGE then
      can_exchange := boundary[old_banks[a].owner] = 0;
    else
      can_exchange := boundary[old_banks[a].owner] = 0 & exchangeable(old_banks, old_channels, a);
    end;
    can_exchange := can_exchange & idle(old_banks, old_queue, old_jobs, a) & some_ready(old_banks);
    if can_exchange then
      assert old_banks[a].content = EMPTY "exchange takes a bank that holds a slot";
      assert old_banks[a].role = READOUT | old_banks[a].role = ACCUMULATE "exchange of a bank without a channel role";
      found := false;
      for i: bank_t do
        if !found & old_banks[i].role = READY then
          s := i;
          found := true;
        end;
      end;
      banks[s].role := old_banks[a].role;
      banks[s].owner := old_banks[a].owner;
      banks[s].cleared := true;
      banks[s].draining := false;
      banks[s].content := EMPTY;
      banks[a].role := TESTING;
      undefine banks[a].owner;
      undefine banks[a].cleared;
      for c: channel_t do
        if !isundefined(channels[c].accumulate) & channels[c].accumulate = a then
          channels[c].accumulate := s;
        end;
        for i: pair_t do
          if !isundefined(channels[c].readout[i]) & channels[c].readout[i] = a then
            channels[c].readout[i] := s;
          end;
        end;
      end;
      undefine armed;
      exchanged := true;
    end;
  elsif !isundefined(pick) then
    armed := pick;
  end;
  undefine pick;
end;
end;

rule "reset"
  resets = 0 & isundefined(pick)
==>
begin
  reset_state();
  resets := 1;
end;

-- role table against every viewpoint
function references(b: bank_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for c: channel_t do
    if !isundefined(channels[c].accumulate) & channels[c].accumulate = b then
      n := n + 1;
    end;
    for i: pair_t do
      if !isundefined(channels[c].readout[i]) & channels[c].readout[i] = b then
        n := n + 1;
      end;
    end;
  end;
  if !isundefined(march) & march = b then
    n := n + 1;
  end;
  if banks[b].role = READY then
    n := n + 1;
  end;
  return n;
end;

invariant "no bank holds two roles"
  forall b: bank_t do
    references(b) <= 1
    & (banks[b].role = ACCUMULATE ->
         !isundefined(channels[banks[b].owner].accumulate) & channels[banks[b].owner].accumulate = b)
    & (banks[b].role = READOUT ->
         exists i: pair_t do
           !isundefined(channels[banks[b].owner].readout[i]) & channels[banks[b].owner].readout[i] = b
         endexists)
    & (!isundefined(march) -> banks[march].role = TESTING)
  endforall;

invariant "channel views agree with the role table"
  forall c: channel_t do
    (!isundefined(channels[c].accumulate) ->
       banks[channels[c].accumulate].role = ACCUMULATE & banks[channels[c].accumulate].owner = c)
    & (isundefined(channels[c].accumulate) -> !isundefined(channels[c].readout[1]))
    & forall i: pair_t do
        !isundefined(channels[c].readout[i]) ->
          banks[channels[c].readout[i]].role = READOUT & banks[channels[c].readout[i]].owner = c
      endforall
  endforall;

invariant "only the march engine addresses a bank in testing"
  (forall c: channel_t do
     forall i: pair_t do
       i < channels[c].drains -> banks[channels[c].drain[i]].role = READOUT
     endforall
   endforall)
  & (forall i: slot_t do
       i < jobs -> banks[queue[i].bank].role = READOUT & banks[queue[i].bank].owner = queue[i].channel
     endforall)
  & (reading -> jobs > 0 & !banks[queue[0].bank].draining);

invariant "slot data only in accumulate or readout banks"
  forall b: bank_t do
    (banks[b].content = OPEN -> banks[b].role = ACCUMULATE)
    & (banks[b].content = SEALED -> banks[b].role = READOUT & queued(queue, jobs, b))
    & (banks[b].role = READOUT & !banks[b].cleared -> queued(queue, jobs, b))
    & (banks[b].role = READY -> banks[b].cleared & banks[b].content = EMPTY)
  endforall;

invariant "draining flag matches the engine"
  forall b: bank_t do
    banks[b].draining =
      (banks[b].role = READOUT
       & exists i: pair_t do i < channels[banks[b].owner].drains & channels[banks[b].owner].drain[i] = b endexists)
  endforall;

invariant "each readout job queued once"
  forall i: slot_t do
    forall j: slot_t do
      (i < jobs & j < jobs & i != j) -> queue[i].bank != queue[j].bank
    endforall
  endforall;

invariant "the readout engine never waits on nothing"
  jobs > 0 ->
    (reading
     | !banks[queue[0].bank].draining
     | exists i: pair_t do
         i < channels[queue[0].channel].drains & channels[queue[0].channel].drain[i] = queue[0].bank
       endexists);

invariant "armed bank has a ready spare"
  !isundefined(armed) -> some_ready(banks);

invariant "armed bank is in service"
  !isundefined(armed) -> in_service(banks, armed);

liveness "every readout job is served"
  jobs = 0;

liveness "a ready spare is exchanged"
  !some_ready(banks) | exchanged;
