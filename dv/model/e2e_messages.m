-- End-to-end protocol between one initiator NI and one target NI, at message level.

-- SIZES
const
  SLOTS: 2;
  WIN: 2;                  -- window depth and span
  SEQ_N: 8;                -- 2^SeqW
  GSEQ_N: 16;              -- ghost sequence number, one bit wider than the real one
  LIFE: 1;                 -- lifetime and per-slot timeout, in ticks
  ALLOW: 0;                -- answer allowance, in ticks, below LIFE
  LATE_PROBE: false;       -- a late drop is reported as an error, to show that one is reached
  DRAWS_PER_TICK: 2;
  NET: 3;                  -- packets in flight, both directions
  SLAVE_DEPTH: 2;
  VERSIONS: 1;             -- writes by other masters to the read address
  CAP: 3;                  -- draws allowed ahead of the confirmed sequence number
  READS: true;
  WRITES: true;
  IDEMPOTENT: true;        -- the target may execute a read twice
  PATHS: true;             -- health bits, path switches and domain register faults
  CRITICAL: true;          -- critical pieces may be issued
  NONCRITICAL: true;
  POISON: true;            -- write data may be poisoned in flight
  SLAVE_ERRORS: true;      -- the slave may answer a write with SLVERR

type
  slot_t: scalarset(SLOTS);
  gseq_t: 0..GSEQ_N-1;
  seq_t: 0..SEQ_N-1;
  age_t: 0..LIFE;
  offset_t: 0..WIN-1;
  ver_t: 0..VERSIONS;
  job_t: 0..SLAVE_DEPTH-1;
  net_t: scalarset(NET);

  alg_t: enum { XY, YX };
  op_t: enum { RD, WR };
  resp_t: enum { OKAY, SLVERR };
  reason_t: enum { LOST, UNREACH, EARLY };
  kind_t: enum { REQ, RSP, NACK, SYNC, SYNC_ACK };
  copy_t: enum { IDLE, OUT, EARLY_WAIT };
  state_t: enum { FREE, WAIT, DONE };
  pend_t: enum { NONE, RESEND, REPEAT };

  -- fgen stands for the send tick compared against the slot's acceptance floor;
  -- it toggles whenever the floor moves. gseq is ghost; a packet carries gseq % SEQ_N.
  msg_t: record
    kind: kind_t;
    calg: alg_t;           -- algorithm of the request copy, echoed by NACK
    tag: slot_t;
    gseq: gseq_t;
    offset: offset_t;
    attempt: 0..1;         -- REQ: resend or repeat; RSP: re-executed read
    crit: boolean;
    op: op_t;
    age: age_t;
    fgen: boolean;
    poison: boolean;
    status: resp_t;
    reason: reason_t;
    ver: ver_t;
  end;

  slot_rec: record
    state: state_t;
    gseq: gseq_t;
    op: op_t;
    crit: boolean;
    fails: 0..1;
    attempt: 0..1;
    alg: alg_t;            -- algorithm of the current non-critical attempt
    copy: array[alg_t] of copy_t;
    age: age_t;            -- age of the latest send, the timer
    fgen: boolean;
    pend: pend_t;
    result: resp_t;
    ver: ver_t;
    executed: boolean;     -- ghost: first execution seen at the target
    xstatus: resp_t;       -- ghost: slave status of the write's execution
  end;

  entry_rec: record
    written: boolean;
    seq: seq_t;
    gseq: gseq_t;          -- ghost
    pending: boolean;
    op: op_t;
    status: resp_t;
  end;

  job_rec: record
    gseq: gseq_t;
    tag: slot_t;
    op: op_t;
    crit: boolean;
    age: age_t;
    fgen: boolean;
    reexec: boolean;
    parked: boolean;
    park_age: age_t;
    park_fgen: boolean;
    ver: ver_t;
    owner: boolean;        -- its window entry still holds this job
    zombie: boolean;       -- not owner and its response has expired: only the slave slot is left
  end;

var
  -- initiator
  slots: array[slot_t] of slot_rec;
  next_gseq: gseq_t;
  drawn: 0..DRAWS_PER_TICK;
  cur_alg: alg_t;
  health_bad: array[alg_t] of boolean;
  dr_dead: array[alg_t] of boolean;
  last_rd_ver: ver_t;
  conf: gseq_t;            -- the target's expected is known to be at least this
  sync_out: boolean;
  sync_age: age_t;

  -- fabric
  net: array[net_t] of msg_t;

  -- target
  gexp: gseq_t;            -- expected; the target uses gexp % SEQ_N only
  win: array[0..WIN-1] of entry_rec;
  jobs: array[job_t] of job_rec;
  njobs: 0..SLAVE_DEPTH;
  mem_ver: ver_t;

