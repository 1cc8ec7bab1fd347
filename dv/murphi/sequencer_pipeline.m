-- CONFIGURATION
const
  STEPS : 2;   -- training jobs
  INFERS : 2;  -- inference jobs
  FAULTS : 1;  -- read or write error responses per run
  ABORTS : 1;
  RQ : 4;      -- read bursts in flight
  WQ : 5;      -- write bursts and status writes in flight
  BUG : 0;     -- 0 is the design; 1 to 8 select a broken variant

-- TYPES
type
  class_t : enum { TRAIN, INFER };
  unit_t : enum { LD, ST, GEMM };
  job_t : 0..2;  -- 0 before the first job
  op_t : 0..5;
  work_t : 0..2;
  idx_t : 0..1;
  hold_t : 0..1;   -- op holding registers of a unit, oldest first
  region_t : 0..1;
  kind_t : enum { K_LOAD, K_STORE, K_GEMM, K_COMMIT, K_END };
  outcome_t : enum { OUT_NONE, OUT_DONE, OUT_COMMITTED, OUT_DISCARDED, OUT_ABORTED, OUT_ERROR };
  rsp_t : enum { RSP_NONE, RSP_DONE, RSP_STOPPED, RSP_ERROR };
  tstate_t : enum { T_RUN, T_DRAIN, T_TEARDOWN, T_STATUS, T_DONE };
  istate_t : enum { I_NONE, I_QUEUED, I_RUN, I_ENDING, I_STATUS, I_DONE };
  wkind_t : enum { W_DATA, W_STATUS };
  -- DMA op: resolving in the version table, issuing bursts, all bursts
  -- issued, stopped at a boundary
  dstate_t : enum { D_RESOLVE, D_ISSUE, D_ISSUED, D_STOPPED };

  -- content of a scratchpad line or memory block: the job that wrote it
  data_t : record
    job : job_t;
    bad : boolean;
  end;

  -- op holding register
  slot_t : record
    busy : boolean;
    cls : class_t;
    op : op_t;
    next : work_t;        -- first work unit not yet started
    dstate : dstate_t;    -- DMA engines
    started : boolean;    -- DMA: a burst issued since the op was taken
    tail_used : boolean;  -- DMA: alignment burst after stop
    phase : boolean;      -- GEMM: tile in progress
    exposed : boolean;    -- DMA: its class stop was up while it was held
    reissued : boolean;   -- ghost
  end;

  record_t : record
    valid : boolean;
    op : op_t;
    start : work_t;
  end;

  -- op presented to a DMA engine and not yet taken
  pend_t : record
    valid : boolean;
    cls : class_t;
    op : op_t;
    start : work_t;
    again : boolean;
  end;

  rd_entry_t : record
    cls : class_t;
    job : job_t;
    op : op_t;
    idx : idx_t;
  end;

  wr_entry_t : record
    kind : wkind_t;
    cls : class_t;
    job : job_t;
    region : region_t;
    idx : idx_t;
    outcome : outcome_t;
  end;

  state_t : record
    -- units: the engines hold two ops each, the GEMM one
    unit : array [unit_t] of array [hold_t] of slot_t;

    -- sequencer tables
    pc : array [class_t] of op_t;
    outstanding : array [class_t] of array [unit_t] of 0..3;  -- 3 only in broken variant 5
    stopped : array [unit_t] of array [hold_t] of record_t;  -- training context, oldest first
    pend : array [unit_t] of pend_t;  -- DMA engines only

    -- job contexts
    job : array [class_t] of job_t;
    t_state : tstate_t;
    i_state : istate_t;
    abort_seen : boolean;
    op_err : boolean;
    head : array [class_t] of boolean;

    -- DMA class counters and sticky flags
    rd_pending : array [class_t] of 0..RQ;
    wr_pending : array [class_t] of 0..WQ;
    rd_err : array [class_t] of boolean;
    wr_err : array [class_t] of boolean;

    -- version table, one trainable tensor
    committed : region_t;
    dirty : boolean;

    -- memory channels, each in order, with no order between them
    rq : array [0..RQ - 1] of rd_entry_t;
    rq_count : 0..RQ;
    wq : array [0..WQ - 1] of wr_entry_t;
    wq_count : 0..WQ;

    -- scratchpad lines: training load, GEMM output and prefetch;
    -- inference load, GEMM output and reload
    t_sa : array [idx_t] of data_t;
    t_sb : array [idx_t] of data_t;
    t_sc : data_t;
    i_sd : data_t;
    i_se : data_t;
    i_sf : data_t;

    -- memory: tensor regions, inference output, status words
    w_mem : array [region_t] of array [idx_t] of data_t;
    o_mem : data_t;
    status_mem : array [class_t] of outcome_t;

    -- budgets
    faults_left : 0..FAULTS;
    aborts_left : 0..ABORTS;
    infers_left : 0..INFERS;

    -- ghost state for the checks
    work : array [class_t] of array [op_t] of array [idx_t] of 0..2;
    err_truth : array [class_t] of array [job_t] of boolean;
    outcome : array [class_t] of outcome_t;
    committed_data : data_t;
  end;

