Protocol models
===============

The commit, abort, pin and preemption protocol is model-checked in two
small Murphi models under ``dv/murphi``. They were written from the plan
and the interface specification, before the command processor, the tensor
version table and the DMA were built, and they do not read any RTL.

* ``commit_protocol.m`` is a message model of the command processor, the
  version table, the DMA write path, memory and the host. A message that
  its receiver does not expect in its current state is an error.
* ``sequencer_pipeline.m`` is a cycle-by-cycle model of the sequencer and
  three execution units (the DMA load engine, the DMA store engine and the
  GEMM) with every table that the sequencer reads and writes: the per-class
  scoreboards, the stopped-op records, the presentation register of each
  DMA engine, the unit holding registers and the per-class DMA counters and
  sticky flags.

Both run with rumur. ``make model`` calls ``make -C dv/murphi run``, which
generates each verifier into the build folder, compiles it with
``cc -O2 -mcx16``, runs it and fails on any error, on an unreached cover,
on a liveness violation or on a run longer than five minutes. The models
as designed run with two threads. Each broken variant runs with one, so
that the search stays breadth-first and meets the same failing check on
every run. With two threads, variant 3 of the pipeline model tripped
either its own check or ``GEMM read a line that was not loaded``, depending
on which thread got there first. Idle fields
(empty channel slots, free holding registers, invalid records) are
undefined so that they do not multiply the state count.

Commit protocol model
---------------------

The model has two versioned tensors, each with two regions, and memory that
stores in every region the number of the step whose write landed last, or a
mark for a failed write. Two training jobs run one step each. Step 1 writes
both tensors and step 2 writes only tensor 0, so a stray dirty bit would
publish a tensor that the step never wrote. One inference job reads both
tensors through its pin and writes one output block.

Channels are in order, as the single AXI ID per direction makes them:

* write requests with their data (shadow stores, the inference output and
  status words),
* write responses, OKAY or SLVERR, arriving any time after the write has
  landed,
* read requests and read data.

Reads and writes are not ordered against each other. The host rings both
doorbells, writes ``ABORT`` (at most twice) and reads the status word of
each job once the head has passed it. Up to two faults are injected in any
mix of SLVERR responses, read errors, training op errors and invalid steps.

Checks:

* every committed region holds the data of the step that committed it, in
  every state, so an aborted or discarded step changes no committed region,
* at the flip, every dirty tensor's shadow region holds this step's data
  and no write of the step failed,
* every inference read returns the data that was committed when the job
  pinned, so no job reads a mix of versions,
* a status word is written before the head passes it, and holds the job's
  outcome and its own write-error flag,
* every job writes exactly one status, and from every state all rung jobs
  can still end (liveness).

Left out: descriptor fetch and preload, ring wrap, reads by training jobs,
more than one inference job, status-write errors (``ERR_DESC``), unit
execution (a store op is one burst issued in one step), and table
programming.

Sequencer pipeline model
------------------------

One rule is one clock cycle. Every decision reads the state at the start
of the cycle and writes the next state, so the only same-cycle paths are
the op and response handshakes between the sequencer and a unit. The
environment chooses in each cycle whether the oldest write lands (OKAY or
SLVERR), whether the oldest read returns (OKAY or error), whether an
inference doorbell or an abort arrives, and whether a stopped engine issues
one extra alignment burst before it stops.

================  ==========================================================
job               program
================  ==========================================================
training (x2)     load A (2 bursts); GEMM (2 tiles, waits for the load
                  engine); prefetch load C (1 burst, runs under the GEMM);
                  store line 0 to the shadow region (1 burst, waits GEMM);
                  store line 1 (1 burst, no wait); commit
inference (x2)    load B; GEMM (waits for the load engine); store O to a
                  scratch entry (waits GEMM); reload O (waits for the store
                  engine); end
================  ==========================================================