-- HELPERS
function other(a: alg_t): alg_t;
begin
  if a = XY then return YX; else return XY; end;
end;

function gdist(a: gseq_t; b: gseq_t): gseq_t;
begin
  return (a + GSEQ_N - b) % GSEQ_N;
end;

function sdist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function is_open(s: slot_t): boolean;
begin
  return slots[s].state = WAIT;
end;

function is_live(s: slot_t): boolean;
begin
  return slots[s].state != FREE;
end;

-- distance from next_gseq back to the oldest open (or live) slot; 0 when none
function oldest_back(open_only: boolean): gseq_t;
var best: gseq_t;
begin
  best := 0;
  for s: slot_t do
    if (open_only & is_open(s)) | (!open_only & is_live(s)) then
      if gdist(next_gseq, slots[s].gseq) > best then
        best := gdist(next_gseq, slots[s].gseq);
      end;
    end;
  end;
  return best;
end;

function oldest_open_gseq(): gseq_t;
begin
  return (next_gseq + GSEQ_N - oldest_back(true)) % GSEQ_N;
end;

function older(a: slot_t; b: slot_t): boolean;
begin
  return gdist(next_gseq, slots[a].gseq) > gdist(next_gseq, slots[b].gseq);
end;

function free_net(): 0..NET;
var n: 0..NET;
begin
  n := 0;
  for i: net_t do
    if isundefined(net[i].kind) then n := n + 1; end;
  end;
  return n;
end;

procedure inject(m: msg_t);
var done: boolean;
begin
  done := false;
  for i: net_t do
    if !done & isundefined(net[i].kind) then
      net[i] := m;
      done := true;
    end;
  end;
  assert done "no room in the fabric";
end;

function any_copy(s: slot_t; c: copy_t): boolean;
begin
  return slots[s].copy[XY] = c | slots[s].copy[YX] = c;
end;

function preferred(): alg_t;
begin
  if !PATHS then return XY; end;
  if (dr_dead[XY] | health_bad[XY]) & !dr_dead[YX] then return YX; end;
  return XY;
end;

-- noncritical copies outstanding on an algorithm
function busy_on(a: alg_t): boolean;
begin
  for s: slot_t do
    if slots[s].state = WAIT & !slots[s].crit & slots[s].copy[a] != IDLE then
      return true;
    end;
  end;
  return false;
end;

-- a packet from the target shows that its expected number has reached x;
-- the comparison uses the real sequence numbers only
procedure confirm(x: gseq_t);
var back_x: seq_t;
    back_c: seq_t;
begin
  back_x := sdist(next_gseq % SEQ_N, x % SEQ_N);
  back_c := sdist(next_gseq % SEQ_N, conf % SEQ_N);
  if back_x < back_c then
    assert gdist(next_gseq, x) = back_x "confirmation from a wrapped sequence number";
    conf := (next_gseq + GSEQ_N - back_x) % GSEQ_N;
  end;
end;

-- INITIATOR ACTIONS
procedure send_copy(s: slot_t; a: alg_t);
var m: msg_t;
begin
  undefine m;
  m.kind := REQ;
  m.calg := a;
  m.tag := s;
  m.gseq := slots[s].gseq;
  m.offset := gdist(slots[s].gseq, oldest_open_gseq());
  m.attempt := slots[s].attempt;
  m.crit := slots[s].crit;
  m.op := slots[s].op;
  m.age := 0;
  m.fgen := slots[s].fgen;
  m.poison := false;
  inject(m);
  slots[s].copy[a] := OUT;
  slots[s].age := 0;
end;

procedure finish(s: slot_t; r: resp_t; v: ver_t);
begin
  slots[s].state := DONE;
  slots[s].result := r;
  if r = OKAY & slots[s].op = RD then
    slots[s].ver := v;
  else
    undefine slots[s].ver;
  end;
  slots[s].copy[XY] := IDLE;
  slots[s].copy[YX] := IDLE;
  slots[s].pend := NONE;
  undefine slots[s].age;
  undefine slots[s].alg;
