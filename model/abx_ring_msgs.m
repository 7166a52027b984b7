-- Split-ring message model

-- One queue of size 2 between a driver, host memory and the device (poller,
-- walker, completion). The 16-bit avail.idx and used.idx are kept modulo 4,
-- the fewest bits that tell an empty ring from a full one at size 2. Because
-- 4 divides 65,536, index arithmetic modulo 4 agrees with 16-bit arithmetic
-- for every difference up to 3, which covers every difference a correct
-- driver can produce here. Every index starts at one freely chosen value, so
-- each run that starts above 0 carries an index from 3 to 0, as 65,535 to 0.
--
-- Left out: the second queue and the chain contexts' identity (see the
-- pipeline model), chain walking and validation (a job is one D write), AXI
-- error responses and needs-reset, indirect tables, interrupts, and used-ring
-- batching beyond what two records allow. The driver posts three jobs and the
-- hypervisor disables the queue at most once and resets it at most once.
-- Reads and writes may be served and answered in any order, which is weaker
-- than AXI same-ID ordering, so every pass here also holds under AXI.

const
  QSIZE: 2;
  IDXMOD: 4;
  NJOBS: 3;
  NCTX: 1;
  NCHAN: 2;

type
  idx_t: 0..IDXMOD - 1;
  cnt_t: 0..QSIZE;
  slot_t: 0..QSIZE - 1;
  tok_t: 1..NJOBS;
  ctx_cnt_t: 0..NCTX;
  chan_t: 0..NCHAN - 1;
  epoch_t: 0..1;

  qstate_t: enum {Q_ENABLED, Q_DISABLED, Q_RESETTING, Q_RESET_DONE};
  poll_t: enum {P_IDLE, P_READ_AVAIL, P_ENTRY, P_READ_ENTRY, P_ACCEPT,
                P_CLEAR, P_REREAD};
  tstate_t: enum {T_NEW, T_POSTED, T_DONE};
  wr_t: enum {W_NONE, W_PEND, W_BACK};
  dst_t: enum {D_NONE, D_ISSUED, D_ACKED};
  result_t: enum {R_NONE, R_OK, R_ABORT};

  -- read in the network: request until served, then response
  avail_msg_t: record
    served: boolean;
    epoch: epoch_t;
    value: idx_t;
  end;

  entry_msg_t: record
    served: boolean;
    epoch: epoch_t;
    first: idx_t;
    count: cnt_t;
    toks: array [slot_t] of tok_t;
  end;

  tracker_t: record
    busy: boolean;
    dead: boolean;
    epoch: epoch_t;
  end;

  se_msg_t: record
    st: wr_t;
    idx: idx_t;
    res: result_t;
  end;

  ui_msg_t: record
    st: wr_t;
    value: idx_t;
    k: cnt_t;
  end;

  rec_t: record
    tok: tok_t;
    d: dst_t;
    aborted: boolean;
    se: dst_t;
  end;

var
  -- host memory
  mem_avail: idx_t;
  mem_ring: array [slot_t] of tok_t;
  mem_used: idx_t;
  mem_elem: array [slot_t] of tok_t;
  mem_no_notify: boolean;
  mem_data: array [tok_t] of boolean;
  mem_status: array [tok_t] of result_t;

  -- driver and hypervisor
  tok: array [tok_t] of tstate_t;
  drv_used_seen: idx_t;
  drv_kick: boolean;
  drv_log: array [idx_t] of tok_t;
  hv_disables: 0..1;
  hv_resets: 0..1;

  -- network
  db_net: boolean;
  avail_ch: array [chan_t] of avail_msg_t;
  entry_ch: array [chan_t] of entry_msg_t;
  flag_st: wr_t;
  flag_val: boolean;
  data_ch: array [tok_t] of wr_t;
  se_ch: array [tok_t] of se_msg_t;
  ui_ch: ui_msg_t;

  -- device
  q_state: qstate_t;
  poll: poll_t;
  db_latch: boolean;
  consumed: idx_t;
  avail_seen: idx_t;
  held: array [slot_t] of tok_t;
  trk_avail: tracker_t;
  trk_entry: tracker_t;
  nn_want: boolean;
  nn_written: boolean;
  ctx_free: ctx_cnt_t;
  rec: array [slot_t] of rec_t;
  nrec: cnt_t;
  dev_used: idx_t;

  -- ghost state
  epoch: epoch_t;
  accepted: array [tok_t] of boolean;
  wrapped: boolean;
  end_tick: boolean;

