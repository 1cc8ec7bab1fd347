Implementation
==============

We implement Sunrise-NPU with the stock OpenROAD flow (OpenROAD-flow-scripts)
on ASAP7 at one clock of 320 MHz (3,125 ps). One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every run, whether it takes the whole top level or one module. Four short
scripts sit beside them:

* ``syn/share_modules.tcl`` merges the modules that the slang front end makes
  for every instance, so a replicated module is mapped once.
* ``syn/synth_timing.tcl`` times a synthesized netlist in OpenSTA at the slow
  corner and counts cells and flops per unit.
* ``syn/block_model.tcl`` times one replicated module alone and writes a
  Liberty model of it for the large build's top-level timing.
* ``syn/signoff.tcl`` checks a routed layout at both corners.

Runs and targets
----------------

A run is named after the build and, for a module, the module to implement
(``small``, ``large``, ``small.snr_cp_regs``, ``small.snr_gemm.a2``). It
works in its own folder under ``build/syn`` on a copy of ``rtl/`` and
``syn/`` taken when it starts, so edits to the tree during a run do not
reach it. The flow is found through ``$FLOW_HOME``, and every target fails
at once without it.

=======================  ===================================================
target                   what it does
=======================  ===================================================
``make synth-<run>``     flow synthesis to a netlist, then slow-corner timing,
                         cells, flops, area and macros in OpenSTA. Fails on a
                         missing report line or a negative setup slack.
``make synth``           ``synth-<run>`` for every run in ``SYNTH_RUNS``
                         (``small large``)
``make pnr-<run>``       flow up to ``finish``, then the routed checks at WC
                         and BC. Fails on an unrouted net, a router DRC
                         violation, a negative setup or hold slack at either
                         corner, or a missing check line.
``make pnr``             ``pnr-<run>`` for every run in ``PNR_RUNS``, then
                         ``make gate``
``make pnr-list``        prints ``PNR_RUNS``
``make gate-reset``      reset check of the small build's netlist in Icarus
``make gate-test``       one top-level test of ``dv/tb`` on the small build's
                         netlist in Verilator (``GATE_TEST``)
``make gate``            both gate-level checks
=======================  ===================================================

The file list of the build (``rtl/snr_npu_<build>.f``) gives both the
sources and the top-level parameters. ``PARAMS.<run>`` in the Makefile
overrides them for one run (``ARRAY=2``), and ``FLOW.<run>`` sets flow
variables for one run, which we use only for the core utilization of runs
whose ports or macros do not fit the default core.

The configuration uses the slang front end,
``SYNTH_ARGS = -noabc`` with an empty ``ADDER_MAP_FILE``, ``CORNERS = WC BC``
with the RAM macros' Liberty in both corners, and a macro halo of 2 um.
``SYNTH_MEMORY_MAX_BITS`` is raised to 65,536 because FIFOs are meant as
flops. Every single-port RAM goes through ``snr_ram_sp``, which maps arrays
over 4,096 bits to ``fakeram7_256x256``, and every RAM with one read and one
write port goes through ``snr_ram_1r1w``, which maps them to the shallowest
of ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``
that holds the depth. The gate-level checks read the project's own models of
these macros from ``dv/gate``.

Shared modules
--------------

The slang front end elaborates every instance into a module of its own
(``snr_pe$snr_npu_top.u_gemm.u_array.g_pe_row[0].g_pe_col[0].u_pe``). The
flow's hierarchical synthesis kept each of them, so ABC mapped the 64 PEs of
the small build one by one at about 8.5 s each, and the 1,024 PEs of the
large build would have taken hours. ``syn/share_modules.tcl`` runs right
after the design is read. It numbers the private names of every module alike
and points all instances with identical bodies at one module, which then
takes the source name (``snr_pe``, or ``snr_fifo_v3`` where a module has
several parameterizations). It merges 182 instance modules of the small
build into 73 shared ones and 1,275 of the large build into 72. The read
step with the merge takes 7 s for the small build and 45 s for the large
one.