end;

procedure failure(s: slot_t);
begin
  slots[s].copy[XY] := IDLE;
  slots[s].copy[YX] := IDLE;
  undefine slots[s].age;
  if slots[s].fails = 0 then
    slots[s].fails := 1;
    slots[s].pend := RESEND;
  else
    finish(s, SLVERR, 0);
  end;
end;

-- a re-executed read moves every younger same-ID read back to waiting
procedure repeat_younger(s: slot_t);
begin
  for j: slot_t do
    if j != s & slots[j].state != FREE & slots[j].op = RD & older(s, j)
       & (slots[j].state = WAIT | slots[j].result = OKAY) then
      slots[j].state := WAIT;
      undefine slots[j].result;
      undefine slots[j].ver;
      slots[j].copy[XY] := IDLE;
      slots[j].copy[YX] := IDLE;
      undefine slots[j].age;
      slots[j].fgen := !slots[j].fgen;
      slots[j].pend := REPEAT;
    end;
  end;
end;

-- a job that lost its entry and whose response would arrive expired only holds a slave slot
procedure bury();
var o: op_t;
begin
  for j: job_t do
    if j < njobs then
      if !jobs[j].zombie & !jobs[j].owner & jobs[j].age = LIFE
         & (!jobs[j].parked | jobs[j].park_age = LIFE) then
        o := jobs[j].op;
        undefine jobs[j];
        jobs[j].op := o;
        jobs[j].zombie := true;
      end;
    end;
  end;
end;

-- expected moves forward by delta over sequence numbers that never executed;
-- their window entries are invalidated and a job pending on one of them loses it
procedure skip(delta: seq_t);
var idx: 0..WIN-1;
begin
  for i: 0..SEQ_N - 1 do
    if i < delta & i < WIN then
      idx := (gexp + i) % WIN;
      win[idx].written := false;
      undefine win[idx].seq;
      undefine win[idx].gseq;
      undefine win[idx].pending;
      undefine win[idx].op;
      undefine win[idx].status;
      for j: job_t do
        if j < njobs then
          if !jobs[j].zombie & jobs[j].owner & jobs[j].gseq % WIN = idx then
            jobs[j].owner := false;
          end;
        end;
      end;
    end;
  end;
  gexp := (gexp + delta) % GSEQ_N;
  bury();
end;

-- TARGET ACTIONS
procedure reply(m: msg_t; k: kind_t; r: resp_t; why: reason_t; again: boolean; v: ver_t);
var o: msg_t;
begin
  undefine o;
  o.kind := k;
  o.calg := m.calg;
  o.tag := m.tag;
  o.gseq := m.gseq;
  o.age := m.age;
  o.fgen := m.fgen;
  if k = RSP then
    o.op := m.op;
    o.status := r;
    if again then o.attempt := 1; else o.attempt := 0; end;
    if m.op = RD & r = OKAY then o.ver := v; end;
    undefine o.calg;
  else
    o.reason := why;
  end;
  inject(o);
end;

procedure issue(m: msg_t; again: boolean);
var j: job_rec;
begin
  undefine j;
  j.gseq := m.gseq;
  j.tag := m.tag;
  j.op := m.op;
  j.crit := m.crit;
  j.age := m.age;
  j.fgen := m.fgen;
  j.reexec := again;
  j.parked := false;
  if m.op = RD then j.ver := mem_ver; end;
  j.owner := true;
  j.zombie := false;

  -- an older pending job loses the entry
  for k: job_t do
    if k < njobs then
      if !jobs[k].zombie & jobs[k].owner & jobs[k].gseq % WIN = m.gseq % WIN then
        jobs[k].owner := false;
      end;
    end;
  end;

  jobs[njobs] := j;
  njobs := njobs + 1;
  bury();

  win[m.gseq % WIN].written := true;
  win[m.gseq % WIN].seq := m.gseq % SEQ_N;
  win[m.gseq % WIN].gseq := m.gseq;
  win[m.gseq % WIN].pending := true;
  win[m.gseq % WIN].op := m.op;
  undefine win[m.gseq % WIN].status;
end;

procedure target_request(m: msg_t);
var seq: seq_t;
    base: seq_t;
    delta: seq_t;
    d: seq_t;
    e: entry_rec;
    found: boolean;
    late: boolean;