var
  st : state_t;

-- PROGRAMS
-- training: load A (2 bursts), GEMM (2 tiles, waits for the load engine),
-- prefetch C (1 burst, runs under the GEMM), store line 0 to the shadow
-- (waits for the GEMM), store line 1 (no wait, behind the first store on the
-- store engine), commit
-- inference: load B, GEMM (waits for the load engine), store O (waits for
-- the GEMM), reload O (waits for the store engine), end
function op_kind(c : class_t; k : op_t) : kind_t;
begin
  if c = TRAIN then
    switch k
    case 0, 2: return K_LOAD;
    case 1: return K_GEMM;
    case 3, 4: return K_STORE;
    else return K_COMMIT;
    endswitch;
  else
    switch k
    case 0, 3: return K_LOAD;
    case 1: return K_GEMM;
    case 2: return K_STORE;
    else return K_END;
    endswitch;
  endif;
end;

function op_unit(c : class_t; k : op_t) : unit_t;
begin
  switch op_kind(c, k)
  case K_LOAD: return LD;
  case K_STORE: return ST;
  else return GEMM;
  endswitch;
end;

function op_work(c : class_t; k : op_t) : work_t;
begin
  if op_kind(c, k) = K_COMMIT | op_kind(c, k) = K_END then
    return 0;
  endif;
  if c = INFER | k >= 2 then
    return 1;
  endif;
  return 2;
end;

-- line of the shadow region that a training store burst writes
function store_line(c : class_t; k : op_t; i : work_t) : idx_t;
begin
  return (c = TRAIN & k = 4) ? 1 : i;
end;

function op_waits(c : class_t; k : op_t; u : unit_t) : boolean;
begin
  if c = TRAIN then
    return (k = 1 & u = LD) | (k = 3 & u = GEMM);
  else
    return (k = 1 & u = LD) | (k = 2 & u = GEMM) | (k = 3 & u = ST);
  endif;
end;

function depth(u : unit_t) : hold_t;
begin
  return u = GEMM ? 0 : 1;
end;

function written(j : job_t) : data_t;
var d : data_t;
begin
  d.job := j;
  d.bad := false;
  return d;
end;

function holds(d : data_t; j : job_t) : boolean;
begin
  return d.job = j & !d.bad;
end;

function empty() : data_t;
begin
  return written(0);
end;

-- SEQUENCER HELPERS
-- Training runs only while no inference job is queued or running.
function training_may_run(s : state_t) : boolean;
begin
  return s.i_state = I_NONE | s.i_state = I_DONE;
end;

-- The stop of a class: training is held for an inference job or torn
-- down, an inference job is ending.
function class_stop(s : state_t; c : class_t) : boolean;
begin
  if c = TRAIN then
    return !training_may_run(s) | (s.t_state != T_RUN & s.t_state != T_DRAIN);
  else
    return s.i_state != I_RUN;
  endif;
end;

-- Stop as seen by the op in holding register h. Broken variant 7 raises one
-- stop per unit for the class of any op it holds, and the unit applies it to
-- whichever op it is working on.
function unit_stop(s : state_t; u : unit_t; h : hold_t) : boolean;
begin
  if BUG = 7 then
    return exists g : hold_t do s.unit[u][g].busy & class_stop(s, s.unit[u][g].cls) endexists;
  endif;
  return class_stop(s, s.unit[u][h].cls);
end;

-- The op an engine issues bursts for, if any: the youngest it holds, while
-- it resolves or issues.
function issuing(s : state_t; u : unit_t; h : hold_t) : boolean;
begin
  return s.unit[u][h].busy & (s.unit[u][h].dstate = D_RESOLVE | s.unit[u][h].dstate = D_ISSUE);
end;

-- An engine takes an op when it has a free holding register and the op it
-- holds has issued its last burst or stopped. The GEMM takes one when idle.
function can_take(s : state_t; u : unit_t) : boolean;
begin
  if u = GEMM then
    return !s.unit[u][0].busy;
  endif;
  return !s.unit[u][1].busy & !issuing(s, u, 0);
end;

