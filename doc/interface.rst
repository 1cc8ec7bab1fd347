Sunrise-NPU interface specification
===================================

This note specifies everything that is seen at the block's ports: the
registers, the descriptor rings, the program and op formats, the element
formats, the exact arithmetic of every op, the error codes, and the outcome
wherever two requests meet on one address or resource. A model written from
this note alone must match the block bit for bit in memory, in the
scratchpad, in the registers and in the status words.

The package ``snr_pkg`` (``rtl/common/snr_pkg.sv``) holds the same formats as
packed structs. The register offsets are repeated for software in
``sw/snr_npu_regs.h``.

Builds
------

Both builds share every format in this note. They differ only in the
parameters of ``snr_npu_top``.

========================  ==============  ==============
parameter                 large           small
========================  ==============  ==============
``ARRAY``                 32              8
``SPAD_BYTES``            2,097,152       262,144
``VEC_LANES``             16              4
scratchpad lines          32,768          4,096
========================  ==============  ==============

Ports
-----

================  ======  ===================================================
port              dir     meaning
================  ======  ===================================================
``clk``           in      the only clock, 320 MHz target
``rst_n``         in      active-low reset, asynchronous assert, and the
                          ARESETn of both AXI interfaces
``s_axil_*``      sub     AXI4-Lite, 12-bit address, 32-bit data, registers
``m_axi_*``       man     AXI4, 40-bit address, 128-bit data, 4-bit ID
``irq``           out     level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
================  ======  ===================================================

The AXI4 manager issues only INCR bursts of 16-byte beats (``AxSIZE`` = 4)
with at most 16 beats, never crossing a 4 KB boundary. Every read uses
``ARID`` 0 and every write ``AWID`` 0, so responses return in order.
``AxLOCK`` is 0, ``AxCACHE`` is 4'b0011, ``AxPROT`` and ``AxQOS`` are 0.
Read and write channels are not ordered against each other by the block. At
most 16 read bursts and 16 write bursts are outstanding. ``WSTRB`` marks the
bytes of a partial beat.

Reset
-----

There is one clock and one reset. While ``rst_n`` is low no port accepts a
transfer (``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and every
``m_axi_*valid`` are low) and ``irq`` is low. Reset clears every register,
both rings (head and tail 0), both job contexts, the tensor table (every
entry invalid, committed and dirty bits 0), the table valid bits of the
vector unit and the statistics. Scratchpad contents are not reset. The
memory and interconnect on the AXI side are reset with the block, so no
transaction survives a reset. An access in the first cycle after ``rst_n``
rises is served normally; the internal reset synchronizer adds two cycles
during which ``*ready`` stays low.

Registers
---------

All registers are 32 bits wide. A write with partial ``WSTRB`` updates only
the enabled bytes. A read or write of an unlisted offset returns ``SLVERR``
(reads return 0) and has no effect. A write to a read-only register and a
read of a write-only one answer ``OKAY`` with no effect and 0. Register
fields not listed read 0, address bits [1:0] are ignored, and the window
registers and the low base words keep all 32 bits. A ring size above 12 is
ignored, and tail bits above bit ``s`` are dropped.

==========  ======================  ======  ===============================================
offset      name                    access  fields
==========  ======================  ======  ===============================================
0x000       ``ID``                  RO      0x534E5231
0x004       ``BUILD``               RO      [7:0] ARRAY, [15:8] VEC_LANES,
                                            [23:16] log2 of scratchpad lines
0x008       ``VERSION``             RO      [7:0] minor (0), [15:8] major (1)
0x010       ``IRQ_STATUS``          W1C     [0] inference done, [1] training committed,
                                            [2] training ended uncommitted, [3] error
0x014       ``IRQ_ENABLE``          RW      [3:0] as ``IRQ_STATUS``
0x018       ``ABORT``               WO      write 1 to [0] to abort the training job
0x01C       ``STATE``               RO      [0] training job active, [1] training
                                            preempted, [2] inference job active,
                                            [3] commit in progress, [4] abort pending
0x020       ``ERR_INFO``            RO/W1C  [7:0] code, [8] class, [31:16] op index of
                                            the last error; any write clears it
0x040       ``TRAIN_RING_BASE_LO``  RW      ring base [31:6], bits [5:0] read 0
0x044       ``TRAIN_RING_BASE_HI``  RW      [7:0] ring base [39:32]
0x048       ``TRAIN_RING_SIZE``     RW      [3:0] log2 of the slot count, 0 to 12
0x04C       ``TRAIN_RING_TAIL``     RW      doorbell, index and wrap bit
0x050       ``TRAIN_RING_HEAD``     RO      index and wrap bit
0x060-070   ``INFER_RING_*``                as above for the inference ring
0x080       ``CFG_LR``              RW      shadow learning rate, Q16.16
0x084       ``CFG_MU``              RW      shadow momentum, Q16.16
0x088       ``CFG_GSCALE``          RW      shadow gradient scale, Q16.16
0x08C       ``CFG_TWIN_BASE``       RW      shadow training window, first line
0x090       ``CFG_TWIN_LIMIT``      RW      shadow training window, one past the last line
0x094       ``INF_WIN_BASE``        RW      inference window, first line
0x098       ``INF_WIN_LIMIT``       RW      inference window, one past the last line
0x0A0-0B0   ``ACT_*``               RO      active copies of 0x080 to 0x090, same order
0x0C0       ``TT_INDEX``            RW      [5:0] entry to program
0x0C4       ``TT_BASE0_LO``         RW      region 0 base [31:0], bits [5:0] must be 0
0x0C8       ``TT_BASE0_HI``         RW      [7:0] region 0 base [39:32]
0x0CC       ``TT_BASE1_LO``         RW      region 1 base [31:0]
0x0D0       ``TT_BASE1_HI``         RW      [7:0] region 1 base [39:32]
0x0D4       ``TT_SIZE``             RW      region size in bytes
0x0D8       ``TT_CMD``              WO      [1:0] kind (0 invalid, 1 scratch,
                                            2 versioned): program entry ``TT_INDEX``
0x0DC       ``TT_STATUS``           RO      [1:0] result of the last command
                                            (0 ok, 1 overlap, 2 busy, 3 bad), [31] pending
0x0E0       ``TT_COMMITTED_LO``     RO      committed bits of entries 31..0
0x0E4       ``TT_COMMITTED_HI``     RO      committed bits of entries 63..32
0x0E8       ``TT_DIRTY_LO``         RO      dirty bits of entries 31..0
0x0EC       ``TT_DIRTY_HI``         RO      dirty bits of entries 63..32
0x100       ``LOSS_LO``             RO      loss register [31:0]
0x104       ``LOSS_HI``             RO      loss register [63:32]
0x108       ``NORM_LO``             RO      gradient norm register [31:0]
0x10C       ``NORM_HI``             RO      gradient norm register [63:32]
0x110       ``STEP_FLAGS``          RO      [0] step invalid, [1] loss saturated,
                                            [2] norm saturated, [3] training write
                                            error, [4] training read error, [5]
                                            inference write error, [6] inference read error
