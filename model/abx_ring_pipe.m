-- Walker-to-completion pipeline model

-- One rule firing is one clock cycle. Every decision in a cycle reads the
-- registered state at the start of the cycle, so nothing passes from one unit
-- to another inside a cycle. Each cycle takes at most one input: a response,
-- a watchdog expiry or a register write.
--
-- Sizes: two queues, three chain contexts, return FIFOs of depth two (the
-- limit of four unreturned jobs per queue scaled to two, so one queue cannot
-- hold every context), three sequencer slots, four jobs on queue 0 and one on
-- queue 1. Each queue is reset once or never (chosen at the start), and a run
-- has at most two ring faults.
--
-- Left out: the chain walk is one read, a job is one D write, and the status
-- write and used element are one completion write. Order and batching are
-- checked on queue 0 only. Malformed chains and D write errors are left out,
-- because they fail only their job and change only the status its record
-- latches. Also left out: the ordered
-- bit, queue disable, doorbells and the avail ring (see the message model),
-- write credits and the AW port arbitration, and the context generation bit,
-- which no response needs here because a context is released only after its
-- transactions have drained.

const
  NQ: 2;
  NCTX: 3;
  DEPTH: 2;
  JOBS_Q0: 4;
  JOBS_Q1: 1;
  SEQ_SLOTS: 3;

type
  q_t: 0..NQ - 1;
  ctx_t: 0..NCTX - 1;
  slot_t: 0..DEPTH - 1;
  cnt_t: 0..DEPTH;
  seq_t: 0..JOBS_Q0 - 1;
  njob_t: 0..JOBS_Q0;

  cstate_t: enum {C_FREE, C_WALK, C_READY, C_EXEC, C_DRAIN};
  qstate_t: enum {Q_ACTIVE, Q_NEEDS_RESET, Q_RESETTING, Q_DISABLED};
  result_t: enum {RES_OK, RES_ABORTED};
  cmpl_t: enum {K_IDLE, K_SE, K_UI};
  ev_t: enum {EV_NONE, EV_READ, EV_WRITE_B, EV_CMPL_B, EV_BUDGET};
  ctl_t: enum {CTL_NONE, CTL_RESET, CTL_ENABLE};

  ctx_rec_t: record
    state: cstate_t;
    q: q_t;
    slot: slot_t;
    rd: boolean;
    wr: boolean;
  end;

  -- return record; seq is ghost, ctx is dropped at release
  rec_t: record
    seq: seq_t;
    ctx: ctx_t;
    done: boolean;
    res: result_t;
  end;

  queue_t: record
    state: qstate_t;
    head: slot_t;
    count: cnt_t;
    rec: array [slot_t] of rec_t;
    avail: njob_t;
    cmpl: cmpl_t;
    batch: cnt_t;
    broken: boolean;
    resets: 0..1;
  end;

  dev_t: record
    ctx: array [ctx_t] of ctx_rec_t;
    q: array [q_t] of queue_t;
    alloc_rr: q_t;
    disp_rr: q_t;
  end;

  job_t: record
    q: q_t;
    seq: seq_t;
  end;

var
  dv: dev_t;

  -- network: outstanding transactions as memory sees them
  net_rd: array [ctx_t] of boolean;
  net_wr: array [ctx_t] of boolean;
  net_cmpl: array [q_t] of boolean;

  -- ghost state
  own: array [ctx_t] of job_t;
  ret_seq: array [q_t] of njob_t;
  lost: array [q_t] of njob_t;
  faults: 0..2;
  end_tick: boolean;
  seen_alloc_abort: boolean;

  -- inputs of the current cycle
  in_ev: ev_t;
  in_c: ctx_t;
  in_q: q_t;
  in_err: boolean;
  in_ctl: ctl_t;
  in_cq: q_t;

-- Queue helpers

function jobs_of(q: q_t): njob_t;
begin
  return (q = 0 ? JOBS_Q0 : JOBS_Q1);
end;

function slot_of(var o: dev_t; q: q_t; i: cnt_t): slot_t;
begin
  return (o.q[q].head + i) % DEPTH;
end;

function owns_ctx(var o: dev_t; q: q_t): boolean;
begin
  return exists c: ctx_t do o.ctx[c].state != C_FREE & o.ctx[c].q = q
         endexists;
