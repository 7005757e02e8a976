-- Target NI filter pipeline, cycle by cycle, checked against an atomic reference of the window rules.

-- SIZES
const
  SRCS: 2;
  WIN: 2;
  SEQ_N: 8;
  JOBS: 2;
  STALE_DEPTH: 3;
  IDEMPOTENT: true;
  READS: true;
  WRITES: true;
  DRAIN_CHECK: true;       -- prove the drain property as well as freedom from deadlock

type
  src_t: scalarset(SRCS);
  seq_t: 0..SEQ_N-1;
  idx_t: 0..WIN-1;
  job_t: 0..JOBS-1;
  off_t: 0..WIN-1;

  op_t: enum { RD, WR };
  resp_t: enum { OKAY, SLVERR };
  kind_t: enum { REQ, CMP };

  -- classification made by F
  class_t: enum { C_EXPIRED, C_EXEC, C_LOST, C_EARLY, C_WINDOW, C_STALE, C_CMP };

  -- action at retirement, the same set for the pipeline and the reference
  act_t: enum { A_EXPIRED, A_EXEC, A_NACK_LOST, A_NACK_EARLY, A_UNEXECUTED, A_DUP,
                A_PARK, A_CACHE, A_REEXEC, A_SLVERR, A_STALE, A_COMPLETE, A_ORPHAN };

  entry_t: record
    seq: seq_t;
    pend: boolean;
    op: op_t;
    job: job_t;            -- while pending
    status: resp_t;        -- done write: cached response
  end;

  job_rec: record
    busy: boolean;
    src: src_t;
    seq: seq_t;
    op: op_t;
    parked: boolean;
  end;

  op_rec: record
    valid: boolean;
    kind: kind_t;
    src: src_t;
    seq: seq_t;
    offset: off_t;
    attempt: 0..1;
    poison: boolean;
    op: op_t;
    expired: boolean;
    job: job_t;            -- CMP: the completing job; EXEC and REEXEC: the job allocated
    status: resp_t;        -- CMP: slave response
  end;

  ref_state_t: enum { R_NONE, R_PEND, R_DONE };
  ref_entry_t: record
    state: ref_state_t;
    op: op_t;
    job: job_t;
    status: resp_t;
  end;

var
  -- pipeline
  req: op_rec;                              -- head of the request queue
  w: op_rec;
  w_class: class_t;
  w_latched: boolean;                       -- W held and keeps the entry it took
  w_reserved: boolean;                      -- the operation in W holds a job from F
  w_entry: entry_t;
  rdata: entry_t;                           -- RAM read data for the operation entering W
  rdata_src: src_t;
  byp_valid: boolean;
  byp_src: src_t;
  byp_idx: idx_t;
  byp_entry: entry_t;

  -- tables
  expected: array[src_t] of seq_t;
  ram: array[src_t] of array[idx_t] of entry_t;
  written: array[src_t] of array[idx_t] of boolean;
  jobs: array[job_t] of job_rec;

  -- reference
  ref_exp: array[src_t] of seq_t;
  ref_win: array[src_t] of array[seq_t] of ref_entry_t;
  ref_jobs: array[job_t] of job_rec;

-- HELPERS
function sdist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function in_window(s: seq_t; e: seq_t): boolean;
begin
  return sdist(s, e) >= SEQ_N - WIN;
end;

-- expected after the base of a request copy is applied
function jumped(e: seq_t; s: seq_t; off: off_t): seq_t;
var base: seq_t;
begin
  base := sdist(s, off);
  if sdist(base, e) != 0 & sdist(base, e) < SEQ_N / 2 then
    return base;
  end;
  return e;
end;