0x114       ``TABLE_STATUS``        RO      3 bits per class c and table t at bit
                                            3*(4c+t): {active bank, bank 1 valid,
                                            bank 0 valid}
0x120       ``TRAIN_CTX``           RO      [15:0] op index, [16] loop counter 0 busy,
                                            [17] loop counter 1 busy
0x124       ``TRAIN_LOOP``          RO      [15:0] loop counter 0, [31:16] loop counter 1
0x128       ``INFER_CTX``           RO      as ``TRAIN_CTX`` for the inference context
0x12C       ``INFER_LOOP``          RO      as ``TRAIN_LOOP`` for the inference context
0x200-2D7   statistics              RO      27 counters of 64 bits, below
0x2E0       ``INFER_LATENCY_MAX``   RO      largest first-data latency of an inference job
0x2F8       ``STATS_FREEZE``        RW      [0] hold every counter and
                                            ``INFER_LATENCY_MAX``
0x2FC       ``STATS_CLEAR``         WO      any write clears every counter and
                                            ``INFER_LATENCY_MAX``
==========  ======================  ======  ===============================================

``LOSS`` and ``NORM`` are read live. ``STATE`` bit 1 is set while a
training job and an inference job are both active, and bit 2 while an
inference job is active.

Class numbering is 0 for training and 1 for inference everywhere.

The tensor table fields (``TT_BASE*``, ``TT_SIZE``) are staging registers.
Any write to ``TT_CMD`` is a command (of kind 0 when byte 0 is not written),
and one written while another is pending is ignored. It programs entry
``TT_INDEX`` from them and resets its committed and dirty bits to 0. The
result is ``busy`` while any job is busy, from its descriptor fetch to its
head advance. It is ``bad`` if a base is not 64-byte aligned or the size is
0 or not a multiple of 64, and ``overlap`` if a region of the new entry
overlaps a region of another valid entry or either ring. Kind 0 always
succeeds unless busy. Regions of one versioned entry must not overlap each
other either. Kind 3 is ``bad``. A command that fails leaves the entry
unchanged. Only base 0 is checked for a scratch entry.

Register timing
~~~~~~~~~~~~~~~

A register write is performed in one cycle, its write cycle, which is the
cycle before its ``BVALID`` rises. A read takes its value in its read
cycle, the cycle before its ``RVALID`` rises. When no earlier response is
waiting, the write cycle is the cycle after the later of the AW and W
handshakes, and the read cycle is the cycle after the AR handshake. Cycle 0
after reset is the cycle before the AXI4-Lite ready signals first rise.

A read returns the state at the start of its read cycle: it sees writes and
events of earlier cycles and none of its own cycle, so a head advance in
cycle B + 2 is read from read cycle B + 3. The statistics follow their own
rule below.

Program context registers
~~~~~~~~~~~~~~~~~~~~~~~~~

``TRAIN_CTX`` and ``INFER_CTX`` show where the program of each class stands,
and ``TRAIN_LOOP`` and ``INFER_LOOP`` hold its two loop counters. They are
live and can be read at any time, also while a job runs.

An op issues when it leaves the program in order: a unit op when it is
handed to its unit, a LOOP when it executes, END and COMMIT when the job
takes them, and an op refused by the command processor when it fails. A
stopped op that is sent again after a preemption does not issue again. An
op can still issue in the write cycle of ``ABORT``, and none issues after
it. The op index field then reads as follows.

===================================  =============================================
job state                            op index
===================================  =============================================
after reset                          0xFFFF
fetch and preload of a new job       0xFFFF
running, held or preempted           the next op to issue: 0 at first, then the
                                     op after the last op that issued, or the
                                     target of a LOOP that jumps
stopping or ended after an op error  the index of the failing op, as in the
                                     status word
stopping or ended after an abort     the next op to issue after the write cycle
                                     of ``ABORT``, or 0xFFFF if the program
                                     never ran
ended at END or COMMIT               the index of the END or COMMIT, also when a
                                     class flag then ends the job in error
ended by a failed fetch or preload   0xFFFF
===================================  =============================================

The value of an ended job is kept until the next descriptor of the class
arrives, and a failed status write does not change it. Ops already fetched
into the context do not move the index, so while training is preempted it
names the op after the last training op that issued before the hold, and
at the end of a job it is fixed by the program and the outcome alone.

Bits [16] and [17] are the busy flags of loop counters 0 and 1, and the
``*_LOOP`` register holds their values. They follow the LOOP rule of the
Programs section. A LOOP with ``count`` c that finds its counter idle loads
c - 1 and, if that is not 0, decrements it in the same execution, so after
the LOOP the counter reads c - 2 and is busy. Each later execution that
jumps leaves one less, and the execution that falls through leaves the
counter at 0 and idle. For example, c = 3 reads 1, then 0 (busy), then 0
(idle). Both counters of a class read 0 and idle from the arrival of its
next descriptor, also when that fetch fails, and otherwise keep their
values after the job ends.

Statistics
~~~~~~~~~~

Every counter is 64 bits wide, with its low word at ``0x200 + 8 * n`` and
its high word 4 bytes above. A read of the low word returns it and latches
the high word of the same counter in the same read cycle, and a read of the
high word returns the latched word. Each counter has its own latch, and a
high word read before any low word read, or after a clear, returns 0.

==  =====  ==================  ==============================================
n   LO     name                counts
==  =====  ==================  ==============================================
0   0x200  ``CYCLES``          every cycle
1   0x208  ``MAC_ACTIVE``      cycles in which the array multiplies a
                               streamed activation row
2   0x210  ``TILES``           GEMM output tiles written
3   0x218  ``PREEMPTIONS``     inference jobs that start while a training
                               job is active (not a job whose descriptor
                               fetch fails)
4   0x220  ``COMMITS``         training jobs that end committed
5   0x228  ``DISCARDS``        training jobs that end discarded, aborted or
                               in error
6   0x230  ``JOBS_TRAIN``      training jobs ended with any outcome, in the
                               cycle in which the head advances
7   0x238  ``JOBS_INFER``      inference jobs ended, likewise
8   0x240  ``BYTES_LOADED``    16 for every R handshake of a data burst
9   0x248  ``BYTES_STORED``    16 for every W handshake of a data burst
10  0x250  ``AXI_RD_WAIT``     cycles with ``RVALID`` low and at least one
                               read burst open
