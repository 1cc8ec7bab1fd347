Command processor
=================

The command processor (``snr_cp``) owns the host registers, the two
descriptor rings, one job context per class, op fetch from scratchpad, op
issue to the five execution units, preemption of training by inference,
commit and abort, the interrupt and the statistics. It has one clock, one
reset and no RAM. It follows the interface specification for registers,
rings, descriptors, programs and outcomes. This note records how the block
is built and every point that the specification left to the command
processor, so that a model can follow it.

Structure
---------

.. code-block:: text

   AXI4-Lite --> snr_cp_regs ----------------------------------+
                   |  ring writes        shadow/active config  | irq, ERR_INFO,
                   v                                           | STATE, stats
              snr_cp_ring x2 --> snr_cp_job x2 --> snr_cp_ctl --> DMA control port
                                   |    ^   pin, commit, discard, flag clear
                        run, pops  v    | quiet, errors
              scratchpad <-- snr_cp_fetch <--> snr_cp_ctx x2 --> snr_cp_seq --> 5 unit op ports
                                                    heads, args     stops, responses

===================  ===========================================================
module               contents
===================  ===========================================================
``snr_cp``           wiring, class interlocks, ``STATE``, error and interrupt merge
``snr_cp_regs``      AXI4-Lite subordinate, register file, read mux, statistics
                     HI latches, ``STATS_FREEZE``, shadow and active
                     configuration, table programming
``snr_cp_ring``      base, size, head and tail of one ring, slot address
``snr_cp_job``       job state machine of one class, status word, outcome
``snr_cp_ctl``       DMA control port, one request at a time, inference first
``snr_cp_ctx``       program context of one class: fetch ahead, op FIFO, decode,
                     LOOP, argument registers, op index of ``*_CTX``
``snr_cp_fetch``     the CP scratchpad read port shared by both contexts
``snr_cp_seq``       unit slots, wait masks, per-class scoreboards, stop, resume
``snr_cp_dma_slot``  slot of one DMA engine: two ops in flight, training op
                     buffers and their records, in program order
``snr_cp_stats``     statistics counters, open AXI burst counts, inference
                     latency
``snr_cp_pkg``       internal types and the register map
===================  ===========================================================

Job flow
--------

Each class has its own ``snr_cp_job``. The two run independently except for
the interlocks described under preemption and commit.

===========  ===============================================================
state        action and exit
===========  ===============================================================
IDLE         leaves when the ring is not empty and the fetch is not held
FETCH        descriptor fetch on the control port, waits for the response
START        one cycle in which the job becomes active, pulses below
SETUP        checks a fetch error and the preload window, waits for the
             context to be empty, then PRELOAD or RUN
PRELOAD      program preload on the control port, then back to SETUP
RUN          ops are fetched and issued, and END or COMMIT at the head
             with every op of the class complete leaves for DRAIN or COMMIT
STOP         error or abort: every unit running an op of the class gets
             ``stop``, recorded ops are dropped, waits until all responded
DRAIN        waits for ``dma_cp_wr_pending[cls]`` and ``dma_cp_rd_pending[cls]``
             low
COMMIT       the commit drain, same wait, and holds the inference fetch
FINAL        one cycle: outcome, status word, ``cp_tt_commit`` or
             ``cp_tt_discard`` (training)
STATUS       status write on the control port, whose answer advances the head
             and raises the interrupt causes
===========  ===============================================================

The START cycle copies the shadow configuration to the active set and
pulses ``cp_unit_train_start`` (training) or copies the inference window
and pulses ``cp_tt_pin`` (inference), and pulses ``cp_dma_flag_clear[cls]``.
The step-invalid flag is cleared there too. The argument registers and the
loop counters are loaded when the descriptor arrives, one cycle earlier.
After a failed descriptor fetch none of these start actions happen, so the
class flags keep the read error that the DMA raised for the fetch.

A job is active (``STATE`` bits 0 and 2) from START until its head advance.

Programs
--------