-- The sequencer presents an op to an engine that holds fewer than two and
-- has none presented. It presents no training op to an engine that holds a
-- training op that has seen its stop, because that op may be recorded and
-- must go out again first.
function may_present(s : state_t; u : unit_t; c : class_t) : boolean;
begin
  if u = GEMM then
    return can_take(s, u);
  endif;
  return !s.pend[u].valid & !s.unit[u][1].busy
    & (c = INFER | !exists h : hold_t do
         s.unit[u][h].busy & s.unit[u][h].cls = TRAIN & s.unit[u][h].exposed
       endexists);
end;

-- Wait masks count per class. A stopped op is not counted until it is
-- reissued.
function scoreboard_clear(s : state_t; c : class_t; u : unit_t) : boolean;
begin
  if BUG = 5 then
    return s.outstanding[TRAIN][u] = 0 & s.outstanding[INFER][u] = 0;
  endif;
  return s.outstanding[c][u] = 0;
end;

function class_idle(s : state_t; c : class_t) : boolean;
begin
  return (forall u : unit_t do forall h : hold_t do
            !(s.unit[u][h].busy & s.unit[u][h].cls = c) endforall endforall)
    & (forall u : unit_t do !(s.pend[u].valid & s.pend[u].cls = c) endforall)
    & (s.rd_pending[c] = 0 | BUG = 6) & s.wr_pending[c] = 0;
end;

function job_ended(s : state_t; c : class_t) : boolean;
begin
  if c = TRAIN then
    return s.t_state = T_STATUS | s.t_state = T_DONE;
  else
    return s.i_state = I_STATUS | s.i_state = I_DONE;
  endif;
end;

-- A stopped engine may issue one short burst to reach a line boundary.
function needs_tail(s : state_t; u : unit_t) : boolean;
begin
  return exists h : hold_t do
    s.unit[u][h].busy & s.unit[u][h].dstate = D_ISSUE & unit_stop(s, u, h)
    & !s.unit[u][h].tail_used & s.unit[u][h].started
    & s.unit[u][h].next < op_work(s.unit[u][h].cls, s.unit[u][h].op)
  endexists;
end;

function all_done(s : state_t) : boolean;
begin
  return s.t_state = T_DONE & s.job[TRAIN] = STEPS & s.head[TRAIN]
    & (s.i_state = I_NONE | (s.i_state = I_DONE & s.head[INFER]));
end;

procedure push_status(var n : state_t; c : class_t; outcome : outcome_t);
var e : wr_entry_t;
begin
  assert n.wq_count < WQ "write channel overflow";
  undefine e;
  e.kind := W_STATUS;
  e.cls := c;
  e.job := n.job[c];
  e.outcome := outcome;
  n.wq[n.wq_count] := e;
  n.wq_count := n.wq_count + 1;
  n.outcome[c] := outcome;
  if BUG = 4 then
    n.head[c] := true;
  endif;
end;

procedure free_slot(var n : state_t; u : unit_t; h : hold_t);
begin
  undefine n.unit[u][h];
  n.unit[u][h].busy := false;
end;

-- The oldest op answers and the one behind it moves up.
procedure retire(var n : state_t; u : unit_t);
begin
  if n.unit[u][1].busy then
    n.unit[u][0] := n.unit[u][1];
  else
    free_slot(n, u, 0);
  endif;
  free_slot(n, u, 1);
end;

procedure take(var n : state_t; u : unit_t; c : class_t; k : op_t; start : work_t; again : boolean;
               count : boolean);
var h : hold_t;
begin
  h := n.unit[u][0].busy ? 1 : 0;
  n.unit[u][h].busy := true;
  n.unit[u][h].cls := c;
  n.unit[u][h].op := k;
  n.unit[u][h].next := start;
  n.unit[u][h].reissued := again;
  if u = GEMM then
    n.unit[u][h].phase := false;
  else
    n.unit[u][h].dstate := D_RESOLVE;
    n.unit[u][h].started := false;
    n.unit[u][h].tail_used := false;
    n.unit[u][h].exposed := false;
  endif;
  if count then
    n.outstanding[c][u] := n.outstanding[c][u] + 1;
  endif;
end;

-- An op goes to the GEMM directly, and to an engine's presentation
-- register. The scoreboard counts it from here.
procedure present(var n : state_t; u : unit_t; c : class_t; k : op_t; start : work_t;
                  again : boolean);
begin
  if u = GEMM then
    take(n, u, c, k, start, again, true);
  else
    n.pend[u].valid := true;
    n.pend[u].cls := c;
    n.pend[u].op := k;
    n.pend[u].start := start;
    n.pend[u].again := again;
    n.outstanding[c][u] := n.outstanding[c][u] + 1;
  endif;
end;

procedure clear_records(var n : state_t);
begin
  for v : unit_t do
    for h : hold_t do
      undefine n.stopped[v][h];
      n.stopped[v][h].valid := false;
    endfor;
  endfor;
end;

