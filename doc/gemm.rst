GEMM unit
=========

The GEMM unit (``snr_gemm``) runs the GEMM op of the interface
specification, section "GEMM": ``C = op(A) x op(B)`` in the modes A x B,
A^T x B and A x B^T, with 48-bit exact accumulation and one requantization
on the way out. It is a weight-stationary array of ``ARRAY x ARRAY`` PEs
(8 x 8 in the small build, 32 x 32 in the large one) fed by an operand
stager. It reads its operands through the scratchpad ports ``STG_A`` and
``STG_B`` and writes its results through ``ARR_W``, one line per cycle on
each.

This note covers how the unit is built and the choices that the
specification leaves to it. The op format, the numerics and the tile
numbering are in the specification and are not repeated here.

Structure
---------

::

   op port <--> snr_gemm_ctl: checks, start tile, drain, response
                     | cfg
                     v
   snr_stager
     STG_A --> walk A --> fetch A --+
                                    +--> corner turn --> slot sequencer
     STG_B --> walk B --> fetch B --+                      |         |
                                                         slots   row descriptors
   snr_array                                               |         |
     skew <------------------------------------------------+         |
       --> PE grid --> accumulators --> requantizers --> de-skew      |
       --> compact <--------------------------------------------------+
       --> skid buffer --> place --> ARR_W

=====================  ===============================================================
module                 job
=====================  ===============================================================
``snr_gemm_ctl``       takes the op, checks fields and window, finds the start tile,
                       launches the stager, drains and answers
``snr_gemm_walk``      address walk of one operand in tile order, one row a cycle
``snr_gemm_fetch``     scratchpad reads with reserved FIFO room, segment select,
                       INT8 widening, lane masking
``snr_corner_turn``    rows of a block in, columns out, for the operand that needs it
``snr_gemm_slot``      pairs activation rows with next-step weight rows, tags them,
                       holds output credits and row descriptors
``snr_array``          input skew, PE grid, accumulators, requantizers, de-skew
``snr_pe``             one PE
``snr_gemm_acc``       accumulator of one column
``snr_requant``        ``sat_out(rnd(acc * m0, shift))`` in six stages
``snr_gemm_out``       row compaction, skid buffer, line placement, byte masks, write
                       port
``snr_gemm_skid``      one bank of the skid buffer, a FIFO on ``snr_ram_1r1w``
=====================  ===============================================================

``snr_gemm_pkg`` holds the unit's own types: the checked op parameters
(``gemm_cfg_t``), the fetch entry and the output row descriptor.

Ports
-----

=========================  =====  ===========================================
port                       dir    meaning
=========================  =====  ===========================================
``cp_gemm_op_valid``       in     op offered
``gemm_cp_op_ready``       out    high while no op is in flight
``cp_gemm_op``             in     ``unit_op_t``
``cp_gemm_stop``           in     stop at the next tile boundary
``gemm_cp_rsp_valid``      out    one-cycle response pulse
``gemm_cp_rsp``            out    ``unit_rsp_t``
``stg_spad_a_req_*``       out    A operand reads, ``spad_stg_a_rsp_*`` back
``stg_spad_b_req_*``       out    B operand reads, ``spad_stg_b_rsp_*`` back
``arr_spad_req_*``         out    result writes
``gemm_cp_busy``           out    an op is in flight
``arr_cp_mac_active``      out    an activation row inside M enters the array
``gemm_cp_tile_done``      out    one pulse per output tile written
=========================  =====  ===========================================

The response has no ready. The command processor must take it in the cycle
it is valid.

Dataflow
--------

Tiles and K-steps
~~~~~~~~~~~~~~~~~

The unit runs the output tiles in the specification's order, from the start
tile to the last. Each tile takes ``ceil(K / ARRAY)`` K-steps, and every
K-step streams exactly ``ARRAY`` activation rows against one weight tile.
Rows past M are streamed as zero rows: they are not read, they cost their
cycle, and they are not written. We chose this over shortening the K-step
at the M edge, because then every K-step of every tile has the same length
and the accumulators need no addressing.