Op fetch
~~~~~~~~

Each context reads op line ``prog_line + pc`` through the CP read port and
keeps up to four lines ahead in its op FIFO (``OP_FIFO_DEPTH``). A line is
requested only while its FIFO slot is free, counting lines in flight, so
responses are never refused. The port register serves the inference context
first. A FIFO of tags (class, index, epoch) follows the read data, which
keeps the design independent of the scratchpad latency.

Decode happens when a line arrives and is stored with it. An op that fails
decode becomes an error entry in program order. Fetch stops after a LOOP,
END, COMMIT or error entry. Lines already requested behind it are dropped
by an epoch bit, and fetch resumes at the loop target or the next op when
the LOOP executes. A line outside the class window is not read. Once every
earlier op has left the FIFO, the head shows an ``ERR_WINDOW`` entry with
that op index.

Checks in the command processor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============================================  ===============
condition                                       code
==============================================  ===============
unknown opcode                                  ``ERR_BAD_OP``
LOOP with count 0                               ``ERR_BAD_OP``
DMA with ``mflags[1]`` and ``arg`` above 7      ``ERR_BAD_OP``
COMMIT, OPT or VEC MSE in an inference program  ``ERR_CLASS``
op line outside the class window                ``ERR_WINDOW``
preload lines outside the class window          ``ERR_PRELOAD``
descriptor fetch answered with an error         ``ERR_DESC``
preload answered with an error                  ``ERR_RD_RESP``
==============================================  ===============

Every other field is checked by the unit that runs the op. An op refused
here fails when it reaches the head, its class may issue and every earlier
op of the class has completed, as if it had a full wait mask. Every earlier
op has then run and no later op has been sent.

Issue
~~~~~

At most one class issues in a cycle: inference while its job runs, training
while its job runs and no inference work is pending or active. The head op
of that class goes to its unit when

* every unit in its wait mask has no op of the same class issued and not
  completed,
* its slot has room: a GEMM, vector or optimizer slot has no op of either
  class presented or running, and a DMA engine slot has no op presented and
  fewer than two taken, and
* (training) no stopped training op waits to be sent again anywhere, and
  the DMA engine slot holds no training op that has seen the training stop.

END and COMMIT need every op of the class complete and none recorded. LOOP
needs nothing and takes one cycle. One op leaves the head per cycle.

A DMA op with ``subop`` 1 goes to the store engine (unit 4), and every
other DMA op to the load engine (unit 0), which refuses a bad subop itself.
The op goes into the unit's slot register, already complete: arguments
applied, class, start 0, context 0 and the class window. For a DMA op with
``mflags[1]`` set, ``mem_offset`` gets the sign-extended ``args[arg]`` added
and ``mflags[1]`` is cleared. A GEMM, vector or optimizer slot holds one op
from its presentation to its response, and presents the next op in the
cycle after the response at the earliest. A DMA engine slot holds up to two
ops of either class, counting the one presented, and presents the next op
two cycles after a handshake at the earliest.

Scoreboards
~~~~~~~~~~~

Each class has an issued and a completed counter per unit. An op counts as
issued when it enters its slot and as completed at its response, whatever
the response is. A stopped op therefore leaves its class's scoreboard and
is counted as issued again when it is sent again. The difference is 0 or 1
for a GEMM, vector or optimizer slot and up to 2 for a DMA engine, so the
counters are two bits wide.

Unit slot
~~~~~~~~~

=========  =====================================================  =========
state      meaning                                                exit
=========  =====================================================  =========
IDLE       no op                                                  issue
PEND       ``op_valid`` high, op held stable                      ready
RUN        taken, waiting for ``rsp_valid``                       response
=========  =====================================================  =========

The GEMM, vector and optimizer slots have one training op register and
one inference op register (the optimizer has only the training one), and
the output is muxed by the slot's class. A stopped training op keeps its
register, with ``start`` and ``ctx`` replaced by the ``next`` and ``ctx`` of
the response, and is marked recorded.