procedure clear_work(var n : state_t; c : class_t);
begin
  for k : op_t do
    for i : idx_t do
      n.work[c][k][i] := 0;
    endfor;
  endfor;
end;

-- START STATE
startstate
begin
  undefine st;
  for u : unit_t do
    for h : hold_t do
      st.unit[u][h].busy := false;
      st.stopped[u][h].valid := false;
    endfor;
    st.pend[u].valid := false;
    for c : class_t do
      st.outstanding[c][u] := 0;
    endfor;
  endfor;
  for c : class_t do
    st.pc[c] := 0;
    st.rd_pending[c] := 0;
    st.wr_pending[c] := 0;
    st.rd_err[c] := false;
    st.wr_err[c] := false;
    st.head[c] := false;
    st.status_mem[c] := OUT_NONE;
    st.outcome[c] := OUT_NONE;
    for j : job_t do
      st.err_truth[c][j] := false;
    endfor;
    clear_work(st, c);
  endfor;
  st.job[TRAIN] := 1;
  st.job[INFER] := 0;
  st.t_state := T_RUN;
  st.i_state := I_NONE;
  st.abort_seen := false;
  st.op_err := false;
  st.committed := 0;
  st.dirty := false;
  st.rq_count := 0;
  st.wq_count := 0;
  for i : idx_t do
    st.t_sa[i] := empty();
    st.t_sb[i] := empty();
    for r : region_t do
      st.w_mem[r][i] := empty();
    endfor;
  endfor;
  st.t_sc := empty();
  st.i_sd := empty();
  st.i_se := empty();
  st.i_sf := empty();
  st.o_mem := empty();
  st.committed_data := empty();
  st.faults_left := FAULTS;
  st.aborts_left := ABORTS;
  st.infers_left := INFERS;
end;

-- ONE CLOCK CYCLE
-- Every decision reads the state at the start of the cycle (st) and writes
-- the next state (n), so nothing passes between units inside a cycle
-- except the op and response handshakes of the same edge.
ruleset wr_ev : 0..2; rd_ev : 0..2; bell : boolean; abort : boolean; tail : boolean do
rule "cycle"
  (wr_ev = 0 | st.wq_count > 0)
  & (rd_ev = 0 | st.rq_count > 0)
  & (wr_ev != 2 | (st.faults_left > 0 & st.wq[0].kind = W_DATA))
  & (rd_ev != 2 | (st.faults_left > 0 & wr_ev != 2))
  & (!bell | (st.infers_left > 0 & (st.i_state = I_NONE | st.i_state = I_DONE)))
  & (!abort | st.aborts_left > 0)
  & (!tail | needs_tail(st, LD) | needs_tail(st, ST))