end;

function can_alloc(var o: dev_t; q: q_t): boolean;
begin
  return o.q[q].state = Q_ACTIVE & o.q[q].avail > 0 & o.q[q].count < DEPTH;
end;

function alloc_wanted(var o: dev_t): boolean;
begin
  return (exists c: ctx_t do o.ctx[c].state = C_FREE endexists) &
         (exists q: q_t do can_alloc(o, q) endexists);
end;

-- Oldest job of a queue that has not started is ready and nothing drains
function disp_ok(var o: dev_t; q: q_t): boolean;
var s: slot_t; found: boolean; ok: boolean;
begin
  if o.q[q].state != Q_ACTIVE then
    return false;
  endif;
  if exists c: ctx_t do
       o.ctx[c].state = C_DRAIN & o.ctx[c].q = q endexists then
    return false;
  endif;
  found := false;
  ok := false;
  for i: slot_t do
    if !found & i < o.q[q].count then
      s := slot_of(o, q, i);
      if !isundefined(o.q[q].rec[s].ctx) then
        if o.ctx[o.q[q].rec[s].ctx].state = C_WALK then
          found := true;
        elsif o.ctx[o.q[q].rec[s].ctx].state = C_READY then
          found := true;
          ok := true;
        endif;
      endif;
    endif;
  endfor;
  return ok;
end;

function disp_slot(var o: dev_t; q: q_t): slot_t;
var s: slot_t; r: slot_t; found: boolean;
begin
  found := false;
  for i: slot_t do
    if !found & i < o.q[q].count then
      s := slot_of(o, q, i);
      if !isundefined(o.q[q].rec[s].ctx) then
        if o.ctx[o.q[q].rec[s].ctx].state = C_READY then
          r := s;
          found := true;
        endif;
      endif;
    endif;
  endfor;
  return r;
end;

function leading_done(var o: dev_t; q: q_t): cnt_t;
var n: cnt_t; stop: boolean;
begin
  n := 0;
  stop := false;
  for i: slot_t do
    if !stop & i < o.q[q].count then
      if o.q[q].rec[slot_of(o, q, i)].done then
        n := n + 1;
      else
        stop := true;
      endif;
    endif;
  endfor;
  return n;
end;

function cmpl_wants(var o: dev_t; q: q_t): boolean;
begin
  return o.q[q].cmpl = K_IDLE & !o.q[q].broken &
         o.q[q].state != Q_DISABLED & leading_done(o, q) > 0;
end;

function exec_count(var o: dev_t): 0..NCTX;
var n: 0..NCTX;
begin
  n := 0;
  for c: ctx_t do
    if o.ctx[c].state = C_EXEC then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function reset_done(var o: dev_t; q: q_t): boolean;
begin
  return o.q[q].state = Q_RESETTING & o.q[q].count = 0 &
         o.q[q].cmpl = K_IDLE & !owns_ctx(o, q);
end;

-- Latch the result into the job's record and free the context
procedure release(c: ctx_t; res: result_t; oc: ctx_rec_t);
var s: slot_t;
begin
  s := oc.slot;
  assert !isundefined(dv.q[oc.q].rec[s].ctx) & dv.q[oc.q].rec[s].ctx = c
    "release latched into another job's record";
  assert dv.q[oc.q].rec[s].seq = own[c].seq & oc.q = own[c].q
    "context released by a job that does not own it";
  undefine dv.q[oc.q].rec[s].ctx;
  dv.q[oc.q].rec[s].done := true;
  dv.q[oc.q].rec[s].res := res;
  undefine dv.ctx[c];
  dv.ctx[c].state := C_FREE;
  undefine own[c];
end;

-- Take a finished record off the head of a FIFO
procedure pop_head(q: q_t);
var s: slot_t;
begin
  s := dv.q[q].head;
  assert dv.q[q].rec[s].done "popped an unfinished record";
  assert dv.q[q].rec[s].seq = ret_seq[q] "completion out of order";
  ret_seq[q] := ret_seq[q] + 1;
  undefine dv.q[q].rec[s];
  dv.q[q].head := (s + 1) % DEPTH;
  dv.q[q].count := dv.q[q].count - 1;
end;