``cp_<unit>_stop`` of these three is raised in the cycle after the op is
taken, or in the cycle after its class must stop, and held until the op's
response. An op already presented when its class must stop is still
presented until taken, then stopped.

DMA engine slot
~~~~~~~~~~~~~~~

``snr_cp_dma_slot`` keeps these registers for each engine:

=====================  ===================================================
register               contents
=====================  ===================================================
two training buffers   a training op, its op index and a state (free,
                       presented or held, recorded)
program order bit      which training buffer holds the earlier op, set when
                       a new training op fills a buffer
inference op register  the inference op being presented
presentation           valid, class, buffer and op index of the op on the
                       port
held queue             class, buffer, op index and an exposed bit of each
                       taken op, oldest first, two entries
=====================  ===================================================

The engine answers in op order, so an answer belongs to the oldest entry
of the held queue, which gives its class for the scoreboard and its op
index for ``ERR_INFO``. A stopped training answer outside a training
teardown turns the op's buffer into a record with ``start`` and ``ctx``
taken from the answer. A stopped inference answer is not recorded. The
exposed bit of an entry is set when the stop of its class is high in any
cycle in which the op is held, from its handshake on. A held training op
that is exposed can still answer stopped, so no new training op and no
record goes to that engine until it has answered. This keeps ops of one
class on one engine in program order.

Both engines get the same class stops, ``cp_ld_stop`` and ``cp_st_stop``.
Bit c is registered from the stop condition of class c: training while
training is held (the inference ring is not empty or an inference job is
busy) or its job is in STOP, inference while its job is in STOP. It is a
level for the class and follows the condition one cycle later, so it drops
one cycle after the hold ends.

Preemption and resume
---------------------

Training is held whenever the inference ring is not empty or an inference
job is busy (fetch through status write). While it is held no training op
issues and every running training op gets ``stop``. The hold begins with the
doorbell, not with the inference start, so the training DMA is usually
stopped before the inference descriptor arrives. A stopped training op is
recorded with its next index and context. Nothing is redone because a unit
only stops at a work-unit boundary.

When the hold ends, the recorded ops are sent again, all units in the same
cycle where possible, and the head of the training FIFO issues only after
all of them. Ops prefetched before the preemption stay in the FIFO.

A DMA engine can hold two training ops when the hold begins, so it can
have two records. The second op may have been presented before the hold
and taken once the first stopped, and it then answers stopped at its own
start. Records of one engine go out again in program order, the earlier op
first, and both may be held by the engine at once. A reissued op that is
stopped again before the other record has gone out is recorded again
ahead of it. A training op that has issued all its bursts is not stopped by
the engine, so a fully issued training store that waits for its write
responses does not block the inference op taken behind it, and it answers
done. When the hold ends while such an op is still held, the training stop
drops and the op finishes. An exposed op that answers stopped after the
hold has ended is still recorded and sent again before anything new goes
to its engine. Records are dropped when the training job enters STOP.

``STATE`` bit 1 is set while a training job and an inference job are both
active. The preemption counter counts an inference job whose START cycle
finds a training job active, unless its descriptor fetch failed.

Commit and abort
----------------

COMMIT enters the COMMIT state only when training may issue, so no
inference job is busy and the inference ring is empty. From then until the
FINAL cycle the inference descriptor fetch is held, so an inference job whose
doorbell arrives meanwhile pins after the flip or discard. The training
status write after the flip is not part of the commit, and inference may start
during it.

``ABORT`` with bit 0 set is taken while the training job is in any state
from START to COMMIT, unless its descriptor fetch failed. It is taken in
the cycle after the register write (``BVALID`` rises in that same cycle), so
a write in the FINAL cycle or later is ignored and ``STATE`` bit 4 stays
clear. An abort in RUN goes to STOP. An abort during PRELOAD waits for the
preload answer. A preempted job is aborted without being resumed.

Outcome
~~~~~~~

A job keeps the first error or abort that it sees, and ignores later ones.
These are the errors that a job sees:

* an error entry at the head of its program (decode, window)
* an error response of one of its ops, also after ``stop``
* a failed descriptor fetch, preload window or preload
* once END or COMMIT has been taken, a class error flag of the DMA, in any
  cycle up to and including FINAL. The code is ``ERR_RD_RESP`` when the read
  flag is set and ``ERR_WR_RESP`` otherwise, and the op index is that of the
  END or COMMIT

An error and an abort that appear in the same cycle count as the error
first. The FINAL cycle then gives ``error`` with the kept code and index,
``aborted`` for a kept abort, ``discarded`` or ``committed`` for COMMIT
depending on the step-invalid flag, and ``done`` for END. A job that ends by
an op error or an abort reports the class flags in the status word bits but
keeps its outcome. Only a ``committed`` training job pulses
``cp_tt_commit``. Every other training job pulses ``cp_tt_discard``,
including one that ends at END.

The step is invalid when the CP flag or ``opt_cp_norm_sat`` is set. The CP
flag is set by a training response with ``sat`` from a GEMM or vector op
with the GRAD flag, or from any optimizer op, whatever the response status.

Status word and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~

The status word follows the specification. For inference jobs the step
invalid and loss bits are 0. The descriptor's interrupt flag is taken from
the fetched descriptor and is 0 after a failed fetch.

A failed descriptor fetch makes the job active without its start actions
and ends it at once with ``ERR_DESC`` and op index 0xFFFF. A failed status
write still advances the head. It raises error cause 3 beside the job's own
cause (0, 1 or 2 when its flag is set) and writes ``ERR_DESC``, class and
index 0xFFFF to ``ERR_INFO``. ``ERR_INFO`` is written when a job records
its first error, at FINAL for a flag error, and at a failed status write.
When both classes report in one cycle the inference error is kept.

Registers
---------

The map is that of the specification. These points are the command
processor's own.

* One write and one read are handled at a time. A write is performed in the
  cycle after its address and data are both held, and ``BVALID`` rises one cycle
  later. Read data is registered. No ready is high in reset or in the first
  cycle after it.
* Offsets are decoded on bits [11:2]. A write to a listed read-only offset,
  or a read of a listed write-only offset, answers OKAY and does nothing or
  returns 0.
* ``CFG_TWIN_*``, ``INF_WIN_*`` and their active copies hold 32 bits. The
  active windows are clamped to the scratchpad line count where they are
  used: in the op fetch and preload checks and in every ``unit_op_t``.
* ``ABORT`` acts only when byte 0 is written with bit 0 set. Any ``TT_CMD``
  write is a command, of kind 0 when byte 0 is not written. ``STATS_CLEAR``
  and ``ERR_INFO`` clear on any write.
* A ring ``SIZE`` write above 12 is ignored. A tail write is masked to
  ``s+1`` bits before the fill check.
* ``TT_CMD`` answers ``busy`` while any job is busy, from its descriptor
  fetch to its head advance. A descriptor fetch in turn waits while a table
  command is pending, so the table never changes under a job. A ``TT_CMD``
  write while one is pending is ignored. ``cp_tt_prog_valid`` is a one-cycle
  pulse and ``cp_tt_prog`` holds until ``tt_cp_prog_done``.
* Each statistics counter has its own HI latch. A LO read returns the low
  word and captures the high word, and every HI read returns the captured
  word (0 after reset or a clear). ``LOSS`` and ``NORM`` read live.
* ``STATS_FREEZE`` is written only when byte 0 is enabled. ``VERSION`` is a
  constant from ``snr_cp_pkg``.
* ``STEP_FLAGS`` bit 0 is the CP step-invalid flag OR ``opt_cp_norm_sat``.

Statistics
~~~~~~~~~~

``snr_cp_stats`` registers every event in the cycle in which it happens and
counts it one cycle later, so each 64-bit counter is an incrementer (by 1,
or by 16 for the byte counters) between two flops. ``STATS_FREEZE`` and a
clear act on that second cycle, which is why an event of the write cycle
is already held by a freeze and kept by a clear, as the specification
states. A clear wins over an increment in the same cycle.

