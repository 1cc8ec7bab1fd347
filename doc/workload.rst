Training workload
=================

The reference workload is one training step of a pre-LN decoder layer,
written as a program in the op format of the interface specification and
run as one training job. The same builder produces the program for both
builds. Only the chunk sizes and what stays resident in the scratchpad
differ, so the small build runs the same layer with more DMA traffic.

The builder is a small C++ library in ``dv/step`` (``step_case``,
``step_builder``, ``step_program``) that the top-level testbench can link.
``step_main`` runs the program on the reference model through the model's
register interface, as a host driver would.

The layer
---------

========================  =====================================================
item                      value
========================  =====================================================
tokens T, width D         128, 256 (reference case), 32, 64 (mini case)
heads                     4 of 64 (mini: 2 of 32)
feed-forward              1,024 wide (mini: 256), GELU, no biases
frozen weights            Wq, Wk, Wv, Wo, W1, W2, INT8 with a per-tensor scale
adapters                  rank 16 on all six, ``W + a b^T``
trainable tensors         12 adapter factors, gamma and beta of both norms
loss                      ``(k / 2) * sum (y - t)^2`` per micro-batch, ``k = 1``
target                    the input shifted by one position
micro-batches per step    2
========================  =====================================================

The forward pass is ``n1 = LN1(x)``, ``q, k, v = n1 W + (n1 a) b^T``, causal
attention with scores scaled by ``1/sqrt(64)``, ``h1 = x + ctx Wo + ...``,
``n2 = LN2(h1)``, ``z = n2 W1 + ...``, ``y = h1 + GELU(z) W2 + ...``. The
factor ``a`` is stored as (in x 16) and ``b`` as (out x 16), the transpose
of the usual up-projection. With both factors 16 columns wide, every
weight gradient is (rows x 16) INT32, one 64-byte line per row, so any run
of gradient rows is a contiguous run of the flat accumulator that the
optimizer works on.

A case (``dv/tests/cases/step``) holds the INT8 weights and their scales
as ``m * 2^-k``, the initial INT16 working copies of the trainable tensors,
and four sequences of ``T + 1`` vectors from a first-order autoregressive
process with correlation 0.9, so the next vector is mostly a copy of the
current one. Step ``s`` uses sequences ``2s`` and ``2s + 1`` modulo four.
The generator is committed beside the files and reproduces them bit for
bit.

Program
-------

One step is one descriptor. The program is preloaded from memory to the
first lines of the training window and ends in ``COMMIT``.

1. Load the four function tables and, in the large build, every working
   copy and the frozen Wq, Wk, Wv and Wo.
2. For each micro-batch, copy its sequence into the spill rows, then run
   the passes below. Micro-batch 0 is written out with ``FIRST`` on its
   accumulate ops, and the remaining micro-batches reuse a second copy
   without it.
3. For each trainable tensor, stream master, momentum and accumulated
   gradient through the optimizer update in chunks, and store the new
   master, momentum and working copy through their versioned entries.
4. ``COMMIT``.

The passes of one micro-batch:

==================  ==========================================================
pass                work
==================  ==========================================================
LN1 and Q, K, V     by row chunk: LayerNorm, ``u = n1 a``, ``n1 W + u b^T``
attention           by head: scores (A x B^T), causal softmax, ``P V``
output and FFN      by row chunk: output projection, residual, LN2, FFN in
                    column chunks with INT32 running sums, residual, MSE
FFN backward        by row chunk: ``dg`` (A x B^T), ``dz = dg * GELU'``,
                    ``dn2`` (A x B^T), LN2 backward, residual, ``dc``
attention backward  by head: scores and softmax again, ``dP``, softmax
                    backward, ``dQ``, then ``dV = P^T dC`` and ``dK = dS^T Q``
                    (A^T x B) by key chunk
Q, K, V backward    by row chunk: ``dn1`` as the sum of six A x B^T products
weight gradients    A^T x B over all T rows with INT32 output and ``GRAD``,
                    then optimizer accumulate; gamma and beta as
                    ``ones^T (dn * xhat)`` and ``ones^T dn``
==================  ==========================================================

Activations that a later pass needs go to one spill entry, one row per
token with a slot per tensor, so every pass addresses the rows of any
tensor with one loop index. LayerNorm outputs are not kept. The weight
gradients of the adapters on Q, K, V and W1 rebuild ``gamma * xhat + beta``
from the saved ``xhat``. ``P`` is computed again in the backward pass, so
no T x T matrix survives a head. The ones operand of the column sums is a
single line read with a pitch of 0.