-- One clock cycle
procedure cycle();
var
  o: dev_t;
  abort_req: array [ctx_t] of boolean;
  err_q: array [q_t] of boolean;
  alloc_q: q_t;
  alloc_found: boolean;
  alloc_c: ctx_t;
  disp_q: q_t;
  disp_found: boolean;
  disp_c: ctx_t;
  oc: ctx_rec_t;
  s: slot_t;
  k: cnt_t;
  q: q_t;
  tail: slot_t;
begin
  o := dv;
  seen_alloc_abort := false;

  -- Abort every context named by a record of a failed or resetting queue.
  -- The abort repeats every cycle while the queue is out of service, so a
  -- context accepted in the cycle the queue failed is caught one cycle later.
  for c: ctx_t do
    abort_req[c] := false;
  endfor;
  for qq: q_t do
    if o.q[qq].state = Q_NEEDS_RESET | o.q[qq].state = Q_RESETTING then
      for i: slot_t do
        if i < o.q[qq].count then
          s := slot_of(o, qq, i);
          if !isundefined(o.q[qq].rec[s].ctx) then
            assert !isundefined(own[o.q[qq].rec[s].ctx].q) &
                   own[o.q[qq].rec[s].ctx].q = qq
              "abort for a queue touched a context it does not own";
            abort_req[o.q[qq].rec[s].ctx] := true;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  -- Pick the allocation winner round robin and the lowest free context
  alloc_found := false;
  if alloc_wanted(o) then
    for j: q_t do
      q := (o.alloc_rr + j) % NQ;
      if !alloc_found & can_alloc(o, q) then
        alloc_q := q;
        alloc_found := true;
      endif;
    endfor;
    for c := NCTX - 1 to 0 by -1 do
      if o.ctx[c].state = C_FREE then
        alloc_c := c;
      endif;
    endfor;
  endif;

  -- Pick the dispatch winner round robin
  disp_found := false;
  if exec_count(o) < SEQ_SLOTS then
    for j: q_t do
      q := (o.disp_rr + j) % NQ;
      if !disp_found & disp_ok(o, q) then
        disp_q := q;
        disp_c := o.q[q].rec[disp_slot(o, q)].ctx;
        disp_found := true;
      endif;
    endfor;
  endif;

  -- Queue error inputs
  for qq: q_t do
    err_q[qq] := in_ev = EV_CMPL_B & in_err & in_q = qq;
  endfor;
  if in_ev = EV_READ then
    if in_err & o.ctx[in_c].state = C_WALK then
      err_q[o.ctx[in_c].q] := true;
    endif;
  endif;

  -- Step every context
  for c: ctx_t do
    oc := o.ctx[c];
    switch oc.state
    case C_FREE:
      if in_ev = EV_READ & in_c = c then
        error "read response for a free context";
      endif;
      if in_ev = EV_WRITE_B & in_c = c then
        error "write response for a free context";
      endif;
      if alloc_found & alloc_c = c then
        tail := slot_of(o, alloc_q, o.q[alloc_q].count);
        dv.ctx[c].state := C_WALK;
        dv.ctx[c].q := alloc_q;
        dv.ctx[c].slot := tail;
        dv.ctx[c].rd := true;
        dv.ctx[c].wr := false;
        assert isundefined(own[c].q) "context allocated while owned";
        own[c].q := alloc_q;
        own[c].seq := jobs_of(alloc_q) - o.q[alloc_q].avail;
        -- a second read under one context could answer the wrong job
        assert !net_rd[c] "context allocated with a read in flight";
        net_rd[c] := true;
        if err_q[alloc_q] then
          seen_alloc_abort := true;
        endif;
      endif;

    case C_WALK:
      if in_ev = EV_WRITE_B & in_c = c then
        error "write response for a walking context";
      endif;
      if in_ev = EV_READ & in_c = c then
        if !oc.rd then
          error "read response with no read outstanding";
        endif;
        net_rd[c] := false;
        if in_err | abort_req[c] then
          release(c, RES_ABORTED, oc);
        else
          dv.ctx[c].rd := false;
          dv.ctx[c].state := C_READY;
        endif;
      elsif abort_req[c] then
        dv.ctx[c].state := C_DRAIN;
      endif;

    case C_READY:
      if (in_ev = EV_READ | in_ev = EV_WRITE_B) & in_c = c then
        error "response for a context with nothing outstanding";
      endif;
      if abort_req[c] then
        release(c, RES_ABORTED, oc);
      elsif disp_found & disp_c = c then
        dv.ctx[c].state := C_EXEC;
        dv.ctx[c].wr := true;
        assert !net_wr[c] "context reused with a write in flight";
        net_wr[c] := true;
      endif;

    case C_EXEC:
      if in_ev = EV_READ & in_c = c then
        error "read response for an executing context";
      endif;
      -- A B response in the cycle of an abort finishes the job.
      if in_ev = EV_WRITE_B & in_c = c then
        net_wr[c] := false;
        release(c, RES_OK, oc);
      elsif abort_req[c] | (in_ev = EV_BUDGET & in_c = c) then
        dv.ctx[c].state := C_DRAIN;
      endif;

    case C_DRAIN:
      if in_ev = EV_READ & in_c = c then
        if !oc.rd then
          error "read response with no read outstanding";
        endif;
        net_rd[c] := false;
        release(c, RES_ABORTED, oc);
      elsif in_ev = EV_WRITE_B & in_c = c then
        if !oc.wr then
          error "write response with no write outstanding";
        endif;
        net_wr[c] := false;
        release(c, RES_ABORTED, oc);
      endif;
    endswitch;
  endfor;

  -- Step every queue and its completion
  for qq: q_t do
    -- completion writer
    switch o.q[qq].cmpl
    case K_IDLE:
      if in_ev = EV_CMPL_B & in_q = qq then
        error "completion B with no write outstanding";
      endif;
      if cmpl_wants(o, qq) then
        dv.q[qq].cmpl := K_SE;
        dv.q[qq].batch := leading_done(o, qq);
        net_cmpl[qq] := true;
      elsif o.q[qq].state = Q_RESETTING & o.q[qq].broken then
        -- drop and log records the broken ring cannot take
        k := leading_done(o, qq);
        for i: cnt_t do
          if i < k then
            pop_head(qq);
            lost[qq] := lost[qq] + 1;
          endif;
        endfor;
      endif;
    case K_SE:
      if in_ev = EV_CMPL_B & in_q = qq then
        net_cmpl[qq] := false;
        if in_err then
          dv.q[qq].cmpl := K_IDLE;
          undefine dv.q[qq].batch;
        else
          dv.q[qq].cmpl := K_UI;
          net_cmpl[qq] := true;
        endif;
      endif;
    case K_UI:
      if in_ev = EV_CMPL_B & in_q = qq then
        net_cmpl[qq] := false;
        if !in_err then
          for i: cnt_t do
            if i < o.q[qq].batch then
              pop_head(qq);
            endif;
          endfor;
        endif;
        dv.q[qq].cmpl := K_IDLE;
        undefine dv.q[qq].batch;
      endif;
    endswitch;

    -- used-ring fault
    if in_ctl = CTL_RESET & in_cq = qq then
      dv.q[qq].broken := false;
    elsif in_ev = EV_CMPL_B & in_err & in_q = qq then
      dv.q[qq].broken := true;
    endif;

    -- lifecycle
    if in_ctl = CTL_RESET & in_cq = qq then
      dv.q[qq].state := Q_RESETTING;
      dv.q[qq].resets := dv.q[qq].resets - 1;
    elsif in_ctl = CTL_ENABLE & in_cq = qq then
      dv.q[qq].state := Q_ACTIVE;
    elsif err_q[qq] & o.q[qq].state = Q_ACTIVE then
      dv.q[qq].state := Q_NEEDS_RESET;
    elsif reset_done(o, qq) then
      assert ret_seq[qq] = jobs_of(qq) - o.q[qq].avail
        "queue reset lost an accepted job";
      dv.q[qq].state := Q_DISABLED;
      dv.q[qq].broken := false;
      dv.q[qq].head := 0;
    endif;
  endfor;

  -- Accept the entry
  if alloc_found then
    tail := slot_of(o, alloc_q, o.q[alloc_q].count);
    dv.q[alloc_q].rec[tail].seq := jobs_of(alloc_q) - o.q[alloc_q].avail;
    dv.q[alloc_q].rec[tail].ctx := alloc_c;
    dv.q[alloc_q].rec[tail].done := false;
    dv.q[alloc_q].count := dv.q[alloc_q].count + 1;
    dv.q[alloc_q].avail := o.q[alloc_q].avail - 1;
    dv.alloc_rr := (alloc_q + 1) % NQ;
  endif;
  if disp_found then
    dv.disp_rr := (disp_q + 1) % NQ;
  endif;

  undefine in_ev;
  undefine in_c;
  undefine in_q;
  undefine in_err;
  undefine in_ctl;
  undefine in_cq;