begin
  if m.age >= LIFE then return; end;

  seq := m.gseq % SEQ_N;
  base := sdist(seq, m.offset);
  delta := sdist(base, gexp % SEQ_N);

  -- a copy that would be next without time left for its answer is dropped
  -- and applies nothing
  if m.age >= LIFE - ALLOW & !m.poison then
    if delta != 0 & delta < SEQ_N / 2 then
      late := seq = base;
    else
      late := seq = gexp % SEQ_N;
    end;
    if late then
      if LATE_PROBE then error "probe: a copy that would be next was dropped as late"; end;
      return;
    end;
  end;

  -- base moves expected up
  if delta != 0 & delta < SEQ_N / 2 then
    assert (m.gseq + GSEQ_N - m.offset) % GSEQ_N = (gexp + delta) % GSEQ_N
      "base moved expected by a wrapped distance";
    skip(delta);
  end;

  d := sdist(seq, gexp % SEQ_N);
  if d = 0 then
    if m.poison then
      reply(m, NACK, OKAY, LOST, false, 0);
    else
      assert m.gseq = gexp "executed a copy of another sequence number";
      for s: slot_t do
        if slots[s].state != FREE & slots[s].gseq = m.gseq then
          slots[s].executed := true;
        end;
      end;
      issue(m, false);
      gexp := (gexp + 1) % GSEQ_N;
    end;
  elsif d < SEQ_N / 2 then
    reply(m, NACK, OKAY, EARLY, false, 0);
  elsif d >= SEQ_N - WIN then
    e := win[seq % WIN];
    if !(e.written & e.seq = seq) then
      -- a repeat leaves the older copies of a read alive, and its slot may give up
      -- before they expire; such a read copy is dropped
      if m.op = WR then
        error "a live write copy reached a window entry that never executed";
      end;
      return;
    end;
    assert e.gseq = m.gseq "window entry belongs to another sequence number";
    assert e.op = m.op "window entry of another opcode";
    if m.attempt = 0 then
      -- the second copy of a critical piece, or the first copy of a read that a repeat overtook
      assert m.crit | m.op = RD "first-attempt duplicate of a noncritical write";
    elsif e.pending then
      found := false;
      for j: job_t do
        if j < njobs then
          if !jobs[j].zombie & jobs[j].owner & jobs[j].gseq % WIN = seq % WIN then
            assert !found "two jobs own one window entry";
            assert jobs[j].gseq = m.gseq "parked on another sequence number";
            jobs[j].parked := true;
            jobs[j].park_age := m.age;
            jobs[j].park_fgen := m.fgen;
            found := true;
          end;
        end;
      end;
      assert found "pending entry without a slave job";
    elsif e.op = WR then
      reply(m, RSP, e.status, LOST, false, 0);
    elsif IDEMPOTENT then
      issue(m, true);
    else
      reply(m, RSP, SLVERR, LOST, false, 0);
    end;
  end;
end;

-- SHIFT NORMALISATION
-- The protocol only compares sequence numbers by difference, and window indices
-- are taken modulo WIN, so shifting every sequence number by a multiple of WIN
-- gives an equivalent state. Each rule ends by shifting next_gseq into 0..WIN-1.
procedure normalise();
var k: gseq_t;
begin
  k := next_gseq - next_gseq % WIN;
  if k != 0 then
    next_gseq := (next_gseq + GSEQ_N - k) % GSEQ_N;
    gexp := (gexp + GSEQ_N - k) % GSEQ_N;
    conf := (conf + GSEQ_N - k) % GSEQ_N;
    for s: slot_t do
      if slots[s].state != FREE then
        slots[s].gseq := (slots[s].gseq + GSEQ_N - k) % GSEQ_N;
      end;
    end;
    for n: net_t do
      if !isundefined(net[n].kind) then
        net[n].gseq := (net[n].gseq + GSEQ_N - k) % GSEQ_N;
      end;
    end;
    for i: 0..WIN-1 do
      if win[i].written then
        win[i].gseq := (win[i].gseq + GSEQ_N - k) % GSEQ_N;
        win[i].seq := win[i].gseq % SEQ_N;
      end;
    end;
    for j: job_t do
      if j < njobs & !jobs[j].zombie then
        jobs[j].gseq := (jobs[j].gseq + GSEQ_N - k) % GSEQ_N;
      end;
    end;
  end;
end;