function classify(o: op_rec; e: seq_t): class_t;
var d: seq_t;
begin
  if o.kind = CMP then return C_CMP; end;
  if o.expired then return C_EXPIRED; end;
  d := sdist(o.seq, jumped(e, o.seq, o.offset));
  if d = 0 then
    if o.poison then return C_LOST; end;
    return C_EXEC;
  end;
  if d < SEQ_N / 2 then return C_EARLY; end;
  if d >= SEQ_N - WIN then return C_WINDOW; end;
  return C_STALE;
end;

function free_job(): job_t;
begin
  for j: job_t do
    if !jobs[j].busy then return j; end;
  end;
  return 0;
end;

function any_free_job(): boolean;
begin
  for j: job_t do
    if !jobs[j].busy then return true; end;
  end;
  return false;
end;

function addr_seq(o: op_rec): seq_t;
begin
  if o.kind = CMP then return jobs[o.job].seq; end;
  return o.seq;
end;

function addr_src(o: op_rec): src_t;
begin
  if o.kind = CMP then return jobs[o.job].src; end;
  return o.src;
end;

-- W decision from the entry it sees
function decide(c: class_t; o: op_rec; e: entry_t; valid_entry: boolean): act_t;
begin
  switch c
  case C_EXPIRED: return A_EXPIRED;
  case C_EXEC: return A_EXEC;
  case C_LOST: return A_NACK_LOST;
  case C_EARLY: return A_NACK_EARLY;
  case C_STALE: return A_STALE;
  case C_CMP:
    if valid_entry & e.pend & e.job = o.job then return A_COMPLETE; end;
    return A_ORPHAN;
  case C_WINDOW:
    if !(valid_entry & e.seq = o.seq) then return A_UNEXECUTED; end;
    if o.attempt = 0 then return A_DUP; end;
    if e.pend then return A_PARK; end;
    if e.op = WR then return A_CACHE; end;
    if IDEMPOTENT then return A_REEXEC; end;
    return A_SLVERR;
  end;
  error "unknown class";
end;

-- REFERENCE
procedure ref_clean(s: src_t);
begin
  for q: seq_t do
    if !in_window(q, ref_exp[s]) then
      undefine ref_win[s][q];
      ref_win[s][q].state := R_NONE;
    end;
  end;
end;

-- processes one operation atomically and returns its action
function ref_step(o: op_rec; new_job: job_t): act_t;
var d: seq_t;
    s: src_t;
    q: seq_t;
    e: ref_entry_t;
begin
  if o.kind = CMP then
    s := ref_jobs[o.job].src;
    q := ref_jobs[o.job].seq;
    assert ref_jobs[o.job].busy "reference: completion of an idle job";
    undefine ref_jobs[o.job];
    ref_jobs[o.job].busy := false;
    if in_window(q, ref_exp[s]) & ref_win[s][q].state = R_PEND & ref_win[s][q].job = o.job then
      ref_win[s][q].state := R_DONE;
      undefine ref_win[s][q].job;
      if ref_win[s][q].op = WR then ref_win[s][q].status := o.status; end;
      return A_COMPLETE;
    end;
    return A_ORPHAN;
  end;

  s := o.src;
  if o.expired then return A_EXPIRED; end;
  ref_exp[s] := jumped(ref_exp[s], o.seq, o.offset);
  ref_clean(s);
  d := sdist(o.seq, ref_exp[s]);
  if d = 0 then
    if o.poison then return A_NACK_LOST; end;
    assert !ref_jobs[new_job].busy "reference: job allocated twice";
    ref_jobs[new_job].busy := true;
    ref_jobs[new_job].src := s;
    ref_jobs[new_job].seq := o.seq;
    ref_jobs[new_job].op := o.op;
    ref_jobs[new_job].parked := false;
    ref_exp[s] := (ref_exp[s] + 1) % SEQ_N;
    ref_clean(s);
    undefine ref_win[s][o.seq];
    ref_win[s][o.seq].state := R_PEND;
    ref_win[s][o.seq].op := o.op;
    ref_win[s][o.seq].job := new_job;
    return A_EXEC;
  end;
  if d < SEQ_N / 2 then return A_NACK_EARLY; end;
  if d < SEQ_N - WIN then return A_STALE; end;

  e := ref_win[s][o.seq];
  if e.state = R_NONE then return A_UNEXECUTED; end;
  if o.attempt = 0 then return A_DUP; end;
  if e.state = R_PEND then
    ref_jobs[e.job].parked := true;
    return A_PARK;
  end;
  if e.op = WR then return A_CACHE; end;
  if !IDEMPOTENT then return A_SLVERR; end;
  assert !ref_jobs[new_job].busy "reference: job allocated twice";
  ref_jobs[new_job].busy := true;
  ref_jobs[new_job].src := s;
  ref_jobs[new_job].seq := o.seq;
  ref_jobs[new_job].op := o.op;
  ref_jobs[new_job].parked := false;
  ref_win[s][o.seq].state := R_PEND;
  ref_win[s][o.seq].job := new_job;
  undefine ref_win[s][o.seq].status;
  return A_REEXEC;