11  0x258  ``AXI_WR_WAIT``     cycles with ``BVALID`` low and at least one
                               write burst open
12  0x260  ``SPAD_WAIT_GEMM``  scratchpad waits of stager A read, stager B
                               read and array write
13  0x268  ``SPAD_WAIT_VEC``   scratchpad waits of vector read and write
14  0x270  ``SPAD_WAIT_OPT``   scratchpad waits of optimizer read and write
15  0x278  ``SPAD_WAIT_DMA``   scratchpad waits of DMA read and write
16  0x280  ``SPAD_WAIT_CP``    scratchpad waits of the op fetch read
17  0x288  ``BUSY_0_0``        cycles in which unit u holds an op of class c
    to                         (``BUSY_c_u``, n = 17 + 5c + u)
26  0x2D0  ``BUSY_1_4``
==  =====  ==================  ==============================================

A data burst is a burst of a DMA load or store op. Descriptor fetch,
preload and status write bursts are not data. Both classes count in every
counter that does not name one.

* A read burst is open from the cycle after its AR handshake to the cycle
  of its last R handshake, and a write burst from the cycle after its last
  W handshake to the cycle of its B handshake. Bursts of every kind count.
* A scratchpad wait of a group is a cycle in which at least one request
  port of the group presents a request (valid) that the port does not take
  (ready low), seen at the unit side of the port's request slice.
* Units are numbered as the wait-mask bits: 0 DMA load engine, 1 GEMM, 2
  vector, 3 optimizer, 4 DMA store engine. Unit u holds an op of class c
  from the cycle after the handshake of ``op_valid`` and ``op_ready`` on its
  op port to the cycle in which its answer reaches the command processor,
  both included. The training counters are at 0x288 (load), 0x290 (GEMM),
  0x298 (vector), 0x2A0 (optimizer) and 0x2A8 (store), the inference
  counters at 0x2B0 to 0x2D0 in the same order. The inference optimizer
  counter always reads 0. A DMA engine can hold two ops at once, and it
  holds an op of class c in every cycle in which this rule holds for at
  least one of its ops of class c.

Every event belongs to one cycle, the cycle of its handshake for port
events. The value read in read cycle R counts the events of every cycle up
to R - 2 that were counted. An event of cycle t is counted only when bit 0
of ``STATS_FREEZE``, as written up to and including cycle t, is 0, so a
write of 1 in write cycle W leaves out the events from cycle W on, and a
write of 0 in write cycle W counts them again from cycle W on. A write to
``STATS_CLEAR`` in write cycle W sets every counter, every latched high
word and ``INFER_LATENCY_MAX`` to 0, and only events of cycle W and later
count after it. A clear also clears while the counters are frozen. After
reset every counter is 0 and counting starts with cycle 0.

Inference latency
~~~~~~~~~~~~~~~~~

For every inference job the block measures the latency ``D - E`` in
cycles. E is the cycle in which the job becomes eligible, that is, the first
cycle in which the inference ring is not empty and no inference job is
busy (from its descriptor fetch to its head advance):

* For a tail write to an empty ring while no inference job is busy, E is
  the cycle in which the tail write's ``BVALID`` rises, the cycle after its
  write cycle. When no earlier write response is waiting, that is two
  cycles after the later of its AW and W handshakes.
* For a job queued behind another inference job, E is the cycle after the
  head advance of that job. The head advances two cycles after the B
  handshake of the status write, or later while the DMA's scratchpad write
  port still holds requests.

D is the cycle of the AR or AW handshake of the first data burst of any of
the job's DMA ops. ``INFER_LATENCY_MAX`` holds the largest ``D - E`` since
reset or the last clear, and 0 before any. The update is an event of cycle
D under the counting rules above. A job that sends no data burst leaves the
register unchanged, and a freeze or clear between E and D does not change
the job's own measurement. A latency above 2^32 - 1 counts as 2^32 - 1.
A tail write that empties the ring again before the job is fetched, which
can happen only while the fetch is held by a table command or a commit,
ends the measurement.

Rings and descriptors
---------------------

Each class has one ring of ``2^s`` descriptor slots of 64 bytes at its
base. Head and tail are ``s+1``-bit values: the low ``s`` bits index a slot
and bit ``s`` is the wrap bit. The ring is empty when head equals tail and
holds ``(tail - head) mod 2^(s+1)`` jobs. A tail write that would make that
count exceed ``2^s`` is ignored. A write to a ring's base or size takes
effect only while that ring is empty and no job of its class is active; it
then also sets head and tail to 0. Otherwise it is ignored.

A descriptor is copied whole into the job context when its job starts, so
the host may rewrite any slot the head has passed.

=========  ======  ================  =========================================
bytes      type    field             meaning
=========  ======  ================  =========================================
0..3       u32     ``prog_line``     scratchpad line of op 0
4..5       u16     ``preload_ops``   op lines to preload, 0 for none
6..7       u16     ``flags``         [0] raise the completion interrupt
8..15      u64     ``preload_addr``  memory address of the program image,
                                     64-byte aligned
16..47     u32[8]  ``args``          initial argument registers 0..7
48..55     u64     ``user``          not read or written by the block
56..59     u32     ``status``        written by the block at completion
60..63     u32     reserved
=========  ======  ================  =========================================

The status word holds [3:0] outcome, [4] step invalid, [5] write error, [6]
read error, [7] loss saturated, [15:8] error code and [31:16] the op index
of the error (0xFFFF when there is none). Outcomes: 1 done, 2 committed, 3
discarded, 4 aborted, 5 error. Flag bits [6:5] report the job's class
error flags as they stand when the job ends. Bits [4] (step invalid) and [7]
(loss saturated) are reported for training jobs and are 0 for inference
jobs.

Job flow
--------

The descriptor at the head of a class's ring is fetched when the ring is not
empty, no job of that class is active, no table command is pending and (for
inference) no commit is in progress. A job starts in the third cycle after
the R handshake of its descriptor's last beat, or later while the DMA's
scratchpad write port still holds requests, and is active from then until
its head advance (``STATE`` bits 0 and 2). If ``preload_ops`` is not 0 the
program image is copied from ``preload_addr`` to scratchpad lines
``prog_line`` to ``prog_line + preload_ops - 1``. Those lines must lie
inside the class window or the job ends with ``ERR_PRELOAD`` before anything
is written.

When a training job starts, the shadow configuration set is copied to the
active set, the loss and norm registers and the step flags are cleared,
the training class's sticky DMA error flags are cleared, both loop counters
are cleared and the argument registers are loaded from the descriptor. When
an inference job starts, the inference window registers are taken, the
inference class's sticky DMA error flags and both of its loop counters are
cleared, its argument registers are loaded from the descriptor, and the version
table pins the committed bit of every entry. From then until it ends every
read of that job resolves through the pin.