In the large build every loop is written out and the op order is then
chosen by a list scheduler (see Op order below). The small build keeps its
loops, because the written-out program would not fit its window.

Loops step argument registers, which only offset memory addresses, so
every view that changes inside a loop must live in memory. A register is
stepped by each loop that indexes it and wound back after that loop by a
one-pass ``LOOP`` on the idle counter, which returns it to 0. Micro-batch 0
is written out on its own because ``FIRST`` is a field of the op line. With
two micro-batches the second copy runs once, so the row and head loops and
the chunk loops inside them get both counters. With more, the micro-batch
loop takes one counter and the chunk loops are unrolled.

Wait masks
~~~~~~~~~~

The builder walks the program as the sequencer runs it, loops and argument
registers included, and takes from each op line the scratchpad lines and
the memory bytes (per tensor entry) that it reads and writes. An op gets
the bit of every unit that ran an earlier op touching the same lines or
bytes (read after write, write after read, write after write), unless that
op is already known to be complete because a later op waited on its unit.
The DMA is two units, the load engine (bit 0) and the store engine (bit 4),
so the usual cases come out as follows:

=============================================  ==============================
op                                             waits on
=============================================  ==============================
GEMM, vector or optimizer op reading lines     load engine
that a load wrote
load into lines that a store still reads       store engine
load of memory that a store wrote (a spill     store engine
read back)
store of lines that a GEMM, vector or          that unit
optimizer op wrote
store into memory that a load still reads      load engine
load after a load, store after a store         no bit
=============================================  ==============================

A DMA engine applies its own ops in op order, so a DMA op never takes the
bit of its own engine. That bit would keep the engine from taking its
second op, and the next transfer would wait for the last response of the
one before. GEMM, vector and optimizer ops keep the bit of their own unit,
which costs nothing because each of those units holds one op at a time.

Memory conflicts are found by entry and offset, so the load of a master and
the store of its new value to the shadow count as a conflict although the
version table sends them to different regions. The extra bit does not show
in the program, because the optimizer op between them already waited on
the load.

Op order
~~~~~~~~

The sequencer issues in program order, and a wait bit waits for every op
already sent to that unit. GEMM, vector and optimizer take one op at a
time. Each DMA engine holds two and starts the bursts of the second as soon
as the first has issued its last burst. A load placed ahead of a GEMM
therefore makes that GEMM wait for it, and a store that waits for a vector
op holds back every later op. The builder orders the ops of a written-out
program so the units overlap:

* Each op has as predecessors every earlier op that touches the same
  scratchpad lines or memory bytes, and on the vector unit and the
  optimizer the previous op of that unit. Table loads, the loss register
  and the norm register are state that footprints do not show, so those
  two units keep their order. DMA and GEMM ops may pass each other.
* The next op is the one that could start first on a model of the
  sequencer, among the ops whose predecessors are placed and that lie
  within 48 ops of the oldest unplaced one. Ties keep program order.
* A DMA op starts at its first beat on its engine's channel, not when it
  enters the engine. An engine with a free place would otherwise pull every
  load forward, and each GEMM that waits on the load engine would then wait
  for all of them.
* When the pick is a DMA op and another op in the window waits on that
  engine, the two orders are compared. The DMA op first delays the other
  op until the DMA op answers, and the other op first delays the DMA op
  until after that op issues. The smaller delay wins.

The cost model gives each engine its own channel of one 16-byte beat a
cycle, so loads and stores run full duplex:

==========================  ===================================================
unit                        cycles
==========================  ===================================================
load engine                 16 for the check and the version table, 64 to the
                            first R beat, then one beat a cycle
store engine                16 for the check and the version table, 8 for the
                            scratchpad read, one beat a cycle, then 96 to the
                            last B response
GEMM                        ``ARRAY`` per K-step and output tile, plus
                            ``3 * ARRAY + 40`` of fill
vector unit                 one pass over the row per read, ``VECTOR_LANES``
                            elements a cycle, plus 8 a row
optimizer                   a line group a cycle for each tensor it reads
==========================  ===================================================

An op alone on its engine therefore pays 80 cycles (120 for a store) on top
of its beats, as the single DMA did in the model before. The engine takes
its next op when the one ahead has issued its last burst, which is 16
bursts (256 beats) before that op's last beat, so back-to-back ops on one
engine leave no gap.