-- Index arithmetic

function idx_add(a: idx_t; b: 0..IDXMOD): idx_t;
begin
  return (a + b) % IDXMOD;
end;

function idx_sub(a: idx_t; b: idx_t): idx_t;
begin
  return (a + IDXMOD - b) % IDXMOD;
end;

function avail_free(): boolean;
begin
  return isundefined(avail_ch[0].served) | isundefined(avail_ch[1].served);
end;

function entry_free(): boolean;
begin
  return isundefined(entry_ch[0].served) | isundefined(entry_ch[1].served);
end;

-- Send an avail.idx read
procedure send_avail_read();
var done: boolean;
begin
  done := false;
  for m: chan_t do
    if !done & isundefined(avail_ch[m].served) then
      avail_ch[m].served := false;
      avail_ch[m].epoch := epoch;
      done := true;
    endif;
  endfor;
  assert done "avail.idx channel overflow";
  trk_avail.busy := true;
  trk_avail.dead := false;
  trk_avail.epoch := epoch;
  db_latch := false;
end;

-- Stop the poller and kill its reads
procedure stop_poller();
begin
  if trk_avail.busy then
    trk_avail.dead := true;
  endif;
  if trk_entry.busy then
    trk_entry.dead := true;
  endif;
  poll := P_IDLE;
  avail_seen := consumed;
  undefine held;
  db_latch := false;
end;

procedure free_tracker(var t: tracker_t);
begin
  t.busy := false;
  undefine t.dead;
  undefine t.epoch;
end;

-- Abort every accepted job of the queue
procedure abort_all();
begin
  for i: slot_t do
    if i < nrec then
      if rec[i].d = D_NONE & !rec[i].aborted then
        ctx_free := ctx_free + 1;
      endif;
      if rec[i].d != D_ACKED then
        rec[i].aborted := true;
      endif;
    endif;
  endfor;
end;

-- Read the used ring as the driver
procedure driver_consume();
var u: idx_t; t: tok_t;
begin
  u := drv_used_seen;
  while u != mem_used do
    assert !isundefined(mem_elem[u % QSIZE]) "used element not written";
    t := mem_elem[u % QSIZE];
    assert tok[t] = T_POSTED "used element returned twice";
    assert accepted[t] "used element for a job never accepted";
    assert t = drv_log[u] "used element out of order";
    assert mem_status[t] != R_NONE "used.idx covers a job without status";
    assert data_ch[t] != W_PEND "used.idx covers a job with a D write in flight";
    assert se_ch[t].st != W_PEND "used.idx covers an unwritten used element";
    if mem_status[t] = R_OK then
      assert mem_data[t] "job reported OK without its D data";
    endif;
    tok[t] := T_DONE;
    undefine drv_log[u];
    u := idx_add(u, 1);
  endwhile;
  drv_used_seen := u;
end;

function ctx_held(): 0..QSIZE;
var n: 0..QSIZE;
begin
  n := 0;
  for i: slot_t do
    if i < nrec then
      if rec[i].d = D_ISSUED | (rec[i].d = D_NONE & !rec[i].aborted) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function all_done(): boolean;
begin
  for t: tok_t do
    if tok[t] != T_DONE then
      return false;
    endif;
  endfor;
  return true;
end;

-- Start with every index at the same value