==>
var n : state_t;
var we : wr_entry_t;
var re : rd_entry_t;
var rsp : array [unit_t] of rsp_t;
var rsp_next : array [unit_t] of work_t;
var slot : slot_t;
var c : class_t;
var charged : class_t;
var kind : kind_t;
var total : work_t;
var done_ok : boolean;
var issued : boolean;
var u : unit_t;
var k : op_t;
var h : hold_t;
var wait_ok : boolean;
var reissue_open : boolean;
var line : data_t;
var re_new : rd_entry_t;
var we_new : wr_entry_t;
begin
  n := st;
  for v : unit_t do
    rsp[v] := RSP_NONE;
    undefine rsp_next[v];
  endfor;

  -- MEMORY WRITE CHANNEL
  if wr_ev != 0 then
    we := st.wq[0];
    for i : 0..WQ - 2 do
      if i + 1 < st.wq_count then
        n.wq[i] := st.wq[i + 1];
      endif;
    endfor;
    n.wq_count := st.wq_count - 1;
    undefine n.wq[n.wq_count];
    if we.kind = W_DATA then
      if st.wr_pending[we.cls] = 0 then
        error "write response with no write outstanding";
      endif;
      n.wr_pending[we.cls] := n.wr_pending[we.cls] - 1;
      line.job := we.job;
      line.bad := wr_ev = 2;
      if we.cls = TRAIN then
        n.w_mem[we.region][we.idx] := line;
      else
        n.o_mem := line;
      endif;
      if wr_ev = 2 then
        n.faults_left := n.faults_left - 1;
        n.wr_err[we.cls] := true;
        n.err_truth[we.cls][we.job] := true;
      endif;
    else
      -- the status word lands and its response moves the head
      if job_ended(st, we.cls) & n.outcome[we.cls] = we.outcome then
        n.status_mem[we.cls] := we.outcome;
        n.head[we.cls] := true;
        if we.cls = TRAIN then
          n.t_state := T_DONE;
        else
          n.i_state := I_DONE;
        endif;
      else
        error "status response in an unexpected state";
      endif;
    endif;
  endif;

  -- MEMORY READ CHANNEL
  if rd_ev != 0 then
    re := st.rq[0];
    for i : 0..RQ - 2 do
      if i + 1 < st.rq_count then
        n.rq[i] := st.rq[i + 1];
      endif;
    endfor;
    n.rq_count := st.rq_count - 1;
    undefine n.rq[n.rq_count];
    if st.rd_pending[re.cls] = 0 then
      error "read data with no read outstanding";
    endif;
    n.rd_pending[re.cls] := n.rd_pending[re.cls] - 1;
    if rd_ev = 2 then
      -- A read error is charged to the class in the burst tag, not to the
      -- op that the load engine holds now.
      charged := re.cls;
      if BUG = 3 & st.unit[LD][0].busy then
        charged := st.unit[LD][0].cls;
      endif;
      n.faults_left := n.faults_left - 1;
      n.rd_err[charged] := true;
      n.err_truth[re.cls][re.job] := true;
    endif;
    if re.cls = INFER & re.op = 3 & rd_ev = 1 then
      assert st.o_mem.job = re.job "reload overtook the earlier store to the same memory";
    endif;
    line.job := re.job;
    line.bad := rd_ev = 2;
    if re.cls = TRAIN then
      if re.op = 0 then
        n.t_sa[re.idx] := line;
      else
        n.t_sc := line;
      endif;
    else
      if re.op = 0 then
        n.i_sd := line;
      else
        n.i_sf := line;
      endif;
    endif;
  endif;

  -- DMA ENGINES
  for e : unit_t do
    if e != GEMM then
      -- the op issuing bursts
      for g : hold_t do
        if issuing(st, e, g) then
          slot := st.unit[e][g];
          c := slot.cls;
          total := op_work(c, slot.op);
          if unit_stop(st, e, g) & !(tail & slot.dstate = D_ISSUE & needs_tail(st, e)) then
            n.unit[e][g].dstate := D_STOPPED;
          elsif slot.dstate = D_RESOLVE then
            n.unit[e][g].dstate := D_ISSUE;
          elsif (e = LD & n.rq_count < RQ) | (e = ST & n.wq_count < WQ) then
            if st.work[c][slot.op][slot.next] != 0 then
              error "work unit done twice";
            endif;
            n.work[c][slot.op][slot.next] := 1;
            if e = LD then
              re_new.cls := c;
              re_new.job := st.job[c];
              re_new.op := slot.op;
              re_new.idx := slot.next;
              n.rq[n.rq_count] := re_new;
              n.rq_count := n.rq_count + 1;
              n.rd_pending[c] := n.rd_pending[c] + 1;
            else
              undefine we_new;
              we_new.kind := W_DATA;
              we_new.cls := c;
              we_new.job := st.job[c];
              we_new.idx := store_line(c, slot.op, slot.next);
              if c = TRAIN then
                assert holds(st.t_sb[we_new.idx], st.job[c]) "store read a line that the GEMM had not written";
                -- training writes resolve to the shadow and mark the entry
                we_new.region := 1 - st.committed;
                n.dirty := true;
              else
                assert holds(st.i_se, st.job[c]) "store read a line that the GEMM had not written";
                we_new.region := 0;
              endif;
              n.wq[n.wq_count] := we_new;
              n.wq_count := n.wq_count + 1;
              n.wr_pending[c] := n.wr_pending[c] + 1;
            endif;
            n.unit[e][g].next := slot.next + 1;
            n.unit[e][g].started := true;
            if unit_stop(st, e, g) then
              n.unit[e][g].tail_used := true;
            endif;
            if slot.next + 1 = total then
              n.unit[e][g].dstate := D_ISSUED;
            endif;
          endif;
        endif;
      endfor;

      -- Answers leave in op order. A load is done when its class has no
      -- read in flight, a store when its class has no write response
      -- outstanding. A stopped op answers at once with the next burst to
      -- issue, which is its own start index if it issued none.
      slot := st.unit[e][0];
      if slot.busy then
        c := slot.cls;
        if slot.dstate = D_ISSUED then
          if e = LD then
            done_ok := st.rd_pending[c] = 0;
          else
            done_ok := st.wr_pending[c] = 0 | BUG = 1;
          endif;
          if done_ok then
            rsp[e] := (e = LD & st.rd_err[c]) ? RSP_ERROR : RSP_DONE;
          endif;
        elsif slot.dstate = D_STOPPED then
          rsp[e] := RSP_STOPPED;
          rsp_next[e] := (BUG = 8 & !slot.started) ? 0 : slot.next;
        endif;
      endif;
    endif;
  endfor;

  -- GEMM UNIT
  slot := st.unit[GEMM][0];
  if slot.busy then
    c := slot.cls;
    total := op_work(c, slot.op);
    if !slot.phase then
      if unit_stop(st, GEMM, 0) then
        rsp[GEMM] := RSP_STOPPED;
        rsp_next[GEMM] := slot.next;
      else
        if c = TRAIN then
          assert holds(st.t_sa[0], st.job[c]) & holds(st.t_sa[1], st.job[c])
            "GEMM read a line that was not loaded";
        else
          assert holds(st.i_sd, st.job[c]) "GEMM read a line that was not loaded";
        endif;
        n.unit[GEMM][0].phase := true;
      endif;
    else
      if st.work[c][slot.op][slot.next] != 0 then
        error "work unit done twice";
      endif;
      n.work[c][slot.op][slot.next] := 1;
      if c = TRAIN then
        n.t_sb[slot.next] := written(st.job[c]);
      else
        n.i_se := written(st.job[c]);
      endif;
      n.unit[GEMM][0].phase := false;
      if slot.next + 1 = total then
        rsp[GEMM] := RSP_DONE;
      else
        n.unit[GEMM][0].next := slot.next + 1;
      endif;
    endif;
  endif;

  -- UNIT RESPONSES
  for v : unit_t do
    if rsp[v] != RSP_NONE then
      slot := st.unit[v][0];
      c := slot.cls;
      if job_ended(st, c) then
        error "unit response after its job ended";
      endif;
      if !(BUG = 5 & rsp[v] = RSP_STOPPED) then
        n.outstanding[c][v] := n.outstanding[c][v] - 1;
      endif;
      switch rsp[v]
      case RSP_STOPPED:
        if c = TRAIN then
          -- Records stay in program order. A reissued op that stops again
          -- goes back ahead of a younger record that is still waiting.
          assert !n.stopped[v][1].valid "training context has no room for a stopped op";
          if n.stopped[v][0].valid & slot.op < n.stopped[v][0].op then
            n.stopped[v][1] := n.stopped[v][0];
            h := 0;
          else
            h := n.stopped[v][0].valid ? 1 : 0;
          endif;
          n.stopped[v][h].valid := true;
          n.stopped[v][h].op := slot.op;
          n.stopped[v][h].start := rsp_next[v];
        endif;
      case RSP_ERROR:
        if c = TRAIN then
          n.op_err := true;
        endif;
      endswitch;
      if v = GEMM then
        free_slot(n, v, 0);
      else
        retire(n, v);
      endif;
    endif;
  endfor;

  -- HOST REGISTER WRITES
  if bell then
    n.infers_left := n.infers_left - 1;
    n.i_state := I_QUEUED;
  endif;
  if abort then
    n.aborts_left := n.aborts_left - 1;
    switch st.t_state
    case T_RUN:
      n.abort_seen := true;
      n.t_state := T_TEARDOWN;
    case T_DRAIN:
      n.abort_seen := true;
    else
      -- dropped after the flip and between steps
    endswitch;
  endif;

  -- ERROR DETECTION
  if st.t_state = T_RUN & n.t_state = T_RUN & (st.rd_err[TRAIN] | n.op_err) then
    n.t_state := T_TEARDOWN;
  endif;
  if st.i_state = I_RUN & st.rd_err[INFER] then
    n.i_state := I_ENDING;
  endif;

  -- COMMIT FLIP OR DISCARD
  if st.t_state = T_DRAIN & st.wr_pending[TRAIN] = 0 then
    if st.abort_seen | st.wr_err[TRAIN] | st.rd_err[TRAIN] | st.op_err then
      push_status(n, TRAIN, st.abort_seen ? OUT_ABORTED : OUT_DISCARDED);
    else
      for i : idx_t do
        assert holds(st.w_mem[1 - st.committed][i], st.job[TRAIN])
          "commit published a region with a missing or failed write";
      endfor;
      n.committed := 1 - st.committed;
      n.committed_data := written(st.job[TRAIN]);
      push_status(n, TRAIN, OUT_COMMITTED);
    endif;
    n.dirty := false;
    n.t_state := T_STATUS;
  endif;

  -- JOB TEARDOWN
  -- An aborted or failed job ends only when no unit holds one of its ops
  -- and its class has no memory traffic in flight.
  if st.t_state = T_TEARDOWN & (class_idle(st, TRAIN) | BUG = 2) then
    n.dirty := false;
    clear_records(n);
    if BUG = 5 then
      for v : unit_t do
        n.outstanding[TRAIN][v] := 0;
      endfor;
    endif;
    n.t_state := T_STATUS;
    push_status(n, TRAIN, st.abort_seen ? OUT_ABORTED : OUT_ERROR);
  endif;
  if st.i_state = I_ENDING & (class_idle(st, INFER) | BUG = 2) then
    n.i_state := I_STATUS;
    push_status(n, INFER, (st.rd_err[INFER] | st.wr_err[INFER]) ? OUT_ERROR : OUT_DONE);
  endif;

  -- JOB START
  if st.t_state = T_DONE & st.job[TRAIN] < STEPS then
    n.job[TRAIN] := st.job[TRAIN] + 1;
    n.t_state := T_RUN;
    n.pc[TRAIN] := 0;
    n.rd_err[TRAIN] := false;
    n.wr_err[TRAIN] := false;
    n.abort_seen := false;
    n.op_err := false;
    n.head[TRAIN] := false;
    n.status_mem[TRAIN] := OUT_NONE;
    n.outcome[TRAIN] := OUT_NONE;
    clear_work(n, TRAIN);
  endif;

  -- An inference job does not start in the commit drain or flip cycle.
  if st.i_state = I_QUEUED & st.t_state != T_DRAIN then
    n.job[INFER] := st.job[INFER] + 1;
    n.i_state := I_RUN;
    n.pc[INFER] := 0;
    n.rd_err[INFER] := false;
    n.wr_err[INFER] := false;
    n.head[INFER] := false;
    n.status_mem[INFER] := OUT_NONE;
    n.outcome[INFER] := OUT_NONE;
    clear_work(n, INFER);
  endif;

  -- ENGINES TAKE THE PRESENTED OP
  -- An engine that answers in this cycle takes no op in it.
  for e : unit_t do
    if e != GEMM & st.pend[e].valid & can_take(st, e) & rsp[e] = RSP_NONE then
      take(n, e, st.pend[e].cls, st.pend[e].op, st.pend[e].start, st.pend[e].again, false);
      undefine n.pend[e];
      n.pend[e].valid := false;
    endif;
  endfor;

  -- ISSUE, AT MOST ONE OP PER CYCLE
  issued := false;
  if st.i_state = I_RUN & n.i_state = I_RUN then
    c := INFER;
  else
    c := TRAIN;
    if !(st.t_state = T_RUN & n.t_state = T_RUN & training_may_run(st)) then
      issued := true;
    endif;
  endif;

  -- resume: the recorded ops are reissued in order before fetch continues
  if c = TRAIN & !issued & exists v : unit_t do st.stopped[v][0].valid endexists then
    issued := true;
    reissue_open := true;  -- one reissue a cycle
    for v : unit_t do
      if reissue_open & st.stopped[v][0].valid & may_present(st, v, TRAIN)
         & (v != GEMM | rsp[v] = RSP_NONE) then
        reissue_open := false;
        present(n, v, TRAIN, st.stopped[v][0].op, st.stopped[v][0].start, true);
        if BUG = 5 then
          n.outstanding[TRAIN][v] := n.outstanding[TRAIN][v] - 1;
        endif;
        n.stopped[v][0] := st.stopped[v][1];
        undefine n.stopped[v][1];
        n.stopped[v][1].valid := false;
      endif;
    endfor;
  endif;

  if !issued then
    k := st.pc[c];
    kind := op_kind(c, k);
    switch kind
    case K_COMMIT:
      if forall v : unit_t do scoreboard_clear(st, c, v) endforall then
        n.t_state := T_DRAIN;
        n.pc[c] := 5;
      endif;
    case K_END:
      if forall v : unit_t do scoreboard_clear(st, c, v) endforall then
        n.i_state := I_ENDING;
      endif;
    else
      u := op_unit(c, k);
      wait_ok := forall v : unit_t do (op_waits(c, k, v) -> scoreboard_clear(st, c, v)) endforall;
      if wait_ok & may_present(st, u, c) & (u != GEMM | rsp[u] = RSP_NONE) then
        present(n, u, c, k, 0, false);
        n.pc[c] := k + 1;
      endif;
    endswitch;
  endif;

  -- exposure of every engine op held at the end of the cycle
  for e : unit_t do
    if e != GEMM then
      for g : hold_t do
        if n.unit[e][g].busy & class_stop(st, n.unit[e][g].cls) then
          n.unit[e][g].exposed := true;
        endif;
      endfor;
    endif;
  endfor;

  st := n;