Every conflicting pair keeps its order, so the reordered program computes
exactly what the written one does, and the wait masks are then set from
the new order as above. The buffers are handed out before the reordering,
so how far a load can move ahead is set by when its lines were last read,
which is why the next-fit allocation matters.

``step_main plan`` prints the cost-model figures of a build's program, the
DMA bytes of each op note, and the critical path of the model split by the
unit that was working, found by walking back from the last answer along
whatever set each op's issue and first beat.

Schedule on two engines
~~~~~~~~~~~~~~~~~~~~~~~

With the two engines the transfers of a step overlap as follows:

* In the forward and backward passes, the spills of a row chunk (``q``,
  ``k``, ``v``, ``ctx``, ``xhat``, ``g``, ``gd``, ``dz``) leave on the store
  engine while the load engine brings the next W1 or W2 chunk or the next
  spilled operand, and both run under the GEMMs and vector ops of the chunk.
* In the weight-gradient passes the load engine reads the saved activations
  back and the store engine is idle.
* In the optimizer pass the new master, momentum and working copy of one
  chunk are stored while the master and momentum of the next chunk load.

On the cost model of the large build, 56% of the store beats fall
alongside load beats, and about three quarters of the beats of either
engine fall beside GEMM, vector or optimizer work.

===================================  ===========  ===========  ===========
cost model, large build              one DMA      two engines  two engines
                                                  same order   reordered
===================================  ===========  ===========  ===========
cycles per step                      1,298,947    1,296,568    1,187,511
DMA busy (one DMA)                   76.4%
load engine busy                                  52.3%        57.6%
store engine busy                                 22.7%        24.7%
GEMM busy                            50.1%        50.2%        54.8%
vector busy                          36.0%        36.0%        39.4%
MAC active                           43.8%        43.9%        47.9%
===================================  ===========  ===========  ===========

The first column is the previous model and program, the second the same op
order on the two-engine model, and the third the program reordered on the
two-engine model by the rules above. The step moves 10.68 MB in 283 loads
and 4.39 MB in 226 stores. The mini case on the small build, which keeps
its loops, goes from 431,814 to 376,858 cycles, with the load engine busy
for 31.1% of the step, the store engine for 16.3% and the MAC active for
45.1%.

These are estimates of the cost model. In it no engine sets the step any
more: the load engine is busy for 0.68 M of the 1.19 M cycles and the store
engine for 0.29 M. The critical path is 44% GEMM, 28% vector, 23% load, 5%
store and 1% optimizer. It runs through the FFN GEMMs of each row chunk and
the softmax, LayerNorm and GELU passes between them, which wait on one
another through the GEMM and vector bits, and through the two
weight-gradient passes. There the load engine reads the saved activations
back and is busy for more than 90% of the time, and most of the load share
of the critical path lies there.

Memory and tensor table
-----------------------

=======  =========  ===========  ===============================================
entry    kind       address      holds
=======  =========  ===========  ===============================================
0        scratch    0x0020_0000  function table images and the ones line
1        scratch    0x0030_0000  sequences of the step, one per micro-batch
2        scratch    0x0040_0000  frozen weights, row-major, 4 KiB aligned
3        scratch    0x0100_0000  spill rows, ``T + 1`` rows
4        scratch    0x0080_0000  gradient accumulators, when not resident
8-55     versioned  0x0400_0000  per trainable tensor: master, momentum and
                                 working copy, in that order
=======  =========  ===========  ===============================================

The training ring is at 0x0001_0000 with four slots, and the program image
at 0x0010_0000. Masters start as the working copies shifted to 16 fraction
bits, momenta at 0, and version 0 is committed.

Scratchpad plan
---------------

====================  =======================  ======================
item                  large build              small build
====================  =======================  ======================
training window       lines 0-24,575, 1.5 MiB  lines 0-3,583, 224 KiB
inference window      the remaining 512 KiB    the remaining 32 KiB
row chunk             64                       16
FFN column chunk      256                      64
query, key chunk      128                      32
projection columns    256                      128
weight-gradient rows  all                      64
optimizer chunk       16,384 elements          1,024 elements
working copies        resident (288 KiB)       loaded per use
accumulators          resident (292 KiB)       in memory, entry 4
frozen weights        Wq to Wo resident        loaded per use
                      (256 KiB), W1 and W2
                      loaded per use