end;

-- SHIFT NORMALISATION
-- Shifting every sequence number of one source by a multiple of WIN gives an
-- equivalent state, so each rule ends with every expected number in 0..WIN-1.
procedure shift_op(var o: op_rec; s: src_t; k: seq_t);
begin
  if o.valid then
    if o.kind = REQ & o.src = s & !o.expired then o.seq := sdist(o.seq, k); end;
  end;
end;

-- A job whose entry was overwritten or skipped can only complete as an orphan,
-- and only the index part of its sequence number still matters (the RAM address
-- of its completion), so the rest is dropped in both the pipeline and the reference.
function referenced(k: job_t): boolean;
begin
  if w.valid then
    if w_reserved & w.job = k then return true; end;
  end;
  for s: src_t do
    for i: idx_t do
      if written[s][i] then
        if ram[s][i].pend & ram[s][i].job = k then return true; end;
      end;
    end;
  end;
  return false;
end;

procedure normalise();
var k: seq_t;
    t: array[seq_t] of ref_entry_t;
begin

  for s: src_t do
    k := expected[s] - expected[s] % WIN;
    -- the reference may lag by the operation in W; shift both by the same amount
    if k != 0 then
      expected[s] := sdist(expected[s], k);
      ref_exp[s] := sdist(ref_exp[s], k);
      for i: idx_t do
        if written[s][i] then ram[s][i].seq := sdist(ram[s][i].seq, k); end;
      end;
      if !isundefined(rdata.seq) then
        if rdata_src = s then rdata.seq := sdist(rdata.seq, k); end;
      end;
      if byp_valid & byp_src = s then byp_entry.seq := sdist(byp_entry.seq, k); end;
      if w.valid & w_latched & w.src = s & w.kind = REQ then
        w_entry.seq := sdist(w_entry.seq, k);
      end;
      if w.valid & w_latched & w.kind = CMP then
        if jobs[w.job].src = s then w_entry.seq := sdist(w_entry.seq, k); end;
      end;
      for j: job_t do
        if jobs[j].busy & jobs[j].src = s then jobs[j].seq := sdist(jobs[j].seq, k); end;
        if ref_jobs[j].busy & ref_jobs[j].src = s then ref_jobs[j].seq := sdist(ref_jobs[j].seq, k); end;
      end;
      shift_op(req, s, k);
      shift_op(w, s, k);
      for q: seq_t do t[q] := ref_win[s][q]; end;
      for q: seq_t do ref_win[s][q] := t[(q + k) % SEQ_N]; end;
    end;
  end;

  for j: job_t do
    if jobs[j].busy & !referenced(j) then
      jobs[j].seq := jobs[j].seq % WIN;
      if ref_jobs[j].busy then ref_jobs[j].seq := ref_jobs[j].seq % WIN; end;
    end;
  end;
end;