Each run has at most one error response and one abort. The sequencer
issues at most one op a cycle. The GEMM takes an op when it is idle. Each
DMA engine has a presentation register in the sequencer, which takes an op
while the engine holds fewer than two and none is presented, and the
scoreboard counts the op from there. The engine takes the presented op when
the op it is issuing has issued its last burst or has stopped, so an op
presented before a preemption is taken behind a stopped one and sees the
stop in its resolution. A held engine op is exposed once the stop of its
class is up in any cycle while it is held. No new training op and no record
is presented to an engine that holds an exposed training op, because that
op may still be recorded and must go out first. A taken op spends one
cycle in resolution before its first burst. The engines answer in op
order: a load when its class has no read in flight, a store when its class
has no write response outstanding, and a stopped op at once.

An inference job starts the cycle after its doorbell unless a commit is in
its drain or flip cycle. From then on the training stop is raised, and it
stays up while training is held or torn down. An engine applies a stop only
to the op it is issuing, and only when the op's class is the stop's class.
The GEMM answers after the tile in flight. An engine op that has issued all
its bursts finishes and answers done, and one stopped before its first
burst answers at its own start index. A stopped training op leaves its
class's scoreboard and goes into the training record of its unit, which
holds two ops per engine in program order. A reissued op that stops again
goes back ahead of a younger record that has not gone out. Training resumes when no
inference job is queued or active, and the records are reissued, one a
cycle and oldest first, before fetch continues. Scratchpad lines and memory
blocks hold the number of the job that wrote them, and every work unit
(burst or tile) is counted when it is done.

Checks:

* a unit reads only lines written by the current job (GEMM input, store
  source, reload data),
* no work unit is done twice, and a job that ends done or committed did
  every work unit exactly once,
* a job ends only when no unit holds one of its ops and its class has no
  read or write burst in flight, and no dirty bit is left set after the
  step ends,
* the committed region never changes between flips,
* a head passes a status word only after it is written, and each unit's
  stopped ops are recorded in program order,
* a job ends in error or is discarded only for its own faults, and a job
  with a fault never ends done or committed,
* from every state both jobs of each class can still end (liveness), which
  covers the deadlock of the design review where an inference GEMM waits on
  its load while a training load is stopped.

Covers confirm that the runs reach these cases:

* two stopped training ops recorded for one engine (the two stores, the
  second taken behind the first once it stopped),
* the load engine and the GEMM both holding stopped training ops,
* a training load stopped with bursts in flight, and an inference load
  issuing while those reads are still in flight,
* an inference store taken behind a training store that has issued all its
  bursts and waits for its responses (the store case of review row 13),
* an inference GEMM waiting on its load while a training load is stopped,
* a load and a store held at the same time,
* a training read error landing while the load engine holds an inference
  op,
* an abort of a preempted training job,
* an inference doorbell in the flip cycle,
* a reissued DMA op stopped again, and one stopped again before its first
  burst (review row 14),
* training resuming while an engine still holds a training op,
* a second step committing after preemption.

Left out: a second error response in one run, the vector unit and the
optimizer (their op port and work-unit rules are those of the GEMM), loops,
burst splitting, GEMM and vector errors, status-write errors, op fetch
latency, the DMA control port, the version table port that the two engines
share (each engine resolves an op in one cycle of its own), and scratchpad
arbitration (a line write is visible in the next cycle). A write lands and
is answered in the same step, because the model only needs the order of the
landing against reads. The pin is checked in
the commit protocol model and is not repeated here.

Results
-------

Measured by ``make -C dv/murphi run`` on the shared 8-core development
machine while other builds ran. The verifier time is the one rumur
reports. The commit protocol row is from an earlier run with the load
average near 15, and this run took 6 s for it.

======================  =========  ============  ========
model                   states     rules fired   verifier
======================  =========  ============  ========
``commit_protocol``     406,069    1,247,139     22 s
``sequencer_pipeline``  135,340    307,481       70 s
======================  =========  ============  ========