-- STARTSTATE
startstate "reset"
begin
  assert ALLOW < LIFE "the answer allowance must be below the lifetime";
  undefine slots;
  for s: slot_t do slots[s].state := FREE; end;
  next_gseq := 0;
  drawn := 0;
  cur_alg := XY;
  for a: alg_t do
    health_bad[a] := false;
    dr_dead[a] := false;
  end;
  last_rd_ver := 0;
  conf := 0;
  sync_out := false;
  undefine sync_age;
  undefine net;
  gexp := 0;
  undefine win;
  for i: 0..WIN-1 do win[i].written := false; end;
  undefine jobs;
  njobs := 0;
  mem_ver := 0;
end;

-- INITIATOR RULES
ruleset s: slot_t; o: op_t; c: boolean do
rule "issue"
  slots[s].state = FREE
  & ((o = RD & READS) | (o = WR & WRITES))
  & ((c & CRITICAL) | (!c & NONCRITICAL))
  & drawn < DRAWS_PER_TICK
  & oldest_back(false) < WIN
  & gdist(next_gseq, conf) < CAP
  & preferred() = cur_alg
  & !(c & dr_dead[XY] & dr_dead[YX])
  & free_net() >= 2
==>
begin
  slots[s].state := WAIT;
  slots[s].gseq := next_gseq;
  slots[s].op := o;
  slots[s].crit := c;
  slots[s].fails := 0;
  slots[s].attempt := 0;
  slots[s].copy[XY] := IDLE;
  slots[s].copy[YX] := IDLE;
  slots[s].fgen := false;
  slots[s].pend := NONE;
  undefine slots[s].result;
  undefine slots[s].ver;
  slots[s].executed := false;
  undefine slots[s].xstatus;
  next_gseq := (next_gseq + 1) % GSEQ_N;
  drawn := drawn + 1;
  if c then
    undefine slots[s].alg;
    for a: alg_t do
      if !dr_dead[a] then send_copy(s, a); end;
    end;
  else
    slots[s].alg := cur_alg;
    send_copy(s, cur_alg);
  end;
  normalise();
end;
end;

rule "path switch"
  preferred() != cur_alg & !busy_on(cur_alg)
==>
begin
  cur_alg := preferred();
end;

ruleset s: slot_t do
rule "timeout"
  slots[s].state = WAIT & any_copy(s, OUT) & slots[s].age = LIFE
==>
begin
  if !slots[s].crit & PATHS then health_bad[slots[s].alg] := true; end;
  failure(s);
end;

-- resends and repeats leave in sequence order
rule "resend or repeat"
  slots[s].state = WAIT & slots[s].pend != NONE & free_net() >= 2
  & !exists j: slot_t do j != s & slots[j].state = WAIT & slots[j].pend != NONE & older(j, s) end
==>
var a: alg_t;
begin
  slots[s].attempt := 1;
  if slots[s].crit then
    for b: alg_t do
      if !dr_dead[b] then send_copy(s, b); end;
    end;
  else
    if slots[s].pend = RESEND then
      a := other(slots[s].alg);
      if dr_dead[a] then a := slots[s].alg; end;
    else
      a := preferred();
    end;
    slots[s].alg := a;
    send_copy(s, a);
  end;
  slots[s].pend := NONE;
end;

-- a noncritical early re-send takes the preferred algorithm, as a repeat
-- does; each copy of a critical piece keeps its own
ruleset a: alg_t do
rule "early re-send"
  slots[s].state = WAIT & slots[s].copy[a] = EARLY_WAIT & slots[s].pend = NONE
  & slots[s].gseq = oldest_open_gseq() & free_net() >= 1
==>
var p: alg_t;
begin
  if slots[s].crit then
    send_copy(s, a);
  else
    p := preferred();
    slots[s].copy[a] := IDLE;
    slots[s].alg := p;
    send_copy(s, p);
  end;
end;
end;

rule "release"
  slots[s].state = DONE
  & !exists j: slot_t do j != s & slots[j].state != FREE & slots[j].op = slots[s].op & older(j, s) end
==>
begin
  if slots[s].op = RD & slots[s].result = OKAY then
    assert slots[s].ver >= last_rd_ver "same-ID read data went backwards";
    last_rd_ver := slots[s].ver;
  end;
  undefine slots[s];
  slots[s].state := FREE;
end;
end;

-- FABRIC RULES
ruleset n: net_t do
rule "lose"
  !isundefined(net[n].kind)
