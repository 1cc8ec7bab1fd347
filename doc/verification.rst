Top-level verification
======================

The top-level testbench is a C++ Verilator harness around ``snr_npu_top``
built with one build's parameters. It plays the host on the AXI4-Lite port
and the memory on the AXI4 port, runs descriptors and programs written from
the interface specification, and compares the block with the
transaction-level reference model (``dv/model``) at the end of every test.
Expected values come from that model. A few facts the specification states
outright (reset values, the outcome and error code of a status word,
``ERR_INFO`` fields, interrupt causes, tile counts) are also checked
directly, so a test still fails when model and block agree on something
the specification forbids.

Harness
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - piece
     - what it does
   * - ``axil_driver``
     - AXI4-Lite manager, one access at a time, with random delays of 0 to
       3 cycles on every valid and ready it drives. It flags a response
       without a request, a response that drops or changes before it is
       taken, and any ready or response valid during reset.
   * - ``axi_mem``
     - AXI4 subordinate over a sparse byte memory. Ready signals, response
       latency and response gaps are random. It answers in order and
       applies a write to memory only when it sends the B response, so a
       read that overtakes an unanswered write sees old data. It resets
       with ``rst_n`` and drops everything in flight. Address ranges can
       answer ``SLVERR`` on reads or writes and can add latency.
   * - protocol checks
     - INCR only, 16-byte beats, at most 16 beats, no 4 KB crossing, ID 0,
       ``AxCACHE`` 4'b0011 with lock, prot and qos 0, ``WLAST`` exactly on
       the last beat, no ``WSTRB`` below an unaligned start, at most 16
       bursts outstanding per direction, stable payload while valid waits,
       and no valid during reset. A violation ends the test.
   * - ``env``
     - Clock, reset, the bus models, an interrupt monitor (``irq`` low in
       reset, every edge logged) and a cycle watchdog per test. RTL
       assertion failures end the test.
   * - ``harness``
     - Host operations that go to the block and to the model alike
       (register writes with their responses compared, memory images,
       tensor table, rings, doorbells), the job waits, and the comparison
       of memory, registers and statistics.
   * - ``program``
     - Builder for op lines, descriptors and function-table images in the
       layouts of the specification, using the structs of
       ``sw/snr_npu_regs.h``. Every register access of the harness goes
       through that header.
   * - ``workload``, ``vec_job``
     - A small training step (forward GEMM, LayerNorm, MSE gradient,
       weight-gradient GEMM, optimizer accumulate and update, shadow
       write-back, commit), the inference job that reads its result, and a
       builder for jobs of vector ops.