A slot is one cycle of the array input. It carries one activation row of
the current K-step and one weight row of the next K-step. The first K-step
of an op is preceded by a fill step of ``ARRAY`` slots that carry weights
only, and the last K-step carries no weights. Back-to-back K-steps and
tiles leave no bubble, so an op of T tiles and S K-steps per tile takes
``(T x S + 1) x ARRAY`` slots.

Operand streams
~~~~~~~~~~~~~~~

Each K-step needs ``ARRAY`` activation vectors (one per output row, over k)
and ``ARRAY`` weight vectors (one per k, over the output columns). How they
come out of the stored matrices depends on the mode:

==========  ================================  ================================
mode        activations                       weights
==========  ================================  ================================
A x B       rows of A', direct                rows of B', direct
A^T x B     rows of A' over k, corner turn    rows of B', direct
A x B^T     rows of A', direct                rows of B' over n, corner turn
==========  ================================  ================================

Only one operand needs the turn in any mode, so one corner turn serves
both. A walker produces one entry per cycle: the line, the byte offset of
the ``ARRAY``-element segment in it, and the number of lanes inside the
operand. Rows past K (or past M or N for a turned operand) become zero
entries that are not read. A segment never crosses a line, because
``ARRAY`` elements of one or two bytes divide 64. INT8 elements are
sign-extended and shifted left by the operand's ``frac``, INT16 elements
pass as they are, and lanes past the operand's edge are zero. Weight
columns past N are therefore zero, and so are the accumulators and outputs
of those columns, which can never saturate.

Every entry that is not a zero row is one line read, even where the
segment fills only part of the line (INT8 operands, and every operand of
the small build). A lines are read again for every tile column and B lines
for every tile row. The unit reads only lines of the A and B footprints.

Fetch and prefetch
~~~~~~~~~~~~~~~~~~

A fetch unit issues an entry only when its vector FIFO has room for it
counting every entry already in flight, because the scratchpad returns read
data in request order, at least ``SPAD_RD_LAT`` cycles after the port takes
the request, with no backpressure. Zero entries take
the same path without a request, so order is kept. The FIFO holds 16
vectors, which covers the read latency, the response register and about
ten cycles of bank conflicts.

The FIFO is ``snr_fifo_ram``, which has the handshake and count of
``snr_fifo`` cycle for cycle. In the large build an entry is 513 bits, so
the FIFO's 8,208 bits go to ``snr_ram_1r1w`` (12 ``fakeregfile_32x46`` on
ASAP7) behind a two-entry output stage that hides the RAM's read latency.
The small build's FIFO (16 x 129 bits) stays in flops.

Corner turn
~~~~~~~~~~~

The turn holds one block of ``ARRAY x ARRAY`` 16-bit elements. Each shift
takes one row of the next block and sends one column of the previous one,
and the new row is stored in the place that column leaves, so the turn
runs at one vector a cycle with storage for a single block. Output ``j`` of
a block is column ``ARRAY - 1 - j``, so turned streams run in descending
lane order: A^T x B issues output rows in descending order within a K-step,
and A x B^T loads weight rows in descending order. After the last block of
an op the turn shifts ``ARRAY`` more times without input to push that block
out. A two-entry output FIFO keeps the shift enable a function of registers
only.

The small build (8 x 8, 1,024 bits) keeps a square of registers. A block
shifts in row by row in one direction while the previous block shifts out
column by column at the far edge, and the direction alternates per block.

The large build (32 x 32, 16,384 bits) stores the block in 32 banks of
``snr_ram_1r1w``, each 32 words of 16 bits on its own ``fakeregfile_32x46``.
Element ``(r, c)`` of a block sits in bank ``(r + c) mod 32``, so a row and
a column each take one word of every bank, and rotators on both sides
move the elements to and from their banks. Blocks alternate between two
layouts:

======  ========================  ============  ================================
layout  bank of ``(r, c)``        address       write of row ``k``
======  ========================  ============  ================================
A       ``(r + c) mod 32``        ``r``         address ``k`` in every bank
B       ``(-r - c - 2) mod 32``   ``31 - c``    address ``(b + k + 1) mod 32`` in
                                                bank ``b``
======  ========================  ============  ================================