The pipeline model first ran with two error responses a run, as the
single-engine model did, and with a flag for each new cover. It passed with
464,054 states in 176 s while the machine was lightly loaded, and ran past
the five-minute limit of ``make model`` under the load above. We cut it to
one error response a run, and the covers now read the holding registers
instead of flags, which leaves 89,448 states. With two error responses and
no flags it has 257,404 states and took 157 s, too close to the limit on a
shared machine. The same model took 38 s to 104 s from one run to the
next, as the load changed. The presentation register of each engine and
the second training store, which let an engine fill both records, took it
from 89,448 to 135,340 states and from 87 s to 61 to 70 s in runs under
different loads. Its broken variants then reached their errors within 1 s,
except variant 5 (liveness, 62 s) and variant 8 (9 s). The scoreboard
counters were widened to 3 because variant 5, which keeps a stopped op
counted, reached 3 on the store engine and stopped on a range error instead
of the liveness failure. Its broken variants reach their errors within
3 s, except variant 5 (liveness, 93 s) and variant 8 (15 s). The whole
target took 2 minutes with the fourteen verifiers already compiled.
Compiling them afresh adds several minutes on a loaded machine, and no
complete run from a clean folder was timed.

Both models pass every invariant, cover and liveness property. Each broken
variant below fails on the check named, and the Makefile runs it as an
expected failure so that the checks are known to be able to fail.

Decisions the models forced
---------------------------

We had to decide the following to make the models close. The interface
specification already states some of them. The others are listed at the
end as gaps.

* The pin copies the committed bits in the cycle the inference job starts,
  and a job does not start in the commit drain or the flip cycle, so the
  pin holds the bits after the flip or discard. Either rule alone keeps
  inference reads unmixed, because no training op issues while an inference
  job is active, so no flip can happen under a running job. We checked this
  by running the model once with each rule removed (these runs are not part
  of ``make model``). We keep both.
* A doorbell or an abort is a register write and acts from the next cycle.
  A commit can therefore issue in the cycle of an inference doorbell, and
  the inference job then waits for the flip.
* A DMA store completes for wait masks only after its last write response.
  With that rule every training write has its response before ``COMMIT``
  issues, so the commit drain is always empty in the pipeline model. We
  keep the drain as a guard.
* A DMA load completes when its class has no read burst in flight, which
  includes bursts issued before a stop. A load reissued with its start at
  the burst count issues nothing and completes when those reads have
  landed.
* Outstanding traffic is not a boundary. A DMA that has issued every burst
  of a stopped op answers ``stop`` at once with the burst count as its next
  index.
* An aborted or failed job ends only when no unit holds one of its ops and
  its class has no read and no write in flight. Only then are the dirty
  bits cleared and the status written.
* Read bursts carry their class, and each class has its own sticky
  read-error flag. A read error on a burst of a stopped training op that
  lands while the DMA runs an inference op sets only the training flag. The
  command processor then ends the training job in error without resuming
  it, as it does for an abort.
* A read error ends its job at once. A write error only sets the class flag,
  so a training step runs to ``COMMIT`` and is discarded there, and an
  inference job runs to ``END`` and ends in error.
* The first cause of a training job's end wins. An abort seen after an error
  has started the teardown leaves the outcome error, and an error after an
  abort leaves it aborted. An abort seen in the drain outranks an invalid
  step, so the outcome is aborted.
* The sticky flags of a class are cleared when its next job starts. This is
  safe only because a job ends with no traffic of its class in flight.
* The head and the interrupt follow the response of the status write.
* The scoreboards count per class, and a stopped op leaves its class's
  count until it is reissued.

The two-engine DMA forced these as well:

* The training stop is a class signal. The command processor raises it
  while training is held or torn down, and an engine applies it only to the
  op it is issuing, and only if that op is a training op. A stop raised per
  unit for any training op it holds reaches the inference op taken behind a
  fully issued training op (variant 7).