-- STARTSTATE
startstate "reset"
begin
  undefine req;
  req.valid := false;
  undefine w;
  w.valid := false;
  w_reserved := false;
  undefine w_class;
  w_latched := false;
  undefine w_entry;
  undefine rdata;
  undefine rdata_src;
  byp_valid := false;
  undefine byp_src;
  undefine byp_idx;
  undefine byp_entry;
  undefine ram;
  for s: src_t do
    expected[s] := 0;
    ref_exp[s] := 0;
    for i: idx_t do written[s][i] := false; end;
    for q: seq_t do
      undefine ref_win[s][q];
      ref_win[s][q].state := R_NONE;
    end;
  end;
  for j: job_t do
    undefine jobs[j];
    jobs[j].busy := false;
    undefine ref_jobs[j];
    ref_jobs[j].busy := false;
  end;
end;

-- INPUTS
-- every copy of one sequence number carries the opcode of its first execution
function op_fits(s: src_t; q: seq_t; o: op_t): boolean;
begin
  if w.valid then
    if w_class = C_EXEC & w.src = s & w.seq = q then return w.op = o; end;
  end;
  if ref_win[s][q].state != R_NONE then return ref_win[s][q].op = o; end;
  return true;
end;

-- Fields that the class of a copy does not use are fixed at one value. The
-- class cannot change while the copy waits, because only this source's own
-- copies move its expected number.
function canonical(s: src_t; q: seq_t; off: off_t; att: 0..1; p: boolean; o: op_t): boolean;
var d: seq_t;
    e: seq_t;
begin
  e := jumped(expected[s], q, off);
  if e = expected[s] & off != 0 then return false; end;
  d := sdist(q, e);
  if d = 0 then return att = 0; end;
  if d < SEQ_N - WIN then return att = 0 & !p & (o = RD | !READS); end;
  return !p;
end;

-- arriving copies lie from STALE_DEPTH below expected to one above it, which
-- reaches every class
ruleset s: src_t; d: 0..STALE_DEPTH + 1; off: off_t; att: 0..1; p: boolean; o: op_t do
rule "request copy arrives"
  !req.valid & (!p | o = WR) & ((o = RD & READS) | (o = WR & WRITES))
  & op_fits(s, (expected[s] + SEQ_N + d - STALE_DEPTH) % SEQ_N, o)
  & canonical(s, (expected[s] + SEQ_N + d - STALE_DEPTH) % SEQ_N, off, att, p, o)
==>
var q: seq_t;
begin
  q := (expected[s] + SEQ_N + d - STALE_DEPTH) % SEQ_N;
  undefine req;
  req.valid := true;
  req.kind := REQ;
  req.src := s;
  req.seq := q;
  req.offset := off;
  req.attempt := att;
  req.poison := p;
  req.op := o;
  req.expired := false;
end;
end;

-- A job issued to the slave can complete in any cycle. The completion queue
-- holds one entry per job, so the slave never waits for it, and the model
-- picks the completion at the head of that queue in the cycle rule.
function can_complete(j: job_t): boolean;
begin
  if !jobs[j].busy then return false; end;
  if w.valid then
    if w_reserved & w_class = C_WINDOW & w.job = j then return false; end;
    if w.kind = CMP & w.job = j then return false; end;
  end;
  return true;
end;

-- CLOCK
ruleset issue_ready: boolean; rsp_ready: boolean; ages: boolean; c: 0..JOBS; r: resp_t do
rule "cycle"
  (req.valid | w.valid | c < JOBS)
  & (c = JOBS | (can_complete(c) & (r = OKAY | jobs[c].op = WR)))
  & (c < JOBS | r = OKAY)
