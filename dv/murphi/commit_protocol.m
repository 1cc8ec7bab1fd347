-- CONFIGURATION
const
  STEPS : 2;   -- training jobs, one step each
  QMAX : 5;    -- write and response channel depth
  FAULTS : 2;  -- error responses, op errors and invalid steps per run
  ABORTS : 2;
  BUG : 0;     -- 0 is the design; 1 to 4 select a broken variant

  BAD : STEPS + 1;  -- region content after a failed write

-- TYPES
type
  step_t : 0..STEPS;
  job_t : 1..STEPS;
  tensor_t : 0..1;
  region_t : 0..1;
  data_t : 0..STEPS + 1;
  count_t : 0..QMAX;

  class_t : enum { TRAIN, INFER };
  outcome_t : enum { OUT_NONE, OUT_DONE, OUT_COMMITTED, OUT_DISCARDED, OUT_ABORTED, OUT_ERROR };
  tstate_t : enum { T_IDLE, T_RUN, T_DRAIN, T_TEARDOWN, T_STATUS };
  istate_t : enum { I_NONE, I_QUEUED, I_RUN, I_ENDING, I_STATUS, I_DONE };
  read_t : enum { RD_NONE, RD_PENDING, RD_DONE };
  wkind_t : enum { W_DATA, W_OUTPUT, W_STATUS };

  status_t : record
    outcome : outcome_t;
    wr_err : boolean;
  end;

  -- write burst and its data, or a status word write
  wmsg_t : record
    kind : wkind_t;
    cls : class_t;
    job : step_t;  -- 0 for the inference job
    tensor : tensor_t;
    region : region_t;
    value : data_t;
    status : status_t;
  end;

  bmsg_t : record
    kind : wkind_t;
    cls : class_t;
    job : step_t;
    slverr : boolean;
  end;

  rmsg_t : record
    tensor : tensor_t;
    region : region_t;
  end;

-- STATE
var
  -- memory
  mem : array [tensor_t] of array [region_t] of data_t;
  out_mem : data_t;
  train_status_mem : array [job_t] of status_t;
  infer_status_mem : status_t;

  -- version table
  committed : array [tensor_t] of region_t;
  dirty : array [tensor_t] of boolean;
  pin : array [tensor_t] of region_t;

  -- channels, each in order
  wq : array [0..QMAX - 1] of wmsg_t;
  wq_count : count_t;
  bq : array [0..QMAX - 1] of bmsg_t;
  bq_count : count_t;
  rq : array [0..1] of rmsg_t;
  rq_count : 0..2;

  -- DMA class counters and sticky flags
  wr_pending : array [class_t] of count_t;
  wr_err : array [class_t] of boolean;
  rd_pending : 0..2;
  rd_err : boolean;

  -- training context
  t_state : tstate_t;
  t_job : step_t;
  t_pc : 0..2;
  t_rung : step_t;
  t_head : step_t;
  abort_reg : boolean;
  abort_seen : boolean;
  step_invalid : boolean;
  op_err : boolean;

  -- inference context
  i_state : istate_t;
  i_read : array [tensor_t] of read_t;
  i_wrote : boolean;
  i_head : boolean;

  -- host view
  t_host_seen : step_t;
  i_host_seen : boolean;

  -- budgets
  faults_left : 0..FAULTS;
  aborts_left : 0..ABORTS;

  -- ghost state for the checks
  committed_image : array [tensor_t] of data_t;
  pinned_image : array [tensor_t] of data_t;
  wr_err_truth : array [step_t] of boolean;  -- index 0 is the inference job
  rd_err_truth : boolean;
  t_outcome : array [job_t] of outcome_t;
  i_outcome : outcome_t;
  t_status_count : array [job_t] of 0..2;
  i_status_count : 0..2;

-- PROGRAM
-- Step 1 writes both tensors, step 2 only tensor 0, so a stray dirty bit
-- would publish a tensor that the step never wrote.
function step_writes(job : job_t; tensor : tensor_t) : boolean;
begin
  return job = 1 | tensor = 0;
end;

function infer_blocks_training() : boolean;
begin
  return i_state = I_RUN | i_state = I_ENDING | i_state = I_STATUS;
end;

-- CHANNEL HELPERS
procedure push_w(msg : wmsg_t);
begin
  assert wq_count < QMAX "write channel overflow";
  wq[wq_count] := msg;
  wq_count := wq_count + 1;
end;

procedure pop_w();
begin
  for i : 0..QMAX - 2 do
    if i + 1 < wq_count then
      wq[i] := wq[i + 1];
    endif;
  endfor;
  wq_count := wq_count - 1;
  undefine wq[wq_count];
end;

procedure push_b(msg : bmsg_t);
begin
  assert bq_count < QMAX "response channel overflow";
  bq[bq_count] := msg;
  bq_count := bq_count + 1;