==>
begin
  undefine net[n];
end;

rule "poison write data"
  POISON & !isundefined(net[n].kind) & net[n].kind = REQ & net[n].op = WR & !net[n].poison
==>
begin
  net[n].poison := true;
end;

rule "eject unreachable"
  !isundefined(net[n].kind) & net[n].kind = REQ
==>
var m: msg_t;
begin
  m := net[n];
  undefine net[n];
  reply(m, NACK, OKAY, UNREACH, false, 0);
end;

rule "deliver request"
  !isundefined(net[n].kind) & net[n].kind = REQ & njobs < SLAVE_DEPTH
==>
var m: msg_t;
begin
  m := net[n];
  undefine net[n];
  target_request(m);
end;

rule "deliver response"
  !isundefined(net[n].kind) & net[n].kind = RSP
==>
var m: msg_t;
    s: slot_t;
begin
  m := net[n];
  undefine net[n];
  s := m.tag;
  if m.age < LIFE then confirm((m.gseq + 1) % GSEQ_N); end;
  if slots[s].state = WAIT & slots[s].gseq % SEQ_N = m.gseq % SEQ_N
     & m.age < LIFE & m.fgen = slots[s].fgen then
    assert m.gseq = slots[s].gseq "accepted a response of another sequence number";
    assert m.op = slots[s].op "accepted a response of another opcode";
    if m.op = WR then
      assert slots[s].executed & !isundefined(slots[s].xstatus)
        "write response before the write completed at the slave";
      assert m.status = slots[s].xstatus "write response differs from the slave's status";
    end;
    if m.op = RD & m.status = OKAY then
      finish(s, OKAY, m.ver);
    else
      finish(s, m.status, 0);
    end;
    if m.op = RD & m.attempt = 1 then
      repeat_younger(s);
    end;
  end;
end;

rule "deliver NACK"
  !isundefined(net[n].kind) & net[n].kind = NACK
==>
var m: msg_t;
    s: slot_t;
begin
  m := net[n];
  undefine net[n];
  s := m.tag;
  if m.age < LIFE & m.reason = LOST then confirm(m.gseq); end;
  if slots[s].state = WAIT & slots[s].gseq % SEQ_N = m.gseq % SEQ_N
     & m.age < LIFE & m.fgen = slots[s].fgen then
    assert m.gseq = slots[s].gseq "accepted a NACK of another sequence number";
    if slots[s].copy[m.calg] != OUT then
      error "NACK for a copy that is not outstanding";
    end;
    if m.reason = EARLY then
      slots[s].copy[m.calg] := EARLY_WAIT;
    else
      slots[s].copy[m.calg] := IDLE;
      if m.reason = UNREACH & PATHS then health_bad[m.calg] := true; end;
      if !any_copy(s, OUT) & !any_copy(s, EARLY_WAIT) then
        failure(s);
      end;
    end;
  end;
end;

rule "deliver sync"
  !isundefined(net[n].kind) & net[n].kind = SYNC
==>
var m: msg_t;
    base: seq_t;
    delta: seq_t;
begin
  m := net[n];
  undefine net[n];
  if m.age < LIFE then
    base := m.gseq % SEQ_N;
    delta := sdist(base, gexp % SEQ_N);
    if delta != 0 & delta < SEQ_N / 2 then
      assert m.gseq = (gexp + delta) % GSEQ_N "sync moved expected by a wrapped distance";
      skip(delta);
    end;
    m.kind := SYNC_ACK;
    inject(m);
  end;
end;

rule "deliver sync acknowledge"
  !isundefined(net[n].kind) & net[n].kind = SYNC_ACK
==>
var m: msg_t;
begin
  m := net[n];
  undefine net[n];
  if m.age < LIFE then
    confirm(m.gseq);
    if sync_out then
      sync_out := false;
      undefine sync_age;
    end;
  end;
end;
end;

-- SYNC
-- With CAP draws unconfirmed the source sends only the base, so that the
-- target's expected number catches up without executing anything.
rule "send sync"
  gdist(next_gseq, conf) >= CAP & !sync_out & free_net() >= 1
==>
var m: msg_t;
begin
  undefine m;
  m.kind := SYNC;
  m.gseq := oldest_open_gseq();
  m.age := 0;
  inject(m);
  sync_out := true;
  sync_age := 0;
end;

rule "sync timeout"
  sync_out & sync_age = LIFE