==>
var e: entry_t;
    e_valid: boolean;
    act: act_t;
    ref_act: act_t;
    w_hold: boolean;
    w_issue: boolean;
    w_write: boolean;
    w_src: src_t;
    w_idx: idx_t;
    new_entry: entry_t;
    w_accept: boolean;
    sel: op_rec;
    sel_class: class_t;
    sel_src: src_t;
    sel_reserve: boolean;
    fc: class_t;
    f_exp: seq_t;
    f_job: job_t;
    skipped: seq_t;
    next_rdata: entry_t;
    free_by_w: boolean;
    freed: job_t;
    cmp: op_rec;
begin
  undefine cmp;
  cmp.valid := c < JOBS;
  if c < JOBS then
    cmp.kind := CMP;
    cmp.job := c;
    cmp.status := r;
  end;
  undefine e;
  undefine new_entry;
  undefine freed;
  undefine sel;
  sel.valid := false;
  undefine sel_class;
  undefine sel_src;
  sel_reserve := false;
  w_hold := false;
  w_issue := false;
  w_write := false;
  free_by_w := false;

  -- STAGE W
  if w.valid & w_class = C_EXPIRED then
    act := A_EXPIRED;
  elsif w.valid then
    w_src := addr_src(w);
    w_idx := addr_seq(w) % WIN;
    if w_latched then
      e := w_entry;
    elsif byp_valid & byp_src = w_src & byp_idx = w_idx then
      e := byp_entry;
    else
      e := rdata;
    end;
    e_valid := written[w_src][w_idx];
    act := decide(w_class, w, e, e_valid);

    switch act
    case A_NACK_LOST, A_NACK_EARLY, A_CACHE, A_SLVERR, A_COMPLETE, A_ORPHAN:
      w_hold := !rsp_ready;
    case A_REEXEC:
      assert w_reserved "re-execution without a reserved job";
      w_hold := !issue_ready;
      w_issue := !w_hold;
    else
      w_hold := false;
    end;

    if w_hold then
      w_latched := true;
      w_entry := e;
    end;
  end;
  w_accept := !(w.valid & w_hold);

  -- STAGE F: a completion first, then the request at the head of its queue
  if w_accept & cmp.valid then
    sel := cmp;
    sel_class := C_CMP;
    sel_src := addr_src(cmp);
  elsif w_accept & req.valid then
    fc := classify(req, expected[req.src]);
    -- a copy that may execute reserves a job before it enters W
    sel_reserve := fc = C_EXEC
                   | (fc = C_WINDOW & IDEMPOTENT & req.op = RD & req.attempt = 1);
    if (!sel_reserve | any_free_job())
       & (fc != C_EXEC | (issue_ready & !w_issue)) then
      sel := req;
      sel_class := fc;
      sel_src := req.src;
    else
      sel_reserve := false;
    end;
  end;

  -- RAM read for the selected operation, before this cycle's write
  undefine next_rdata;
  if sel.valid & sel_class != C_EXPIRED then
    if written[sel_src][addr_seq(sel) % WIN] then
      next_rdata := ram[sel_src][addr_seq(sel) % WIN];
    end;
  end;

  -- W RETIRES
  if w.valid & !w_hold then
    ref_act := ref_step(w, w.job);
    assert act = ref_act "pipeline and reference disagree";

    switch act
    case A_EXEC, A_REEXEC:
      new_entry.seq := w.seq;
      new_entry.pend := true;
      new_entry.op := w.op;
      new_entry.job := w.job;
      w_write := true;
    case A_PARK:
      assert jobs[e.job].busy "parked on an idle job";
      jobs[e.job].parked := true;
    case A_COMPLETE:
      new_entry.seq := e.seq;
      new_entry.pend := false;
      new_entry.op := e.op;
      if e.op = WR then new_entry.status := w.status; end;
      w_write := true;
      free_by_w := true;
      freed := w.job;
    case A_ORPHAN:
      free_by_w := true;
      freed := w.job;
    else
    end;

    -- a reservation that was not needed is returned
    if w_reserved & act != A_EXEC & act != A_REEXEC then
      free_by_w := true;
      freed := w.job;
    end;

    if w_write then
      ram[w_src][w_idx] := new_entry;
      written[w_src][w_idx] := true;
    end;
  end;

  -- F COMMITS
  if sel.valid & sel.kind = REQ then
    if sel_class != C_EXPIRED then
      f_exp := jumped(expected[sel_src], sel.seq, sel.offset);
      skipped := sdist(f_exp, expected[sel_src]);
      -- a clear from a jump wins over W's set in the same cycle
      for i: seq_t do
        if i < skipped & i < WIN then
          written[sel_src][(expected[sel_src] + i) % WIN] := false;
        end;
      end;
      expected[sel_src] := f_exp;
    end;
    if sel_reserve then
      f_job := free_job();
      jobs[f_job].busy := true;
      jobs[f_job].src := sel_src;
      jobs[f_job].seq := sel.seq;
      jobs[f_job].op := sel.op;
      jobs[f_job].parked := false;
      sel.job := f_job;
    end;
    if sel_class = C_EXEC then
      expected[sel_src] := (sel.seq + 1) % SEQ_N;
    end;
  end;

  -- a completion or a returned reservation frees its job at the end of the cycle
  if free_by_w then
    undefine jobs[freed];
    jobs[freed].busy := false;
  end;

  -- REGISTERS
  if w_write then
    byp_valid := true;
    byp_src := w_src;
    byp_idx := w_idx;
    byp_entry := new_entry;
  else
    byp_valid := false;
    undefine byp_src;
    undefine byp_idx;
    undefine byp_entry;
  end;

  if w_accept then
    if sel.valid then
      w := sel;
      w_class := sel_class;
      w_reserved := sel_reserve;
    else
      undefine w;
      w.valid := false;
      undefine w_class;
      w_reserved := false;
    end;
    w_latched := false;
    undefine w_entry;
  end;

  rdata := next_rdata;
  if isundefined(next_rdata.seq) then
    undefine rdata_src;
  else
    rdata_src := sel_src;
  end;

  if sel.valid & sel.kind = REQ then
    undefine req;
    req.valid := false;
  end;
  if req.valid & ages then
    -- the copy waiting at the head of the request queue ages past the lifetime;
    -- an expired copy is dropped whatever it holds, so only its source is kept
    undefine req.seq;
    undefine req.offset;
    undefine req.attempt;
    undefine req.poison;
    undefine req.op;
    req.expired := true;
  end;

  normalise();