Every test starts from random register and RAM contents
(``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, and runs with a fixed
seed. A test runs in its own process, so a hang or a crash fails only that
test.

Memory is compared page by page over every page either side wrote. The
model runs jobs atomically, so where the block interleaves two jobs the
harness tells the model the order it observed (``start_job`` and
``run_job``). Where the specification leaves a result to timing (bursts of
a store after a late write error, partial write-back under an abort), the
directed tests leave the affected uncommitted regions out of the compare,
and the random tests check them against the bounds that the specification
gives for a stopped job. The committed regions are always compared bit for
bit.

Function tables
---------------

The table images are computed by the harness at build time from double
precision and handed to block and model through memory, so both load the
same bytes. Nothing is stored under ``dv/tests/cases``. Each table has 64
entries, and each knot value is rounded to Q16.16 once, with the slope of
a segment being the step to the next knot.

==========  ==============  =============  ======  ======
table       range           segment        below   above
==========  ==============  =============  ======  ======
exp         [-16, 0)        1/4            zero    clamp
reciprocal  [1, 2)          1/64           clamp   clamp
rsqrt       [1, 5)          1/16           clamp   clamp
GELU        [-4, 4)         1/8            zero    identity
==========  ==============  =============  ======  ======

Segments are powers of two, so 64 rsqrt entries cover [1, 5) and the
normalized input of LayerNorm, which stays below 4, never uses the top 16.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 8 45 25

   * - test
     - builds
     - checks
     - cover points
   * - ``e2e_train_infer``
     - small, large
     - Inference on version 0, a full training step that commits, then
       inference on version 1. Memory, status words, committed and dirty
       bits, loss, norm, step flags and interrupt causes against the model,
       with random latency and backpressure.
     - commit flips three entries, pin of each version, W1C of each cause
   * - ``reg_reset_values``
     - small, large
     - Every listed register against its reset value, twice, the second
       time after every writable register was dirtied.
     - reset from random state
   * - ``reg_access``
     - small
     - Read-back and field masks of every read-write register, partial
       ``WSTRB``, writes to read-only registers, ``SLVERR`` with data 0 on
       every unlisted offset, ``STATS_CLEAR``.
     - all 1,024 offsets
   * - ``reg_w1c``
     - small
     - ``IRQ_STATUS`` clears only the bits written, ``irq`` follows
       ``IRQ_ENABLE``, any write clears ``ERR_INFO``, no cause from a job
       without the interrupt flag.
     - two causes pending at once
   * - ``reg_first_cycle``
     - small, large
     - A read, a write and a doorbell whose valid rises in the first cycle
       after reset. The doorbell finds the descriptor at address 0 (the
       reset ring) and, with the window still empty, must end the job with
       ``ERR_PRELOAD``, write its status and advance the head.
     - access in the first cycle after reset
   * - ``job_fetch_outside_window``
     - small
     - A job without preload whose resident program lies below its class
       window, against the model.
     - op fetch and the class window
   * - ``reg_reset_traffic``
     - small, large
     - Reset with at least 8 read and 4 write bursts open. Registers come
       back at reset, the bus stays quiet, then a fresh job matches the
       model.
     - reset in mid-traffic
   * - ``gemm_modes``
     - small, large
     - All three modes over seven shapes (1x1x1, K = 1, ARRAY - 1, ARRAY +
       1, several tiles, M = N = 1), INT8 operands with shifts, INT16
       operands, the three output formats and random requantization.
       Output lines land on a random canvas, so bytes past column n - 1
       must keep their value.
     - K not a multiple of ARRAY, saturation
   * - ``vec_elementwise``
     - small, large
     - Add, sub, mul, scale, convert across formats and binary points,
       with row broadcast.
     - saturation in each function
   * - ``vec_softmax``
     - small, large
     - Causal softmax with offsets 0, 3 and -2, full-scale rows, a row
       wider than one line, softmax backward.
     - first causal row with one valid element, rows with none
   * - ``vec_layernorm``
     - small, large
     - LayerNorm forward and backward in INT16 and Q16.16.
     - zero-variance row, full-scale rows
   * - ``vec_gelu_mse``
     - small, large
     - GELU value and derivative over and beyond the table range, MSE
       gradient and loss.
     - identity and zero policies
   * - ``vec_loss_saturates``
     - small
     - MSE whose squares pass 2^64: saturated loss register, loss flag in
       the status word and ``STEP_FLAGS``.
     - loss saturation
   * - ``vec_loss_flag_infer``
     - small
     - A step whose MSE saturates the loss, then an inference job. The
       inference status word must show the loss flag clear, and memory
       must match the model.
     - loss flag of the other class
   * - ``vec_table_reload``
     - small, large
     - Exp table reloaded with no wait bits between long softmax ops; each
       softmax keeps the bank it started with.
     - table reload while a softmax is in flight
   * - ``vec_table_reload_preempt``
     - small
     - An inference job loads its own tables while a training softmax is
       stopped part way; both match the model.
     - reload across a preemption
   * - ``err_window``
     - small
     - Training and inference ops outside their window, one line past the
       limit; status word, ``ERR_INFO``, discard of the dirty entry.
     - ``ERR_WINDOW`` in both classes
   * - ``err_infer_during_training``
     - small
     - An inference error while training is preempted leaves training to
       commit normally.
     - error in the other class
   * - ``err_preload``
     - small
     - An inference preload onto the training program fails before writing;
       the resident program then runs a second step unchanged.
     - ``ERR_PRELOAD``
   * - ``err_dma_checks``
     - small
     - Store without an entry, inference store to a versioned entry,
       absolute reads inside, straddling and next to versioned regions,
       footprints past and exactly at the entry size, misaligned offset,
       invalid entry, negative offset through an argument register.
     - ``ERR_BAD_OP``, ``ERR_VER_WRITE``, ``ERR_ABS_READ``, ``ERR_BOUNDS``,
       ``ERR_ENTRY``
   * - ``err_read_response``
     - small
     - ``SLVERR`` on an inference load and on a training load of the
       committed master; flags and discard.
     - ``ERR_RD_RESP`` in both classes
   * - ``err_write_response``
     - small
     - Late ``SLVERR`` (3,000 cycles) on a shadow write before commit, and
       on an inference output write.
     - ``ERR_WR_RESP``, step never committed
   * - ``err_tables``
     - small
     - Softmax, LayerNorm and GELU with no table loaded; bad magic, id,
       entry count, segment width and policy in an image.
     - ``ERR_NO_TABLE``, ``ERR_BAD_TABLE``
   * - ``err_class``
     - small
     - COMMIT, MSE and an optimizer op in an inference program; a loop
       count of 0.
     - ``ERR_CLASS``
   * - ``err_tt_program``
     - small
     - Overlap with another entry, a ring or itself, misaligned base, bad
       size, adjacent regions, high address bits, busy while a job runs.
     - every ``TT_STATUS`` result
   * - ``abort_before_commit``
     - small
     - Abort during a long GEMM; aborted status, no shadow write after it,
       committed regions unchanged.
     - abort before commit
   * - ``abort_commit_sweep``
     - small
     - A search over the cycle at which ``ABORT`` is written ends at two
       runs one cycle apart, one aborted and one committed. Each run is
       compared with the model in the order the block chose.
     - abort on each side of the flip
   * - ``abort_preempted``
     - small
     - Abort while training is preempted; it ends aborted without
       resuming (no further GEMM cycles, no shadow write).
     - abort of a preempted job
   * - ``preempt_dma_gemm``
     - small, large
     - Inference arrives while a training DMA runs under a training GEMM,
       and its own GEMM waits on its own DMA. Training resumes and commits;
       tiles written equal the tiles of the programs.
     - per-class scoreboard, no tile redone
   * - ``preempt_dma_rows``
     - small, large
     - A slow training load of rows at a 16-byte pitch across 4 KB
       boundaries, stopped by a stream of inference jobs.
     - DMA stop at a line boundary or row end
   * - ``preempt_ring_wrap``
     - small
     - Seven inference jobs through a two-slot ring while training stays
       preempted; heads with the wrap bit, no tile redone.
     - ring wrap while training is preempted
   * - ``review_dma_reload``
     - small
     - Each class stores a chunk to a scratch entry and reloads it with the
       wait bits of both DMA engines while the write responses are held
       3,000 cycles, then
       adds a second chunk and stores the sum. No reload burst may be sent
       while a write burst is unanswered, and the sum must match the model.
     - read behind a held write
   * - ``review_abort_long_gemm``
     - small
     - Abort about 64 cycles into a GEMM of K = 4,096 (one tile). The queued
       step loads its inputs into the aborted GEMM's output lines and
       commits. Memory against the model, two tiles written, no
       working-copy store from the aborted step.
     - abort while a tile is in flight
   * - ``review_abort_store``
     - small
     - Abort while a shadow store has 16 bursts open and its responses
       held. No master dirty bit after the abort, the next step flips only
       the tensor it wrote, and a later step that rewrites the master
       flips it.
     - abort between the bursts of a store
   * - ``review_preempted_read_error``
     - small
     - ``SLVERR``, held 1,500 cycles, on a burst of a training load sent
       just before the inference doorbell. The inference job ends done with
       clean flags. The step ends with ``ERR_RD_RESP`` and class 0, either
       at the load without resuming or at ``COMMIT`` after resuming, and
       nothing is committed.
     - read error on a preempted load
   * - ``review_grad_saturation``
     - small
     - A weight-gradient GEMM and a vector add, each with GRAD, whose
       outputs saturate, with a gradient scale of 2^-16 so that the
       optimizer stays in range. Both steps are discarded with the
       step-invalid flag, and the same steps without GRAD commit.
     - saturation in a GRAD op
   * - ``review_status_before_head``
     - small
     - Status writes are answered 2,000 cycles late. For training jobs that
       commit, fail, abort and end, and inference jobs that end and fail,
       the status word must be in memory whenever the polled head has
       passed its slot or ``irq`` is high.
     - head and interrupt behind a held status write
   * - ``protocol_commit_waits_write``
     - small
     - The last shadow response before ``COMMIT`` is held 3,000 cycles
       while ``TT_COMMITTED`` is polled. When the bit flips, the shadow
       must already hold the new data.
     - flip after the last write response
   * - ``protocol_infer_at_commit``
     - small
     - A step writes two tensors. The inference doorbell rings during the
       held last shadow response and at 14 offsets around the flip, and
       the job copies both tensors out. Both copies must be old or both
       new, the model is run in that order, and ``STATE`` never shows the
       job active during a commit.
     - doorbell on both sides of the flip, two tensors
   * - ``protocol_failed_step_drains``
     - small
     - A step fails on a vector op (no table loaded) while one of its shadow
       bursts is held 3,000 cycles and then answers ``SLVERR``, with the
       next step queued. The failed step's status is written after that
       response and carries the write error flag, and the next step
       commits clean.
     - late write error of a failed step
   * - ``protocol_abort_drains_reads``
     - small
     - Abort as the first read burst of a step is sent, with read data held
       3,000 cycles. The status write must follow the last read beat.
     - abort with reads in flight
   * - ``protocol_abort_read_error``
     - small
     - Abort while a read burst is held, the burst then answers ``SLVERR``,
       and the next step, queued, loads into the same lines. The aborted
       status follows the burst and carries the read flag, and the next
       step commits clean and matches the model.
     - read error after an abort
   * - ``latency_k4096``
     - perf
     - First inference DMA within 5,000 cycles of its doorbell while a
       training GEMM of K = 4,096 runs.
     - latency under a long tile
   * - ``latency_writeback``
     - perf
     - The same with the doorbell during a 256 KiB shadow write-back.
     - latency during write-back
   * - ``latency_commit``
     - perf
     - Doorbells at offsets around the flip. The version the job reads
       first decides the model order, so a job that mixed versions fails.
     - doorbell on both sides of the commit
   * - ``util_ab``, ``util_atb``, ``util_abt``
     - perf
     - 512 x 512 x 512 in each mode (INT16 activations and INT8 weights,
       or INT16 operands and INT32 output for A^T x B). Utilization is
       512^3 / (ARRAY^2 x GEMM busy cycles) and must reach 85%.
     - full-rate corner turn in each mode
   * - ``util_atb_k64``
     - perf
     - A^T x B of 512 x 512 x 64 with INT32 output, K = 2 x ARRAY in the
       large build. Utilization must reach 85%.
     - INT32 output at full rate from K = 2 x ARRAY
   * - ``util_atb_k2a``
     - small
     - The same at 16 ARRAY x 16 ARRAY x 2 ARRAY in the small build.
     - INT32 output at full rate from K = 2 x ARRAY
   * - ``perf_opt_rate``
     - perf
     - Accumulate, accumulate with FIRST and update over 64 and 128 groups
       from the optimizer busy cycles. The difference must be at most eight
       cycles a group, the rate of four lanes, and memory must match the
       model.
     - optimizer at its lane rate
   * - ``perf_vec``
     - perf
     - Softmax forward and backward, LayerNorm forward and backward, GELU,
       MSE and add on 16 rows of 64, 256 and 1,024 elements, as vector busy
       cycles per element against one chunk of lanes a cycle, with memory
       matched against the model.
     - vector unit near one chunk a cycle
   * - ``perf_dma_load``, ``perf_dma_store``, ``perf_dma_both``
     - perf
     - Loads, stores and both at once, contiguous and in rows of 64 B,
       256 B and 4 KB, and 16 ops of 4 KB, at a fixed memory latency of 50
       and 200 cycles with no backpressure. Each case must reach 90% of
       what 16 bursts in flight allow in each direction.
     - DMA bandwidth
   * - ``perf_dma_beside_gemm``
     - perf
     - A load and a store beside a 256^3 GEMM at a latency of 50.
     - DMA bandwidth under a GEMM
   * - ``spad_port_contention``
     - small, large
     - The optimizer beside a GEMM and two DMA loads while 400 one-row
       vector ops keep the op fetch busy, and the training program's
       preload landing while an inference job stores twelve 4 KB rows.
       Memory and registers must match the model.
     - bank conflicts of the port pairs that whole programs seldom reach
   * - ``stats_counters``
     - small
     - Jobs of both classes with GEMM, vector, optimizer, loads and stores
       under random latency and backpressure: two preemptions of a looping
       GEMM with a slow load beside it, every unit busy at once with a
       load running beside a store, a commit,
       a discard, an abort with a store response held, an inference error
       inside a loop body and a failed descriptor fetch. Every counter,
       ``INFER_LATENCY_MAX``, the context registers and ``VERSION`` against
       the model or the independent count, frozen twice and live. Then a
       clear while frozen, a clear and a freeze between an inference job's
       eligible cycle and its first data burst, two inference jobs queued
       on one doorbell, a training job that starts under an inference job
       (no preemption), and the unlisted statistics offsets.
     - both DMA engines held at once, clear while frozen, inference job
       with no data burst, queued
       inference job, context registers while training is preempted,
       during a preload and after a COMMIT inside a loop
   * - ``stats_preempt_fetch_error``
     - small
     - A looping training GEMM meets an inference descriptor fetch answered
       with ``SLVERR`` while it runs, then a slow inference job with a
       second failing fetch queued behind it, then one more inference job.
       The bus must show the training job still active when the last
       inference job ends. ``PREEMPTIONS`` must read 2 in the model, and
       every counter and ``INFER_LATENCY_MAX`` must match the model or the
       independent count, frozen twice.
     - failed descriptor fetch under a running and a preempted training job
   * - ``stats_reset``
     - small
     - Reset while a looping GEMM runs, the counters are frozen and an
       abort is pending. A read of ``CYCLES`` whose valid rises with the
       release must return exactly the cycles from cycle 0, every other
       counter, the latency, freeze and context registers read their reset
       values, and ``CYCLES`` counts again.
     - reset of the statistics in mid-job, read in the first cycle

Every top-level build also carries the array's enable checkers
(``snr_array_chk``, ``snr_pe_chk``, ``snr_requant_chk``, and the ring and
slot-register assertions of ``snr_gemm_acc_chk`` and ``snr_gemm_slot_chk``),
which the GEMM unit note describes. In every cycle they assert that a
datapath register of the array holds unless the dataflow loads it there,
so every test that runs a GEMM checks the flop enables, and an enable that
is stuck on fails the test even where the results stay right. We built the
small bench from scratch copies with the MAC tag set for columns past N and
with the PE activation loading in every cycle, and ``gemm_modes`` failed on
both (``a_mac_tags`` and ``a_hold``).

The testbench pieces have a check of their own (``selftest``) that needs no
RTL: random legal traffic against the memory model, each protocol rule
broken on purpose, error ranges, writes landing at B, reset dropping
traffic, the register driver against a register file, op and descriptor
byte layouts, and the interpolation error of every table image.

Scratchpad and unit concurrency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cover points are meant for the random top-level test, which should
reach every one of them. They sit in ``rtl/check/snr_cover.sv`` and are
listed in ``dv/coverage/cover_points.txt`` under the random top-level test.

* ``c_conflict_<port>_<port>``, one for each of the 45 pairs of scratchpad
  ports: the two ports' slice heads wait for the same bank in the same
  cycle.
* ``c_busy_<unit>_<unit>``, one for each of the 10 pairs of the five
  execution units (``ld``, ``gemm``, ``vec``, ``opt``, ``st``): both units
  are busy in the same cycle. ``c_busy_ld_st`` is the two DMA engines
  running at once.

The two DMA engines get points of their own. They are taken from the op
handshakes and answers at the engines' op ports, where the cover module
keeps the classes of the ops each engine holds:

* ``c_load_holds_two``, ``c_store_holds_two``: the engine holds two ops.
* ``c_load_infer_behind_train``, ``c_store_infer_behind_train``: the engine
  takes an inference op while it still holds a training op, which is the
  case of the design review where a stopped or fully issued training op is
  ahead of the inference job's op.
* ``c_load_two_stopped``, ``c_store_two_stopped``: two training ops of the
  engine answer stopped with no training op taken in between, so the
  training context records two stopped ops for that engine.
* ``c_infer_waits_past_parked_load``, ``c_infer_waits_past_parked_store``:
  an inference op whose wait mask names an engine issues while that engine
  has a stopped training op recorded.

A pair that no test reaches fails ``make coverage``. Before the DMA was
split, the directed tests alone reached 29 of the 51 port and unit pairs.
With the random tests, 4 port pairs were still missed (``arr_w``-``opt_r``,
``opt_r``-``cp_r``, ``dma_r``-``dma_w`` and ``dma_w``-``cp_r``), and
``spad_port_contention`` was written for them. With it, ``make coverage``
hit all 51. ``make coverage`` has not been run with the five unit pairs
and the engine points.

Statistics and context registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model predicts the counters that follow from the programs alone:
``TILES``, ``COMMITS``, ``DISCARDS``, ``JOBS_TRAIN``, ``JOBS_INFER``,
``BYTES_LOADED`` and ``BYTES_STORED`` (16 bytes for every beat of a row,
which is exact because addresses are 16-byte aligned), and
``PREEMPTIONS`` where the test tells the model the order in which the jobs
started. It also gives ``VERSION``, and the context registers at job ends
and at points where a test holds a job still. The harness compares the
program-level counters with the model at the end of every test.

The cycle-level counters have an independent count in the testbench
(``stats_probe``). It keeps one record per cycle and counts any window, so
a test can follow the register timing of the specification: a value read
in read cycle R holds the counted events up to cycle R - 2, a clear or a
freeze applies from its write cycle, and read and write cycles are taken
from the cycle in which ``RVALID`` or ``BVALID`` rises.

* ``CYCLES``, ``AXI_RD_WAIT`` and ``AXI_WR_WAIT`` come from the AXI4 pins
  as the memory model drives and samples them. The probe tracks open
  bursts itself.
* ``BYTES_LOADED`` and ``BYTES_STORED`` are counted from the R and W
  handshakes of data bursts and must also equal the model. A burst is a
  control burst when it touches a ring or the program images, and a data
  burst otherwise, so a test keeps its data away from those ranges.
* ``SPAD_WAIT_*`` and ``BUSY_c_u`` come from ``snr_stats_mon``, a monitor
  in ``dv/tb`` that the top-level build binds into ``snr_npu_top``. It sees
  only the signals between the units: the scratchpad request valid and
  ready of every port, and the op handshake, the class and the answer after
  the write fence of every unit. The load and store engines are units 0
  and 4, each with its own op port, and can hold two ops of either class.
  The monitor keeps a queue of the classes of the ops each unit holds, up
  to four, and reports one event word a cycle through DPI. It never reads a
  counter or any state inside a unit.
* ``INFER_LATENCY_MAX`` is the largest first-data latency of the
  inference jobs whose first data burst was counted. Each job of the test
  is rung on an idle inference class and reads its own address range, so
  its eligible cycle is the ``BVALID`` rise of its tail write and its first
  data burst is found by address.

``MAC_ACTIVE`` is not fixed per op by the specification. The test checks it
against bounds from the GEMM shapes: at most ``ARRAY`` rows and at least
the tile's own rows for each K-step of each tile.

A high word is latched by the low-word read, but no counter in a test
reaches 2^32, so every high word reads 0 and the latch is checked only for
reading 0 before any low read and after a clear.

``make -C dv/tb run`` on the small build passed all 61 of its tests with
``stats_counters`` and ``stats_reset`` among them, and both tests also
passed at seeds 2 to 12, run one at a time with the testbench binary. They
are registered for the small build only, and the large build's testbench
was not built for them. In those runs the GEMM group's scratchpad waits
reached about 3,200 cycles, while the vector, optimizer and DMA groups
stayed at 0 and the op fetch at 0 or 1, because on the small build only
the stager and the array request at a full line a cycle. Those four
counters are compared exactly but are barely exercised.

``stats_preempt_fetch_error`` first failed against the reference model,
which counted a preemption before reading the descriptor and so read 4
where the block read 2. The model now counts it with the inference start
actions, which a failed fetch does not take. At seed 1 the test runs 16,760
cycles in about 0.3 s, and ``make -C dv/tb run`` then passed all 71 tests
of the small group and the self-check.

Random programs
~~~~~~~~~~~~~~~

The directed tests build one scenario each. The random tests
(``dv/tb/rand_program.*``, ``dv/tb/test_random.cpp``) run generated programs
of both classes at once, so that units run concurrently, requests meet in
the scratchpad and inference preempts training wherever it happens to be.

Generator
~~~~~~~~~

A job's program starts by loading the six table images (the four standard
ones, and an exp and a GELU variant whose knot values are offset by 97) and
loading the four standard tables. The body then draws from these ops:

* DMA loads of fresh random data through the scratch entry, from an
  absolute address and through the entry plus an argument register, with
  row pitches that leave gaps and footprints that cross 4 KB boundaries,
* DMA loads of a versioned entry (the committed region for training, the
  pinned one for inference), and loads back of what an earlier store of the
  same job wrote,
* DMA stores of whole or partial tensors to the job's output slice, and in
  training stores to the shadow of every versioned entry,
* GEMM in all three modes with INT8 (shift 0 to 8) and INT16 operands and
  every output format, with M, N and K drawn around 1, ARRAY - 1, ARRAY,
  ARRAY + 1 and 2 x ARRAY + 1, an occasional K of 4 to 24 x ARRAY, edge
  values of ``m0`` and small shifts that saturate,
* every vector function, with BCAST1, causal offsets from -2 to 3 (offset 0
  leaves the first row one valid element), rows of one repeated value for
  zero-variance LayerNorm, and full-scale inputs,
* table loads of any image into the class's shadow bank between the ops
  that use the tables,
* optimizer accumulate (with and without FIRST) and update, in place or
  not, followed by the write-back of master, momentum and working copy,
* one LOOP per program whose body loads, runs a vector op and stores, with
  argument registers 2 and 3 stepping the input and output addresses,
* vector ops (15%) whose output ``r3`` takes the ref of their input ``r0``,
  where that input's pitch keeps its rows on lines of their own.