The replicated datapath modules (``SNR_KEEP_MODULES``: PE, requantizer,
column accumulator, vector lane and its multiplier, optimizer lane and its
multiplier, bank controller) stay as hierarchy whatever their size, and the
rest is kept above about 5,000 gates as before. The netlist is therefore
hierarchical with one copy of each shared module. OpenROAD and OpenSTA link
it flat, so every path is still timed across module boundaries.

Constraints
-----------

=====================  =========================  ===========================
item                   value                      reason
=====================  =========================  ===========================
clock ``clk``          3,125 ps                   320 MHz
setup uncertainty      50 ps
hold uncertainty       10 ps
input delay, max       937.5 ps (30%)             logic on the far side
input delay, min       62.5 ps (2%)               far flop clock-to-output
output delay, max      937.5 ps (30%)             logic on the far side
output delay, min      -62.5 ps                   next stage's hold
input drive            ``BUFx2_ASAP7_75t_R``
=====================  =========================  ===========================

Input delays count from the clock at the first register of the run
(``set_input_delay -reference_pin``), because a unit's inputs come from flops
on the same clock tree as its own. Before CTS that is the ideal clock edge.
After CTS it follows the tree at each corner. Counted from the clock port,
every flop that takes an input directly fails hold by the whole insertion
delay. The first layout of the command processor's context
(``small.snr_cp_ctx``) found 2,595 such endpoints after CTS and stopped at
the resizer's buffer limit after 3,464 hold buffers, with the worst still at
-80 ps. Output delays count from the clock port.

The same budgets apply to a module run, where the far side is another unit.
A path through a module from input to output keeps 40% of the cycle. A path
shared by two units gets 70% on each side, which is optimistic, so the
top-level synthesis report, which times such paths whole, is the reference
for them.

The SDC has no timing exception. The synthesis timing scripts alone drop
paths through the reset tree (``set_false_path -through`` the nets on
asynchronous reset pins), because before placement the synchronized reset is
one unbuffered net with thousands of loads and a delay of tens of
nanoseconds. Recovery, removal and the data paths that use the reset are
timed in the routed check.

Synthesis
---------

Both builds were synthesized from the tree as it stood before the register slices on the scratchpad request
ports and the area work on the GEMM, vector unit and optimizer.

==========  ==========  =======  ======  ============  ========  ========  =======
run         cells       flops    macros  area (um2)    WNS (ps)  TNS (ps)  failing
==========  ==========  =======  ======  ============  ========  ========  =======
``small``   1,299,208   155,325  42      290,022       +577.9    0         0
``large``   4,931,007   493,515  290     1,453,882     +707.9    0         0
==========  ==========  =======  ======  ============  ========  ========  =======

Slack is at WC with ideal clocks and no wire load, before any buffering.
Area counts the macros (2,793 um2 each). Both rows come from
``make synth-small`` and ``make synth-large``. Flow synthesis took 30 minutes
for the small build (it took 79 minutes before the modules were shared) and
43 minutes for the large one, 20 of them in ABC. Timing took 5 minutes
(4.7 GB) for the small build and 10 minutes for the large one.

``make synth-small`` ran again on the tree of this release, with the
scratchpad request slices, the response fence and the area work in the
GEMM, vector unit and optimizer:

==============  ==========  =======  ======  ============  ========  ========  =======
run             cells       flops    macros  area (um2)    WNS (ps)  TNS (ps)  failing
==============  ==========  =======  ======  ============  ========  ========  =======
``small``       1,269,725   150,211  49      284,552       +1,251.7  0         0
==============  ==========  =======  ======  ============  ========  ========  =======

The macros are 42 ``fakeram7_256x256`` and 7 ``fakeregfile_32x46``. The run
itself reported 42, because ``syn/synth_timing.tcl`` then counted only the
``fakeram`` macros. The script now counts both kinds.

The worst paths no longer cross the scratchpad. They now run inside the
command processor, from the training op FIFO's read pointer to the
sequencer's op registers (+1,251.7 ps), from ``m_axi_arready`` into the DMA
control's address register (+1,275.0 ps), and from the optimizer's line
queues into the first stage of its lane multipliers (+1,319.7 ps). The units
that changed compare as follows (small build, before and after):