loops                 written out, reordered   kept
program               1,158 op lines           978 op lines
ops per step          1,158                    12,616
peak live data        19,275 lines (1.2 MiB)   1,595 lines (100 KiB)
====================  =======================  ======================

Buffers are handed out next-fit, so a released buffer is not reused at once
and the load that refills it does not wait for its last reader. Running sums
alternate between two buffers, because the specification does not say
whether a vector op may write the lines it reads.

Binary points
-------------

A GEMM takes INT16 operands with a binary point of 0, so the program
tracks each tensor's binary point and folds it, the INT8 scale and
``1/sqrt(64)`` into ``m0`` and ``out_shift``. ``step_main grad --headroom``
prints the peak of every op result against its format range. Each INT16
binary point leaves 1.4 to 2.7 bits above the largest value measured on the
reference case, for growth over the twenty steps. ``P`` and the GELU derivative are bounded by
the functions themselves and get the most fraction bits that hold their
maximum. Any saturation in a backward op sets the step-invalid flag and the
step is discarded, so an overflow there cannot pass unnoticed.

==========================  ======  ========  ================================
tensor                      format  fraction  reason
==========================  ======  ========  ================================
input x                     INT16   12        ``|x| < 8`` by construction
LN outputs and ``xhat``     INT16   11        peak 4.5
``rstd``                    INT32   16        Q16.16, as the unit makes it
adapter products ``x a``    INT16   11        peak 3.9
q, k, v                     INT16   11        peak 4.8
scores                      INT16   11        peak 4.5
P                           INT16   14        ``P = 1`` on the first row
context                     INT16   11        peak 4.1
attention output            INT16   12        peak 1.7
h1, z, GELU                 INT16   11        peak 4.5
GELU derivative             INT16   14        at most 1.13
INT32 partial sums, y       INT32   16        loaded exactly as Q16.16
dy                          INT16   12        peak 3.0
dg, dz, dn2                 INT16   13        peak 1.1 to 1.4
dh1, dc, dS                 INT16   12        peak 2.0 to 3.1
``d b`` for W2, W1, o, k    INT16   12        peak 0.9 to 2.8
``d b`` for v               INT16   11        peak 3.2
``d b`` for q               INT16   14        peak 0.6
dP                          INT16   8         peak 37
dQ                          INT16   13        peak 1.2
dK                          INT16   11        peak 5.3
dV                          INT16   10        peak 8.5
dn1                         INT16   10        peak 7.8
``dn1 * xhat1``             INT16   9         peak 17
``dn2 * xhat2``             INT16   10        peak 5.3
gradients                   INT32   20 to 24  2.9 to 3.9 bits spare after one
                                              micro-batch
==========================  ======  ========  ================================

The vector unit loads every operand into Q16.16. For linear functions
(add, multiply by a fixed operand, convert, LayerNorm and softmax
backward), an operand whose binary point is past 16 is declared with a
smaller one, and the result with the same offset, so no bits are dropped.

The accumulated gradient binary points are 21 and 21 (LN1 gamma, beta), 24
and 23 (q), 23 and 23 (k), 21 and 21 (v), 20 and 20 (o), 21 and 22 (LN2
gamma, beta), 22 and 22 (W1 adapters) and 20 and 20 (W2 adapters), for
factors a and b in that order.

Function tables
---------------

Each segment holds the chord moved down by half its largest error, so the
error of a segment is spread evenly on both sides of the function.

==========  ==============  ========  =======  ========
table       range           segment   below    above
==========  ==============  ========  =======  ========
exp         [-8, 0)         1/8       zero     clamp
reciprocal  [1, 2)          1/64      clamp    clamp
rsqrt       [1, 4)          1/16      clamp    clamp
GELU        [-4, 4)         1/8       zero     identity
==========  ==============  ========  =======  ========

GELU is the erf form. LayerNorm uses ``eps = 2^-16``, one Q16.16 step.

Optimizer settings
------------------

Learning rate ``2^-7``, momentum 0.9 (58,982 in Q16.16) and gradient scale
``2^-8``. The rate was picked from ``2^-5``, ``2^-7``, ``2^-9`` and
``2^-11``: ``2^-5`` diverged and saturated from step 4 on, and the two
smallest rates lowered the loss by only 27% and 13% in twenty steps.

Checks
------