end;

procedure pop_b();
begin
  for i : 0..QMAX - 2 do
    if i + 1 < bq_count then
      bq[i] := bq[i + 1];
    endif;
  endfor;
  bq_count := bq_count - 1;
  undefine bq[bq_count];
end;

procedure pop_r();
begin
  if rq_count = 2 then
    rq[0] := rq[1];
  endif;
  rq_count := rq_count - 1;
  undefine rq[rq_count];
end;

procedure send_status(cls : class_t; job : step_t; outcome : outcome_t);
var msg : wmsg_t;
begin
  undefine msg;
  msg.kind := W_STATUS;
  msg.cls := cls;
  msg.job := job;
  msg.status.outcome := outcome;
  msg.status.wr_err := wr_err[cls];
  push_w(msg);
end;

-- Head and interrupt follow the response of the status write.
procedure advance_head(cls : class_t);
begin
  if cls = TRAIN then
    t_head := t_head + 1;
  else
    i_head := true;
  endif;
end;

procedure end_training(outcome : outcome_t);
begin
  for t : tensor_t do
    dirty[t] := false;
  endfor;
  t_outcome[t_job] := outcome;
  send_status(TRAIN, t_job, outcome);
  t_state := T_STATUS;
  if BUG = 3 then
    advance_head(TRAIN);
  endif;
end;

-- START STATE
startstate
begin
  for t : tensor_t do
    for r : region_t do
      mem[t][r] := 0;
    endfor;
    committed[t] := 0;
    dirty[t] := false;
    undefine pin[t];
    committed_image[t] := 0;
    pinned_image[t] := 0;
    i_read[t] := RD_NONE;
  endfor;
  out_mem := 0;
  for j : job_t do
    train_status_mem[j].outcome := OUT_NONE;
    train_status_mem[j].wr_err := false;
    undefine t_outcome[j];
    t_status_count[j] := 0;
  endfor;
  infer_status_mem.outcome := OUT_NONE;
  infer_status_mem.wr_err := false;
  undefine wq;
  undefine bq;
  undefine rq;
  wq_count := 0;
  bq_count := 0;
  rq_count := 0;
  for c : class_t do
    wr_pending[c] := 0;
    wr_err[c] := false;
  endfor;
  rd_pending := 0;
  rd_err := false;
  t_state := T_IDLE;
  t_job := 0;
  t_pc := 0;
  t_rung := 0;
  t_head := 0;
  abort_reg := false;
  abort_seen := false;
  step_invalid := false;
  op_err := false;
  i_state := I_NONE;
  i_wrote := false;
  i_head := false;
  t_host_seen := 0;
  i_host_seen := false;
  faults_left := FAULTS;
  aborts_left := ABORTS;
  for s : step_t do
    wr_err_truth[s] := false;
  endfor;
  rd_err_truth := false;
  undefine i_outcome;
  i_status_count := 0;
end;

-- HOST
rule "host rings the training doorbell"
  t_rung < STEPS
==>
begin
  t_rung := t_rung + 1;
end;

rule "host rings the inference doorbell"
  i_state = I_NONE
==>
begin
  i_state := I_QUEUED;
end;

rule "host writes the abort register"
  aborts_left > 0 & !abort_reg
==>
begin
  aborts_left := aborts_left - 1;
  abort_reg := true;
end;

rule "host reads a training status word"
  t_host_seen < t_head
==>
var job : job_t;
begin
  job := t_host_seen + 1;
  assert train_status_mem[job].outcome != OUT_NONE "head passed a training status word that is not written";
  assert train_status_mem[job].outcome = t_outcome[job] "training status word holds the wrong outcome";
  t_host_seen := job;
end;

rule "host reads the inference status word"
  i_head & !i_host_seen
==>
begin
  assert infer_status_mem.outcome != OUT_NONE "head passed the inference status word before it was written";
  assert infer_status_mem.outcome = i_outcome "inference status word holds the wrong outcome";
  if i_outcome = OUT_DONE then
    assert out_mem = 1 "inference reported done before its output was written";
  endif;
  i_host_seen := true;
end;

-- COMMAND PROCESSOR, TRAINING CONTEXT
rule "training job starts"
  t_state = T_IDLE & t_job < t_rung
==>
begin
  t_job := t_job + 1;
  t_pc := 0;
  t_state := T_RUN;
  wr_err[TRAIN] := false;
  abort_seen := false;
  step_invalid := false;
  op_err := false;
end;

rule "training issues a shadow store"
  t_state = T_RUN & t_pc < 2 & !infer_blocks_training() & wq_count < QMAX