========================  ===================  ===================
unit                      cells                flops
========================  ===================  ===================
``u_gemm/u_array``        268,782 to 250,083   26,700 to 17,977
``u_gemm/u_stager``       46,066 to 48,607     7,425 to 7,740
``u_opt``                 224,354 to 192,344   21,987 to 16,687
``u_vec``                 337,283 to 350,933   39,092 to 41,525
``u_spad``                220,536 to 215,032   29,558 to 34,596
``u_dma``                 61,456 to 62,027     9,579 to 9,980
``u_fence`` (new)         722                  722
========================  ===================  ===================

The array lost a third of its flops to the register-file skid buffer, and
the optimizer a quarter to its direct result slots. The vector unit grew by
its four per-row scalar slots and deeper read queue, and the scratchpad's
write-data cut was outweighed by the request slices. The large build was not
synthesized again.

The large build linked flat needs about 17 GB in OpenSTA, going by the
small build's 4.7 GB for 1.3 million cells. We stopped the flow's own
database load at 5.6 GB after one minute, still growing, and OpenSTA alone
at 7.8 GB after one minute. Neither fits beside other work on the shared
23 GB build machine. ``make synth-large`` therefore times the PE,
requantizer, column accumulator, vector lane and bank controller alone
(``SYNTH_MODELS.large``), writes a Liberty model of each, and times the top
level with those models in place of the 1,024 + 32 + 32 + 16 + 16
instances. The WNS above is the worse of the top level and the modules'
own register-to-register paths:

===================  =======  ======  ====================
module (large)       cells    flops   internal WNS (ps)
===================  =======  ======  ====================
``snr_pe``           2,247    135     +1,624.7
``snr_requant``      7,264    411     +1,909.2
``snr_gemm_acc``     5,910    1,537   +2,472.4
``snr_vec_lane``     48,978   4,673   +1,658.2
``snr_spad_bank``    19,566   1,661   +2,239.8
===================  =======  ======  ====================

Cells and flops per unit, with generate indices folded (``g_lane[*]`` counts
every lane), are listed below. They replace the table of the earlier small
run, which counted the scratchpad at 193,000 cells and the other units within
2% of these figures.

========================  =========  =======  =========  =======
unit                      small               large
------------------------  ------------------  ------------------
\                         cells      flops    cells      flops
========================  =========  =======  =========  =======
``u_vec``                 337,283    39,092   957,261    100,958
``u_vec/g_lane[*]``       196,476    18,692   783,648    74,784
``u_gemm/u_array``        268,782    26,700   2,977,349  273,738
``u_gemm/u_stager``       46,066     7,425    205,325    36,615
``u_gemm/u_ctl``          14,302     1,174    13,366     1,158
``u_opt``                 224,354    21,987   224,271    21,987
``u_opt/g_lane[*]``       150,988    8,448    150,988    8,448
``u_spad``                220,536    29,558   366,750    29,670
``u_spad/g_bank[*]``      166,896    26,480   313,056    26,592
``u_cp``                  71,134     11,790   70,752     11,790
``u_dma``                 61,456     9,579    60,775     9,579
``u_tvt``                 52,601     8,018    52,601     8,018
top level                 2,694      2        2,557      2
========================  =========  =======  =========  =======

The worst setup paths at WC, one per pair of start and end signals:

==========  =====================================================================
slack (ps)  small build
==========  =====================================================================
+577.9      ``u_opt/rd_operand_q`` to ``u_opt/rd_group_q``
+922.5      ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.kbyte_q``
+1,049.7    ``u_opt/rd_operand_q`` to ``u_vec.u_rd/u_walk.chunk``
+1,057.7    ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_b.tn_q``
+1,059.5    ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.tm_q``
==========  =====================================================================

==========  =====================================================================
slack (ps)  large build
==========  =====================================================================
+707.9      ``u_opt/op_line_q`` to ``u_opt/rd_group_q``
+726.3      ``u_opt/op_line_q`` to ``u_gemm.u_stager/u_walk_b.kstep_q``
+789.9      ``u_opt/op_line_q`` to ``u_gemm.u_stager/u_walk_b.kbyte_q``
+824.5      ``u_opt/op_line_q`` to ``u_vec.u_rd/u_walk.chunk``
+824.8      ``u_opt/op_line_q`` to ``u_gemm.u_stager/u_walk_a.kbyte_q``
==========  =====================================================================