====================  =====================================================
counter               event
====================  =====================================================
``PREEMPTIONS``       inference START while a training job is active, not
                      after a failed descriptor fetch
``COMMITS``           ``cp_tt_commit``
``DISCARDS``          training FINAL with outcome discarded, aborted or
                      error
``JOBS_*``            head advance of the class
``BYTES_*``           ``dma_cp_ld_beat``, ``dma_cp_st_beat``
``AXI_*_WAIT``        open burst count not 0 and ``RVALID`` (``BVALID``) low
``SPAD_WAIT_*``       valid and not ready on a port of the group, at the
                      unit side of its slice (``port_spad_req_valid``,
                      ``spad_port_req_ready``)
``BUSY_c_u``          ``seq_unit_busy[c][u]``, the unit holds a taken op of
                      class c (a DMA engine counts both held ops)
others                one per cycle of their input
====================  =====================================================

The open burst counts are kept here from the AXI4 handshakes at the
block's ports: a read burst counts from its AR handshake to its last R
handshake, a write burst from its last W handshake to its B handshake.
The inference optimizer counter can never move and is a constant. Every
other busy counter is live, those of the two DMA engines for both classes.

The DMA gives ``dma_cp_ld_beat`` for every R handshake of a data burst,
``dma_cp_st_beat`` for every W handshake of a data burst, and
``dma_cp_data_burst[c]`` for the AR or AW handshake of a data burst of class
c. For the last it keeps the kind and class of the burst held in its AR and
AW registers.

Inference latency
~~~~~~~~~~~~~~~~~

A measurement starts when the inference job is IDLE and its ring is not
empty, and the clock then counts every cycle. The registered
``dma_cp_data_burst[CLS_INFER]`` ends it, and the clock at that point is the
latency ``D - E`` of the specification. It is compared with the maximum in
the same cycle, under the same freeze and clear rule as the counters. The
head advance, or an idle class with an empty ring, drops a measurement
that saw no data burst, so a job without one changes nothing. The clock
saturates at 2^32 - 1.

Program position
~~~~~~~~~~~~~~~~

Each ``snr_cp_ctx`` keeps the op index of ``*_CTX``. It is set to 0 when the
descriptor arrives and reads 0xFFFF until the job first enters RUN. It
moves only when an op leaves the head of the op FIFO: to the op after it
for a unit op or a LOOP that falls through, to the target for a LOOP that
jumps, and to the op itself for END, COMMIT and an error entry. The first
error that the job records (``job_err_valid``, not a failed status write)
sets it to the op index of the error. Prefetched lines never move it. The
loop counters and busy bits are the LOOP registers of the context.

Interfaces to other units
-------------------------

* Unit op ports as in ``snr_pkg``. The command processor relies on units
  answering once per taken op, in order, answering ``stopped`` only while
  ``stop`` is high (a DMA engine: only for an op that was held while the
  stop of its class was high, or held behind a failed op of its class), and
  never answering ``stopped`` with ``next`` equal to the op's work unit
  count.
* The DMA control port carries one request at a time. The request register
  takes the inference request first. The status write is answered only after
  its write response.
* ``dma_cp_wr_pending[cls]`` and ``dma_cp_rd_pending[cls]`` must be high in
  the cycle of the response of any op whose bursts are still outstanding.
  DRAIN samples them one cycle after the last response of the class at the
  earliest. A class error flag must rise no later than the pending bit of
  its burst falls.
* Version table: ``cp_tt_pin`` at inference START, ``cp_tt_commit`` or
  ``cp_tt_discard`` at training FINAL, never together, never during a
  commit drain.

Latency of the first inference DMA
----------------------------------

Counted from the cycle in which the tail register is written:

==========================================  =====================
step                                        cycles
==========================================  =====================
tail register to FETCH, training stop       1
request register to ``cp_dma_ctl_valid``    1 to 2
descriptor fetch in the DMA                 memory latency
START, SETUP, RUN                           3
first op line read                          2 + ``SPAD_RD_LAT`` or more
FIFO to slot to ``cp_ld_op_valid``          2
DMA taking the op                           until its training op
                                            stops at a burst end or
                                            has issued its last burst
==========================================  =====================

Command processor cycles add up to about 13. The stop reaches the DMA in
the cycle after the doorbell, so the training burst ends while the
descriptor is fetched. A training preload or status write already on the
control port delays the fetch until it is answered, and a commit drain
delays it until the flip. In the unit testbench, with control latencies of
100 to 200 cycles, the first inference DMA was taken about 180 to 200
cycles after the doorbell with a 4,096-cycle GEMM tile in flight or during a
shadow write-back, and about 2,780 cycles after it during a commit drain
held open by a write response latency of 2,500 cycles. An inference store
or load taken behind a fully issued training op of the same engine, which
waits 2,500 cycles for its responses, was taken about 50 cycles after the
doorbell.

Verification
------------

Checker
~~~~~~~

``rtl/check/snr_cp_chk.sv`` is bound to ``snr_cp`` and holds:

* AXI4-Lite response hold, SLVERR data 0, and no ready or valid in reset
* per unit: op held stable until taken, class matches the slot, a training
  op presented only in the cycle after training could issue, the optimizer
  never given an inference op
* GEMM, vector and optimizer: ``stop`` only while an op runs and held until
  its response, responses only while an op runs, ``stopped`` only after
  ``stop``, a training op under hold stopped in the next cycle
* DMA engines, against a shadow of the held ops and of the live training
  ops in program order: at most two ops counting the presented one,
  answers only while an op is held, ``stopped`` only for an op held while
  its class stop was high or behind a failed op of its class, records
  matching the shadow (at most two), a new training op only into a free
  buffer, each record sent again in program order with the ``start`` and
  ``ctx`` of its answer, and the class stops following the hold and STOP
  one cycle later
* scoreboards: completed never passes issued, at most one op per GEMM,
  vector or optimizer slot and two per DMA engine, and the counts match the
  slots
* training ops popped only with no record left and one class popping at a
  time
* DMA control and scratchpad ports: request held stable, one control request
  open, responses only when expected, read-only scratchpad access, room in
  the tag FIFO
* op FIFOs: no push when full, FIFO plus lines in flight within the depth,
  empty when a job starts running
* invariants: one class issues at a time, no training issue under hold,
  ``cp_tt_commit`` and ``cp_tt_discard`` never together and only at FINAL with
  the training writes drained, no inference job busy during a commit, pin only
  at inference START, table command only with no job busy, head advance only
  after the status write
* statistics: a GEMM, vector or optimizer slot busy for one class at a time
  and exactly while it runs, a DMA engine busy for class c exactly while it
  holds a taken op of class c, an idle loop counter at 0, at most 16 open bursts a direction, every
  last R beat and B response closing an open burst, and a latency
  measurement never both running and done

Proofs
~~~~~~

``dv/formal/cp_seq.sby`` proves ``snr_cp_seq`` alone with ``abc pdr``,
unbounded. Its environment lets each unit answer only an op that it holds,
in order, and lets a DMA engine answer ``stopped`` only for an op that was
held while its class stop was high or behind a failed op of its class, and
it stops a class in the cycle after one of its ops fails, as the job does.
Against a reference built from the op ports it proves that the scoreboard
difference equals the open ops of each class and unit (so it never goes
negative), at most one op per GEMM, vector or optimizer slot and two per
DMA engine, no training op presented or popped without training issue and
never under hold, every waited unit clear at a pop, no training pop with a
record left, the class stops following hold and STOP, and every record
sent again in program order with the ``start`` and ``ctx`` of its stopped
answer. The proof took about 9 minutes on the shared machine. It found two
faults of the first engine slot, both fixed: a stopped op recorded in the
cycle in which the older record was sent again made the order wrong, and a
younger record could be sent again while an older op that had seen its stop
was still held and was later recorded behind it. ``dv/formal/cp.sby`` proves
the commit, discard and pin rules on the whole command processor by
k-induction and checks that both engines see the same class stops.