* An engine op that has issued all its bursts is past every stop and
  answers done when its traffic has landed. The first model stopped such an
  op at its burst count. With two ops held, that answer would come after
  the inference op behind it had already taken the engine.
* A stopped op answers at once, with its bursts still in flight, because
  outstanding traffic is not a boundary. A load still answers done only when
  its class has no read in flight, which covers the bursts issued before a
  stop and the other op of its class. A store does the same with its write
  responses.
* The next-burst index starts at the op's start index when the op is taken,
  so an op stopped in its resolution cycle or before its first burst
  answers its own start index (variant 8 answers 0 there).
* An engine that answers in a cycle takes no op in that cycle, so a holding
  register changes hands at most once a cycle.
* Records stay in program order. A reissued op that stops again goes back
  ahead of a record of its unit that has not gone out, but only if that
  record is younger. The first model put every reissued op at the front,
  which is wrong once both records of an engine have been reissued and
  both stop again.
* The second record of an engine comes from the sequencer's presentation
  register. An op presented before the hold, while the engine was busy, is
  taken behind the op that stopped and answers stopped at its own start.
  The first model issued ops straight into the engine, so an engine held
  two ops only after the older one had issued its last burst, and the second
  record was never filled.
* No new training op and no record is presented to an engine that holds a
  training op that has seen its stop, because that op may still be recorded
  and must go out first. Without this rule the hold can end while such an
  op is held, a younger record goes out, and the older op is recorded and
  sent after it. The proof of ``snr_cp_seq`` found this order fault in the
  first engine slot.

Broken variants and the tests they give
---------------------------------------

Each counterexample below should become a directed top-level test. The
memory model of the harness must be able to hold a chosen response back,
serve reads ahead of earlier writes, and inject an error on a chosen burst.