ruleset s: idx_t do
  startstate "idle queue"
  begin
    mem_avail := s;
    undefine mem_ring;
    mem_used := s;
    undefine mem_elem;
    mem_no_notify := false;
    for t: tok_t do
      mem_data[t] := false;
      mem_status[t] := R_NONE;
      tok[t] := T_NEW;
      accepted[t] := false;
      data_ch[t] := W_NONE;
      se_ch[t].st := W_NONE;
      undefine se_ch[t].idx;
      undefine se_ch[t].res;
    endfor;
    drv_used_seen := s;
    drv_kick := false;
    undefine drv_log;
    hv_disables := 1;
    hv_resets := 1;
    db_net := false;
    undefine avail_ch;
    undefine entry_ch;
    flag_st := W_NONE;
    undefine flag_val;
    ui_ch.st := W_NONE;
    undefine ui_ch.value;
    undefine ui_ch.k;
    q_state := Q_ENABLED;
    poll := P_IDLE;
    db_latch := false;
    consumed := s;
    avail_seen := s;
    undefine held;
    trk_avail.busy := false;
    undefine trk_avail.dead;
    undefine trk_avail.epoch;
    trk_entry.busy := false;
    undefine trk_entry.dead;
    undefine trk_entry.epoch;
    nn_want := false;
    nn_written := false;
    ctx_free := NCTX;
    undefine rec;
    nrec := 0;
    dev_used := s;
    epoch := 0;
    wrapped := false;
    end_tick := false;
  end;
endruleset;

-- Driver

rule "driver posts a job"
  idx_sub(mem_avail, drv_used_seen) < QSIZE &
  exists t: tok_t do tok[t] = T_NEW endexists
==>
var t: tok_t;
begin
  -- take the lowest new job
  for j := NJOBS to 1 by -1 do
    if tok[j] = T_NEW then
      t := j;
    endif;
  endfor;
  mem_ring[mem_avail % QSIZE] := t;
  drv_log[mem_avail] := t;
  mem_avail := idx_add(mem_avail, 1);
  tok[t] := T_POSTED;
  drv_kick := true;
end;

-- The driver has a full barrier between its avail.idx write and this read.
rule "driver reads used.flags and rings"
  drv_kick
==>
begin
  if !mem_no_notify then
    db_net := true;
  endif;
  drv_kick := false;
end;

rule "driver reads used ring"
  mem_used != drv_used_seen
==>
begin
  driver_consume();
end;

-- Hypervisor

rule "hypervisor disables the queue"
  q_state = Q_ENABLED & hv_disables > 0
==>
begin
  q_state := Q_DISABLED;
  hv_disables := hv_disables - 1;
  stop_poller();
end;

-- Enabling acts as a doorbell.
rule "hypervisor enables the queue"
  q_state = Q_DISABLED
==>
begin
  q_state := Q_ENABLED;
  db_latch := true;
end;

rule "hypervisor resets the queue"
  (q_state = Q_ENABLED | q_state = Q_DISABLED) & hv_resets > 0
==>
begin
  q_state := Q_RESETTING;
  hv_resets := hv_resets - 1;
  stop_poller();
  abort_all();
end;

-- Collect the returns and re-initialise the rings after reset done
rule "driver re-initialises the rings"
  q_state = Q_RESET_DONE
==>
begin
  driver_consume();
  for t: tok_t do
    if accepted[t] then
      assert tok[t] = T_DONE "queue reset lost an accepted job";
    endif;
    if tok[t] = T_POSTED then
      tok[t] := T_NEW;
    endif;
  endfor;
  mem_avail := 0;
  undefine mem_ring;
  mem_used := 0;
  undefine mem_elem;
  mem_no_notify := false;
  drv_used_seen := 0;
  drv_kick := false;
  undefine drv_log;
  q_state := Q_DISABLED;
end;

-- Doorbell

rule "doorbell reaches the device"
  db_net
==>
begin
  if q_state = Q_ENABLED then
    db_latch := true;
  endif;
  db_net := false;
end;

-- Memory serves reads

ruleset m: chan_t do
  rule "memory serves avail.idx read"
    !isundefined(avail_ch[m].served) & !avail_ch[m].served
  ==>
  begin
    avail_ch[m].served := true;
    avail_ch[m].value := mem_avail;
  end;

  rule "memory serves ring-entry read"
    !isundefined(entry_ch[m].served) & !entry_ch[m].served
  ==>
  var i: idx_t;
  begin
    entry_ch[m].served := true;
    i := entry_ch[m].first;
    for n: cnt_t do
      if n < entry_ch[m].count then
        assert idx_sub(i, drv_used_seen) < idx_sub(mem_avail, drv_used_seen)
          "ring entry read before the driver published it";
        if isundefined(mem_ring[i % QSIZE]) then
          undefine entry_ch[m].toks[i % QSIZE];
        else
          entry_ch[m].toks[i % QSIZE] := mem_ring[i % QSIZE];
        endif;
        i := idx_add(i, 1);
      endif;
    endfor;
  end;