In both builds the worst paths start at the optimizer's read operand and
cross the scratchpad arbiter combinationally: the read line address is
added, hashed to a bank in ``u_spad`` and arbitrated, and the resulting ready
comes back to the optimizer's ``rd_group_q`` and to the address walkers of
the stager and the vector unit, which advance on their own ready. These
paths run between units that are far apart in a layout. The register slice
now on every scratchpad request port (``snr_spad_slice``) cuts them, and it
was not in these runs.

Layout
------

``make pnr`` lays out the design module by module from the one
configuration and SDC, because the small build is 1.3 million cells and
every top-level unit is over 40,000. ``PNR_RUNS`` in the Makefile is the
run list. It starts with the modules least likely to change, goes on to the
leaves of the GEMM, vector unit, optimizer and scratchpad, and ends with the
parents at the smallest sizes their parameters allow.

=============================  ===================  =======================================
run                            size                 modules inside
=============================  ===================  =======================================
``small.snr_reset_sync``                            ``snr_reset_sync``
``small.snr_fifo``             default (2 x 8)      ``snr_fifo``
``small.snr_rr_arb``           default (4)          ``snr_rr_arb``
``small.snr_ram_sp``           default (256 x 32)   ``snr_ram_sp`` with one macro
``small.snr_cp_ctl``                                ``snr_cp_ctl``
``small.snr_cp_stats``                              ``snr_cp_stats``
``small.snr_cp_ring``                               ``snr_cp_ring``
``small.snr_cp_fetch``                              ``snr_cp_fetch``, ``snr_fifo``
``small.snr_cp_job``           training class       ``snr_cp_job``
``small.snr_dma_ctl``                               ``snr_dma_ctl``
``small.snr_dma_agen``                              ``snr_dma_agen``
``small.snr_cp_regs``                               ``snr_cp_regs``
``small.snr_cp_ctx``           training class       ``snr_cp_ctx``, ``snr_fifo``
``small.snr_cp_seq``                                ``snr_cp_seq``
``small.snr_tvt_scan``                              ``snr_tvt_scan``
``small.snr_dma_op``                                ``snr_dma_op``
``small.snr_dma_rd``                                ``snr_dma_rd``, ``snr_fifo``
``small.snr_dma_wr``                                ``snr_dma_wr``, ``snr_fifo``
``small.snr_spad_bank``        small bank           ``snr_spad_bank``, ``snr_ram_sp``,
                                                    ``snr_rr_arb``
``small.snr_pe``                                    ``snr_pe``
``small.snr_gemm_acc``         ARRAY = 8            ``snr_gemm_acc``
``small.snr_requant``                               ``snr_requant``
``small.snr_gemm_walk``        ARRAY = 8            ``snr_gemm_walk``
``small.snr_gemm_fetch``       ARRAY = 8            ``snr_gemm_fetch``, ``snr_fifo``
``small.snr_gemm_slot``        ARRAY = 8            ``snr_gemm_slot``
``small.snr_corner_turn``      default (8)          ``snr_corner_turn``, ``snr_fifo``
``small.snr_gemm_out``         ARRAY = 8            ``snr_gemm_out``, ``snr_fifo``,
                                                    ``snr_gemm_skid``, ``snr_ram_1r1w``
                                                    with seven macros
``small.snr_gemm_ctl``         ARRAY = 8            ``snr_gemm_ctl``
``small.snr_opt_mul``                               ``snr_opt_mul``
``small.snr_opt_out``                               ``snr_opt_out``, ``snr_fifo``
``small.snr_vec_mul``          default (32 x 32)    ``snr_vec_mul``
``small.snr_vec_tidx``                              ``snr_vec_tidx``
``small.snr_vec_walk``         4 lanes              ``snr_vec_walk``
``small.snr_vec_red``          4 lanes              ``snr_vec_red``
``small.snr_vec_rd``           4 lanes              ``snr_vec_rd``, ``snr_vec_walk``,
                                                    ``snr_fifo``