========  ====================================================================
target    what it runs
========  ====================================================================
run       One step of the mini and the reference case on the small build,
          and of the reference case on the large build. The step must
          commit with no step flag, a nonzero loss that did not saturate,
          and a changed master for every trainable tensor. The model's
          program hazard check runs on every step and stops it at the first
          pair of ops that touch a common line or byte with no unit or wait
          bit ordering them. The same step then runs on a second model with
          the five units working side by side, each advancing its op by
          random numbers of work units under the wait masks, and the
          scratchpad, every tensor region and the loss, norm and flags must
          match the first run bit for bit. The run with every wait mask
          cleared must not match, which shows that the interleaving can
          catch a missing bit. Finally the hazard check must report no
          hazard for the program and at least one once bit 0, or bit 4, is
          cleared from every op line.
grad      One step of the reference case on each build. The accumulators
          are read after the step and converted with their binary points,
          and ``dv/step/grad_check.py`` compares them with the NumPy float64
          layer on the dequantized weights and inputs, summed over the same
          micro-batches. A tensor fails above a normalized error of 2^-7,
          and so does the loss.
train20   Twenty steps of the reference case on the large build. Every step
          must commit, and the loss of the last two steps must be below
          that of the first two, which see the same sequences.
========  ====================================================================

``train20`` writes ``train.log``, one line per step: the step, the outcome,
the loss and norm registers, then for every trainable tensor its name and
the FNV-1a checksums of its committed master, momentum and working copy.
The testbench can compare the same lines from the RTL bit for bit.

Results
-------

Measured on the model alone with the targets above, with the program for
the two DMA engines. The results on the RTL follow in the next section.
``step_main train`` (the model half of ``train20``) gives the same
``train.log``, line for line over all twenty steps, for this program as for
the program written for the single DMA.

==========  ===============================  =================================
target      figure                           result
==========  ===============================  =================================
grad        worst normalized error, large    2^-8.97 (``q_b``), target 2^-7
grad        worst normalized error, small    2^-8.97 (``q_b``), target 2^-7
grad        best normalized error            2^-11.5 (LN2 gamma)
grad        loss against NumPy               2.3e-4 relative
run         interleaved runs, three steps    bit-identical, 2 seeds each
run         program hazards                  none in the three steps, 821 to
                                             9,328 with bit 0 or bit 4 cleared
train20     loss, steps 0-1 to 18-19         58,493 to 34,186 (-41.6%)
train20     steps committed                  20 of 20
==========  ===============================  =================================

The per-tensor figures of ``grad`` lie between 2^-11.5 and 2^-8.97 on both
builds. The attention factors (q, k) are worst, because their gradients
pass through softmax backward, where ``dS`` is small next to the INT16 range
of ``P`` and ``dP``.

Running the program elsewhere
-----------------------------

``build_step`` returns a ``StepImage`` with everything a host writes before
the first step: memory segments, tensor-table entries, ring, windows,
configuration and the descriptor. ``step_inputs`` gives the input entry of
each step. The testbench applies these through its own register and memory
calls, rings the doorbell once per step and reads the same registers and
committed regions as ``step_main``.

Running on the RTL
------------------

The top-level testbench links the builder and runs the step image on the
block as a host would. It writes the memory segments, programs the tensor
table, the rings, the windows and the configuration through the registers,
then writes each step's inputs and descriptor and rings the training
doorbell. Every host access also goes to the reference model. Memory answers
with random latency and backpressure, the block starts from random state
with its assertions on, and every shadow region starts with random bytes, so
a read of the wrong version shows in the results.

Inference jobs run inside the step. Each job loads both working copies of
one adapter through their versioned entries, computes ``a b^T`` with one
GEMM and stores it to a scratch entry (entry 60, placed above the step's
regions). Its doorbell rings while the step runs, and the test requires the
job to end before the step commits. The model therefore starts the training
job, starts and runs the inference job on the versions pinned before the
step, and then finishes the training job.

==================  =====  =====================================================
test                build  steps and inference jobs
==================  =====  =====================================================
``step_mini``       small  One step of the mini case, part of ``make test``. One
                           job is rung at the first training GEMM and one at
                           the first write-back of a shadow master. The test is
                           also listed for the large build.
``step_train20``    large  Twenty steps of the reference case, run by
                           ``make train20``. One job per step, rung at the
                           first GEMM of step 0 and later at a random point
                           between 5% and 90% of the first step's length.
==================  =====  =====================================================

After every step both tests compare the following with the model bit for
bit:

* the status words of the step and of its inference jobs
* ``LOSS``, ``NORM``, ``STEP_FLAGS`` and the committed and dirty bits
* both regions of the master, momentum and working copy of every trainable
  tensor
* the result of every inference job
* every memory page that either side has written

``make train20`` also writes the block's step log in the format of
``train.log`` and compares it line for line with the log of the model's own
twenty steps. ``TRAIN_STEPS`` sets a shorter run.

Step profile
~~~~~~~~~~~~

While a step runs, both tests read the cycle, busy and MAC-active
statistics counters every 32 cycles plus the time of the reads (about 60
cycles a sample) and print for each step:

* cycles, the busy share of each unit and the MAC-active share
* the bytes loaded and stored against the busy cycles of the load and the
  store engine, where 16 bytes a cycle is the rate of each direction
* how much of each unit's busy time overlaps another unit, and how much of
  the step no unit is busy

A sample gives only the busy cycles of each unit within its interval, so
the overlaps are ranges. The lower end is what the busiest other unit
cannot fit beside the unit within the interval, the upper end what all the
other units together could cover. The inference job's own run is one long
interval, so it widens the ranges a little.

==============  ========================================  ==========================================
test            figure                                    result
==============  ========================================  ==========================================
step_mini       comparison with the model                 bit-identical, seeds 1 to 4 (small build),
                                                          seed 1 (large build)
step_mini       ops and cycles, small build               1,524 ops, 452,000 cycles
step_mini       unit busy, small build                    DMA 44%, GEMM 45%, vector 22%,
                                                          optimizer 4%
step_mini       MAC-active cycles, small build            38% of the step
step_mini       run time, small build                     9 s to 2 minutes, by machine load
step_mini       large build                               610 ops, 142,000 cycles, bit-identical
step_train20    steps bit-identical to the model          see Twenty steps below
step_train20    cycles per step                           1.63 M
step_train20    unit busy, large build                    DMA 76%, GEMM 43%, vector 35%,
                                                          optimizer 4%
step_train20    MAC-active cycles, large build            35% of the step
step_train20    DMA bytes per step                        15.2 MB, 12.3 bytes per DMA busy cycle
both            first load of an inference job            81 to 412 cycles after its doorbell
==============  ========================================  ==========================================

The step figures are those of step 0 of ``make train20``. The mini step on
the large build took 195,509 cycles before the reordering. Every figure in
this table and in the two sections after it was measured with the single
DMA, before the load and store engines were split. The figures for the two
engines are in Two DMA engines on the RTL below.

Two DMA engines on the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``step_mini`` on the small build with the load and store engines and
the program above, seeds 1 to 4. Every run matched the model bit for bit,
inference jobs included, and the model found no program hazard. The table
compares seed 1 with the figures of the single DMA above.

=====================================  ================  ==========================
figure, ``step_mini``, small build     one DMA           two engines
=====================================  ================  ==========================
cycles, step and two inference jobs    452,000           383,006
load busy                              DMA 44%           33.1%
store busy                                               16.5%
GEMM busy                              45%               53.0%
vector busy                            22%               20.9%
MAC active                             38%               44.5%
bytes per busy cycle                   10.7              10.9 loaded, 9.5 stored
first load of an inference job         81 to 412 cycles  98 to 183 cycles (seeds 1
                                                         to 4)
=====================================  ================  ==========================

The step and its two jobs took 382,742 to 383,006 cycles over the four
seeds. The cost model gives 376,858 cycles for the step, 1.6% below the
block. The load engine's busy time overlaps another unit for 68-73% of it
and the store engine's for 69-79%.

``make train20`` ran on the large build with the two engines, and the
first 7 steps matched the model bit for bit in loss and every parameter
before the run was stopped. The simulation ran at about 2,000 to 2,300
cycles a second on the shared machine, so the twenty steps would take
about three hours, and the run was not completed. The table compares step 0
with the single DMA.

=====================================  ================  ==========================
figure, step 0 of ``make train20``     one DMA           two engines
=====================================  ================  ==========================
cycles per step                        1,546,000         1,341,011
load busy                              DMA 79.8%         62.8%
store busy                                               28.6%
GEMM busy                                                51.8%
vector busy                                              32.8%
optimizer busy                                           4.2%
MAC active                             36.4%             42.0%
bytes per busy cycle                   12.3              12.71 loaded, 11.80 stored
first load of an inference job         101 to 400 cycles 90 to 413 cycles (steps
                                                         0 to 6)
