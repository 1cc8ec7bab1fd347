DMA
===

The DMA (``snr_dma``) moves 2-D blocks between AXI memory and the
scratchpad for the DMA ops of both job classes, and serves the command
processor's control port (descriptor fetch, status write-back and program
preload). It is the block's only AXI4 manager. It contains two execution
units: the load engine (memory to scratchpad, AR and R) and the store
engine (scratchpad to memory, AW, W and B). Each has its own op port, stop
and answer, so a load and a store run at the same time and the AXI port
carries reads and writes at once. The op format, the checks that the
specification names and the AXI rules are in the interface specification,
sections "DMA", "DMA engines", "Ports" and "Tensor version table". This
note covers how the unit is built and the choices that the specification
leaves to it.

Structure
---------

Each engine is an op front end and an address generator. The read path
sits under the load engine and the write path under the store engine:

* ``snr_dma_op`` (one per engine, ``STORE`` selects the direction) takes
  an op, checks it, resolves it once through the version table, computes
  the start position, keeps the two op records and answers in order.
* ``snr_dma_agen`` (one per engine) walks the issuing op row by row and
  cuts it into bursts, one burst a cycle.
* ``snr_dma_rd`` issues read bursts, tracks them in order, assembles
  returned beats into scratchpad lines and writes them.
* ``snr_dma_wr`` queues store bursts, reads the scratchpad lines they
  need, issues the write bursts, sends the W beats and tracks B responses
  per class.
* ``snr_dma_ctl`` turns control requests into bursts and answers them.

The two front ends share the version-table port through a round-robin
arbiter (``snr_rr_arb``) with one request in flight, and the answer goes
back to the engine that asked. Load bursts and control reads enter the AR
output register, and store bursts and status writes the AW output
register. A control burst wins when both are ready. A store burst first
waits in a queue of four in the write path (see "Stores"). Every burst
that enters an output register is pushed at the same time into the queue
that follows it to its last data beat (reads) or its B response (writes).
These queues are 16 deep, so they set the limit of 16 read and 16 write
bursts in flight, counted over both ops of an engine and the control port.
The depths of the other queues are parameters of ``snr_dma``
(``SPAD_W_DEPTH`` 4, ``LINE_DEPTH`` 8 and ``PEND_DEPTH`` 4), which the
shipped builds leave at these values.

::

   load op port  --> snr_dma_op --> snr_dma_agen --> snr_dma_rd --> AR / R
                        |                     ^          |
                        +-- version table --+ |          +--> scratchpad write port
                        |      (arbiter)     | |
   store op port --> snr_dma_op --> snr_dma_agen --> snr_dma_wr --> AW / W / B
                                               |          |
   control port  --> snr_dma_ctl --------------+          +--> scratchpad read port

Ports
-----

===============================  ======  ==================================================
port                             dir     use
===============================  ======  ==================================================
``m_axi_*``                      man     AXI4, 128-bit data, ID 0 in both directions
``cp_ld_op_*`` / ``ld_cp_op_*``  in/out  load engine op, valid/ready
``cp_ld_stop[c]``                in      stop level of class ``c`` for the load engine
``ld_cp_rsp_*``                  out     one-cycle answer per load op
``cp_st_op_*`` / ``st_cp_op_*``  in/out  store engine op, valid/ready
``cp_st_stop[c]``                in      stop level of class ``c`` for the store engine
``st_cp_rsp_*``                  out     one-cycle answer per store op
``ld_cp_busy``, ``st_cp_busy``   out     the engine holds an op, from its handshake to its answer
``cp_dma_ctl_*``                 in      control request, valid/ready, one at a time
``dma_cp_ctl_rsp_*``             out     one-cycle answer per control request
``dma_cp_wr_pending[c]``         out     class ``c`` has write bursts without a B response
``dma_cp_rd_pending[c]``         out     class ``c`` has read bursts or lines in flight
``dma_cp_wr_err[c]``             out     sticky, a write burst of class ``c`` got SLVERR or DECERR
``dma_cp_rd_err[c]``             out     sticky, a read beat of class ``c`` got SLVERR or DECERR
``cp_dma_flag_clear[c]``         in      clears both sticky flags of class ``c``
``dma_tt_*`` / ``tt_dma_*``      out     resolution request and answer, once per op
``dma_spad_r_*``                 out     scratchpad read port (``DMA_R``), store engine
``dma_spad_w_*``                 out     scratchpad write port (``DMA_W``), load engine and preloads
``dma_cp_ld_beat``               out     R handshake of a data beat of a load
``dma_cp_st_beat``               out     W handshake of a data beat of a store
``dma_cp_data_burst[c]``         out     AR or AW handshake of a data burst of class ``c``
===============================  ======  ==================================================