``small.snr_vec_wasm``         4 lanes              ``snr_vec_wasm``, ``snr_fifo``,
                                                    ``snr_rr_arb``
``small.snr_vec_seq``          4 lanes              ``snr_vec_seq``, ``snr_vec_walk``
``small.snr_vec_tables``                            ``snr_vec_tables``, ``snr_ram_sp``
``small.snr_vec_norm``                              ``snr_vec_norm``, ``snr_vec_mul``,
                                                    ``snr_vec_tidx``
``small.snr_vec_ctrl``                              ``snr_vec_ctrl``
``small.snr_opt_sq``                                ``snr_opt_sq``
``small.snr_gemm_skid``        32 x 285 (small      ``snr_gemm_skid``, ``snr_ram_1r1w``
                               build)               with seven macros
``small.snr_spad_slice``       write port           ``snr_spad_slice``
``small.snr_spad_fence``                            ``snr_spad_fence``
``small.snr_array.a2``         ARRAY = 2            ``snr_array`` and its parts
``small.snr_stager.a2``        ARRAY = 2            ``snr_stager`` and its parts
``small.snr_gemm.a2``          ARRAY = 2            the whole GEMM
``small.snr_opt_lane``                              ``snr_opt_lane``, ``snr_opt_mul``
``small.snr_vec_lane``                              ``snr_vec_lane``, ``snr_vec_mul``,
                                                    ``snr_vec_tidx``, ``snr_ram_sp``
``small.snr_dma``                                   the whole DMA
``small.snr_tvt``                                   the whole version table
``small.snr_cp``                                    the whole command processor
``small.snr_spad.s16k``        SPAD_BYTES = 16 KiB  the whole scratchpad
``small.snr_opt``                                   the whole optimizer
``small.snr_vec.l2``           VEC_LANES = 2        the whole vector unit
=============================  ===================  =======================================

The top module ``snr_npu_top`` itself (about 2,700 cells of glue between the
units) lies in no run.

Layout memory grows with the cells and with the router's threads, and the
build machine is shared. In detailed routing with three threads,
``small.snr_dma_rd`` (19,551 cells after synthesis) held 5.1 GB in the
first tenth of its first pass, and ``small.snr_cp_regs`` (8,220 cells) held
4.0 GB. With two threads, ``small.snr_cp_regs`` peaked at 3.5 GB. Before
queueing the runs that might be large, we synthesized them alone with
``make synth-<run>``. The runs over 20,000 cells were laid out one at a
time, and the runs over 40,000 cells were not started. The figures below
come from synthesis, with the slack at WC before placement.

=========================  =======  ======  ======  ========
run                        cells    flops   macros  WNS (ps)
=========================  =======  ======  ======  ========
``small.snr_tvt_scan``     20,131   955     0       +1,478.5
``small.snr_cp_seq``       21,728   4,139   0       +627.1
``small.snr_stager.a2``    22,087   3,232   0       +665.4
``small.snr_dma_wr``       27,655   5,277   0       +944.9
``small.snr_vec_wasm``     31,409   5,517   0       +242.5
``small.snr_opt_lane``     33,888   1,623   0       +808.5
``small.snr_vec_norm``     36,509   3,542   0       +29.0
``small.snr_vec_rd``       48,252   9,107   0       +805.4
``small.snr_vec_lane``     49,102   4,673   2       +691.6
``small.snr_array.a2``     53,030   5,146   0       +838.4
``small.snr_gemm.a2``      90,120   9,568   0       +1,606.6
``small.snr_spad.s16k``    207,086  34,532  32      +1,818.4
=========================  =======  ======  ======  ========

The parents ``snr_tvt`` (52,601 cells), ``snr_dma`` (62,027), ``snr_cp``
(71,134) and ``snr_opt`` (192,344) have no parameter that makes them
smaller, and their sizes are those of ``make synth-small``. The vector unit
does not elaborate at one lane, because ``snr_vec`` and ``snr_vec_red``
select lanes 1 and up, so its reduced run takes two lanes. It was not
synthesized alone. In the small build it is 350,933 cells, 196,476 of them
in the four lanes. The GEMM and the array are over 40,000 cells even at
ARRAY = 2, mostly in the two requantizers and the output writer.