With these, row ``k`` of a block is written exactly where column ``31 - k``
of the block before it was read. Each column is read one cycle before the
shift that sends it, and the read and write of one cycle never meet on one
address. The last row of a block stays in 512 flops, because the block's
first column is read in the cycle that row arrives. The ports, the shift
condition and the cycle of every output are those of the square, and the
bound checker compares every column sent with a register square run beside
the banks.

PE grid and weights
~~~~~~~~~~~~~~~~~~~

Row k of the grid takes lane k of the activation vector k cycles late, and
column n takes lane n of the weight vector n cycles late, so PE (k, n)
sees a slot at cycle ``k + n`` after the slot register. Each PE has:

* an active weight, used by the multiply;
* a shadow weight, the next K-step's weight;
* a pass register that moves weights one row down per cycle;
* the activation register, which passes to the right;
* a product register (signed 16 x 16) and a partial-sum register (``32 +
  log2(ARRAY)`` bits), so a stage holds a multiplier or an adder.

Weight row k of the next K-step enters the top in some slot of the current
K-step, tagged to be captured at row k. It moves down with its slot and is
captured into the shadow of row k as it passes. The first slot of every
K-step carries a swap tag, and each PE copies shadow to active as that slot
reaches it. The swap thus travels with the activation wavefront, and a
weight row is never captured before the previous swap at that PE. Slots are
tagged, not timed, so the stager can leave bubbles anywhere and the grid
never stalls.

Flop enables
~~~~~~~~~~~~

Every datapath register of the array has an enable tied to the data it
holds, so idle slots, rows past M and the columns past N of an edge tile
leave it still. The slot register loads its activation vector only for an
activation slot and its weight vector only for a weight slot. Three tags
travel with the data and gate the registers:

=================  ========================  ==================================
tag                travels                   enables
=================  ========================  ==================================
row inside M       down the activation skew  activation skew stages
MAC                skewed across the top,    activation, product and partial
                   then down each column     sum of each PE, one stage apart
weight valid       skewed across the top,    weight skew stages and each PE's
                   then down each column     pass register
=================  ========================  ==================================

The MAC tag of column n is set for a row inside M when n is inside N, so a
PE past N never loads, and since the columns inside N are a prefix, no
activation has to pass through it. At the foot the tag count of columns
inside N travels with the slot's other tags. The ring of a column past N
stands still, and a row past M adds zero to its entry because its partial
sum was never loaded. Requantizer stages and de-skew stages load only
behind a value of a column inside N, while a valid bit per stage keeps the
row level across all columns. A clamp counts towards ``sat`` only for a
column inside N.

Shadow and active weights already load only on their capture and swap
tags. The corner turn, the fetch FIFOs and the control registers keep the
enables they had. No clock gate is used.

Accumulation
~~~~~~~~~~~~

Below each column an accumulator keeps one 48-bit sum per tile row in a
ring of ``ARRAY`` registers that turns once per activation slot of a
column inside N. The first
K-step of a tile writes the column sum, later K-steps add to the entry
leaving the ring, and in the last K-step the sum goes on to the column's
requantizer. The sum is below 2^46 by the specification's limits, and the
bound checker asserts that no add wraps.

Requantization
~~~~~~~~~~~~~~

Each column has a requantizer of six stages: three 16-bit slices of the
48 x 16 multiply, two adds that form the 64-bit product, the rounding bias
``2^(shift-1)``, the arithmetic shift, and the clamp to the output format.
Any clamp of a written row sets the op's ``sat``. The de-skew then delays
column n by ``ARRAY - 1 - n`` cycles so that a whole row leaves together,
``2 x ARRAY + 8`` cycles after its slot register and ``2 x ARRAY + 9`` after
the slot fires. ``gemm_row_latency`` in ``snr_gemm_pkg`` gives that figure
to the output side, which sizes the descriptor FIFO and the skid buffer
from it, so a change of the requantizer depth (``RQ_STAGES``) carries over.

Output
~~~~~~

An output row is ``ARRAY`` elements of the output format, placed at its
column offset in the row's line and masked to the columns inside N. An INT32
row of the large build is two full lines, the second of which is written
only if it holds a column inside N. Every other row is one line, and most
are partial writes, which the scratchpad merges. Each byte of C inside the
result is written exactly once per op, also across a stop and resume, and
no other byte is written.