No ready is high while ``rst_n`` is low, and the op, control and
resolution ports take nothing until the first clock edge after reset.

Op handling
-----------

Each engine holds up to two ops, of either class, in two records kept in
op order. The newest op is the issuing op while it is checked, resolved
and sends its bursts. It leaves the issue stage when it has sent its last
burst, has stopped or has failed, and its record then waits for its data
or responses. ``*_op_ready`` is high when the issue stage is free and
fewer than two records are held, so the next op is taken in the cycle
after the issuing op leaves, and its bursts follow after its own check and
resolution while the older op's data is still in flight. A store leaves
the issue stage only when no burst of it waits in the store queue.

Answers leave in op order, one a cycle at most, from the oldest record:

* a load, when every burst it sent has returned its last beat and every
  line it assembled has been taken by the scratchpad write port,
* a store that is done, when the B response of its last burst has arrived,
* a stopped or failed store, when every W beat of its sent bursts has gone
  (its B responses are not waited for),
* an op that failed its checks or its resolution, at once once it is the
  oldest.

A younger op that is ready to answer waits for the older one, so an op
that fails its checks behind a long move answers after that move.

Every burst and every queued scratchpad line carries the record of its op,
so the last R beat, the last W beat and the B response of a burst, and a
line leaving the scratchpad queue, are counted against the right op.

The unit checks the op in this order. The first failing check answers with
its code, and no burst is issued and nothing is written. A field or window
error is answered five cycles after the handshake when no older op is
held.

#. ``ERR_BAD_OP``: on the load engine a subop other than 0, on the store
   engine a subop other than 1, ``rows`` of 0, ``row_bytes`` of 0 or above
   65,535, ``mem_offset`` or ``mem_pitch`` not a multiple of 16, a store
   without ``mflags[0]``, an entry above 63 with ``mflags[0]``, a start
   outside the op (see below), or an absolute footprint that ends past
   ``2^40``.
#. ``ERR_WINDOW``: ``spad_line`` below ``win_base``, or ``spad_line +
   (rows - 1) * spad_pitch + ceil(row_bytes / 64)`` above ``win_limit``. The
   whole op is checked, whatever its start.
#. The version table answer: ``ERR_ENTRY``, ``ERR_VER_WRITE``,
   ``ERR_BOUNDS`` or ``ERR_ABS_READ``, in the order given in the version
   table note.

``mflags[1]`` and the ``arg`` field are ignored, because the command
processor has already added the argument into ``mem_offset``. Reserved
bytes are ignored.

The footprint length sent to the table is ``(rows - 1) * mem_pitch +
row_bytes``. An offset or a length that does not fit in 40 bits is sent as
all ones, so a move through an entry fails the size check with
``ERR_BOUNDS``. The table answers with the region base (0 for an absolute
read), and the first byte of row ``r`` is at ``base + mem_offset + r *
mem_pitch``. With an entry that sum stays below ``2^40`` because the table
accepts no region that ends past it.

A move through an entry takes 11 cycles from the handshake to its first AR
or AW, and an absolute read 28 cycles, most of them in the table's scan.
When both engines ask the table in the same cycle, one waits for the
other's answer.

Work units and the start index
------------------------------

``start`` and ``next`` hold ``{row, offset}``: bits [31:16] are the row and
bits [15:0] the byte offset within the row, always a multiple of 64. A
start is valid when its row is below ``rows``, its offset is below
``row_bytes`` and a multiple of 64. Any other start is ``ERR_BAD_OP``. The
move then covers the rest of that row from the offset and every later
row, and a run from ``next`` continues exactly where the stopped run ended.