endruleset;

-- Memory performs writes

rule "memory performs used.flags write"
  flag_st = W_PEND
==>
begin
  mem_no_notify := flag_val;
  flag_st := W_BACK;
end;

ruleset t: tok_t do
  rule "memory performs D write"
    data_ch[t] = W_PEND
  ==>
  begin
    mem_data[t] := true;
    data_ch[t] := W_BACK;
  end;

  rule "memory performs status and used element write"
    se_ch[t].st = W_PEND
  ==>
  begin
    mem_elem[se_ch[t].idx % QSIZE] := t;
    mem_status[t] := se_ch[t].res;
    se_ch[t].st := W_BACK;
  end;
endruleset;

rule "memory performs used.idx write"
  ui_ch.st = W_PEND
==>
begin
  mem_used := ui_ch.value;
  ui_ch.st := W_BACK;
end;

-- Poller

rule "poller reads avail.idx"
  q_state = Q_ENABLED & poll = P_IDLE & db_latch & !trk_avail.busy &
  avail_free()
==>
begin
  send_avail_read();
  poll := P_READ_AVAIL;
end;

-- Read avail.idx again only once the clear has its B response.
rule "poller re-reads avail.idx after the clear"
  q_state = Q_ENABLED & poll = P_CLEAR & !nn_want & !nn_written &
  flag_st = W_NONE & !trk_avail.busy & avail_free()
==>
begin
  send_avail_read();
  poll := P_REREAD;
end;

ruleset m: chan_t do
  rule "poller receives avail.idx response"
    !isundefined(avail_ch[m].served) & avail_ch[m].served
  ==>
  var v: idx_t; n: idx_t;
  begin
    if !trk_avail.busy then
      error "avail.idx response with no read outstanding";
    endif;
    assert avail_ch[m].epoch = trk_avail.epoch
      "stale avail.idx response matched to a new read";
    v := avail_ch[m].value;
    undefine avail_ch[m];
    if trk_avail.dead then
      free_tracker(trk_avail);
    else
      free_tracker(trk_avail);
      if poll != P_READ_AVAIL & poll != P_REREAD then
        error "avail.idx response in a state that does not expect it";
      endif;
      n := idx_sub(v, consumed);
      assert n <= QSIZE "avail.idx ahead by more than the queue size";
      if n = 0 then
        if poll = P_READ_AVAIL then
          poll := P_CLEAR;
          nn_want := false;
        else
          poll := P_IDLE;
        endif;
      else
        avail_seen := v;
        nn_want := true;
        poll := P_ENTRY;
      endif;
    endif;
  end;
endruleset;

rule "poller reads ring entries"
  q_state = Q_ENABLED & poll = P_ENTRY & !trk_entry.busy & entry_free()
==>
var done: boolean;
begin
  done := false;
  for m: chan_t do
    if !done & isundefined(entry_ch[m].served) then
      entry_ch[m].served := false;
      entry_ch[m].epoch := epoch;
      entry_ch[m].first := consumed;
      entry_ch[m].count := idx_sub(avail_seen, consumed);
      assert entry_ch[m].count <= idx_sub(avail_seen, consumed)
        "ring-entry read beyond the avail.idx read";
      done := true;
    endif;
  endfor;
  trk_entry.busy := true;
  trk_entry.dead := false;
  trk_entry.epoch := epoch;
  poll := P_READ_ENTRY;
end;