Operands come from earlier results when one fits, so ops of different units
feed each other, and an output lands on an older tensor 30% of the time.
MSE, the optimizer and GRAD are drawn only in training programs. Every
result that a compute op wrote is stored before ``END`` or ``COMMIT``, so
every scratchpad byte a job wrote reaches memory. A job reads no scratchpad
byte it did not write itself, so its results do not depend on other jobs or
on the random power-on contents.

Wait masks
~~~~~~~~~~

Each op records the scratchpad lines it reads and writes and the memory it
reads and writes. A loop body enters this trace once per iteration with its
own addresses. For every op of the trace the generator walks back over the
earlier ops and sets the bit of each unit that holds an op whose footprint
meets its own (read after write, write after read or write after write),
unless a wait of an op in between already ordered that unit. Ops of one
unit take effect in op order, also on a DMA engine that holds two, so an op
never needs the bit of its own unit. The load and store engines are two
units, so a load of memory that an earlier store wrote, a store that reads
lines a load wrote and a load into lines that a store still reads all need
the other engine's bit. A static op gets the union over its iterations,
and 10% of the ops get one more random bit and 3% the full mask. Every
other pair of ops of different units may run concurrently.

Scenario
~~~~~~~~

A scenario keeps both rings busy. Training jobs are posted whenever their
ring has room, and inference doorbells ring at random times. Half of the
doorbells first wait until a chosen unit is busy with training work (seen
as its busy counter moving) or a commit is in progress, so that inference
preempts training in every unit state. Options add:

* aborts at random cycles, a third of them aimed at the commit,
* read or write ``SLVERR`` on one beat of a job's input or output, in 20% of
  the jobs,
* writes of ``CFG_LR``, ``CFG_MU`` or ``CFG_GSCALE`` at random cycles,
* a two-slot inference ring, so it wraps while training is preempted,
* shadow write responses held 200 to 1,500 cycles,
* the failing write response of half of the training jobs with a write
  error held 300 to 1,800 cycles, with an inference doorbell rung once the
  failing burst is out, so that a preemption can stop the store before its
  response,
* one reset at a random cycle with traffic open, and a read of ``ID`` whose
  valid rises in the first cycle after it.

Steps that end in ``COMMIT`` can be aimed at (30% of them, every one in
``rand_commit``). An aimed step ends with a store, and the response of that
store's last burst is held until the scenario sees it waiting. In
``rand_commit`` no inference doorbell rings meanwhile. If no other unit is busy and no
inference job is open, the scenario releases it and writes ``ABORT``, or
rings an inference doorbell, a chosen number of cycles later. Nothing else
can hold the commit then, so the drain and the flip follow the response
within a few cycles. The chosen offset closes in on the flip from both
sides, using the outcomes seen so far, and a doorbell's offset starts past
the latest one whose job pinned the old step. Each aim is an abort or a
doorbell at random, except that a window not yet hit goes first. Where the
write landed is read from
the bus: it counts as in the commit when it was accepted after the step's
last write response and before the step's status write. An aimed step
first writes a shadow, so its commit flips an entry, and an aimed inference
job first loads and stores every versioned entry, so its output shows the
version it pinned.

The model runs whole jobs, so the scenario tells it the order the block
chose. A training job starts in the model when its descriptor fetch is seen
on the bus, and every job ends in the model when its status word is in
memory. Fetches and ends are taken in the order in which the fetch's
address and the status write's response were seen on the bus. Two orders
are not visible at the ports, and for each the model runs both on copies
and keeps the one that gives the job's own results:

* An inference job that arrives during a commit starts after the flip, so
  its pin may hold the step that was still running when it was fetched.
* A configuration write accepted after the descriptor fetch of a training
  job may or may not be taken by it. A write accepted before the fetch must
  be taken, and no other candidate is offered.

Checks
~~~~~~

At each job's end its status word and its output slice are compared with
the model, and at each training job's end the committed region of every
versioned entry. The next training job may already be writing the shadows
by then, so a shadow is compared when a later commit makes it the committed
region, and at the end. At the end of the scenario every memory page either
side wrote is compared, then the registers, the non-timing statistics
counters (``TILES``, ``COMMITS``, ``DISCARDS``, ``JOBS_TRAIN``,
``JOBS_INFER``, ``BYTES_LOADED``, ``BYTES_STORED`` and the inference
optimizer's ``BUSY_1_3``, which is always 0) and ``irq``. The bound assertions are on throughout.

A job that ends aborted or in error is checked against the bounds that the
specification gives for a stopped job, and the model then takes the
block's outcome, so that later jobs are compared exactly again. The model
runs the job three times from its start: as the block ended it (the abort
before the first op, or up to the failing op), without the abort and the
injected error (the full run), and with the error only. A step that may
have taken either configuration set gets the second and third run with
each.

* The status word's outcome, code and op index must equal the first run's.
  Its flag bits may be set only where one of the other runs sets them, and
  the flag of the error that ended the job must be set.
* A write error is reported at the failing store. The ``END`` or ``COMMIT``
  index is accepted only for a training job in which an inference job was
  open at some time between the failing burst's address and its response.
  Such a job is not stopped, so it is not checked against bounds. The model
  runs it with the bytes of the block's failing burst left unwritten (the
  memory model drops a burst it answers with an error) and the store going
  on, and the job is compared exactly.
* Every byte of the output slice, and of the shadows when the next step has
  not yet started, must hold its value from before the job or a value that
  one of the runs writes there. The model then takes those bytes from the
  block.