``next`` is 0 in done and error answers, and ``ctx`` and ``sat`` are always
0.

Rows are moved in order. Where rows overlap (a memory pitch or a scratchpad
pitch smaller than the row), the later row's bytes are the result,
including the zero tail of a load.

Bursts
------

From a position ``(r, o)`` in the op, a burst covers the row bytes from
``o`` up to the nearest of:

* the end of the row,
* the next 4 KB boundary of its memory address,
* the line boundary ``o - (o mod 64) + 256``, or ``o - (o mod 64) + 64``
  when a stop is pending.

A burst therefore ends on a scratchpad line boundary or a row end, unless a
4 KB boundary falls inside a line. It has ``ceil(len / 16)`` beats and never
more than 16. A memory row is only 16-byte aligned, so after a 4 KB split
the next burst starts inside a line. It is cut short at the line boundary
and bursts are line-aligned again from there. A row of any length starts a
new burst, so no burst spans two rows.

This is also the work unit. Every burst that ends on a line boundary or a
row end completes a unit. A burst that ends at a 4 KB split inside a line
does not.

Loads
-----

Read beats are assembled into 64-byte lines in the order they return.
Bytes of the last beat past the row end are dropped, and a row's last line
is written with zeros past the row end. Every scratchpad write is a full
line with a full mask, so the scratchpad never does a read-modify-write for
the DMA. Lines go through a queue of four to the write port, and ``RREADY``
is low only when a beat would complete a line and the queue is full.

Rows start on a line, so a burst that starts inside a line continues a line
whose first beats came from the burst before it. The partial line is held
in the unit. Control bursts keep their own line buffer, because a
descriptor fetch or a preload can fall between two such bursts.

Queued lines carry their op's record and class. A load answers done when
its last burst has returned and every one of its own lines has been taken
by the scratchpad, whatever lines of the next op or of a preload follow
them in the queue.

Stores
------

Store bursts from the address generator enter a queue of four in the
write path, and the lines that each burst touches (at most four) are
requested from the scratchpad as it enters. The burst leaves the queue for
the AW register when one of the 16 write slots is free. When 16 writes are
open, a B response frees a slot and the next burst's lines are already
read, so the scratchpad latency is not part of the write loop. Without the
queue, rows of one or two beats lost about 13% against 16 bursts at a
memory latency of 50 cycles.

Lines go through a line queue of eight. Read data has no backpressure, so
a line is requested only with a queue slot reserved for it. A line shared
by the two bursts of a 4 KB split is read once for each. Nothing in the
unit depends on the scratchpad read latency (``SPAD_RD_LAT``). Eight lines
cover a latency of up to 32 cycles at full rate. Bank conflicts can stretch
a read to about 41 cycles, and a store then runs below 16 bytes a cycle
until the conflicts clear. A stopped store answers only after the lines of
its dropped bursts have returned and been discarded, so no stale line
reaches the next op. W beats carry
full strobes, except the last beat of a row, whose strobes cover only the
row's bytes.

W beats follow the order in which bursts entered the AW register. They do
not wait for ``AWREADY``, so W can be accepted before its AW. A store
answers done only when the B response of its last burst has arrived.

Stop
----

``cp_ld_stop[c]`` and ``cp_st_stop[c]`` are levels, one per class. Each
engine samples them a cycle late and applies the bit of the issuing op's
class to the issuing op only, at its next work-unit boundary. An op that
has left the issue stage is never stopped, and an op of the other class
never sees the stop. An inference op taken behind a training op that has
sent all its bursts therefore runs to its end while the training stop is
up, and the training op answers done when its data or responses are in.

Once the issuing op sees a stop, its address generator issues no burst
that starts on a line boundary. If its position is inside a line (after a
4 KB split), it issues one short burst up to the line boundary or the row
end first. The op then leaves the issue stage and answers ``RSP_STOPPED``
in its turn, with ``next`` set to that position:

* a load when every burst it sent has returned and its lines have been
  taken by the scratchpad,
* a store when every W beat of its sent bursts has gone. Its B responses
  are not waited for. A write error among them sets the class flag only,
  as described under "Errors during a move".