end;
end;

-- OWNERSHIP
invariant "a job ends only when no unit holds one of its ops"
  forall c : class_t do
    job_ended(st, c) -> forall u : unit_t do forall h : hold_t do
      !(st.unit[u][h].busy & st.unit[u][h].cls = c) endforall endforall
  endforall;

invariant "a job ends only when its memory traffic has drained"
  forall c : class_t do
    job_ended(st, c) -> (st.rd_pending[c] = 0 & st.wr_pending[c] = 0)
  endforall;

invariant "no dirty bit is set after the step ends"
  (st.t_state = T_STATUS | st.t_state = T_DONE) -> !st.dirty;

invariant "the committed region never changes between flips"
  forall i : idx_t do st.w_mem[st.committed][i] = st.committed_data endforall;

-- ORDER
invariant "stopped ops are recorded in program order"
  forall u : unit_t do st.stopped[u][1].valid -> st.stopped[u][0].op < st.stopped[u][1].op endforall;

invariant "head passes a status word only after it is written"
  forall c : class_t do st.head[c] -> st.status_mem[c] != OUT_NONE endforall;

-- DATA AND ATTRIBUTION
invariant "inference reports done only with its output and reload in place"
  (st.head[INFER] & st.status_mem[INFER] = OUT_DONE)
  -> (holds(st.o_mem, st.job[INFER]) & holds(st.i_sf, st.job[INFER]));