``snr_vec_rd`` is a leaf of the vector unit, yet it is 48,252 cells, so it
lies in no routed run. Of its 9,107 flops, 4,620 hold the read response
queue and 4,112 the line holds, and its size does not change with the lane
count (48,525 cells at ``LANE_LOG2`` = 1).

``small.snr_vec_norm`` keeps 29 ps before placement on a path from the
function input ``fn`` through the table header select and the index
arithmetic of ``snr_vec_tidx`` to ``tbl_addr``, which leaves the module
without a register.

Each routed run must reach every net routed, no router DRC violation and no
negative setup or hold slack at WC and BC. The runs that finished are below.
Slack is in ps, and cells are counted after layout without fillers.

=========================  =======  =====  ========  ========  ========  ========  ======  =======
run                        cells    DRC    setup WC  hold WC   setup BC  hold BC   result  minutes
=========================  =======  =====  ========  ========  ========  ========  ======  =======
``small.snr_reset_sync``   42       0      +1,958.5  +43.9     +2,054.1  +6.2      pass
``small.snr_fifo``         169      0      +1,787.1  +31.3     +1,980.1  +30.0     pass
``small.snr_rr_arb``       76       0      +963.9    +45.8     +1,090.7  +23.0     pass
``small.snr_cp_ring``      1,164    0      +991.5    +60.8     +1,606.4  +35.6     pass
``small.snr_cp_stats``     5,674    0      +1,452.5  +44.0     +1,792.0  +29.7     pass    43
``small.snr_cp_fetch``     2,754    0      +809.5    +73.9     +1,022.9  +28.2     pass    25
``small.snr_cp_ctl``       1,010    0      +845.2    +60.0     +1,035.2  +28.4     pass
``small.snr_cp_job``       2,119    0      +266.4    +43.5     +752.3    +27.0     pass
``small.snr_cp_ctx``       17,300   0      +328.4    +54.1     +778.4    +29.3     pass
``small.snr_dma_agen``     2,708    0      +44.1     +54.8     +664.8    +29.2     pass
``small.snr_dma_ctl``      1,681    0      +1,066.8  +61.7     +1,128.3  +27.4     pass
``small.snr_ram_sp``       2,004    0      +1,716.3  +68.4     +1,819.4  +29.1     pass
``small.snr_opt_sq``       5,737    0      +556.5    +90.1     +1,413.2  +32.9     pass    25
``small.snr_gemm_skid``    1,409    0      +1,565.0  +40.2     +1,814.3  +4.8      pass    12
``small.snr_cp_regs``      10,855   0      +818.6    +51.1     +1,014.1  +27.7     pass    70
``small.snr_dma_rd``       20,652   0      +662.2    +44.9     +933.9    +28.1     pass    84
``small.snr_spad_slice``   6,281    0      +1,306.9  +41.9     +1,696.8  +38.3     pass    26
``small.snr_spad_fence``   4,396    0      +946.9    +44.7     +1,066.9  +27.3     pass    10
=========================  =======  =====  ========  ========  ========  ========  ======  =======

Every figure comes from ``make pnr-<run>`` on a machine shared with other
builds. Unrouted nets and total negative slack were zero in every run in the
table. The first twelve rows ran with four cores on the tree before this
release's unit changes, and the sources of their modules have not changed
since. Their times were not kept run by run, but the tiny ones took 7 to 15
minutes each. The rows below them ran on the tree of this release with two
or three cores (``SYN_CORES``).

Runs that were started and did not finish:

* ``small.snr_dma_rd`` was killed by the kernel for memory in detailed
  routing at 5.6 GB on an earlier tree, with 1,017 violations left at 30% of
  the first pass. On this release's tree we stopped it at 5.1 GB in the first
  tenth of that pass, because the machine had less than 2 GB left. It passed
  on the third attempt.
* ``small.snr_cp_regs`` and ``small.snr_cp_seq`` were stopped for the same
  reason in detailed routing, at 4.0 GB and 7.3 GB with three threads.
  ``small.snr_cp_regs`` passed when run again with two.