.. list-table::
   :header-rows: 1
   :widths: 8 22 22 48

   * - variant
     - change
     - check that trips
     - directed test
   * - commit 1
     - the flip does not wait for the training write responses
     - commit published a region with a missing or failed write
     - Hold back the response of the last shadow store past ``COMMIT``.
       ``TT_COMMITTED`` must not change before that response, and the
       committed region must then hold the new data.
   * - commit 2
     - an inference job starts in the drain and resolves reads through
       the live committed bits
     - inference read a mix of tensor versions
     - Ring the inference doorbell while step 2's commit drains (hold its
       last response). The job must read only old or only new versions of
       both tensors, and ``STATE`` must show it starting after the flip.
   * - commit 3
     - head and interrupt move when the status write is sent
     - head passed a training status word that is not written
     - End a training job in error and hold back the status write
       response. ``TRAIN_RING_HEAD`` and ``irq`` must not move before it.
   * - commit 4
     - an aborted or failed step ends before its writes drain
     - training status write-error bit differs from its own write responses
     - Fail step 1 while its shadow store is in flight and return SLVERR
       late, with step 2 queued. Step 1's status must carry the write error
       and step 2 must commit with a clean status.
   * - pipeline 1
     - a store completes when its last burst is sent
     - reload overtook the earlier store to the same memory
     - An inference program stores to a scratch entry and reloads it with
       the DMA wait bit. Hold the write response and let the read pass the
       write. The reload must return the stored data.
   * - pipeline 2
     - a job ends as soon as its abort or error is seen
     - a job ends only when no unit holds one of its ops
     - Abort one cycle after the first training read burst is sent, with
       read data held back. The status write must follow the last read
       data.
   * - pipeline 3
     - a read error is charged to the op that the load engine holds now
     - a job ends in error or is discarded only for its own faults
     - Preempt a training load with bursts in flight, then return an error
       on one of them while the DMA runs the inference load. The inference
       job must end done, and the training job must end in error with
       class 0 in ``ERR_INFO``, without resuming.
   * - pipeline 4
     - head and interrupt move when the status write is sent
     - head passes a status word only after it is written
     - As commit 3, for an aborted job.
   * - pipeline 5
     - one scoreboard for both classes, and a stopped op stays counted
     - liveness: every job ends with a status
     - The design review test: an inference job arrives while a training
       DMA runs under a GEMM, and its GEMM waits on its own DMA. Both jobs
       must end.
   * - pipeline 6
     - a job ends when its units have answered and its writes have drained,
       with reads still in flight
     - a job ends only when its memory traffic has drained
     - Abort step 1 while a training read burst is held back, with step 2
       queued, then return an error on that burst. Step 1 must end aborted
       only after the burst, and step 2 must commit. With the rule broken,
       step 2 ends in error for step 1's burst and the late data lands in
       the training window after step 2 has loaded it.
   * - pipeline 7
     - one stop per engine, raised while it holds a training op of a held
       job and applied to whichever op it issues
     - GEMM read a line that was not loaded
     - A training load issues its last burst with the read data held back,
       and an inference doorbell lands. The inference load is taken behind
       it and must issue every burst, and the inference GEMM must read its
       own data. With the rule broken, the inference load is stopped at
       index 0 in its resolution cycle and dropped. Repeat with a store and
       slow B responses (the store engine's form of review row 13).
   * - pipeline 8
     - an op stopped before its first burst answers index 0
     - work unit done twice
     - Stop a training load at burst 1, end the inference job, and ring a
       second doorbell in the reissued op's resolution cycle. The next
       resume must start at burst 1, and the byte counters must match the
       model (review row 14).

Cases from the second plan review
---------------------------------

====  ==========================================================  ===============
case  failing case                                                shown by
====  ==========================================================  ===============
1     a DMA read overtakes an earlier DMA write to the same       pipeline 1
      memory when a store completes before its write responses
2     an aborted or failed job ends while its units run or its    pipeline 2 and
      memory traffic is in flight                                 6, commit 4
3     a read error on a preempted training burst arrives after    pipeline 3
      the DMA has switched to an inference op
6     the head and the interrupt reach the host before the        commit 3,
      status write has its response                               pipeline 4
====  ==========================================================  ===============

The review of the two-engine DMA found two more, and the pipeline model
shows both:

====  ==========================================================  ===============
row   failing case                                                shown by
====  ==========================================================  ===============
13    a training stop that stays up while a fully issued          pipeline 7
      training op is held reaches the inference op taken
      behind it
14    a reissued op stopped before its first burst answers        pipeline 8
      index 0, so finished bursts are moved again
====  ==========================================================  ===============

Case 2 shows first as the ownership check. In a one-off run of the
single-engine model with that check removed (not part of ``make model``),
variants 2 and 6 go on to the damage
itself: the late read error of an aborted step lands after the next step
has cleared its flags, and that step ends in error for a fault that was not
its own.

Gaps in the interface specification
-----------------------------------

* The sections Job flow and Aborts and errors end a job when its units
  have responded and its writes have drained. It must also wait for the
  class's read bursts, because a stopped DMA answers with reads in flight
  (pipeline 6).
* When a DMA load completes is not stated. It should complete when every
  read burst of its class has landed, including bursts issued before a stop.
* A read error on a burst of a stopped training op is not covered. It should
  set the training read-error flag, end the training job in error without
  resuming it, and report the op that issued the burst in ``ERR_INFO``.
* Whether a write error ends a job at once or only at ``END`` or ``COMMIT``
  is not stated. The models assume the latter, with the outcome error for
  an inference job and discarded for a training step.
* Which cause wins when an abort and an error both end a training job is not
  stated. The models keep the first one seen.
* When a stopped DMA op answers is not stated for the two-engine DMA. The
  model answers at once, with the op's bursts still in flight, and holds a
  load's done answer until its class has no read in flight, as the first
  model did.
* The plan says the training context can hold two stopped ops for one
  engine. The model never needs the second (see the decisions above), so
  either the plan has a case that the model lacks or one record per engine
  is enough. Which one holds should be settled before the record is sized.