A job ends at ``END``, at ``COMMIT`` (training), at an error, or at an
abort (training). A job that reaches ``END`` or ``COMMIT`` with one of its
class's DMA error flags set ends in error with ``ERR_RD_RESP`` or
``ERR_WR_RESP`` (read first) and the op index of that ``END`` or ``COMMIT``.
A DMA op answers (done, stopped or error) only after every read burst it
issued has returned and its data has been written, so a read error response
always fails the op that issued the burst, stopped or not, and ends its job
in error at that op, also while the job is preempted.

A store answers done only after the response of its last write burst, so a
write error response normally fails the store itself, with ``ERR_WR_RESP``
and the store's op index. The exception is a store that a preemption stops.
It answers once the W beats of its sent bursts have gone, without waiting
for their responses, and an error response that comes after that answer
sets only the class flag. The job is not stopped by it. It runs every op
to its end and then ends in error with ``ERR_WR_RESP`` at the ``END`` or
``COMMIT`` it reaches. Its results are those of the program with the
failing burst's bytes left as the memory made them, also for any later
read of those bytes by the job. The ``END`` or ``COMMIT`` index is
therefore reported only for a training store whose failing burst was open
(from its address handshake to its response) at some time while training
was held, that is, while the inference ring was not empty or an inference
job was active. When a job meets two errors, the first one seen is
reported. When an abort and an error both apply to a training job, the
first one seen decides the outcome (an error and an abort in the same cycle
count the error first), and an abort outranks a step-invalid discard.

Before a job ends, every unit running an op of its class has responded and
every AXI read and write burst of its class has been answered. A DMA load
completes only when every burst it issued, including those issued before a
stop, has landed in the scratchpad.

A descriptor fetch that gets an error response ends the job in error with
``ERR_DESC`` and op index 0xFFFF, and a preload that gets one ends it with
``ERR_RD_RESP`` and op index 0xFFFF. A status write that gets an error
response leaves the outcome as it was, sets ``ERR_INFO`` to ``ERR_DESC``,
raises interrupt cause 3 beside the job's own cause and still advances the
head. A job whose descriptor fetch fails takes none of the start actions (no
configuration copy, flag clear or pin).

When a job ends, the status word is written to the descriptor's bytes 56..59, and only
after that write is answered is the head advanced and the interrupt cause
set. Causes: bit 0 for any inference job end when the descriptor's flag
bit 0 is set, bit 1 for a committed training job with the flag, bit 2 for
a training job ending done, discarded or aborted with the flag, and bit 3
for every job that ends in error whatever its flag. A training job that
reaches ``END`` discards any dirty entries and ends done.

Preemption
----------

An inference job starts while a training job runs. From that cycle no
training op issues, and every unit running a training op is stopped at its
next work-unit boundary. The training job's stopped ops are reissued from
their recorded start index when the inference ring is empty and no
inference job is active, and fetch then continues. No finished work unit is
redone. A commit in progress (drain and flip) is not preempted. An inference
job that becomes ready during it starts after the flip or discard.

Work units are one GEMM output tile, one vector row, one optimizer line
group and one DMA burst that ends at a scratchpad line boundary or a row end.
The vector unit runs its rows in groups of four and stops only where a
group would start, so it stops at the next group boundary rather than the
next row. A stopped or failed unit answers only after every scratchpad read
it has requested has returned.