The grid cannot stall, so the slot sequencer holds one credit per skid
line. A slot of a last K-step that carries a row inside M issues only when
it can take one credit (two for a two-line row), and the credit returns in
the cycle after its line is granted. The row's address goes into a
descriptor FIFO at the same time, and the output side takes it when the row
leaves the de-skew.

A credit is held from the slot's fire to its grant, which is the row latency
plus the skid's own two cycles and the return. The skid buffer is therefore
sized for that loop, not for one tile of rows: ``gemm_skid_lines`` gives the
line count, which is the power of two at or above the row latency plus 4,
and for two-line rows another ``ARRAY + 4`` lines for the rows that queue
while a last K-step issues two lines a cycle.

=====  ==========  ========  ===============  ====================
build  skid lines  banks     bank             macros (ASAP7)
=====  ==========  ========  ===============  ====================
small  32          1         32 x 285 bits    7 x fakeregfile_32x46
large  128         2         64 x 541 bits    18 x fakeregfile_64x64
=====  ==========  ========  ===============  ====================

A skid entry holds one line's elements packed from bit 0 at their format's
width (``ARRAY`` elements, or 16 INT32 elements in the large build), with
the line, the byte offset, the element count inside N and the tile-end
flag. The byte placement and mask are formed after the skid, from the
entry and ``c.fmt``, so the buffer is no wider than a row. With two-line
rows (large build) there are two banks: a lone line goes to the bank whose
turn it is, and a two-line row writes its low line there and its high line
into the other, in the same cycle. Lines leave in the same alternation.

Each bank (``snr_gemm_skid``) is a FIFO on the 1R1W RAM wrapper
``snr_ram_1r1w``. The head is read one cycle ahead and read again in every
cycle it is not granted, because the macro's read data is defined only in
the cycle after a read. A line written in one cycle is read from the next
one on, so a read never meets the write of its own word, which the RAM
checker asserts.

Op control
----------

Checks
~~~~~~

An accepted op is checked in this order, and the first failure answers
``RSP_ERROR`` before any scratchpad request:

* fields (``ERR_BAD_OP``): opcode 0x20, mode 0 to 2, A and B INT8 with
  ``frac`` up to 8 or INT16 with ``frac`` 0, output format 0 to 2 and equal
  to ``c.fmt``, ``out_shift`` up to 63, and M, N and K not zero;
* window (``ERR_WINDOW``): for A, B and C in turn, the first line ``line``
  and the last line ``line + (rows - 1) x pitch + lines_per_row - 1``, both
  inside ``[win_base, win_limit)``.

The extents are computed in four registered steps (row counts and lines
per row, the 16 x 16 products, the 34-bit sums, the compares), so an error
response is valid in the fifth cycle after the accept. ``c.frac``, the job class, the
context and reserved bytes are not checked. The unit compares against the
window as the op port gives it. The command processor must pass a limit no
higher than the scratchpad size, which the specification also requires of
every line an op touches.

Start, stop and response
~~~~~~~~~~~~~~~~~~~~~~~~

A start tile at or past the tile count answers ``RSP_DONE`` with ``next``
equal to the tile count and touches nothing. Otherwise a restoring division
of the start tile by the tile columns (16 cycles) gives the start tile row
and column, the walkers' row bases are computed, and the stager starts.

``cp_gemm_stop`` is sampled in every cycle in which an op is in flight and
is kept until the response. The slot sequencer looks at it before the first
slot of each tile, the first tile included. When it is set, no further tile
starts, the tile in flight completes, and every one of its lines is granted
before the response. The answer is ``RSP_STOPPED`` with ``next`` the first
tile not started, which is ``start`` itself if the stop came before the
first tile. If every tile had started, the answer is ``RSP_DONE``. A
reissue from ``next`` produces, together with the stopped part, the same
scratchpad contents as an unstopped run.

After the last slot the walkers stop, reads in flight land, and every
operand FIFO and the turn are emptied. ``RSP_DONE`` or ``RSP_STOPPED``
comes once every line is granted, with ``sat`` set if any written element
of this issue saturated. The response fields are:

==========  =================  =============  =================
status      ``next``           ``err``        ``sat``
==========  =================  =============  =================
DONE        tile count         ``ERR_NONE``   any saturation
STOPPED     first tile left    ``ERR_NONE``   any saturation
ERROR       0                  code           0
==========  =================  =============  =================

``ctx`` is always 0, because a tile index is all the unit needs to resume.

Status outputs
~~~~~~~~~~~~~~

* ``gemm_cp_busy`` is high from the cycle after the accept to the response
  cycle, both included.
* ``arr_cp_mac_active`` is high for one cycle for each activation row inside
  M that enters the array, so over an op it counts the sum, over the tiles
  run, of the tile's rows inside M times the K-steps per tile.
* ``gemm_cp_tile_done`` pulses one cycle after the grant of a tile's last
  line, always before the op's response.

Unspecified cases
~~~~~~~~~~~~~~~~~

The unit reads operands while it writes results and does not order the
two, so a C footprint that overlaps A or B gives an undefined result, as
do C rows that overlap each other (a pitch below the lines per row).

Timing
------

The unit is pipelined for 320 MHz on ASAP7. Every arithmetic stage holds
one multiplier or one adder: the PE multiply (16 x 16 into a register), the
PE add (``32 + log2(ARRAY)`` bits), the accumulator add (48 bits behind the
K-step select), the three 17 x 16 slices of the requantizer multiply, its
two product adds (50 and 64 bits), the rounding add, the shift and the
clamp. The compares on the path from the FIFO heads through the slot fire
are registered per tile and per K-step. The scratchpad's ready reaches the
walker enables combinationally, as the port rules allow.

``make synth-small.snr_gemm`` of the tree before the skid and enable
changes gave a worst setup slack of +1,400 ps at WC (ideal clocks, no
wires). All of the worst paths run from the multiplier ``m0`` in the op
configuration, through a fan-out of 64, into the first requantizer stage,
whose 17 x 16 slice takes about 1.2 ns. The accumulator and PE paths are
not among them, so each has more than 1.4 ns of slack. We therefore left
the 48-bit accumulate and the 48 x 16 requantize multiply as they were, and
both stay bit-exact. In the large build ``m0`` fans out to four times as
many multipliers, which costs about two more buffer levels. The run of the
changed tree was queued behind other syntheses and had not run when this
note was written, so its timing is not measured.

Area
----

The array's arithmetic is what the specification fixes: a signed 16 x 16
multiplier and a ``32 + log2(ARRAY)``-bit adder per PE, and three 17 x 16
slices per requantizer. Synthesis maps each at its operand width (about 256
partial products per PE), so the PEs and requantizers stay as they are.
The output side is where the array held more than its traffic needs. The
old skid buffer stored whole placed lines with their byte masks (594 bits
an entry) in flops. It now stores packed elements with a 29-bit header on
register-file macros, which are deeper for the same area.

The small build's unit before and after the change, as flop bits after
Yosys elaboration of ``snr_array`` and ``snr_stager`` (``proc``, ``opt``,
``memory_map``, ``stat -width``):

==================  ===========  ==========  ===================================
instance            flop bits    flop bits   after, in RAM macros
                    before       after
==================  ===========  ==========  ===================================
``u_array``         26,907       17,954      9,120 bits, 7 x fakeregfile_32x46
``u_stager``        7,466        7,467
==================  ===========  ==========  ===================================

``make synth-small.snr_gemm`` of the tree before the change gave 326,649
cells and 43,879 um2 for the unit, of which ``u_array`` had 266,030 cells
and 26,700 flops (64 PEs 134,656 cells, 8 requantizers 57,627, output side
55,798) and ``u_stager`` 46,436 cells and 7,425 flops. The run of the
changed tree had not run when this note was written, so its cell counts
are not measured.