invariant "a job ends in error or is discarded only for its own faults"
  forall c : class_t do
    (job_ended(st, c) & (st.outcome[c] = OUT_ERROR | st.outcome[c] = OUT_DISCARDED))
    -> st.err_truth[c][st.job[c]]
  endforall;

invariant "a job with a fault never ends as done or committed"
  forall c : class_t do
    (st.head[c] & st.err_truth[c][st.job[c]])
    -> (st.outcome[c] != OUT_COMMITTED & st.outcome[c] != OUT_DONE)
  endforall;

invariant "no work unit lost in a finished job"
  forall c : class_t do
    (job_ended(st, c) & (st.outcome[c] = OUT_COMMITTED | st.outcome[c] = OUT_DONE))
    -> forall k : op_t do forall i : idx_t do
         st.work[c][k][i] = (i < op_work(c, k) ? 1 : 0)
       endforall endforall
  endforall;

-- SCENARIOS THAT MUST BE REACHED
cover "two stopped training ops recorded for one engine"
  exists u : unit_t do st.stopped[u][1].valid endexists;

cover "the load engine and the GEMM hold stopped training ops"
  st.stopped[LD][0].valid & st.stopped[GEMM][0].valid;

cover "a training load stops with bursts in flight"
  st.stopped[LD][0].valid & st.rd_pending[TRAIN] > 0;