* ``TABLE_STATUS`` of each class is tracked as a set of candidates. A clean
  job applies its table loads to every candidate, and a stopped one adds the
  states after each prefix of its loads that the specification allows.
* ``LOSS`` and ``NORM`` must not exceed the full run's values, and the
  norm saturation flag may be set only if the full run sets it. The other
  ``STEP_FLAGS`` bits are those of the last status word of each class.
* The ``TILES``, ``BYTES_LOADED`` and ``BYTES_STORED`` counters get a
  range, from nothing to the full run's count for each stopped job. The
  commit, discard and job counters stay exact.
* ``ERR_INFO`` must hold one of the errors that can have been taken last.
  Each error is taken between its error response on the bus and the moment
  its status word is seen, so the candidates are the errors whose window
  ends no earlier than the latest window starts.
* ``ACT_*`` must hold one of the configuration sets whose run gives the
  last step's own results, or either set where both or neither do.
* At a reset, the jobs that ended are checked, every page is compared
  except the output slices and shadows of jobs in flight, and the model
  takes the block's memory. Everything is exact again from the reset on.

At the end of a scenario every register above is compared, exactly or
against its set or range, and each check that used a set or range prints a
cover line. ``ACT_*``, ``LOSS``, ``NORM``, the training bits of
``STEP_FLAGS`` and the training half of ``TABLE_STATUS`` are also compared
at each step's end, when no later training descriptor has been fetched
before or during the reads.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 44 24

   * - test
     - group
     - what runs
     - cover points
   * - ``rand_programs``, ``_b``, ``_c``
     - small
     - 16 training and 20 inference jobs of 24 drawn ops each, nothing
       injected but aimed doorbells, so every register and counter is
       compared exactly.
     - op kind, in-place vector op, preemption with each unit busy, ring
       wrap of both rings, inference pinning a step that committed while it
       waited
   * - ``rand_faults``, ``_b``
     - small
     - The same with bus errors, held failing write responses,
       configuration writes, a two-slot inference ring, held shadow
       responses and a reset in mid-traffic.
     - write error at the store or the last op, configuration write
       taken, not taken or either, reset with reads open, registers
       checked against a set or range
   * - ``rand_scenario``, ``rand_aborts``
     - small
     - ``rand_faults`` with aborts, also while training is preempted, and
       aimed aborts.
     - abort phase (running with each unit busy, preempted, commit, no
       job)
   * - ``rand_commit``
     - small
     - 24 training and 16 inference jobs, every committing step aimed at,
       half with an abort and half with an inference doorbell. The test
       fails unless an abort lands in the commit before the flip (step
       aborted), one lands at or after the flip and before the status
       write (step committed), and a doorbell lands in the commit and its
       job pins the new step.
     - abort in the commit drain, abort at the commit flip, doorbell in the
       commit with the new step pinned, doorbell ahead of the commit with
       the old step pinned
   * - ``rand_scenario_s2``
     - small
     - ``rand_scenario`` at seed 2, the regression of the drain fault
       described below, without the in-place ops, aims and held write
       errors added since, so that it keeps that run's programs. A test
       named ``<test>_s<N>`` runs at seed N whatever seed it is given.
     - abort of a preempted job with inference reads streaming
   * - ``config_at_start_sweep``
     - small
     - ``CFG_LR`` written one cycle later per run from the training
       doorbell on. The runs that take the write must all come before those
       that do not, with no cycle between, and each must match the model
       run in that order. The last write taken must land in the third cycle
       after the R handshake of the descriptor's last beat.
     - configuration write in the cycle a training job starts
   * - ``abort_stopping_gemm``, ``abort_stopping_dma``
     - small
     - Abort as soon as ``STATE`` shows training preempted, while a long
       GEMM tile or a slow training load is still stopping and the
       inference job's reads are held.
     - abort while a unit stops
   * - ``abort_preempted_at_start``
     - small
     - A training job starts while a slow inference job runs and is
       aborted before its first op issues, with its preload and the
       inference reads held.
     - abort of a job preempted from its start

The random tests print their cover points as ``cover`` lines, and
``make soak`` adds them up over all runs. The points are what the testbench
sees at the ports: the op kinds of the programs it ran, the units whose busy
counters moved around each inference doorbell, ``STATE`` at each abort, the
outcome of every job, where each aimed write landed, and the registers
compared against a set or range. Which op of
a unit was in flight at a doorbell or abort is not visible, so the cross of
op kind with preemption point is taken per unit, not per op.

CI runs the small-group tests at seed 1. ``make soak SEEDS=N`` runs
``rand_programs``, ``rand_aborts``, ``rand_faults``, ``rand_scenario`` and
``rand_commit`` at seeds 1 to N on the small build, or on the large one
with ``BUILD=large``, then every known-failure test whose name ends in
``_s<seed>`` at that seed, prints the summed cover points and a line per
test with its failing seeds, and fails if any run failed.

Soak results
~~~~~~~~~~~~

``rand_scenario`` first failed at 4 of 10 seeds. The command processor's
bound assertion ``a_drained_at_end`` fired a few cycles after an abort of a
preempted training job while inference reads were streaming. The DMA held a
class's reads pending while any line of either class waited to be written
into the scratchpad, so the training job could pass its drain check in a
gap between inference lines and see the class pending again at its end. The
DMA now counts queued lines per class, and the failing seeds pass. Seed 2
stays in CI as ``rand_scenario_s2``.

``make soak SEEDS=10`` on the small build of the release tree, with the
two DMA engines, the scratchpad bank's RAM controls reset at a clock edge
and the model's count of preemptions, gave the results below. The
known-failure group was empty. ``make soak SEEDS=40`` on the same tree
passed all 200 runs.

=================  ====  ======
test               runs  failed
=================  ====  ======
``rand_programs``  10    0
``rand_aborts``    10    0
``rand_faults``    10    0
``rand_scenario``  10    0
``rand_commit``    10    0
=================  ====  ======