=====================================  ================  ==========================

The cost model gives 1.19 M cycles for the step, 11% below the block.
Every unit's busy time overlaps another unit for 74% to 88% of it, and no
unit is busy in 0.8% to 1.4% of the step. We have not run ``step_mini`` on
the large build with the two engines, and the large-build figures in the two
sections below are those of the single DMA.

Step time on the large build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table compares step 0 of ``make train20`` with the program as it was
before the reordering (all loops kept, only the working copies and
accumulators resident) and with the program above. Both ran on the same
RTL, with the step profile of the test.

=====================================  ====================  ====================
figure                                 loops, no reordering  written out, reordered
=====================================  ====================  ====================
cycles per step                        2,464,885             1,629,727
DMA busy                               55.9%                 75.8%
GEMM busy                              28.3%                 43.1%
vector busy                            22.6%                 34.7%
optimizer busy                         2.9%                  4.4%
MAC active                             22.9%                 34.6%
DMA bytes                              17.06 MB              15.23 MB
bytes per DMA busy cycle               12.38                 12.33
DMA busy time beside another unit      16-17%                63-64%
GEMM busy time beside another unit     15-16%                79-80%
no unit busy                           1.1-1.5%              0.8-1.4%
cost model (``step_main plan``)        2.03 M cycles         1.30 M cycles
=====================================  ====================  ====================

Before the reordering the DMA was busy for 1.38 M cycles and overlapped
other units for only a sixth of them. The step was therefore set by the
schedule as much as by the DMA: the four busy shares add up to 110% of the
step. After it, the DMA overlaps the other units for most of its busy time,
and the step is set by the DMA alone. Its 15.2 MB at 12.3 bytes per busy
cycle take 1.24 M cycles, against the 0.70 M cycles in which the GEMM unit
is busy (0.56 M of them MAC-active).

The DMA moves 12.3 bytes per busy cycle, about 77% of the 16-byte bus rate,
in both programs, and 10.7 in the mini step. The memory of the testbench
answers with random latency and backpressure, and a DMA op ends only when
its last response has arrived, so each op pays the memory latency once. We
did not measure how the loss splits between the two.

What is left is bytes. By ``step_main plan`` the 15.1 MB of a step are:

===============================================  ==========  =====
traffic                                          MB          share
===============================================  ==========  =====
activations spilled to memory and read back      9.0         60%
W1 and W2, once per row chunk and pass           4.2         28%
masters, momenta, working copies                 1.5         10%
Wq to Wo once, tables, input                     0.4         2%
===============================================  ==========  =====

The working copies, the accumulators, Wq to Wo, the written-out program
(72 KiB) and the buffers of one row chunk fill the 1.5 MiB window. Keeping
W1 and W2 too, or taking the FFN columns outside the row chunks so each
weight chunk is read once a pass, does not fit. The cost model also shows
that trading the resident accumulators for W1 and W2 moves fewer bytes but
takes longer, because the smaller free space lets a load run less far
ahead.

Twenty steps
~~~~~~~~~~~~

The reordering keeps every conflicting pair of ops in order, so it changes
no result. ``step_main train`` (the model half of ``make train20``) gives
the same ``train.log`` for the written-out, reordered program as for the
program before it, line for line over all twenty steps: the loss goes from
58,493 to 34,186 (-41.6%) over steps 0-1 to 18-19, as before.

On the RTL, ``make train20`` with the program above ran all twenty steps,
and every step matched the model bit for bit, inference jobs included, at
1,628,000 to 1,630,000 cycles a step (32.6 M cycles in all). The first
inference load came 96 to 415 cycles after its doorbell. The twenty steps
of the program before the reordering matched in full as well.

We ran ``make train20`` again on the RTL with the scratchpad request slices
and the throughput changes of the GEMM, vector unit, optimizer and DMA, with
the same program. Every step matched the model bit for bit again, with the
same losses, at 1,545,600 to 1,547,900 cycles a step (30.9 M cycles in
all). DMA busy rose to 79.8% of the step and MAC active to 36.4%, with the
same 15.2 MB at 12.3 bytes per DMA busy cycle, so the DMA still sets the
step. The first inference load came 101 to 400 cycles after its doorbell.
That run took the tree before the flop arrays moved onto register-file
macros and before the two vector path fixes of ``doc/implementation.rst``,
which keep every cycle count of the unit and top-level tests.