end;

function ctl_ok(k: ctl_t; q: q_t): boolean;
begin
  switch k
  case CTL_NONE:
    return false;
  case CTL_RESET:
    return dv.q[q].resets > 0 &
           (dv.q[q].state = Q_ACTIVE | dv.q[q].state = Q_NEEDS_RESET);
  case CTL_ENABLE:
    return dv.q[q].state = Q_DISABLED;
  endswitch;
end;

procedure set_event(ev: ev_t; e: boolean);
begin
  in_ev := ev;
  in_ctl := CTL_NONE;
  if ev != EV_BUDGET then
    in_err := e;
  endif;
end;


-- Start with every queue enabled and every job posted

ruleset r0: 0..1; r1: 0..1 do
  startstate "enabled queues"
  begin
    undefine dv;
    for c: ctx_t do
      dv.ctx[c].state := C_FREE;
      net_rd[c] := false;
      net_wr[c] := false;
    endfor;
    for q: q_t do
      dv.q[q].state := Q_ACTIVE;
      dv.q[q].head := 0;
      dv.q[q].count := 0;
      dv.q[q].avail := jobs_of(q);
      dv.q[q].cmpl := K_IDLE;
      dv.q[q].broken := false;
      net_cmpl[q] := false;
      ret_seq[q] := 0;
      lost[q] := 0;
    endfor;
    dv.q[0].resets := r0;
    dv.q[1].resets := r1;
    dv.alloc_rr := 0;
    dv.disp_rr := 0;
    undefine own;
    end_tick := false;
    faults := 2;
    seen_alloc_abort := false;
    undefine in_ev;
    undefine in_c;
    undefine in_q;
    undefine in_err;
    undefine in_ctl;
    undefine in_cq;
  end;