The large build had two more flop arrays over 4,096 bits, the operand
FIFOs (16 x 513 bits each) and the corner-turn square (32 x 32 x 16 bits).
Both now sit on register-file macros. For the corner turn we weighed the
square against 32 banks with their rotators before building the banks.
Each figure comes from ``make synth-large.snr_corner_turn`` with
``PARAMS.large.snr_corner_turn=N=32`` and ``make synth-large.snr_gemm_fetch``,
one module alone at WC, before and after the change:

=======================  =======  ======  ======  ==========  ==========  ========
module (large)           cells    flops   macros  area (um2)  with LEF    WNS (ps)
                                                              macros
=======================  =======  ======  ======  ==========  ==========  ========
corner turn, square      95,010   17,420  0       13,994      13,994      +1,076.8
corner turn, banks       24,351   1,580   32      5,400       6,031       +618.8
operand fetch, before    50,241   8,921   0       7,009       7,009       +1,108.8
operand fetch, after     13,594   1,759   12      2,772       3,009       +1,108.3
=======================  =======  ======  ======  ==========  ==========  ========

The area column counts each macro at its Liberty area (82.4 um2), and the
next one at its LEF footprint (6.08 x 16.8 um, 102.1 um2). The square's
area is nearly all its 16,384 flops and the direction and enable
multiplexer of each. The banks need 32 macros, of which 16 of 46 bits per
word are used, two rotators of five 2:1 stages over 512 bits and 512 flops
for the last row. With the 2 um placement halo around each macro
(``MACRO_PLACE_HALO``), the 32 macros take 6,709 um2, and the banked turn
about 9,500 um2, still under the square. The worst path of the banks runs
from ``in_valid`` through the shift and the read enable of the 32 macros
(one net of 33 loads, not yet buffered) to ``holding_q``, with +618.8 ps.

Assertions
----------

Bound checkers hold every assertion:

========================  =========================================================
checker                   checks
========================  =========================================================
``snr_gemm_chk``          op port: ready only when idle, busy while in flight, one
                          response per op as a pulse, error codes, ``next`` not
                          behind ``start``; requests held until taken, read ports
                          only read, the write port only writes with a mask, every
                          request inside the op's window, no request pending at
                          the response
``snr_gemm_fetch_chk``    read data arrives only while a request is in flight,
                          the FIFO always has room, reservations in range
``snr_corner_turn_chk``   the last row closes a block, every column sent equals
                          the column of a register square run beside the turn,
                          output held until taken
``snr_gemm_slot_chk``     credits in range, rows taken only when present, one
                          capture row per slot, swaps only on activation slots,
                          the slot register's vectors change only with their tags
``snr_array_chk``         the MAC, weight, swap and capture tags at every PE input
                          and the bottom partial-sum enable against the slot
                          register of ``k + n`` cycles before (the MAC tag only for
                          a row inside M and a column inside N), the last skew
                          stage of every row and column and every column of the
                          de-skewed row hold between their rows
``snr_pe_chk``            activation, product, partial sum, pass, shadow and
                          active weight hold in every cycle their tag does not
                          load them (one property, ``a_hold``, whose message
                          names the registers that moved)
``snr_gemm_acc_chk``      no 48-bit accumulator add wraps, first K-step starts
                          from zero, a partial sum is added only for a row of a
                          column inside N, the ring holds unless such a row
                          arrives
``snr_requant_chk``       each stage holds unless a value of a column inside N
                          passes it
``snr_gemm_out_chk``      every row finds its descriptor, every push finds room,
                          tile pulses only on granted lines
``snr_ram_1r1w_chk``      known enables, addresses in range, no read of the word
                          written in the same cycle
``snr_fifo_ram_chk``      the count, ready and valid of ``snr_fifo``, output held
                          until taken, every head equal to that of a shadow
                          queue, so no entry is lost, repeated or reordered
========================  =========================================================

