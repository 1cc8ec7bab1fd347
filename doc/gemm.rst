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
       --> pack <-----------------------------------------------------+
       --> skid buffer --> ARR_W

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
``snr_gemm_out``       row packing, byte masks, skid buffer, write port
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
data four cycles after the grant with no backpressure. Zero entries take
the same path without a request, so order is kept. The FIFO holds 16
vectors, which covers the read latency, the response register and about
ten cycles of bank conflicts.

Corner turn
~~~~~~~~~~~

The turn is one square of ``ARRAY x ARRAY`` 16-bit registers. A block shifts
in row by row in one direction while the previous block shifts out column
by column at the far edge. The direction alternates per block, so the turn
runs at one vector a cycle with a single square. Output ``j`` of a block is
column ``ARRAY - 1 - j``, so turned streams run in descending lane order:
A^T x B issues output rows in descending order within a K-step, and A x B^T
loads weight rows in descending order. After the last block of an op the
turn shifts in ``ARRAY`` zero rows to push that block out. A two-entry
output FIFO keeps the shift enable, which reaches every register of the
square, a function of registers only.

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

Accumulation
~~~~~~~~~~~~

Below each column an accumulator keeps one 48-bit sum per tile row in a
ring of ``ARRAY`` registers that turns once per activation slot. The first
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
``2 x ARRAY + 8`` cycles after its slot.

Output
~~~~~~

An output row is ``ARRAY`` elements of the output format, placed at its
column offset in the row's line and masked to the columns inside N. An INT32
row of the large build is two full lines, the second of which is written
only if it holds a column inside N. Every other row is one line, and most
are partial writes, which the scratchpad merges. Each byte of C inside the
result is written exactly once per op, also across a stop and resume, and
no other byte is written.

The skid buffer is two FIFOs of ``ARRAY`` lines taken in turn, so it holds
``2 x ARRAY`` lines and takes both lines of an INT32 row in one cycle. The
grid cannot stall, so the slot sequencer holds one credit per skid line: a
slot of a last K-step that carries a row inside M issues only when it can
take one credit (two for a two-line row), and the credit returns when its
line is granted. The row's address goes into a descriptor FIFO at the same
time, and the packer takes it when the row leaves the de-skew.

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

The unit is pipelined for 320 MHz on ASAP7. The longest stages we expect
are the PE multiply (16 x 16 into a register), the accumulator add (48
bits and a select), the requantizer's rounding add and shift (64 bits), and
the path from the FIFO heads through the slot fire to the slot register,
whose compares are registered per tile and per K-step. The scratchpad's
ready reaches the walker enables combinationally, as the port rules allow.
Synthesis and timing of the unit have not been run yet.

Assertions
----------

Bound checkers hold every assertion:

======================  =========================================================
checker                 checks
======================  =========================================================
``snr_gemm_chk``        op port: ready only when idle, busy while in flight, one
                        response per op as a pulse, error codes, ``next`` not
                        behind ``start``; requests held until taken, read ports
                        only read, the write port only writes with a mask, every
                        request inside the op's window, no request pending at
                        the response
``snr_gemm_fetch_chk``  read data arrives exactly when expected, the FIFO always
                        has room, reservations in range
``snr_corner_turn_chk`` the last row closes a block, output held until taken
``snr_gemm_slot_chk``   credits in range, rows taken only when present, one
                        capture row per slot, swaps only on activation slots
``snr_gemm_acc_chk``    no 48-bit accumulator add wraps, first K-step starts
                        from zero
``snr_gemm_out_chk``    every row finds its descriptor, every push finds room,
                        tile pulses only on granted lines
======================  =========================================================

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
* random ops on ``snr_spad``.

``make -C dv/unit/gemm run`` runs the small build on seeds 1 to 3 (``BUILD=large``
for the large one, ``SEEDS`` and ``COUNT`` to change the run), and
``make -C dv/unit/gemm perf`` runs the utilization measurement on the large
build.

Measured results
----------------

Utilization is ``M x N x K / (ARRAY^2 x cycles)`` from the accept to the
response, on 512 x 512 x 512 in the large build with no other scratchpad
traffic, seed 1:

==========  ======  =====  ======  ===========  ============
mode        A       B      C       spad model   ``snr_spad``
==========  ======  =====  ======  ===========  ============
A x B       INT16   INT8   INT16   95.9%        95.8%
A x B^T     INT16   INT8   INT16   95.8%        95.8%
A^T x B     INT16   INT16  INT32   99.5%        99.6%
==========  ======  =====  ======  ===========  ============

The target is 85% in each mode. The loss against the ideal 131,072 cycles
is the fill step, the pipeline latency of the last tile, and bank conflicts
between the two operand streams and the result stream.

INT32 outputs in the large build need 64 lines per tile against 32 cycles
of last K-step. The skid buffer absorbs them while the next tile's earlier
K-steps drain it, but a credit returns only when its line is granted, about
``2 x ARRAY + 9`` cycles after its slot issued. So the rate depends on K as
measured for A^T x B with N = M = 512 (spad model, seed 1):

=====  ==============
K      utilization
=====  ==============
32     41.1%
64     72.6%
96     92.6%
128    98.5%
192    99.0%
=====  ==============

Full rate therefore needs K of about ``4 x ARRAY``, not ``2 x ARRAY``, with
a skid of ``2 x ARRAY`` lines. Reaching it at ``2 x ARRAY`` would take about
``ARRAY`` more skid lines to cover the pipeline depth.