endruleset;

-- Clock

rule "cycle"
  true
==>
begin
  in_ev := EV_NONE;
  in_ctl := CTL_NONE;
  cycle();
end;

ruleset k: ctl_t; kq: q_t do
  rule "cycle, register write"
    k != CTL_NONE & ctl_ok(k, kq)
  ==>
  begin
    in_ev := EV_NONE;
    in_ctl := k;
    in_cq := kq;
    cycle();
  end;
endruleset;

ruleset c: ctx_t; e: boolean do
  rule "cycle, read response"
    net_rd[c] & (!e | (dv.ctx[c].state = C_WALK & faults > 0))
  ==>
  begin
    if e then
      faults := faults - 1;
    endif;
    set_event(EV_READ, e);
    in_c := c;
    cycle();
  end;
endruleset;

ruleset c: ctx_t do
  rule "cycle, D write B"
    net_wr[c]
  ==>
  begin
    set_event(EV_WRITE_B, false);
    in_c := c;
    cycle();
  end;

  rule "cycle, budget expires"
    dv.ctx[c].state = C_EXEC
  ==>
  begin
    set_event(EV_BUDGET, false);
    in_c := c;
    cycle();
  end;
endruleset;

ruleset q: q_t; e: boolean do
  rule "cycle, completion B"
    net_cmpl[q] & (!e | faults > 0)
  ==>
  begin
    if e then
      faults := faults - 1;
    endif;
    set_event(EV_CMPL_B, e);
    in_q := q;
    cycle();
  end;
endruleset;

-- End state

function parked(q: q_t): boolean;
begin
  return dv.q[q].state = Q_NEEDS_RESET & dv.q[q].resets = 0 &
         !owns_ctx(dv, q) & dv.q[q].cmpl = K_IDLE &
         (dv.q[q].count = 0 | dv.q[q].broken);
end;

function finished(q: q_t): boolean;
begin
  return ret_seq[q] = jobs_of(q);
end;