cover "an inference load issues while a stopped training load has reads in flight"
  st.stopped[LD][0].valid & st.rd_pending[TRAIN] > 0
  & exists h : hold_t do
      st.unit[LD][h].busy & st.unit[LD][h].cls = INFER & st.unit[LD][h].started
    endexists;

cover "an inference store taken behind a training store waiting for its responses"
  st.unit[ST][1].busy & st.unit[ST][1].cls = INFER
  & st.unit[ST][0].cls = TRAIN & st.unit[ST][0].dstate = D_ISSUED;

cover "inference GEMM waits on its load while a training load is stopped"
  st.stopped[LD][0].valid & st.i_state = I_RUN & st.pc[INFER] = 1 & st.outstanding[INFER][LD] = 1;

cover "a load and a store issue in the same job"
  st.unit[LD][0].busy & st.unit[ST][0].busy;

cover "a training read error lands while the load engine runs an inference op"
  st.rd_err[TRAIN] & exists h : hold_t do st.unit[LD][h].busy & st.unit[LD][h].cls = INFER endexists;

cover "abort of a preempted training job"
  st.t_state = T_TEARDOWN & st.abort_seen & st.i_state = I_RUN;

cover "inference doorbell in the flip cycle"
  st.t_state = T_DRAIN & st.i_state = I_QUEUED;

cover "a reissued op is stopped again"
  exists u : unit_t do exists h : hold_t do
    u != GEMM & st.unit[u][h].busy & st.unit[u][h].reissued & st.unit[u][h].dstate = D_STOPPED
  endexists endexists;

cover "a reissued op is stopped before its first burst"
  exists u : unit_t do exists h : hold_t do
    u != GEMM & st.unit[u][h].busy & st.unit[u][h].reissued
    & st.unit[u][h].dstate = D_STOPPED & !st.unit[u][h].started
  endexists endexists;

cover "training resumes while an engine still holds a training op"
  exists u : unit_t do exists v : unit_t do
    st.unit[u][0].busy & st.unit[u][0].reissued & st.unit[u][0].cls = TRAIN
    & v != GEMM & st.unit[v][0].busy & st.unit[v][0].cls = TRAIN & !st.unit[v][0].reissued
    & st.unit[v][0].dstate = D_ISSUED
  endexists endexists;

cover "second step commits after a preemption"
  st.job[TRAIN] = 2 & st.head[TRAIN] & st.outcome[TRAIN] = OUT_COMMITTED & st.job[INFER] = INFERS;

-- PROGRESS
liveness "every job ends with a status"
  all_done(st);