==>
var msg : wmsg_t;
begin
  if step_writes(t_job, t_pc) then
    undefine msg;
    msg.kind := W_DATA;
    msg.cls := TRAIN;
    msg.job := t_job;
    msg.tensor := t_pc;
    msg.region := 1 - committed[t_pc];
    msg.value := t_job;
    dirty[t_pc] := true;
    wr_pending[TRAIN] := wr_pending[TRAIN] + 1;
    push_w(msg);
  endif;
  t_pc := t_pc + 1;
end;

rule "training issues commit"
  t_state = T_RUN & t_pc = 2 & !infer_blocks_training()
==>
begin
  t_state := T_DRAIN;
end;

rule "training raises an op error"
  t_state = T_RUN & faults_left > 0 & !infer_blocks_training()
==>
begin
  faults_left := faults_left - 1;
  op_err := true;
  t_state := T_TEARDOWN;
end;

rule "optimizer marks the step invalid"
  t_state = T_RUN & faults_left > 0 & !step_invalid & !infer_blocks_training()
==>
begin
  faults_left := faults_left - 1;
  step_invalid := true;
end;

rule "command processor takes the abort request"
  abort_reg
==>
begin
  abort_reg := false;
  switch t_state
  case T_RUN:
    abort_seen := true;
    t_state := T_TEARDOWN;
  case T_DRAIN:
    abort_seen := true;
  else
    -- after the flip, or with no step in progress, the request is dropped
  endswitch;
end;

-- The flip cycle. Commit publishes only when every training write has
-- its response.
rule "commit flips or discards"
  t_state = T_DRAIN & (wr_pending[TRAIN] = 0 | BUG = 1)
==>
begin
  if abort_seen | wr_err[TRAIN] | step_invalid then
    end_training(abort_seen ? OUT_ABORTED : OUT_DISCARDED);
  else
    assert !wr_err_truth[t_job] "commit published a step with a failed write";
    for t : tensor_t do
      if step_writes(t_job, t) then
        assert dirty[t] "a written tensor is not dirty at commit";
      endif;
      if dirty[t] then
        assert mem[t][1 - committed[t]] = t_job "commit published a region with a missing or failed write";
        committed[t] := 1 - committed[t];
        committed_image[t] := t_job;
      endif;
    endfor;
    end_training(OUT_COMMITTED);
  endif;
end;

rule "aborted or failed step ends"
  t_state = T_TEARDOWN & (wr_pending[TRAIN] = 0 | BUG = 4)
==>
begin
  end_training(abort_seen ? OUT_ABORTED : OUT_ERROR);
end;

-- COMMAND PROCESSOR, INFERENCE CONTEXT
-- The pin copies the committed bits in the cycle the job starts. A job is
-- not started in the drain or the flip cycle.
rule "inference job starts and pins"
  i_state = I_QUEUED & (t_state != T_DRAIN | BUG = 2)
==>
begin
  for t : tensor_t do
    pin[t] := committed[t];
    pinned_image[t] := committed_image[t];
  endfor;
  wr_err[INFER] := false;
  rd_err := false;
  i_state := I_RUN;
end;

ruleset t : tensor_t do
  rule "inference issues a read"
    i_state = I_RUN & i_read[t] = RD_NONE & !rd_err
  ==>
  var msg : rmsg_t;
  begin
    msg.tensor := t;
    msg.region := (BUG = 2) ? committed[t] : pin[t];
    rq[rq_count] := msg;
    rq_count := rq_count + 1;
    rd_pending := rd_pending + 1;
    i_read[t] := RD_PENDING;
  end;
end;

rule "inference writes its output"
  i_state = I_RUN & !i_wrote & i_read[0] = RD_DONE & i_read[1] = RD_DONE & wq_count < QMAX
==>
var msg : wmsg_t;
begin
  undefine msg;
  msg.kind := W_OUTPUT;
  msg.cls := INFER;
  msg.job := 0;
  wr_pending[INFER] := wr_pending[INFER] + 1;
  push_w(msg);
  i_wrote := true;
  i_state := I_ENDING;
end;

rule "inference stops on a read error"
  i_state = I_RUN & rd_err
==>
begin
  i_state := I_ENDING;
end;

rule "inference job ends"
  i_state = I_ENDING & wr_pending[INFER] = 0 & rd_pending = 0 & wq_count < QMAX
==>
begin
  i_outcome := (rd_err | wr_err[INFER]) ? OUT_ERROR : OUT_DONE;
  send_status(INFER, 0, i_outcome);
  i_state := I_STATUS;
  if BUG = 3 then
    advance_head(INFER);
  endif;
end;