function quiet(): boolean;
begin
  return forall c: ctx_t do dv.ctx[c].state = C_FREE endforall &
         forall q: q_t do !net_cmpl[q] & dv.q[q].cmpl = K_IDLE &
                          dv.q[q].state != Q_RESETTING endforall;
end;

rule "every queue finished or parked"
  quiet() & forall q: q_t do finished(q) | parked(q) endforall
==>
begin
  -- flip a bit so that a finished run is not taken for a deadlock
  end_tick := !end_tick;
end;

-- Properties

invariant "a context belongs to at most one job"
  forall c1: ctx_t do forall c2: ctx_t do
    (c1 != c2 & dv.ctx[c1].state != C_FREE & dv.ctx[c2].state != C_FREE) ->
    !(own[c1].q = own[c2].q & own[c1].seq = own[c2].seq)
  endforall endforall;

invariant "a busy context is named by exactly its own record"
  forall c: ctx_t do
    dv.ctx[c].state != C_FREE ->
    (!isundefined(dv.q[dv.ctx[c].q].rec[dv.ctx[c].slot].ctx) &
     dv.q[dv.ctx[c].q].rec[dv.ctx[c].slot].ctx = c &
     dv.q[dv.ctx[c].q].rec[dv.ctx[c].slot].seq = own[c].seq &
     dv.ctx[c].q = own[c].q)
  endforall;

invariant "a record names only a busy context"
  forall q: q_t do forall s: slot_t do
    !isundefined(dv.q[q].rec[s].ctx) ->
    (dv.ctx[dv.q[q].rec[s].ctx].state != C_FREE &
     dv.ctx[dv.q[q].rec[s].ctx].q = q & !dv.q[q].rec[s].done)
  endforall endforall;

invariant "a queue never holds every context"
  forall q: q_t do
    exists c: ctx_t do dv.ctx[c].state = C_FREE | dv.ctx[c].q != q endexists
  endforall;

invariant "a disabled queue holds nothing"
  forall q: q_t do
    dv.q[q].state = Q_DISABLED ->
    (dv.q[q].count = 0 & !owns_ctx(dv, q) & dv.q[q].cmpl = K_IDLE &
     !net_cmpl[q])
  endforall;

invariant "lost jobs only after a used-ring fault in reset"
  forall q: q_t do lost[q] > 0 -> dv.q[q].resets = 0 endforall;

liveness "every queue finishes or is parked"
  forall q: q_t do finished(q) | parked(q) endforall;

-- Scenarios that must be reached

cover "context reused by the other queue while records wait for reset"
  exists q: q_t do
    dv.q[q].state = Q_NEEDS_RESET & dv.q[q].broken & dv.q[q].count > 0 &
    exists c: ctx_t do
      dv.ctx[c].state != C_FREE & dv.ctx[c].q != q endexists
  endexists;

cover "faulted queue parked while the other finishes"
  exists q: q_t do parked(q) & finished((q + 1) % NQ) & dv.q[q].count > 0
  endexists;

cover "entry accepted in the cycle its queue faults"
  seen_alloc_abort;

cover "response due in the cycle of an abort"
  exists c: ctx_t do
    (dv.ctx[c].state = C_WALK | dv.ctx[c].state = C_EXEC) &
    (dv.q[dv.ctx[c].q].state = Q_NEEDS_RESET |
     dv.q[dv.ctx[c].q].state = Q_RESETTING)
  endexists;

cover "used-ring fault during reset drops records"
  exists q: q_t do lost[q] > 0 endexists;

cover "budget abort stalls the next dispatch"
  exists c: ctx_t do dv.ctx[c].state = C_DRAIN &
    dv.q[dv.ctx[c].q].state = Q_ACTIVE &
    exists c2: ctx_t do dv.ctx[c2].state = C_READY & dv.ctx[c2].q = dv.ctx[c].q
    endexists
  endexists;

cover "one completion batch of two"
  exists q: q_t do dv.q[q].cmpl = K_UI & dv.q[q].batch = 2 endexists;

cover "two sequencer slots busy across queues"
  exists c1: ctx_t do exists c2: ctx_t do
    dv.ctx[c1].state = C_EXEC & dv.ctx[c2].state = C_EXEC &
    dv.ctx[c1].q != dv.ctx[c2].q
  endexists endexists;