* On earlier trees, ``small.snr_cp_ctx`` stopped in CTS on the earlier SDC
  (see Constraints), ``small.snr_tvt_scan`` (6,324 port bits),
  ``small.snr_ram_sp`` (a macro taller than the core) and
  ``small.snr_reset_sync`` stopped in floorplan, pin placement or detailed
  placement before their core utilization was set per run, and
  ``small.snr_cp_seq`` was stopped in floorplan when the SDC changed. The
  first, third and fourth then passed, as the table shows.

Gate-level checks
-----------------

Both checks take the small build's netlist from ``make synth-small``. It
keeps the shared modules as hierarchy, so one copy of ``snr_pe`` serves the
64 instances.

``make gate-reset`` simulates the netlist in Icarus with the platform's RVT
cell models and the project's own behavioural model of ``fakeram7_256x256``
(``dv/gate``). Every register starts at X. The testbench holds ``rst_n`` low
for 8 cycles with all AXI inputs idle, checks from the third cycle that
every control output (the AXI valids and readies, ``irq``) is known and low,
then releases reset and checks for 64 cycles that they stay known, with the
valids and ``irq`` low.

``make gate-test`` builds the C++ harness of ``dv/tb`` around a simulation
netlist and runs one top-level test against the reference model
(``GATE_TEST``, by default ``e2e_train_infer``, which runs an inference job,
a training step with GEMM, vector and optimizer ops and a commit, and a
second inference job on the new version). Yosys writes the simulation
netlist (``dv/gate/sim_netlist.tcl``): it reads the ASAP7 Liberty files,
replaces every cell by the logic of its Liberty function and flattens the
cells into the design modules that use them, keeping the design's own
hierarchy. The RAM macro stays a black box for the project's model. Flops
start from random values, as in the RTL tests.

``make gate-reset`` passed on the netlist of this release (the second
``make synth-small`` above): all 11 control outputs were known and low
through reset and known for the 64 cycles after it, with ``awready``,
``wready`` and ``arready`` high. The compile of the hierarchical netlist
took a few minutes.

``make gate-test`` has not run. The Verilator build of the earlier
simulation netlist (97 MB, from 6.5 GB of yosys) was killed by the kernel at
7.5 GB when compiled in one piece, beside three layouts and other builds.
A second build, unit by unit (``dv/gate/snr_gate.vlt``, ``--hierarchical``),
reached about 16 GB in three compiler processes and was stopped so that the
coverage and CI runs could go on. It needs the machine to itself.

What was not run
----------------

* The first ``make synth-small`` ran end to end with the flow's database
  for timing. We then moved the timing to OpenSTA and ran the target's new
  timing commands on the same netlist, which gave the same cell count and
  slack. The second ``make synth-small``, on the tree of this release, ran
  end to end from a clean folder.
* ``make synth-large`` ran its synthesis, and we stopped its database load
  for memory. The models and the top-level timing ran with the target's
  current commands on that netlist. The target was not run again from a
  clean folder, and the large build has not been timed flat.
* ``make synth`` and ``make pnr`` as whole targets.
* The layout runs that had not finished when this was written.
  ``small.snr_cp_seq`` and ``small.snr_pe`` were running, and the
  queue held the stager at ARRAY = 2, the overlap scan, the DMA write
  engine, the optimizer lane, the vector write assembler and normalizer,
  and the remaining leaves of the GEMM, vector unit, optimizer, scratchpad
  and DMA.
* The runs over 40,000 cells: ``small.snr_vec_rd``, ``small.snr_vec_lane``,
  ``small.snr_array.a2``, ``small.snr_gemm.a2`` and the parents
  ``small.snr_dma``, ``small.snr_tvt``, ``small.snr_cp``,
  ``small.snr_spad.s16k``, ``small.snr_opt`` and ``small.snr_vec.l2``.
  No routed run therefore holds ``snr_vec_rd``, ``snr_array``, a parent or
  the top module.
* ``make gate-test`` (see above), and so ``make gate`` as a whole.
* Hold and the routed checks of the large build, which has no layout run.