Training is held from the cycle in which the inference ring becomes not
empty (the write cycle of the tail write) until the inference ring is empty
and no inference job is busy, from its descriptor fetch to its head
advance. The stop of the training class is raised while training is held
and while a training job is stopped by an abort or an error (see "What a
stopped job leaves"), and it is dropped when the hold ends. The stop of
the inference class is raised only while an inference job is stopped by an
error.

A DMA engine applies the stop of a class only to the op of that class that
is issuing bursts, at its next work-unit boundary. Each engine holds up to
two ops, and at most one of them issues bursts at a time (see "DMA
engines"). Stops and errors then resolve as follows:

==========================================  ====================================
case                                        outcome
==========================================  ====================================
op of the stopped class issuing bursts      stops at the next work-unit
                                            boundary, answers ``stopped`` with
                                            the first burst it did not send
op of the stopped class that has issued     runs to its end and answers
every burst                                 ``done``
op of the stopped class that has sent no    answers ``stopped`` with ``next``
burst yet, after its checks and             equal to its own ``start``
resolution pass
op of the other class                       not affected, also when it is held
                                            behind a stopped op
op held behind a failed op of its own       stopped as if its class stop were
class on the same engine                    high
==========================================  ====================================

The training context records every stopped training op, up to two for each
DMA engine and one for each other unit, in the order in which they
answered, with their ``next`` and context. When the hold ends the recorded
ops are sent again, each engine's in that order, before any new training
op issues. An op stopped again before its first burst keeps its place, so
no finished work unit is redone however often a job is preempted. An
inference op that an engine takes behind a stopped training op starts
without waiting for the stopped op's data or responses.

Programs
--------

A program is a sequence of 64-byte op lines in scratchpad. Op ``i`` is at
line ``prog_line + i``. Every op line starts with the same four bytes.

=====  ==============  ===================================================
byte   field           meaning
=====  ==============  ===================================================
0      ``opcode``      0x01 END, 0x02 LOOP, 0x03 COMMIT, 0x10 DMA,
                       0x20 GEMM, 0x30 VEC, 0x40 OPT; any other value is
                       ``ERR_BAD_OP``
1      ``wait_mask``   bit 0 DMA load engine, 1 GEMM, 2 vector,
                       3 optimizer, 4 DMA store engine; bits 7 to 5 are
                       ignored
2      ``flags``       [0] GRAD, [1] BCAST1, [2] BCAST2, [3] CAUSAL,
                       [4] FIRST
3      ``subop``       op-specific
=====  ==============  ===================================================

There are five execution units, numbered as the wait-mask bits. A DMA op
runs on the store engine when its ``subop`` is 1 and on the load engine
otherwise. Ops issue in program order. An op issues only when every
earlier op of the same class sent to each unit in its wait mask has
completed. A DMA store completes only when its last write response has
arrived. A unit's answer reaches the command processor only after all of
that op's scratchpad writes have been granted by their banks, so an op
that waits on a unit reads the results of every earlier op of its class on
that unit.

Ops of one class on one unit run in the order issued. GEMM, vector and
optimizer take a new op only after they have answered the previous one. A
DMA engine takes a second op once the op it is issuing has sent its last
burst, has stopped or has failed, so the data and responses of one op can
still be in flight while the next issues. Its effects still follow op
order: a later load's scratchpad lines are written after every line of an
earlier load of the engine, and a later store's bursts reach memory after
an earlier store's, because each direction uses one AXI ID.

The block does not check scratchpad or memory hazards between units, so a
program must set the wait bits that its data flow needs. Loads and stores
are on different units, so a load and a store that touch the same memory
bytes, or a load into a scratchpad line that a store reads, are ordered
only by a wait bit: the later op must name the earlier op's engine (bit 0
or bit 4), or some op between them must. Without it their order is free
and the result is undefined. ``COMMIT`` and ``END`` wait for every earlier
op whatever their mask.

A scratchpad tensor reference (``ref``) is 8 bytes: ``line`` (u32, line of
row 0), ``pitch`` (u16, lines from one row to the next), ``fmt`` (u8,
0 INT8, 1 INT16, 2 INT32) and ``frac`` (u8, binary point, or the INT8 shift
of a GEMM operand). Row ``r`` starts at line ``line + r * pitch`` and element
``c`` of the row is at byte ``c * size`` counted from the start of that line,
running across as many lines as the row needs. Elements are little-endian
two's complement. A pitch of 0 is legal and makes every row read the same
lines. An op's outputs must not overlap its inputs or each other, with two
exceptions. The optimizer may write ``r1`` in place in accumulate and
``r3 = r1`` and ``r4 = r2`` in update. A vector op other than a table load
may write one output ref equal to one of its row inputs (``r0``, ``r1`` or
``r2`` when not broadcast, never the rstd ref ``r4`` of LayerNorm
backward), equal meaning the same ``line``, ``pitch`` and ``fmt`` with any
``frac``, provided that the pitch is at least the lines of one row, so
that no two rows share a line. The result then equals that of the same op
writing to separate lines. Any other overlap gives undefined results.

Before an op touches memory or scratchpad, every line it reads or writes
(rows times lines per row, through the pitch) must lie inside its class
window ``[base, limit)``, or the op fails with ``ERR_WINDOW``. The command
processor clamps both window registers to the scratchpad size when it hands
an op to a unit, so a line at or past the scratchpad size is always outside
the window. A reserved field that is not zero is ignored. An op line
fetched from outside the class window ends the job with ``ERR_WINDOW``.

An op that the command processor refuses itself (an unknown opcode, an op
not allowed in the class, a LOOP count of 0, an op line outside the window)
fails only when every earlier op of its class has completed, as if it had
a full wait mask. An op is checked in this order, and the first failure is
the one reported:
class, fields (``ERR_BAD_OP``), window, tensor entry resolution
(``ERR_ENTRY``, ``ERR_VER_WRITE``, ``ERR_BOUNDS``, ``ERR_ABS_READ``), function
tables (``ERR_NO_TABLE``). A field that the op does not use (``entry`` without
``mflags[0]``, ``arg`` without ``mflags[1]``) is not checked.

END and COMMIT have no fields. ``COMMIT`` in an inference program fails
with ``ERR_CLASS``.

LOOP
~~~~

=========  ======  ===========  =================================================
bytes      type    field        meaning
=========  ======  ===========  =================================================
3          u8      ``subop``    [0] selects loop counter 0 or 1
4..5       u16     ``target``   op index of the first op of the body
6..7       u16     ``count``    times the body runs, 1 or more
16..47     i32[8]  ``step``     added to argument register i each time
=========  ======  ===========  =================================================

When a LOOP op is reached, ``step[i]`` is added to ``arg[i]`` for every i
(wrapping 32-bit). Then, if counter L is idle, it is loaded with
``count - 1`` and marked busy. If the counter is 0 it is marked idle and
execution falls through, otherwise it is decremented and execution continues
at ``target``. A count of 0 is ``ERR_BAD_OP``. Loop ops do not wait on units.

DMA
~~~

=========  =====  ================  ===================================================
bytes      type   field             meaning
=========  =====  ================  ===================================================
3          u8     ``subop``         0 load (memory to scratchpad), 1 store
4          u8     ``mflags``        [0] through a tensor entry, [1] add an argument
5          u8     ``entry``         tensor entry, 0 to 63
6          u8     ``arg``           argument register, 0 to 7
8..15      u64    ``mem_offset``    offset into the entry, or the address
16..19     u32    ``mem_pitch``     bytes between memory rows, multiple of 16
20..23     u32    ``row_bytes``     bytes per row, 1 to 65,535
24..25     u16    ``rows``          rows, 1 or more
26..27     u16    ``spad_pitch``    lines between scratchpad rows
28..31     u32    ``spad_line``     scratchpad line of row 0
=========  =====  ================  ===================================================

The effective offset is ``mem_offset`` plus the sign-extended argument
register when ``mflags[1]`` is set. It must be a multiple of 16 or the op
fails with ``ERR_BAD_OP``. The footprint is ``[off, off + (rows - 1) *
mem_pitch + row_bytes)``. With ``mflags[0]`` set the address is the resolved
base of the entry plus the offset, and the footprint must end within the
entry size (``ERR_BOUNDS``). A store must go through an entry
(``ERR_BAD_OP`` otherwise). A load without an entry uses the offset as an
absolute address, and fails with ``ERR_ABS_READ`` if its footprint overlaps
either region of any versioned entry.

A load copies row ``r``, bytes ``[0, row_bytes)`` at memory address
``addr + r * mem_pitch``, to the scratchpad lines from ``spad_line + r *
spad_pitch`` on, and writes the rest of the row's last line as zero. A store
copies the same bytes from scratchpad to memory. A read error response
fails the op with ``ERR_RD_RESP``. A write error response fails the op with
``ERR_WR_RESP`` if the op has not yet completed. Every read and write burst
carries its job class, and any error response sets that class's sticky
read or write error flag. A job whose class flag is set when it ends ends in
error with that code, and a training step with either flag set is never
committed.

DMA engines
~~~~~~~~~~~

The load engine issues AR bursts and writes the scratchpad, and the store
engine reads the scratchpad and issues AW and W bursts. They run at the same
time, so the AXI port carries reads and writes at once. Up to 16 read and
16 write bursts are outstanding, counted over both ops of an engine and the
descriptor fetch, preload and status write bursts, which go ahead of data
bursts in their direction. The two engines resolve tensor entries through
the version table one at a time, in turn.

Each engine holds up to two ops, of either class, from its op handshake to
its answer. It takes a new op while it holds fewer than two and neither of
them is being checked, resolved or issuing bursts. An engine answers its
ops in the order it took them:

=========  ==============================================================
answer     when
=========  ==============================================================
done       load: every burst has returned and every line has been written
           to the scratchpad; store: the write response of its last burst
           has arrived
stopped    load: as for done, for the bursts sent before the stop; store:
           every W beat of its sent bursts has been sent
error      as for stopped, after the first error response of the op or
           the fault found by its checks
=========  ==============================================================

A read error response fails the load that issued the burst, and a write
error response fails its store if the store has not answered yet. A failed
op sends no further burst, and the op of the same class held behind it on
the same engine is stopped. Write responses of a stopped or failed store
can arrive after its answer and then set only the class flag.

GEMM
~~~~

=========  =====  ================  ===================================================
bytes      type   field             meaning
=========  =====  ================  ===================================================
3          u8     ``subop``         mode: 0 A x B, 1 A^T x B, 2 A x B^T
4..5       u16    ``m``             rows of the result, 1 or more
6..7       u16    ``n``             columns of the result, 1 or more
8..9       u16    ``k``             inner dimension, 1 or more
10..11     i16    ``m0``            requantization multiplier
12         u8     ``out_fmt``       0 INT8, 1 INT16, 2 INT32
13         u8     ``out_shift``     0 to 63
16..23     ref    ``a``             INT8 or INT16, ``frac`` is the INT8 shift
24..31     ref    ``b``             INT8 or INT16, ``frac`` is the INT8 shift
32..39     ref    ``c``             result, ``fmt`` must equal ``out_fmt``
=========  =====  ================  ===================================================

A stored operand element is widened to 16 bits: INT8 is sign-extended and
shifted left by its ``frac`` (0 to 8), INT16 is taken as it is and its
``frac`` must be 0. With ``A'`` and ``B'`` the stored matrices:

* A x B: ``a(m,k) = A'[m][k]``, ``b(k,n) = B'[k][n]``
* A^T x B: ``a(m,k) = A'[k][m]``, ``b(k,n) = B'[k][n]``
* A x B^T: ``a(m,k) = A'[m][k]``, ``b(k,n) = B'[n][k]``

``acc(m,n) = sum over k of a(m,k) * b(k,n)``, exact in 48 bits, and
``C[m][n] = sat_out(rnd(acc * m0, out_shift))``. Any saturation sets the
op's ``sat`` result. Rows ``m`` and columns ``n`` of ``C`` outside the
result are never written, and bytes of a written line past column ``n - 1``
keep their old value. Output tiles are ``ARRAY x ARRAY``, numbered row of
tiles first: tile ``t`` covers rows from ``(t / nt) * ARRAY`` and columns
from ``(t mod nt) * ARRAY`` with ``nt = ceil(n / ARRAY)``.

Vector
~~~~~~

=========  ======  ==========  =======================================================
bytes      type    field       meaning
=========  ======  ==========  =======================================================
3          u8      ``subop``   function, table below
4..5       u16     ``rows``    rows, 1 or more
6..7       u16     ``cols``    elements per row, 1 or more
8..55      ref[6]  ``r0..r5``  operands, per function
56..59     i32     ``c0``      constant
60..63     i32     ``c1``      constant
=========  ======  ==========  =======================================================

With BCAST1 (or BCAST2) set, ``r1`` (or ``r2``) is one row used for every
row. LayerNorm's ``gamma`` and ``beta`` are always one row. Each output row
is written as whole lines, with the bytes past the row end set to zero.

=====  ===========  ==================  ==================  ========================
code   function     reads               writes              constants
=====  ===========  ==================  ==================  ========================
0      add          r0 x, r1 y          r3 x + y
1      sub          r0 x, r1 y          r3 x - y
2      mul          r0 x, r1 y          r3 x * y
3      scale        r0 x                r3 x * c0           c0 Q16.16
4      convert      r0 x                r3 x
5      softmax fwd  r0 s                r3 a                c1 causal offset
6      softmax bwd  r0 a, r1 da         r3 ds               c1 causal offset
7      LN fwd       r0 x, r1 gamma,     r3 y, r4 xhat,      c0 eps, c1 1/cols
                    r2 beta             r5 rstd
8      LN bwd       r0 dy, r1 gamma,    r3 dx               c1 1/cols
                    r2 xhat, r4 rstd
9      GELU         r0 x                r3 gelu, r4 gelu'
10     MSE          r0 x, r1 t          r3 dx               c0 k
11     table load   r0 image            function table      c0 table id
=====  ===========  ==================  ==================  ========================

``rows`` and ``cols`` must be at least 1 for every function except table
load, which ignores them. A table load with ``c0`` outside 0 to 3 is
``ERR_BAD_OP``. It checks the header line against the window first, then the
header, then the entry lines, and any failure leaves the shadow bank
invalid. After reset bank 0 of every table is active and invalid, so the
first load writes bank 1.

The optimizer and MSE functions are training-only (``ERR_CLASS`` in an
inference program). Rows are the work units. Row ``r`` of a stopped op is
either fully written or not written at all. Rows are processed in groups of
four from the start row, and a stop takes effect where a group would start,
so ``next`` of a stopped vector op is the start row plus a multiple of four.

Optimizer
~~~~~~~~~

=========  ======  ==========  ===================================================
bytes      type    field       meaning
=========  ======  ==========  ===================================================
3          u8      ``subop``   0 accumulate, 1 update
4..7       u32     ``count``   elements, 1 or more
8..55      ref[6]  ``r0..r5``  operands (only ``line`` and ``frac`` are used)
=========  ======  ==========  ===================================================

Operands are flat arrays from their ``line``. Accumulate reads the INT32
gradient ``r0`` and the INT32 accumulator ``r1``, and writes ``r1``. Update
reads the INT32 accumulated gradient ``r0`` (binary point ``r0.frac``), the
Q16.16 master ``r1`` and the Q16.16 momentum ``r2``, and writes the new
master to ``r3``, the new momentum to ``r4`` and the INT16 working copy,
binary point ``r5.frac`` (at most 16, else ``ERR_BAD_OP``), to ``r5``. A line group is 32 elements. Elements
past ``count`` are not written. Both functions fail with ``ERR_CLASS`` in an
inference program.

Element formats and rounding
----------------------------

One rounding rule is used everywhere: ``rnd(x, s) = x`` when ``s = 0``, and
``floor((x + 2^(s-1)) / 2^s)`` otherwise, on exact integers (round to
nearest, ties toward plus infinity). ``sat_w(x)`` clamps to the signed
``w``-bit range, and ``sat_out`` to INT8, INT16 or INT32 by format. Every
clamp that changes a value is a saturation.

The vector unit and the optimizer compute on Q16.16 values (signed 32-bit,
16 fraction bits). ``mulq(a, b) = sat_32(rnd(a * b, 16))``.

Loading element ``e`` of format ``fmt`` and binary point ``f``:
``x = sat_32(e * 2^(16 - f))`` when ``f <= 16``, else ``x = rnd(e, f - 16)``.
Storing ``x`` with format ``fmt`` and binary point ``f``:
``sat_out(x * 2^(f - 16))`` when ``f >= 16``, else
``sat_out(rnd(x, 16 - f))``.

Function tables
---------------

A table image starts on a scratchpad line with a header line, followed by
entry lines.

=======  =====  ================================================
bytes    type   field
=======  =====  ================================================
0..3     u32    magic 0x54424C53
4        u8     table id: 0 exp, 1 reciprocal, 2 rsqrt, 3 GELU
5        u8     ``n``, entries, 1 to 64
6        u8     ``s``, segment width is ``2^s`` in Q16.16 units, 0 to 24
7        u8     policy below the range: 0 clamp, 1 zero, 2 identity
8        u8     policy above the range
12..15   i32    ``x0``, input of entry 0, Q16.16
=======  =====  ================================================

Entry ``i`` holds ``v_i`` and ``d_i`` (i32 each, 8 bytes, 8 per line) for exp,
reciprocal and rsqrt, and ``v_i, d_i, w_i, e_i`` (16 bytes, 4 per line) for
GELU, where ``w`` and ``e`` give the derivative. An image with another magic,
another id than ``c0``, ``n`` of 0 or over 64, ``s`` over 24 or a policy
over 2 fails the load with ``ERR_BAD_TABLE``.

Lookup of ``x``: ``u = x - x0`` (exact), ``i = floor(u / 2^s)``,
``f = u - i * 2^s``. For ``0 <= i < n`` the value is
``sat_32(v_i + rnd(d_i * f, s))``, and the GELU derivative is
``sat_32(w_i + rnd(e_i * f, s))``. For ``i < 0`` the lower policy applies
and for ``i >= n`` the upper one: clamp gives ``v_0`` (``w_0``) below and
``sat_32(v_{n-1} + d_{n-1})`` (``sat_32(w_{n-1} + e_{n-1})``) above, zero
gives 0, identity gives ``x`` for values and 65,536 for the derivative.

Each class has its own two banks of every table. A load by a class writes
its shadow bank, marks it valid and makes it the active bank for every
later op of that class. A load that fails leaves the shadow bank invalid
and the active bank unchanged. An op latches the active bank of each table
it uses when it starts and keeps it to its end, also across a stop and
resume, so a load never changes an op already started. An op whose active
bank of a needed table is not valid fails with ``ERR_NO_TABLE``. Softmax
forward needs exp and reciprocal, LayerNorm forward needs rsqrt, and GELU
needs GELU.

Vector functions
----------------

In every function, elements are loaded to Q16.16 as above and results are
stored with the output reference's format. ``x_j`` is element ``j`` of the
current row. Row sums are exact.

Add, sub, mul, scale, convert:
``sat_32(x + y)``, ``sat_32(x - y)``, ``mulq(x, y)``, ``mulq(x, c0)``, ``x``.

MSE: ``d_j = sat_32(x_j - t_j)``, ``dx_j = mulq(d_j, c0)``, and ``d_j^2`` is
added to the 64-bit unsigned loss register, which saturates at
``2^64 - 1`` and sets the loss flag.

GELU: ``gelu_j`` and ``gelu'_j`` are the GELU table's value and derivative
at ``x_j``.

Softmax forward. Element ``j`` of row ``r`` is valid when CAUSAL is clear,
or when ``j <= r + c1`` (``c1`` signed). Invalid elements are written as 0
and are not read. Over the valid elements: ``m = max x_j``,
``e_j = exp(sat_32(x_j - m))`` from the exp table, and ``S = sum e_j``. If
``S <= 0`` the row is written as zeros. Otherwise ``p`` is the index of the
most significant 1 of ``S``, ``q = floor(S * 2^(16 - p))`` (so
``2^16 <= q < 2^17``), ``r = recip(q)`` from the reciprocal table, and
``a_j = sat_32(rnd(e_j * r, p))``. A row with no valid element is written as
zeros.

Softmax backward, with the same validity: ``g_j = rnd(a_j * da_j, 16)``,
``G = sat_32(sum g_j)``, ``ds_j = mulq(a_j, sat_32(da_j - G))``, invalid
elements written as 0.

LayerNorm forward. ``c1`` is ``round(2^31 / cols)`` as an unsigned number.
``mean = sat_32(rnd(sum x_j * c1, 31))``, except that a row whose elements
are all equal has ``mean = x_0``. ``d_j = sat_32(x_j - mean)``,
``V = sum rnd(d_j^2, 16)``, ``var = sat_32(rnd(min(V, 2^47 - 1) * c1, 31))``,
``v = sat_32(var + c0)``. If ``v <= 0`` the op fails with ``ERR_BAD_OP``.
With ``p`` the index of the most significant 1 of ``v`` and ``h =
floor((p - 16) / 2)``, the normalized input is ``q = floor(v * 2^(-2h))``
(so ``2^16 <= q < 2^18``) and ``t = rsqrt(q)`` from the rsqrt table. Then
``rstd = rnd(t, h)`` when ``h >= 0`` and ``sat_32(t * 2^(-h))`` otherwise,
``xhat_j = sat_32(rnd(d_j * t, 16 + h))`` and
``y_j = sat_32(mulq(gamma_j, xhat_j) + beta_j)``. ``rstd`` is written as
element 0 of line ``r5.line + r * r5.pitch`` with the rest of the line zero.

LayerNorm backward. ``rstd`` is element 0 of line ``r4.line + r * r4.pitch``.
``g_j = mulq(dy_j, gamma_j)``, ``A = sum g_j``,
``B = sum rnd(g_j * xhat_j, 16)``, ``m1 = sat_32(rnd(A * c1, 31))``,
``m2 = sat_32(rnd(sat_48(B) * c1, 31))``,
``dx_j = mulq(rstd, sat_32(sat_32(g_j - m1) - mulq(xhat_j, m2)))``.

Any saturation in a vector function sets the op's ``sat`` result. This
includes element loads, the ``sat_32`` of every table lookup (the
clamp-above value too), the loss register saturating and the ``2^47 - 1``
clamp of LayerNorm, but not the choice of a table's range policy. The
all-equal LayerNorm rule compares the loaded Q16.16 values.

Optimizer arithmetic
--------------------

Accumulate: ``acc = g`` with FIRST set, else ``acc = sat_32(acc + g)``.

Update, with ``lr``, ``mu`` and ``scale`` from the active configuration
set and ``f = r0.frac``:

* ``gs = sat_32(rnd(g * scale, f))``
* ``v' = sat_32(mulq(mu, v) + gs)``
* ``w' = sat_32(w - mulq(lr, v'))``
* ``wc = sat_16(rnd(w', 16 - r5.frac))`` (``r5.frac`` at most 16)
* the norm register (64-bit unsigned) gains ``gs^2`` and saturates at
  ``2^64 - 1``

Any saturation in the optimizer sets the step-invalid flag of the training
job. In a GEMM or vector op with the GRAD flag in a training job, a
saturation also sets it. Commit discards a step whose flag is set.

Tensor version table
--------------------

Each of the 64 entries is invalid, scratch or versioned. A scratch entry has
one region at base 0 that every access uses. A versioned entry has two
regions, a committed bit and a dirty bit. Resolution of an access through
an entry:

===========  ==========  =================================================
class        access      region
===========  ==========  =================================================
training     read        committed
training     write       not committed, and the dirty bit is set
inference    read        the pinned version
inference    write       fails with ``ERR_VER_WRITE``
===========  ==========  =================================================

An access through an invalid entry fails with ``ERR_ENTRY``.

COMMIT waits for every earlier training op and for every outstanding
training write response. Then, in one cycle, if the step-invalid flag and
both training error flags are clear and no abort is pending, the committed
bit of every dirty entry flips; otherwise nothing flips. Every dirty bit is
cleared either way, and the job ends committed or discarded.

Aborts and errors
-----------------

A write of 1 to ``ABORT`` while a training job is active sets the abort
pending flag. If it is seen before the flip cycle of a commit, the step is
discarded: every unit running a training op is stopped, the job waits until
they have responded and the training writes have drained, clears the dirty
bits and ends aborted. An abort written in or after the flip cycle finds the
step committed and has no effect. A preempted training job is aborted
without being resumed. An abort with no training job active is ignored.

An error in a training op ends the training job in error the same way,
discarding its step. An error in an inference op ends that job in error and
leaves the training context unchanged.

``ERR_INFO`` holds the class, code and op index of the error taken last. A
job takes an op error when the op answers, a flag error at its ``END`` or
``COMMIT``, a fetch or preload error when it is answered, and a failed
status write when it is answered. Each of these falls after the error
response on the bus and no later than the job's own status write. When both
classes take an error in one cycle, the inference error is kept. A job that
has taken an abort takes no later error, so it leaves ``ERR_INFO`` as it
was, although its status word may carry the flag of a later error response.

What a stopped job leaves
~~~~~~~~~~~~~~~~~~~~~~~~~

Once a job has taken an abort or an error, none of its ops issues. Every
other op of the job that is running is stopped at its next work-unit
boundary as under preemption and is never resumed, and a failing DMA op
sends no further burst. A table load is one work unit and is not stopped.
Ops of other units issued ahead of the failing op, and ops behind it that
issued before the error was taken, may therefore have run in full, in part
or not at all. A run of the program
from the job's start without the abort or the error is called the full run
below. When the job ends:

* Every memory byte that a store of the job can reach holds either its value
  from before the job or a value that a store of the job writes there in the
  full run or in the run up to the error. The bytes of a burst answered with
  an error are as the memory left them. The scratchpad lines that the job
  writes are unspecified.
* ``TABLE_STATUS`` of the job's class shows the state after the first ``k``
  table loads of the job in program order. ``k`` is at least the number of
  loads ahead of the failing op (0 after an abort) and at most the number in
  the full run.
* ``LOSS`` and ``NORM`` hold the sums over the work units that ran, so each
  lies between 0 and its value after the full run. ``STEP_FLAGS`` bits 0 to
  2 and status word bits 4 and 7 can be set only where the full run or the
  run up to the error sets them.
* The status word bits [6:5] and ``STEP_FLAGS`` bits [4:3] (training) or
  [6:5] (inference) hold the class flags as they stand at the end. The flag
  of the error that ended the job is set.
* The ``TILES``, ``BYTES_LOADED`` and ``BYTES_STORED`` counters have grown
  by at least 0 and at most what the full run adds. The ``COMMITS``,
  ``DISCARDS`` and job counters follow the outcome exactly.

The outcome, code and op index of the status word, ``ACT_*`` and the
tensor table are exact, and the job changes no committed region.

Error codes
-----------

=====  ==================  ===============================================
code   name                cause
=====  ==================  ===============================================
0x01   ``ERR_BAD_OP``      unknown opcode, field out of range
0x02   ``ERR_WINDOW``      scratchpad line outside the class window
0x03   ``ERR_ENTRY``       tensor entry invalid or of the wrong kind
0x04   ``ERR_BOUNDS``      footprint past the entry size
0x05   ``ERR_VER_WRITE``   inference write to a versioned entry
0x06   ``ERR_ABS_READ``    absolute read overlapping a versioned region
0x07   ``ERR_RD_RESP``     AXI read error response
0x08   ``ERR_WR_RESP``     AXI write error response
0x09   ``ERR_NO_TABLE``    function table never loaded
0x0A   ``ERR_BAD_TABLE``   table image header invalid
0x0B   ``ERR_CLASS``       op not allowed in this class
0x0C   ``ERR_PRELOAD``     program preload outside the class window
0x0D   ``ERR_DESC``        descriptor fetch or status write failed
=====  ==================  ===============================================

Where requests meet
-------------------

* Scratchpad banks. Each requester port queues up to two requests, and
  each bank serves one queued request a cycle, round-robin among the ports.
  A write granted in an earlier cycle is seen by every later read. The
  order between requests of different ports that are in flight at the same
  time is free, and programs must not depend on it. A read returns its line
  5 to 41 cycles after the port took it, in request order per port.
* Doorbell against completion. A tail write and a head update in the same
  cycle both take effect. The job count is computed from the new values.
* Abort against commit. An abort written before the flip cycle wins and the
  step is discarded. An abort written in or after it has no effect.
* Inference start against commit. An inference job whose descriptor arrives
  during the drain or the flip starts after the flip or discard, so its pin
  holds only old or only new versions.
* Table load against an op in flight. The op keeps the bank it latched. A
  load by the other class never touches this class's banks.
* Load against store. A load and a store on the same memory bytes, or a
  load writing a scratchpad line that a store reads, run on two units and
  are ordered only by a wait bit (see "Programs"). Without one the order is
  free, burst by burst, and the result is undefined.
* Two classes. Ops of different classes are not ordered against each other.
  Where one writes a scratchpad line or memory byte that an op of the other
  class reads or writes, the result is undefined.
* Two ops on one engine. The later op's bursts follow the earlier op's in
  their direction, its lines are written after the earlier load's, and its
  answer comes after the earlier op's answer.
* Stop against a held op. A class stop never reaches an op of the other
  class, nor an op that has issued every burst. An op that sees it before
  its first burst answers stopped at its own start.
* Read and write channels. The block orders no read after a write on the
  bus. A store completes only at its last write response, so an op that
  waits on the store engine reads what the store wrote.
* Register write against a step boundary. A write to the shadow
  configuration set takes effect when the next training job starts. A write
  in the cycle in which a training job starts is seen by that job.
* Reset. Everything in flight is dropped. Scratchpad contents are kept.