-- MEMORY
ruleset slverr : boolean do
  rule "memory takes a write"
    wq_count > 0 & (!slverr | (faults_left > 0 & wq[0].kind != W_STATUS))
  ==>
  var msg : wmsg_t;
  var rsp : bmsg_t;
  begin
    msg := wq[0];
    pop_w();
    switch msg.kind
    case W_DATA:
      mem[msg.tensor][msg.region] := slverr ? BAD : msg.value;
    case W_OUTPUT:
      out_mem := slverr ? BAD : 1;
    case W_STATUS:
      if msg.cls = TRAIN then
        train_status_mem[msg.job] := msg.status;
      else
        infer_status_mem := msg.status;
      endif;
    endswitch;
    if slverr then
      faults_left := faults_left - 1;
      wr_err_truth[msg.job] := true;
    endif;
    rsp.kind := msg.kind;
    rsp.cls := msg.cls;
    rsp.job := msg.job;
    rsp.slverr := slverr;
    push_b(rsp);
  end;

  rule "memory returns read data"
    rq_count > 0 & (!slverr | faults_left > 0)
  ==>
  var msg : rmsg_t;
  var data : data_t;
  begin
    msg := rq[0];
    pop_r();
    data := mem[msg.tensor][msg.region];

    -- DMA side
    if rd_pending = 0 then
      error "read data with no read outstanding";
    endif;
    rd_pending := rd_pending - 1;
    if i_read[msg.tensor] != RD_PENDING then
      error "read data for a tensor that was not requested";
    endif;
    i_read[msg.tensor] := RD_DONE;
    if slverr then
      faults_left := faults_left - 1;
      rd_err := true;
      rd_err_truth := true;
    else
      assert data = pinned_image[msg.tensor] "inference read a mix of tensor versions";
    endif;
  end;
end;

-- DMA WRITE RESPONSES
rule "DMA takes a write response"
  bq_count > 0
==>
var rsp : bmsg_t;
begin
  rsp := bq[0];
  pop_b();
  switch rsp.kind
  case W_DATA, W_OUTPUT:
    if wr_pending[rsp.cls] = 0 then
      error "write response with no write outstanding";
    endif;
    wr_pending[rsp.cls] := wr_pending[rsp.cls] - 1;
    if rsp.slverr then
      wr_err[rsp.cls] := true;
    endif;
  case W_STATUS:
    if rsp.cls = TRAIN then
      if t_state != T_STATUS then
        error "training status response in an unexpected state";
      endif;
      t_status_count[rsp.job] := t_status_count[rsp.job] + 1;
      assert t_status_count[rsp.job] = 1 "training job ended twice";
      assert train_status_mem[rsp.job].wr_err = wr_err_truth[rsp.job] "training status write-error bit differs from its own write responses";
      t_state := T_IDLE;
      if BUG != 3 then
        advance_head(TRAIN);
      endif;
    else
      if i_state != I_STATUS then
        error "inference status response in an unexpected state";
      endif;
      i_status_count := i_status_count + 1;
      assert i_status_count = 1 "inference job ended twice";
      assert infer_status_mem.wr_err = wr_err_truth[0] "inference status write-error bit differs from its own write responses";
      i_state := I_DONE;
      if BUG != 3 then
        advance_head(INFER);
      endif;
    endif;
  endswitch;
end;

-- INVARIANTS
invariant "an aborted or discarded step changes no committed region"
  forall t : tensor_t do mem[t][committed[t]] = committed_image[t] endforall;

invariant "dirty bits are clear outside a training step"
  t_state = T_IDLE -> forall t : tensor_t do !dirty[t] endforall;

invariant "a committed step had no failure"
  forall j : job_t do
    (t_status_count[j] > 0 & t_outcome[j] = OUT_COMMITTED) -> !wr_err_truth[j]
  endforall;

-- SCENARIOS THAT MUST BE REACHED
cover "inference doorbell during the commit drain"
  t_state = T_DRAIN & i_state = I_QUEUED & wr_pending[TRAIN] > 0;

cover "abort seen in the drain"
  t_state = T_DRAIN & abort_seen;

cover "late error response in the drain"
  t_state = T_DRAIN & wr_err[TRAIN];

cover "abort of a preempted step"
  t_state = T_TEARDOWN & abort_seen & i_state = I_RUN;

cover "abort after the flip"
  t_state = T_STATUS & abort_reg & t_outcome[t_job] = OUT_COMMITTED;

cover "inference reads a step committed while it was queued"
  i_state = I_RUN & i_read[1] = RD_DONE & pinned_image[1] = 1;

cover "both steps commit"
  train_status_mem[1].outcome = OUT_COMMITTED & train_status_mem[2].outcome = OUT_COMMITTED;

-- PROGRESS
liveness "every job ends with a status"
  t_state = T_IDLE & t_job = t_rung & t_host_seen = t_head & t_head = t_job
  & (i_state = I_NONE | (i_state = I_DONE & i_host_seen))
  & wq_count = 0 & bq_count = 0 & rq_count = 0;