The cover points of that run, summed over its 50 runs:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - cover point
     - count
   * - ops of every kind (fewest: ``vec_mse``)
     - 436 or more
   * - vector ops writing their output over their first input
     - 1,796
   * - ops free to overlap an earlier op of another unit
     - 69,156
   * - inference doorbell with the load engine, store engine, GEMM, vector
       unit, optimizer busy in training
     - 224, 134, 90, 163, 27
   * - inference doorbell with no unit busy
     - 96
   * - doorbell while training preempted
     - 354
   * - inference ring wrap while training preempted
     - 308
   * - abort with training running (load engine, store engine, GEMM,
       vector unit, optimizer busy)
     - 86 (39, 37, 17, 15, 6)
   * - abort with training preempted, with no training job
     - 67, 2
   * - aimed abort in the commit before the flip (step aborted)
     - 21
   * - aimed abort at or after the flip, before the status write (step
       committed)
     - 36
   * - aimed doorbell in the commit (new step pinned), ahead of it (old
       step pinned)
     - 48, 12
   * - aims skipped because other work was open, aims that landed outside
       the commit
     - 69, 12
   * - configuration write near a training start, taken, not taken, either
     - 4, 1, 23
   * - write error reported at the store, at the ``END`` or ``COMMIT``
     - 88, 0
   * - training write error responses held, doorbells behind them
     - 25, 6
   * - reset with reads open
     - 11 of 30
   * - ``ERR_INFO`` exact, one of several
     - 31, 0
   * - ``TABLE_STATUS`` one of several, ``ACT_*`` one of two sets
     - 99, 4
   * - ``LOSS``, ``NORM`` and ``STEP_FLAGS`` bounded by a stopped step,
       statistics bounded by stopped jobs
     - 31, 121
   * - step registers compared at a step's end, not compared because the
       next step was fetched
     - 61, 198
   * - stopped steps whose shadows were checked, left to the next step
     - 217, 0
   * - training committed, discarded, done, aborted, error
     - 189, 193, 130, 166, 51
   * - inference done, error
     - 800, 126

The random aborts written when ``STATE`` shows a commit still never saw
one, because the drain and flip last about ten cycles from the step's last
write response to its status write. The aimed aborts and doorbells reach
them instead. ``rand_commit`` checks at its seed in CI that both sides of
the flip and a doorbell in the commit are hit, and it hit all three at each
of seeds 1 to 40. An inference job that ends after a step whose commit it
waited for is run after that step in the model, so a pin taken during a
commit shows up as the doorbell in the commit rather than as an inference
job pinning a step that committed while it waited, which stayed at zero.
``ERR_INFO`` never had two candidates in this run, and no write error was
reported at the ``END`` or ``COMMIT``. In the 120 runs of seeds 11 to 40
described below, the first came up twice and the second 8 times.

Three faults of the testbench and one gap of the specification were found
on the way, and all are fixed:

* ``rand_scenario`` at seed 38 of the small build failed an aborted step's
  memory bounds. The step was fetched close to a configuration write, and
  the bounds had been computed with one configuration set only. They now
  take every set the step may have taken.
* The first run on the large build failed ``rand_programs`` at seed 2 and
  ``rand_faults`` at seed 1. A GEMM operand of the large build could outgrow
  the job's 64 KiB input slice and run into the next job's slice, whose
  images are written while the first job may still read it, so the block
  and the model read different data. In the second case the spill reached
  an address at which the next job had a read error injected, and the
  first job failed on it. The generator now draws no such input.
* ``rand_aborts`` at seed 46 of the small build, in a run over seeds 41 to
  80, failed the memory bounds of a step whose write error was reported at
  its ``END``. Its store had been stopped by a preemption, so the step ran
  on, read back the bytes that the failing burst had not written and
  computed from them. The specification now says that such a job is not
  stopped and that its results are those of the program with those bytes
  as the memory left them, and the model runs it so and is compared
  exactly. The other 199 runs of that range had passed. After the change,
  seeds 41 to 80 of ``rand_programs`` and 41 to 64 of ``rand_aborts`` were
  run again and passed, and the rest of that range was not run again.

After the first fix, seeds 11 to 40 of ``rand_programs``, ``rand_aborts``,
``rand_faults`` and ``rand_scenario`` (120 runs) and seeds 1 to 40 of
``rand_commit`` passed on the small build. ``rand_scenario_s2`` ran the
same ops and outcomes after the second fix as before this work.

``make soak BUILD=large SEEDS=6`` ran the same five tests on the large
build with the final testbench at seeds 1 to 6. All 30 runs passed, each of
148,012 to 413,688 cycles and two to four minutes on a loaded machine. They
hit both sides of the flip (12 aborted, 29 committed), 14 doorbells in the
commit, 1,107 in-place vector ops, one write error reported at the
``END`` or ``COMMIT`` and 38 at the store, and 146 aborted and 12 failed
steps checked against their bounds. The large build's testbench took about
37 minutes to compile here, beside other builds, and relinks in about a
minute after a testbench change.

Two DMA engines
~~~~~~~~~~~~~~~

With the DMA split into a load engine and a store engine, the generator
draws its wait masks over five units, and the model checks every program it
runs for ops that touch a common line or byte with no unit or wait bit
between them. A program hazard fails the test.

We first ran the small group against the RTL from before the split, with
the model's check in place. Only ``step_mini`` drew a hazard (a store and a
later load of the same memory bytes with no store engine bit, in the step
program of ``dv/step``), and seeds 2 to 5 of the five random tests drew
none. On the wired two-engine RTL at seed 1, ``make -C dv/tb run`` on the
small build first passed 59 of 60 tests and the self-check, with
``step_mini`` failing on the same hazard, a fault of the step program and
not of the block. With the step program's wait bits set, the run passed
all 60 tests and the self-check. On the latest tree, with the engine tests
of ``test_engines.cpp`` registered, it passed all 67 and the self-check.
Seeds 2 to 5 of ``rand_programs``, ``rand_aborts``, ``rand_faults``,
``rand_scenario`` and ``rand_commit`` passed 20 of 20, run one at a time
with the testbench binary, on both trees. ``make coverage`` was not run, and the large
build's testbench was not built.

Summed over the 25 random runs on the first tree, the inference doorbells
found the training load engine busy 119 times and the store engine 68
times, aborts of a running step found them busy 19 and 18 times, and
34,408 ops were free to overlap an earlier op of another unit. ``stats_counters`` compared both
engines' busy counters of both classes exactly with the monitor, and the
monitor saw a training load and a training store held in the same cycle.

``vec_loss_flag_infer`` first failed against the reference model, which
copied the training step's loss flag into the status word of every job,
while the specification reports it for training jobs only and as 0 for
inference jobs. The block wrote 0. The model was fixed and the test runs
in the small group.

Measured results
----------------