ruleset m: chan_t do
  rule "poller receives ring entries"
    !isundefined(entry_ch[m].served) & entry_ch[m].served
  ==>
  begin
    if !trk_entry.busy then
      error "ring-entry response with no read outstanding";
    endif;
    assert entry_ch[m].epoch = trk_entry.epoch
      "stale ring-entry response matched to a new read";
    if trk_entry.dead then
      free_tracker(trk_entry);
    else
      free_tracker(trk_entry);
      if poll != P_READ_ENTRY then
        error "ring-entry response in a state that does not expect it";
      endif;
      for i: slot_t do
        if !isundefined(entry_ch[m].toks[i]) then
          held[i] := entry_ch[m].toks[i];
        endif;
      endfor;
      poll := P_ACCEPT;
    endif;
    undefine entry_ch[m];
  end;
endruleset;

-- Accept one entry when a context is free
rule "walker accepts an entry"
  q_state = Q_ENABLED & poll = P_ACCEPT & ctx_free > 0 & nrec < QSIZE
==>
var t: tok_t;
begin
  assert !isundefined(held[consumed % QSIZE]) "accepted an unwritten slot";
  t := held[consumed % QSIZE];
  assert !isundefined(drv_log[consumed]) & t = drv_log[consumed]
    "ring entry read returned a stale slot";
  assert !accepted[t] "entry accepted twice";
  accepted[t] := true;
  undefine held[consumed % QSIZE];
  rec[nrec].tok := t;
  rec[nrec].d := D_NONE;
  rec[nrec].aborted := false;
  rec[nrec].se := D_NONE;
  nrec := nrec + 1;
  ctx_free := ctx_free - 1;
  consumed := idx_add(consumed, 1);
  if consumed = avail_seen then
    poll := P_CLEAR;
    nn_want := false;
  endif;
end;

-- Job execution

ruleset i: slot_t do
  rule "job issues its D write"
    i < nrec & rec[i].d = D_NONE & !rec[i].aborted
  ==>
  begin
    data_ch[rec[i].tok] := W_PEND;
    rec[i].d := D_ISSUED;
  end;
endruleset;

ruleset t: tok_t do
  rule "device receives D write B"
    data_ch[t] = W_BACK
  ==>
  var found: boolean;
  begin
    found := false;
    for i: slot_t do
      if i < nrec then
        if rec[i].tok = t & rec[i].d = D_ISSUED then
          rec[i].d := D_ACKED;
          ctx_free := ctx_free + 1;
          found := true;
        endif;
      endif;
    endfor;
    if !found then
      error "D write B with no write outstanding";
    endif;
    data_ch[t] := W_NONE;
  end;
endruleset;

-- Completion

rule "completion writes used.flags"
  flag_st = W_NONE & nn_want != nn_written & q_state != Q_RESETTING
==>
begin
  flag_st := W_PEND;
  flag_val := nn_want;
end;

rule "completion receives used.flags B"
  flag_st = W_BACK
==>
begin
  nn_written := flag_val;
  flag_st := W_NONE;
  undefine flag_val;
end;

ruleset i: slot_t do
  rule "completion writes status and used element"
    i < nrec & rec[i].se = D_NONE &
    (i = 0 | rec[i - 1].se != D_NONE) &
    (rec[i].d = D_ACKED | (rec[i].aborted & rec[i].d = D_NONE))
  ==>
  var t: tok_t;
  begin
    t := rec[i].tok;
    if se_ch[t].st != W_NONE then
      error "status write for a job with one in flight";
    endif;
    se_ch[t].st := W_PEND;
    se_ch[t].idx := idx_add(dev_used, i);
    if rec[i].aborted then
      se_ch[t].res := R_ABORT;
    else
      se_ch[t].res := R_OK;
    endif;
    rec[i].se := D_ISSUED;
  end;
endruleset;

ruleset t: tok_t do
  rule "completion receives status and used element B"
    se_ch[t].st = W_BACK
  ==>
  var found: boolean;
  begin
    found := false;
    for i: slot_t do
      if i < nrec then
        if rec[i].tok = t & rec[i].se = D_ISSUED then
          rec[i].se := D_ACKED;
          found := true;
        endif;
      endif;
    endfor;
    if !found then
      error "used element B with no write outstanding";
    endif;
    se_ch[t].st := W_NONE;
    undefine se_ch[t].idx;
    undefine se_ch[t].res;
  end;