==>
begin
  sync_out := false;
  undefine sync_age;
end;

-- TARGET RULES
ruleset j: job_t; r: resp_t do
rule "slave completes"
  j < njobs
  & (r = OKAY | (jobs[j].op = WR & SLAVE_ERRORS))
  & !exists k: job_t do k < j & jobs[k].op = jobs[j].op end
  & free_net() >= 2
==>
var b: job_rec;
    m: msg_t;
    copies: 1..2;
    idx: 0..WIN-1;
begin
  b := jobs[j];
  for k: job_t do
    if k >= j & k + 1 < njobs then jobs[k] := jobs[k + 1]; end;
  end;
  undefine jobs[njobs - 1];
  njobs := njobs - 1;

  if b.zombie then return; end;

  if b.op = WR then
    for s: slot_t do
      if slots[s].state != FREE & slots[s].gseq = b.gseq & slots[s].op = WR then
        slots[s].xstatus := r;
      end;
    end;
  end;

  idx := b.gseq % WIN;
  if b.owner then
    assert win[idx].written & win[idx].pending & win[idx].gseq = b.gseq
      "owner job completed an entry it does not hold";
    win[idx].pending := false;
    if b.op = WR then win[idx].status := r; end;
  end;

  undefine m;
  m.kind := RSP;
  m.tag := b.tag;
  m.gseq := b.gseq;
  m.op := b.op;
  m.status := r;
  if b.reexec then m.attempt := 1; else m.attempt := 0; end;
  if b.op = RD then m.ver := b.ver; end;
  if b.parked then
    m.age := b.park_age;
    m.fgen := b.park_fgen;
  else
    m.age := b.age;
    m.fgen := b.fgen;
  end;
  if b.parked | b.crit then copies := 2; else copies := 1; end;
  for c: 1..2 do
    if c <= copies then inject(m); end;
  end;
end;
end;

rule "other master writes"
  READS & mem_ver < VERSIONS
==>
begin
  mem_ver := mem_ver + 1;
end;

-- TIME AND FAULTS
rule "tick"
  true
==>
begin
  drawn := 0;
  if sync_out then
    if sync_age < LIFE then sync_age := sync_age + 1; end;
  end;
  for s: slot_t do
    if !isundefined(slots[s].age) then
      if slots[s].age < LIFE then slots[s].age := slots[s].age + 1; end;
    end;
  end;
  -- an expired packet is dropped by whichever NI receives it, so it is removed here
  for n: net_t do
    if !isundefined(net[n].kind) then
      if net[n].age + 1 >= LIFE then
        undefine net[n];
      else
        net[n].age := net[n].age + 1;
      end;
    end;
  end;
  for j: job_t do
    if j < njobs & !jobs[j].zombie then
      if jobs[j].age < LIFE then jobs[j].age := jobs[j].age + 1; end;
      if jobs[j].parked then
        if jobs[j].park_age < LIFE then jobs[j].park_age := jobs[j].park_age + 1; end;
      end;
    end;
  end;
  bury();
end;

ruleset a: alg_t do
rule "domain registers rule out an algorithm"
  PATHS & !dr_dead[a] & !dr_dead[other(a)]
==>
begin
  dr_dead[a] := true;
end;
end;

-- PROPERTIES
invariant "live sequence numbers stay inside the span"
  forall s: slot_t do
    slots[s].state = FREE | gdist(next_gseq, slots[s].gseq) <= WIN
  end;

invariant "confirmed number stays within the cap and never passes expected"
  gdist(next_gseq, conf) <= CAP & gdist(gexp, conf) < GSEQ_N / 2;

invariant "no two slots own one sequence number"
  forall s: slot_t do forall t: slot_t do
    s = t | slots[s].state = FREE | slots[t].state = FREE | slots[s].gseq != slots[t].gseq
  end end;

invariant "expected never passes an open sequence number that has not executed"
  forall s: slot_t do
    slots[s].state != WAIT | slots[s].executed
    | gdist(slots[s].gseq, gexp) < GSEQ_N / 2
  end;

invariant "window entries hold their own sequence number"
  forall i: 0..WIN-1 do
    !win[i].written | (win[i].gseq % SEQ_N = win[i].seq & win[i].gseq % WIN = i)
  end;

ruleset s: slot_t do
liveness "every slot completes" slots[s].state = FREE;
end;