One ``make perf`` run of the large build at seed 1, on the design with two
DMA engines, gave the figures below. Cycles of the op are the GEMM's
``BUSY`` cycles from the statistics, which count until the answer leaves the
write fence. Twelve of the thirteen perf tests passed. ``perf_vec`` failed
on LayerNorm backward only, as the README lists, and the DMA figures are in
``doc/dma.rst``.

=================================  ==============  ==============  ===========
GEMM 512 x 512 x 512               cycles of op    MAC-active      utilization
=================================  ==============  ==============  ===========
A x B, INT16 x INT8                136,892         131,072         95.7%
A x B^T, INT16 x INT8              137,061         131,072         95.6%
A^T x B, INT16 x INT16 to INT32    131,897         131,072         99.4%
=================================  ==============  ==============  ===========

==========================================  ==============================
inference doorbell lands                    first data burst after it
==========================================  ==============================
during a training GEMM of K = 4,096         99 cycles
during a 256 KiB shadow write-back          121 cycles
at nine offsets around the commit flip      153 cycles at worst
==========================================  ==============================

Of the nine doorbells around the flip, six jobs pinned the old version and
three the new one, and each matched the model run in that order.

RAM macro models
----------------

The RAM wrappers put every array over 4,096 bits on an ASAP7 macro when
``SNR_ASAP7`` is defined, as it is in synthesis, and on flops otherwise.
``MACROS=1`` builds the testbench with ``SNR_ASAP7`` over the project's
macro models in ``dv/gate``, so the macro side of the wrappers runs at the
top level as well. The build goes to its own folder
(``BUILD_DIR/<build>-asap7``). On the small build ``run`` takes only the
tests in ``MACRO_TESTS``, and a name there that is not a test of the
build's group fails the run. On the large build it takes the whole group.
``make test`` runs both beside the small build's normal run.

The large build's macro run is the only place in ``make test`` where the
large build's RTL runs at the top level. Its RAM arrangement differs from
the small build's and not only in size. The corner turn keeps its block in
32 register-file banks (a 32 x 32 block of 16-bit elements is over 4,096
bits), where the small build shifts a register square, and the GEMM operand
FIFOs sit on macros. The macro models return undefined data for a read of
the word written at the same edge, and ``snr_ram_1r1w_chk`` fails any such
read.

The small build uses two macro kinds, on these instances:

=====================  ==============================================
macro                  instances
=====================  ==============================================
``fakeram7_256x256``   the 16 scratchpad banks (two macros each), the
                       exp and GELU tables of each vector lane, the
                       reciprocal and rsqrt tables
``fakeregfile_32x46``  the GEMM output skid (seven macros), the
                       vector unit's read data queue (twelve macros)
=====================  ==============================================

No single test reads all of them. ``e2e_train_infer`` runs no softmax or
GELU, so ``MACRO_TESTS`` adds ``vec_softmax`` and ``vec_gelu_mse``. We
checked the choice on scratch copies of the tree built with
``MACROS=1``, each with one group of instances reading wrong data:

=================================  =====================  ==================
instances changed                  read data              first test to fail
=================================  =====================  ==================
GEMM output skid (285 bits)        bit 0 flipped          ``e2e_train_infer``
vector read data queue (512 bits)  bit 0 flipped          ``e2e_train_infer``
tables of 64 bits                  bit 0 flipped          ``e2e_train_infer``
exp tables                         every bit inverted     ``vec_softmax``
GELU tables                        every bit inverted     ``vec_gelu_mse``
=================================  =====================  ==================

A flip of bit 0 alone in the GELU tables passed ``vec_gelu_mse``, because
that bit of a knot value is shifted out before it reaches a result. The
scratchpad banks were not changed on purpose, since every test reads
through them.

The large build uses three macro kinds:

=======================  ==============================================
macro                    instances
=======================  ==============================================
``fakeram7_256x256``     the 16 scratchpad banks (16 macros each), the
                         exp and GELU tables of each vector lane, the
                         reciprocal and rsqrt tables
``fakeregfile_32x46``    the 32 corner-turn banks, the A and B operand
                         FIFOs (twelve macros each), the vector unit's
                         read data queue (twelve macros)
``fakeregfile_64x64``    the GEMM output skid (two banks of nine macros)
=======================  ==============================================

The small macro build compiles its C++ without optimization, because its
three tests run only about 15,000 cycles in all. ``make -C dv/tb build
MACROS=1`` took 80 s with the machine's load average near 4, and ``make -C
dv/tb run MACROS=1`` took 1.9 minutes, build included, with the load near
15 (3 passed). The large macro build goes through the launcher of the
coverage builds (``-O1``, and ``-O0`` for the cold half). Built at
``-O0`` it took 85 s, and through the launcher 140 s. Run alone,
``gemm_modes`` took 46 s on the ``-O0`` build and 11 s on the other.
``make -C dv/tb run BUILD=large MACROS=1`` took 3.4 minutes, build
included, beside one other such run (16 tests and the self-test passed).

Running
-------

.. code-block:: sh

   make -C dv/tb run BUILD=small BUILD_DIR=$PWD/build/tb
   make -C dv/tb run BUILD=small MACROS=1 BUILD_DIR=$PWD/build/tb
   make -C dv/tb run BUILD=large MACROS=1 BUILD_DIR=$PWD/build/tb
   make -C dv/tb run BUILD=large BUILD_DIR=$PWD/build/tb
   make -C dv/tb perf BUILD_DIR=$PWD/build/tb
   make -C dv/tb selftest BUILD_DIR=$PWD/build/tb

The small build compiles its generated C++ at -O1, and the cold half at
-O0, through the launcher of the coverage builds. On the shared machine
with a load average near 15, ``make -C dv/tb build`` took 28.7 minutes at
-O2 and 5.4 minutes this way, and ``make -C dv/tb run JOBS=2`` ran the
small group (59 passed) in 5.0 and 5.1 minutes. The large build stays at
-O2, because it was not measured.

``run`` builds the build's testbench, runs its test list two at a time
(``JOBS``) with seed ``SEED`` (1 by default), prints a line per test and
ends with ``N passed, N failed``. A testbench that does not build counts
as a failed test. Logs go to ``BUILD_DIR/<build>/<test>.log``, and a failing
test prints its failures, the last program of each class as op lines, and
the first bytes that differ from the model. ``perf`` runs the latency and
utilization tests on the large build and prints the measured cycles; it
is not part of CI. One test is run alone with

.. code-block:: sh

   build/tb/small/obj/snr_tb --test gemm_modes --seed 3 +verilator+rand+reset+2 +verilator+seed+3