Unit testbench
~~~~~~~~~~~~~~

``dv/unit/cp`` instantiates ``snr_cp`` with behavioural units, a version
table, a DMA control port with memory, and a scratchpad read port, all with
random backpressure from a fixed seed. Units run work units of a length
given in the op, stop only at their boundaries, log every work unit, and
fail the run if one is done twice or a resumed op starts anywhere but its
recorded index. A reference walk of each program, written from the
specification, gives the ops and DMA offsets in program order, and every op
presentation is checked against the wait-mask rule. ``make run
BUILD_DIR=<dir>`` builds it with Verilator and runs every test.

The behavioural DMA engines have no bus. Each holds two ops, answers them
in order and applies the stop of an op's class at its work-unit
boundaries, also at the end of a resolution time (``resolve_cycles``, one
cycle unless a test sets it) before the first work unit, where a stopped
op answers at its own start. A load answers once its reads have landed and
a store once its write responses are back, and an op of the same class
held behind a failed one is stopped. Each work unit counts as one load or
store beat, and an op handshake stands for the first data burst of the
op, so
``INFER_LATENCY_MAX`` can be checked against the cycles the testbench
measures. The AXI4 wait counters and the scratchpad waits of every port but
the command processor's read the constant 0 there.

===================  ========================================================
test                 covers
===================  ========================================================
registers            map, SLVERR, partial strobes, widths, ring and table
                     programming, statistics latch, clear and freeze,
                     reset values of ``VERSION`` and ``*_CTX``
train_commit         commit, GRAD saturation discard, OPT and norm
                     saturation, loss flag, END discard, interrupts, counters
infer_loop           nested LOOPs, argument steps and DMA offsets, pin
preempt              three preemptions of a running step, resume from the
                     recorded index
scoreboard           inference GEMM waiting on DMA while a training DMA is
                     stopped
latency              first inference DMA with a 4,096-cycle tile in flight,
                     during a shadow write-back and during a commit drain,
                     and ``INFER_LATENCY_MAX`` against the measured cycles
abort_flip           abort written from 14 cycles before to 3 after the flip,
                     during a long drain, against a write error in the drain,
                     and before and after an op error
abort_preempted      abort while preempted and just after the resume
errors               unit errors of each class, every decode error, window,
                     window clamp, late write errors of each class, read
                     error, failed descriptor and status write
preload              preload, preload past the window, preload read error
busy_rules           table command and ring base refused while busy
ring_wrap            both rings wrap while training is preempted, full ring
reset                reset in mid-job, read and doorbell in the first cycle
                     after it
random               200 rounds of random programs with loops and bad ops,
                     inference arrivals, aborts while preempted, committed
                     bits checked after every step
two_records          two training loads stopped on the load engine, the
                     second before its first work unit, both recorded and
                     sent again in order from their own indices
held_train           an inference store (then load) taken behind a fully
                     issued training op that waits 2,500 cycles for its
                     responses, and no op stopped
resume_held          the hold ends while two training stores are held, the
                     stopped one is recorded after the first answers and
                     sent again before the next store
bell_window          a second doorbell at each cycle from 3 before to 3 past
                     a 12-cycle resolution window of a reissued load, the
                     resume index checked every time
abort_held           abort of the training job during an inference job with
                     a training load recorded and a training store held
===================  ========================================================

Existing tests that meant the DMA wait on both engines (wait mask bits 0
and 4). With seed 1 and 200 random rounds all nineteen tests pass in about
a million cycles, with the checker bound and every assertion on. The
testbench does not cover integration with the real units, version table and
DMA, which the top-level tests do, nor a shadow register write in the cycle
in which a training job starts, which the design forwards but no test
provokes.