endruleset;

-- Publish every leading record whose writes are acknowledged
rule "completion writes used.idx"
  ui_ch.st = W_NONE & nrec > 0 & rec[0].se = D_ACKED
==>
var k: cnt_t;
begin
  k := 0;
  for i: slot_t do
    if i < nrec & k = i then
      if rec[i].se = D_ACKED then
        k := k + 1;
      endif;
    endif;
  endfor;
  ui_ch.st := W_PEND;
  ui_ch.value := idx_add(dev_used, k);
  ui_ch.k := k;
end;

rule "completion receives used.idx B"
  ui_ch.st = W_BACK
==>
var k: cnt_t;
begin
  k := ui_ch.k;
  for n: cnt_t do
    if n < k then
      for i: slot_t do
        if i + 1 < nrec then
          rec[i] := rec[i + 1];
        endif;
      endfor;
      undefine rec[nrec - 1];
      nrec := nrec - 1;
    endif;
  endfor;
  if ui_ch.value < dev_used then
    wrapped := true;
  endif;
  dev_used := ui_ch.value;
  ui_ch.st := W_NONE;
  undefine ui_ch.value;
  undefine ui_ch.k;
end;

-- Queue reset

rule "queue reset completes"
  q_state = Q_RESETTING & nrec = 0 & !trk_avail.busy & !trk_entry.busy &
  flag_st = W_NONE & ui_ch.st = W_NONE
==>
begin
  consumed := 0;
  avail_seen := 0;
  dev_used := 0;
  nn_want := false;
  nn_written := false;
  db_latch := false;
  q_state := Q_RESET_DONE;
  epoch := 1;
end;

-- End state

rule "every job returned"
  all_done() & q_state = Q_ENABLED & poll = P_IDLE & !db_latch & !db_net &
  nrec = 0 & flag_st = W_NONE & ui_ch.st = W_NONE & !trk_avail.busy &
  !trk_entry.busy
==>
begin
  -- flip a bit so that a finished run is not taken for a deadlock
  end_tick := !end_tick;
end;

-- Properties

invariant "no lost wake-up"
  (q_state = Q_ENABLED & poll = P_IDLE & !db_latch & !db_net & !drv_kick &
   !trk_avail.busy)
  -> mem_avail = consumed;

invariant "idle poller leaves NO_NOTIFY clear"
  (q_state = Q_ENABLED & poll = P_IDLE & !db_latch & !trk_avail.busy)
  -> (!mem_no_notify & !nn_want);

invariant "a disabled or resetting queue has a stopped poller"
  q_state != Q_ENABLED -> poll = P_IDLE;

invariant "contexts are conserved"
  ctx_free + ctx_held() = NCTX;

invariant "used.idx never passes avail.idx"
  idx_sub(mem_used, drv_used_seen) <= idx_sub(mem_avail, drv_used_seen);

liveness "every posted job is returned"
  all_done();

-- Scenarios that must be reached

cover "used.idx wraps"
  wrapped & all_done();

cover "only the re-read after the clear finds the new job"
  poll = P_REREAD & mem_avail != consumed & !drv_kick & !db_net & !db_latch;

cover "driver posts while the clear is in flight"
  poll = P_CLEAR & flag_st = W_PEND & !flag_val & drv_kick;

cover "work posted while disabled, doorbell dropped"
  q_state = Q_DISABLED & mem_avail != consumed & !drv_kick & !db_net;

cover "entry waits for a context"
  poll = P_ACCEPT & ctx_free = 0;

cover "reset with a D write in flight"
  q_state = Q_RESETTING &
  exists i: slot_t do i < nrec & rec[i].aborted & rec[i].d = D_ISSUED endexists;

cover "reset with a dead read outstanding"
  q_state = Q_RESETTING & trk_avail.busy & trk_avail.dead;

cover "one used.idx write covers two jobs"
  ui_ch.st = W_PEND & ui_ch.k = 2;

cover "aborted job returned before re-initialisation"
  q_state = Q_RESET_DONE &
  exists t: tok_t do mem_status[t] = R_ABORT & tok[t] != T_DONE endexists;