If the stop drops before the op reaches a line boundary, the op goes on.

A store can have bursts in its queue that have not been sent. Under a stop
the queue sends no burst that starts on a line boundary. The first such
burst and every burst behind it are dropped with their scratchpad lines,
and the op stops at that burst's start. A queued burst that continues a
line after a 4 KB split is sent whole first, so the op then stops at the
line boundary where that burst ends, one burst later than the address
generator alone would. It waits for a free write slot like any burst. The
lines read for dropped bursts are discarded once every W beat of the sent
bursts has gone (older ops' included), before the op leaves the issue stage,
so no stale line reaches the next op.

A stop seen before the first burst, after the checks and the resolution,
answers stopped with ``next`` equal to the op's own start, so a reissued op
that is stopped again keeps its place. The checks and the table resolution
come first, so an op with a fault answers the error and not the stop.

Because a stopped run ends on a line boundary or a row end and has written
every unit before ``next``, and a new run starts with an empty line buffer,
a run from ``next`` writes exactly the bytes that the stopped run had not.
The final memory and scratchpad contents equal those of an unstopped run.

Errors during a move
--------------------

A read beat with ``RRESP`` of SLVERR or DECERR fails the load that sent
the burst with ``ERR_RD_RESP``. A B response with SLVERR or DECERR for a
burst of a store that has not answered fails it with ``ERR_WR_RESP``. The
first error is kept. A failing op that is still the issuing op sends no
further burst and leaves the issue stage, and every op answers when its
sent bursts have returned their data (loads) or sent their W beats
(stores). After ``ERR_RD_RESP`` the op's scratchpad lines are unspecified,
and after ``ERR_WR_RESP`` its memory rows are.

An op of the same class held behind a failed op on the same engine is
stopped as by a stop, at its next work-unit boundary or at its start if it
has sent nothing. An op of the other class goes on.

B responses return in AW order. When a stopped or failed store answers,
the B responses it still owes are added to a count of responses that
belong to no held op, and the next that many data B responses only set the
class flag on an error. This covers the B responses of a stopped run of
the same op that come back after it has been issued again. Because no load
answers with reads in flight, a read error is always charged to the load
that sent the burst.

Control port
------------

One request is served at a time, and ``dma_cp_ctl_ready`` is low from the
accept to the answer. Control bursts carry the request's class.

==================  ================================================  ==========================
kind                bursts                                            answered
==================  ================================================  ==========================
descriptor fetch    one read of 4 beats at ``addr`` with bits [5:0]    after the fourth beat,
                    cleared                                            with the 64 bytes in
                                                                       ``data``
status write        one write of 1 beat at ``addr`` with bits [3:0]   after its B response
                    cleared, ``data`` in every word lane and strobes
                    on lane ``addr[3:2]`` only
preload             ``lines`` lines from ``addr`` with bits [5:0]      when every line has been
                    cleared into scratchpad lines ``line`` on, in      taken by the scratchpad
                    bursts of up to four whole lines that stop at
                    4 KB
==================  ================================================  ==========================

``error`` is set if any beat or the B response of the request was SLVERR or
DECERR, and the class's sticky flag is set as for data bursts. A preload of
0 lines answers at once. The window of a preload is not checked here, and
its scratchpad lines are unspecified after an error. ``data`` is meaningful
only in the answer of a descriptor fetch.

Control bursts go ahead of data bursts at the AR and AW registers. After a
request is taken at most one data burst enters the register ahead of it,
and a control read waits only for a free slot among the 16 read bursts, so
at most 15 data bursts (3,840 bytes) return ahead of its data. A status
write's W beat follows the W beats of the data bursts issued before it.

Class status
------------

``dma_cp_wr_pending[c]`` is high from the cycle a write burst of class
``c`` enters the AW register until its B response, status writes included.
``dma_cp_rd_pending[c]`` is high from the cycle a read burst of class ``c``
is taken for the AR register until its last R beat, and after that while
any line of class ``c`` waits in the read path's scratchpad write queue.
Lines of the other class do not count.
The sticky flags are set by any error response of their class's bursts,
whichever op or request issued them, and a clear in the same cycle as a
new error leaves the flag set. The statistics outputs pulse in the cycle of
the handshake itself: ``dma_cp_ld_beat`` for every R beat and
``dma_cp_st_beat`` for every W beat of an op's bursts, and
``dma_cp_data_burst[c]`` for the AR or AW handshake of an op's burst of
class ``c``. Two flops beside the AR and AW registers keep the kind and
class of the burst each holds. Bursts of control requests do not count.

AXI behaviour
-------------

=====================  =======================================================
field                  value
=====================  =======================================================
``AxID``               0
``AxSIZE``             4 (16 bytes)
``AxBURST``            INCR
``AxLEN``              0 to 15, no burst crosses 4 KB
``AxLOCK``             0
``AxCACHE``            4'b0011
``AxPROT``, ``AxQOS``  0
=====================  =======================================================

AR, AW and W come from registers. ``RREADY`` is high only while a read
burst is tracked, from the cycle its AR is presented to its last beat, and
``BREADY`` only while a write burst is tracked, from the cycle its AW is
presented to its B response. ``RID``, ``BID`` and ``RLAST`` are not used,
because responses return in order and the unit counts beats itself.

Reset
-----

``rst_n`` is also ARESETn. Every queue, counter, flag and op is reset, and
nothing in flight survives. The memory side must be reset with the block,
as AXI requires.

Timing
------

The design is pipelined for 320 MHz. The products of the setup are split
into 16 x 16 halves and summed in the next cycle. The address generator
adds a burst length only to the 12-bit page offset and steps the page
number by a carry select, since no burst crosses 4 KB. The longest burst
path is a 12-bit subtract, two small compares, a 12-bit add and a mux.

Measured by the unit testbench (``make -C dv/unit/dma run``, part of
``make test``) with a memory that is always ready, 40 cycles of read
latency and 40 cycles of write response latency, one op at a time:

=========================  ==================  ==================
move                       load, beats/cycle   store, beats/cycle
=========================  ==================  ==================
64 rows of 1,024 bytes     0.987               0.985
128 rows of 100 bytes      0.942               0.936
256 rows of 16 bytes       0.358               0.343
=========================  ==================  ==================

Rows of one beat are bounded by 16 bursts over the memory latency.

The two engines were measured by the same testbench with a memory that
never stalls and answers exactly 50 or 200 cycles after the address (reads)
or the last W beat (writes). A figure is the payload over the cycles from
the first op handshake to the last answer of the engine. The bound that the
tests assert is 16 bytes a cycle less one memory latency and 64 cycles over
the whole move, ``16 * beats / (beats + latency + 64)``.

==================================  =======  =====  =====  =====
case                                latency  load   store  bound
==================================  =======  =====  =====  =====
64 KB load and 64 KB store at once  50       15.74  15.71  15.57
64 KB load and 64 KB store at once  200      15.19  15.17  15.03
16 ops of 4 KB, one engine          50       15.75  15.73  15.57
16 ops of 4 KB, both engines        50       15.75  15.72  15.57
16 ops of 4 KB, one engine          200      15.21  15.18  15.03
16 ops of 4 KB, both engines        200      15.21  15.17  15.03
==================================  =======  =====  =====  =====

Figures are bytes a cycle for each direction, so with both engines the AXI
port carries about 31 bytes a cycle. Ops of 4 KB lose only one latency per
sequence, because each engine takes its next op when the one before it has
sent its last burst, and the next op's 11 cycles of check and resolution
pass while 16 bursts are open.

Throughput
----------

``make perf`` runs the DMA alone in the whole block (``perf_dma_load``,
``perf_dma_store``, ``perf_dma_both`` and ``perf_dma_beside_gemm``). The
memory model takes every address and W beat at once and returns read data
or the B response exactly 50 or 200 cycles after the address or the last W
beat. Each op moves 128 KiB in the large build and 64 KiB in the small one,
except in the short-op case of 16 ops of 4 KiB. The 2-D moves leave a gap
of one row between memory rows. A figure is the payload over the
``BUSY`` cycles of the engine, so the few cycles that the command
processor takes between two ops are not counted. The bound is what 16
bursts of the case's size carry over the latency, at most 16 bytes a
cycle.

The figures below come from one ``make perf`` run of the large build at
seed 1 (``perf_dma_load``, ``perf_dma_store`` and ``perf_dma_both``). Those
in parentheses are from the same tests on the design with one DMA unit,
which took its next op only after it had answered, so a 4 KiB op lost one
memory latency.

=================  =======  =============  =============  ===========
case               latency  load           store          16-burst
                                                          bound
=================  =======  =============  =============  ===========
contiguous         50       15.87          15.86          16.00
rows of 64 B       50       15.87          15.86          16.00
rows of 256 B      50       15.87          15.86          16.00
rows of 4 KB       50       15.87          15.86          16.00
16 ops of 4 KB     50       15.75 (12.84)  15.73 (12.64)  16.00
contiguous         200      15.59          15.58          16.00
rows of 64 B       200      4.96           4.93           5.12
rows of 256 B      200      15.59          15.58          16.00
rows of 4 KB       200      15.59          15.58          16.00
16 ops of 4 KB     200      15.20 (8.73)   15.18 (8.64)   16.00
=================  =======  =============  =============  ===========

Figures are bytes a cycle. ``perf_dma_both`` runs every case with a load
and an independent store in one job and no wait bit between them, and
measures each direction over its own engine's ``BUSY`` cycles. Both
directions gave the figures of the table at once, within 0.01 (the store of
16 ops of 4 KB at a latency of 50: 15.72), so the AXI port carries about
31.7 bytes a cycle. ``perf_dma_beside_gemm`` runs a load and a store beside
a 256 x 256 x 256 GEMM: 15.87 and 15.86 bytes a cycle at a latency of 50,
15.59 and 15.57 at 200.

What the figures show:

* Within an op every case comes within 5% of the 16-burst bound. The rest
  is the op's own start (11 cycles to the first address) and one memory
  latency at its end.
* Rows of 64 bytes at 200 cycles are bounded by the 16 bursts, 1 KiB per
  round trip. A burst never spans two rows.
* Ops of 4 KiB now run at the rate of one long op, because the next op's
  check and resolution pass under the bursts of the one before it.

Assertions
----------

``snr_dma_chk`` is bound to ``snr_dma``. It checks:

* AR and AW fields, 16-byte addresses, at most 16 beats and no 4 KB
  crossing,
* AR, AW, W, resolution and both scratchpad requests held with the same
  payload until taken,
* at most 16 read and 16 write bursts in flight, counted at the pins,
* WLAST and RLAST on exactly the last beat, W only after its AW is
  presented, RREADY only while a read burst is tracked,
* per engine, at most two ops held, ready only with fewer than two, an
  answer only for a held op and answers in the order the ops were taken,
  ``next`` on a line boundary, an error code exactly with ``RSP_ERROR``,
* a stopped answer only for an op that saw a stop of its own class, or a
  failed op of its class ahead of it, while it was the issuing op,
* no data burst sent for an op that has left the issue stage, so none
  after a stop point,
* one control request and one resolution in flight, resolution only
  while an engine holds an op,
* full-line scratchpad writes, scratchpad reads never more than the eight
  reserved slots,
* the per-class write counts against the bursts presented on AW, and the
  pending outputs against those counts,
* no store burst sent after the queue has dropped bursts at a stop, the
  stop point on a line boundary, and no store answer while the issuing
  store has bursts waiting in the queue or dropped lines remain,
* nothing valid and no ready during reset.

Verification
------------

The unit testbench in ``dv/unit/dma`` runs the DMA and the version table
together under Verilator with assertions on, seed 1 and a cycle watchdog
on every wait. Its memory is the project's AXI memory model, which adds
random latency and backpressure, returns responses in order, injects error
responses on chosen ranges, writes memory only when it sends the B
response, and checks the AXI rules again. The scratchpad model answers a
read ``SPAD_RD_LAT`` cycles after its grant, a value it reads from the
design's package, plus an extra delay that one test sets, and applies
random backpressure on both ports. Expected results come from an independent model of the DMA
and table rules in the testbench (``ref_dma.cpp``). In every cycle the
bench also checks the statistics outputs against the handshakes it sees,
with each burst attributed by address to a control request or to the
engine's issuing op and its class. Each engine has its own op port in the
bench, which presents the next op while the engine holds fewer than two.

=================  ======================================================================
test               what it runs
=================  ======================================================================
table_program      directed and 500 random programming requests, statuses compared
versions           training reads and shadow writes, pin, commit, discard, reprogramming
check_errors       every check error and its order, exact boundary cases, both classes
moves_random       400 random loads and stores, bursts compared with the splitting rule
stop_resume        12 moves stopped after every burst count and resumed until done,
                   with control requests and the other class between, results and
                   ``next`` checked at every stop
stop_midline       a stop inside a line while control bursts hold AR, and an inference
                   op taken behind a stopped training op with the training stop
                   still high
response_errors    read and write errors, late write errors of a stopped store under
                   another op and under its own reissue, a clear held high
control            descriptor fetches, status writes in every lane, preloads across
                   4 KB, errors on each
overtake           a fetch behind 16 open reads, a status write behind 16 open writes,
                   a preload beside a load
throughput         the rates under "Timing" and the start latencies
reset_traffic      reset with 16 reads, 16 writes and a fetch open, an op in the first
                   cycle after reset
streaming          loads and stores of rows of 17, 100, 255, 1,000 and 4,100 bytes,
                   each row 16 bytes further into a line so rows cross 4 KB inside
                   lines, with a memory that never stalls at latencies of 50 and 200
                   cycles and a scratchpad 8 cycles slower than the design's; bursts
                   and data checked, 16 bursts open, and at most 10% plus 40 cycles
                   over an ideal manager with 16 bursts in flight
streamed_stop      a stop with 16 bursts open in such a move at a latency of 200,
                   both directions, partial result and resumed result checked
stop_queued        a stop while store bursts wait in the queue behind 16 open writes
                   with slow B responses, with and without a 4 KB split inside the
                   last sent line, the stop point, the bursts sent and a later store
                   checked
duplex             a 64 KB load and a 64 KB store at once at latencies of 50 and 200,
                   with a descriptor fetch and a status write during them that go
                   ahead of the data bursts, rates asserted against the bound under
                   "Timing"
back_to_back       16 ops of 4 KB on each engine, alone and both engines at once, at
                   latencies of 50 and 200, rates asserted against that bound
stop_class         a fully issued training store held 2,500 cycles for its B
                   responses, and a training load held as long for its read data,
                   with the training stop up: the inference op taken behind it runs to
                   done, the held op answers done, and a training op taken after them
                   stops at its own nonzero start
stop_at_start      a stop before the first burst on both engines, at start 0 and at
                   two nonzero starts, answered at the start with no burst, then the
                   same op under the other class's stop runs to done
error_behind       a read error fails a training load, stops a training load taken
                   behind it (resumed to done) and leaves an inference load alone
answer_order       an op failing its window check behind a 32 KB move on each engine
                   answers after it
engines_random     240 random loads and stores on both engines, two held per engine,
                   with random backpressure and stop pulses of either class on either
                   engine, stopped ops reissued from ``next``, data compared at the end
=================  ======================================================================

All twenty-one tests pass (``make -C dv/unit/dma run``, part of ``make test``).
At the top level, ``preempt_streamed_store`` (``make test``) stops a
training store again and again with inference jobs while 16 writes are
open and their B responses take 300 cycles, so stops meet queued store
bursts, and compares memory with the model. Before the split into two
engines, the unit tests were also
checked against faults planted one at a time in a copy of the design (tail
masking, write strobes, the load and store completion rules, the response
split between runs, 4 KB splitting, control priority, flag clearing, the
window and size checks, the scan skip and the stop rules), and each was
caught. Two faults in the store queue were planted the same way: a queue
that sends bursts past a stop point (caught by ``stop_resume`` and
``overtake``) and a flush that keeps the lines of dropped bursts (caught by
the cycle watchdog in ``stop_resume``, ``response_errors`` and
``reset_traffic``). No faults have been planted in the two-engine design.