The enable checkers derive each register's load cycle from the tags at the
slot register and the dataflow above, not from the register's own enable,
so an enable stuck high, or one set for a column past N, fails the
assertion in the first cycle its register moves when it should not. Within
a PE the product and sum enables are taken from the PE's MAC input one and
two cycles on, not from its tag flops. The intermediate stages of the skew
and de-skew lines sit in generate blocks that a bound checker cannot list,
so they are checked only through the last stage of their line. The column
count comes from the slot register (the descriptor's lane count), so a
wrong count is left to the unit testbench, which counts toggles against N.

The FIFOs also carry the common ``snr_fifo_chk``.

Verification
------------

The unit testbench (``dv/unit/gemm``) is a C++ Verilator harness around
``snr_gemm``. Expected results, ``sat``, ``next`` and error codes come from
the reference model's op-level execution. The scratchpad is either a C++
model with 16 banks, the XOR-folded bank map, round-robin grants, the
two-cycle partial write, three competing read ports at a random rate and
random refusals, or ``snr_spad`` itself, loaded and read back through its
DMA ports. Every run checks the whole scratchpad image, that each byte of
C was written exactly once and nothing else was written, that every request
stays in the operand or result footprint, the tile pulses and the
MAC-active count. Tests run from random initial state with assertions on, a
fixed seed per run and a per-op cycle watchdog:

* directed shapes in all three modes: 1 x 1 x 1, K = 4,095, K, M and N of
  ``ARRAY - 1``, ``ARRAY`` and ``ARRAY + 1``, and mixed edges, each with
  loose and tight placement;
* random shapes, modes, formats, shifts, multipliers and pitches under
  random scratchpad conflicts;
* the same with stops at random cycles, reissued from ``next`` until done;
* every field error, both errors at once, windows one line short at either
  end and exact windows, and a start past the last tile;
* resets in mid-op, with a new op offered in the first cycle after reset;
* random ops on ``snr_spad``;
* datapath toggles: the wrapper counts the cycles in which each datapath
  register of the array changes value. Over 300 idle cycles after reset
  and 100 after each op the count must be zero. Six edge-tile ops with N
  below ``ARRAY`` (N of ``ARRAY - 3``, ``ARRAY - 1``, 2 and 1, M and K
  inside and past ``ARRAY``, all three modes) must leave the activation,
  product and partial sum of every PE past N, its column's accumulator
  ring head and its requantizer output unchanged. A column inside N may
  change each of its PE registers at most once per row inside M, its ring
  head once per activation slot and its requantizer once per written row.
  The weights are left out of the column count, because the specification
  loads the zero weights of columns past N.

``make -C dv/unit/gemm run`` runs the small build on seeds 1 to 3 (``BUILD=large``
for the large one, ``SEEDS`` and ``COUNT`` to change the run), and
``make -C dv/unit/gemm perf`` runs the utilization measurement on the large
build, with a sweep of K for INT32 output.

``MACROS=1`` builds the testbench with ``SNR_ASAP7`` defined over the macro
models of ``dv/gate``, in a folder of its own. In the large build the
operand FIFOs, the 32 corner-turn banks and the skid buffer then run on the
register-file model, and ``snr_spad`` on the SRAM model. Before this
option the small build had been run that way once by hand (seeds 1 and 2,
169 ops each, the same cycle counts). ``dv/unit/ram`` in ``make test`` also runs
``snr_ram_1r1w`` alone on those models in the skid shapes of both builds.

After the operand FIFOs and the corner turn moved to macros, ``make -C
dv/unit/gemm run`` passed seeds 1 to 3 in both builds (197 ops a seed) with
the same cycle totals as the tree before the change (582,845, 602,226 and
605,094 cycles in the large build). ``make -C dv/unit/gemm run BUILD=large
MACROS=1`` passed the same three seeds with the same cycle totals again.
Its Verilator build took 55 minutes on the shared machine, against 13
without the macro models, so it is not part of ``make test``. The large
top-level group runs on the same models in ``make test``
(``make -C dv/tb run BUILD=large MACROS=1``), and every transposed GEMM
there passes through the banked corner turn.

We ran the unit testbench (small build, seed 1) on scratch copies of the
array with one enable forced high or widened each. The checkers failed
every run but one:

==============================================  ==============================
copy                                            first failing check
==============================================  ==============================
PE activation loads in every cycle              ``snr_pe_chk`` ``a_hold`` (act)
PE partial sum loads in every cycle             ``snr_pe_chk`` ``a_hold`` (sum)
PE pass register loads in every cycle           ``snr_pe_chk`` ``a_hold`` (pass)
MAC tag set for columns past N                  ``snr_array_chk`` ``a_mac_tags``
accumulator ring turns for columns past N       ``snr_gemm_acc_chk`` ``a_ring_hold``
requantizer first stage loads for columns       ``snr_requant_chk`` ``a_part_hold``
past N
first activation skew stage loads in every      ``snr_array_chk`` ``a_row_hold``
cycle
first de-skew stage loads in every cycle        none, the run passes
==============================================  ==============================

The first de-skew stage takes the requantizer output, which changes only in
the cycle before that stage would load, so forcing its enable high moves no
data and changes no register value. Neither the checkers nor the toggle
count can see it. By the same reasoning a later stage of a delay line whose
previous stage is enabled correctly would pass as well, which we did not
try.

The copy with the MAC tag set past N was caught before these checkers as
well, by ``a_live_in_row`` of ``snr_gemm_acc_chk``. The copy whose PE
activation loads in every cycle passes the whole unit testbench of the tree
before these checks. With the new checkers left out, the toggle count alone
fails it (column 7, past N, counted 175 register changes in an A x B^T op
of M = 17, N = 5, K = 9), while every op of that run still matches the
model.

The checks cost little in the small build. The small unit testbench ran its
random ops at seed 1 (``+test=random``) in 0.38 s of CPU with them and 0.21
s without, and the top-level ``gemm_modes`` takes about a second. The large
build pays for its 1,024 PEs. Its unit testbench generates 38.3 MB of C++
with the checkers and the toggle count, against 23.0 MB before them, and on
the shared machine, under load from layouts, its compile took about 25
minutes against 4.4. Seed 1 of the large ``make run`` took 3.3 minutes of
CPU against 1.6 before. With the first form of the PE checker, six
properties per PE, a seed took about 7 minutes, which is why the PE checker
has a single property. These times were taken under different loads and are
rough. The large top-level build, which carries the checkers without the
toggle count, was not built with them.

Measured results
----------------

Utilization is ``M x N x K / (ARRAY^2 x cycles)`` from the accept to the
response, on 512 x 512 x 512 in the large build with no other scratchpad
traffic, seed 1, from ``make -C dv/unit/gemm perf`` after the skid and
enable changes (before them the figures were the same within 0.1%):

==========  ======  =====  ======  ===========  ============
mode        A       B      C       spad model   ``snr_spad``
==========  ======  =====  ======  ===========  ============
A x B       INT16   INT8   INT16   95.9%        95.9%
A x B^T     INT16   INT8   INT16   95.8%        95.8%
A^T x B     INT16   INT16  INT32   99.5%        99.5%
==========  ======  =====  ======  ===========  ============

The target is 85% in each mode. The loss against the ideal 131,072 cycles
is the fill step, the pipeline latency of the last tile, and bank conflicts
between the two operand streams and the result stream.

INT32 output rate for short K, A^T x B with M = N = 16 ARRAY and INT16
operands, from ``make -C dv/unit/gemm perf`` (and the same run of the small
build) with the scratchpad model at seed 1, before and after the skid
buffer was sized for the credit loop:

=============  ==============  ==============  ==============  ==============
K              small, before   small, after    large, before   large, after
=============  ==============  ==============  ==============  ==============
ARRAY          56.0%           83.5%           41.1%           46.8%
2 x ARRAY      92.4%           91.4%           72.6%           96.8%
3 x ARRAY      93.5%           93.8%           92.6%           97.4%
4 x ARRAY      95.5%           95.8%           98.5%           98.3%
6 x ARRAY      96.8%           96.6%           99.0%           98.8%
=============  ==============  ==============  ==============  ==============

INT32 output now runs at full rate from K = 2 x ARRAY in both builds. At
K = ARRAY an INT32 row of the large build needs two lines a cycle against
one write port, so half rate is the ceiling there.

The top-level test ``util_atb_k2a`` (``make test``, small build, seed 1)
measured 91.1% at 128 x 128 x 16. Its large-build counterpart
``util_atb_k64`` (512 x 512 x 64) is in ``make perf``, which has not been
run on this tree, so the 512 x 512 x 512 figures above are those of the
unit testbench.