end;
end;

-- PROPERTIES
invariant "tables match the reference when W is empty"
  w.valid | forall s: src_t do
    expected[s] = ref_exp[s]
    & forall q: seq_t do
        !in_window(q, expected[s])
        | (ref_win[s][q].state = R_NONE
           & !(written[s][q % WIN] & ram[s][q % WIN].seq = q))
        | (ref_win[s][q].state = R_PEND
           & written[s][q % WIN] & ram[s][q % WIN].seq = q & ram[s][q % WIN].pend
           & ram[s][q % WIN].op = ref_win[s][q].op & ram[s][q % WIN].job = ref_win[s][q].job)
        | (ref_win[s][q].state = R_DONE
           & written[s][q % WIN] & ram[s][q % WIN].seq = q & !ram[s][q % WIN].pend
           & ram[s][q % WIN].op = ref_win[s][q].op
           & (ref_win[s][q].op = RD | ram[s][q % WIN].status = ref_win[s][q].status))
      end
  end;

invariant "jobs match the reference when W is empty"
  w.valid | forall j: job_t do
    jobs[j].busy = ref_jobs[j].busy
    & (!jobs[j].busy
       | (jobs[j].src = ref_jobs[j].src & jobs[j].seq = ref_jobs[j].seq
          & jobs[j].op = ref_jobs[j].op & jobs[j].parked = ref_jobs[j].parked))
  end;

liveness "the pipeline drains" !DRAIN_CHECK | (!req.valid & !w.valid);
