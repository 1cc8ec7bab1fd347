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

Flop arrays and RAM macros
--------------------------

Every array over 4,096 bits sits behind a RAM wrapper. FIFOs that are over
that size use ``snr_fifo_ram``, which has the ports, handshake and count of
``snr_fifo`` cycle for cycle. It keeps the head and the entry behind it in
a two-entry output stage and the rest in ``snr_ram_1r1w``, so the RAM's
one-cycle read latency never reaches the output. Below 4,096 bits it is
``snr_fifo`` itself, so the small build keeps its small FIFOs in flops. The
GEMM corner turn of the large build stores its block in 32 banks of
``snr_ram_1r1w`` with rotators (``doc/gemm.rst``, section "Corner turn"),
each bank on its own macro through the wrapper's ``BANK`` parameter, since
a bank alone is only 512 bits.

These arrays moved, with each module synthesized alone at WC before and
after (``make synth-<run>``, small memory, one run at a time):

============================  =================  =================  =================  =======================
run                           cells              flops              area (um2)         macros after
============================  =================  =================  =================  =======================
``small.snr_vec_rd``          48,252 to 29,982   9,107 to 5,542     6,717 to 5,187     12 ``fakeregfile_32x46``
``large.snr_gemm_fetch``      50,241 to 13,594   8,921 to 1,759     7,009 to 2,772     12 ``fakeregfile_32x46``
``large.snr_corner_turn``     95,010 to 24,351   17,420 to 1,580    13,994 to 5,400    32 ``fakeregfile_32x46``
``small.snr_gemm_fetch``      16,625 to 16,238   2,811 to 2,811     2,239 to 2,219     none
============================  =================  =================  =================  =======================

The corner-turn run sets ``PARAMS.large.snr_corner_turn=N=32``, because the
module alone otherwise takes its default size. Area counts each macro at
its Liberty area (82.4 um2). At its LEF footprint (102.1 um2) and with the
2 um placement halo (209.7 um2 in all) the vector unit's read side comes
back to about its old area, while the GEMM's two changes stay well below
theirs. The small build's fetch unit keeps its FIFO in flops, and its
run changed only by the FIFO's extra level of hierarchy. The large build
has two fetch units, so its GEMM loses about 31,000 flops for 56 more
macros, and the vector unit's read side adds 12 macros in each build. The
whole builds were not synthesized again after this change.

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

Paths fixed after module layout
-------------------------------

A module run sees its ports with the budgets above, so a path from a module
input to a module output keeps 40% of the cycle. The module syntheses
showed two such paths of the vector unit close to zero, and we fixed them in
the RTL. Slack is at WC before placement, from ``make synth-small.<module>``
on the tree before and after each change.

=====================  ===========================  ==========  =======================  =========
run                    path                         before      after                    run WNS
                                                                                         after
=====================  ===========================  ==========  =======================  =========
``snr_vec_norm``       ``fn`` to ``tbl_addr``       +29.0       no such path, +1,176.1   +863.0
                                                                from ``hdr_q``
``snr_vec_wasm``       ``rstd_frac`` to             +242.5      no such path             +1,147.1
                       ``rstd_sat``
=====================  ===========================  ==========  =======================  =========

* ``snr_vec_norm`` chose the rsqrt or reciprocal header by the function
  code and fed it through the index arithmetic of ``snr_vec_tidx`` to the
  unregistered table address (27 cells). The header is now registered at op
  start (``hdr_q``). The function and the latched banks hold from start to
  the answer, and the first lookup follows a row's reductions, so every
  lookup sees the same header in the same cycle as before. The bound
  checker asserts this (``a_norm_header``).
* ``snr_vec_wasm`` gave ``rstd_sat`` from the rounding shift and clamp of
  the rstd store (19 cells). The flag is now a flop and reaches the op's
  ``sat`` a cycle later. The op cannot leave its run state in the push
  cycle, because the per-row math is still busy then, so the answer does
  not change (``a_rstd_sat_in_op``).

With each change the vector unit testbench passed in both builds, with and
without ``MACROS=1``, and gave the same op cycles as the tree before it.
The top-level tests ``vec_softmax``, ``vec_layernorm``, ``vec_gelu_mse``,
``vec_table_reload``, ``vec_table_reload_preempt``, ``step_mini``,
``e2e_train_infer`` and ``rand_programs`` passed on the small build with
seed 1, with the same cycle counts as the tree before the changes.

We looked for the same pattern in the other modules of the vector unit, the
GEMM and the other data-path units by timing every input-to-output path of
the netlists that their synthesis and layout runs wrote, in OpenSTA, with a
query run by hand outside the make targets. The worst such path of each module is below. ``snr_gemm``
(``ARRAY = 2``), ``snr_gemm_walk``, ``snr_gemm_acc``, ``snr_pe``,
``snr_requant``, ``snr_gemm_skid``, ``snr_vec_mul``, ``snr_vec_rd``,
``snr_vec_ctrl``, ``snr_opt_out``, ``snr_opt_sq`` and ``snr_spad`` (16 KiB)
have none. ``snr_corner_turn``, ``snr_gemm_fetch`` and ``snr_vec_rd`` were
synthesized again on this tree, with the register-file FIFO.

=========================  ==============================================  ==========  =====
module                     worst input-to-output path                      slack (ps)  cells
=========================  ==============================================  ==========  =====
``snr_vec_walk``           ``last_pass`` to ``group_inc``                  +641.4      12
``snr_vec_tidx``           ``hdr`` to ``ram_addr``                         +644.7      15
``snr_gemm_slot``          ``cfg`` to ``slot_wgt_ready``                   +665.2      12
``snr_stager``, ARRAY = 2  ``cfg`` to ``stg_arr_desc``                     +665.4      12
``snr_vec_lane``           ``fn`` to ``red_sumb``                          +691.6      10
``snr_vec_tables``         ``table_id`` to ``line_free``                   +733.5      10
``snr_spad_bank``          ``port_bank_valid`` to ``bank_port_ready``      +733.7      10
``snr_vec_seq``            ``fn`` to ``hold_free``                         +779.4      11
``snr_dma_op``             ``wr_state`` to ``op_end``                      +805.9      10
``snr_array``, ARRAY = 2   ``c_fmt`` to ``arr_spad_req``                   +849.5      8
``snr_gemm_out``           ``c_fmt`` to ``arr_spad_req``                   +853.5      9
``snr_dma_wr``             ``ctl_valid`` to ``data_issue``                 +944.9      5
``snr_opt_lane``           ``update`` to ``sq_s10``                        +966.3      5
``snr_vec_red``            ``train_start`` to ``loss_clamp``               +1,048.7    4
``snr_gemm_fetch``         ``walk_fetch_entry`` to ``fetch_walk_ready``    +1,089.5    3
``snr_corner_turn``        ``ctl_turn_clear`` to ``out_valid``             +1,125.6    2
``snr_gemm_ctl``           ``arr_ctl_tile_done`` to ``gemm_cp_tile_done``  +1,173.5    1
=========================  ==============================================  ==========  =====

None of these is under +600 ps, so we left them as they are.

Layout
------

``make pnr`` lays out the design module by module from the one
configuration and SDC, because the small build is 1.3 million cells and
every top-level unit is over 40,000. ``PNR_RUNS`` in the Makefile is the
run list. It starts with the modules least likely to change and ends with
the parents, which are over 40,000 cells even at reduced sizes.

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
``small.snr_gemm_out``         ARRAY = 8            ``snr_gemm_out``, ``snr_fifo``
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
``small.snr_stager``           ARRAY = 8            ``snr_stager`` and its parts
``small.snr_gemm.a2``          ARRAY = 2            the whole GEMM
``small.snr_opt_lane``                              ``snr_opt_lane``, ``snr_opt_mul``
``small.snr_vec_lane``                              ``snr_vec_lane``, ``snr_vec_mul``,
                                                    ``snr_vec_tidx``, ``snr_ram_sp``
``small.snr_dma``                                   the whole DMA
``small.snr_tvt``                                   the whole version table
``small.snr_cp``                                    the whole command processor
``small.snr_spad.s16k``        SPAD_BYTES = 16 KiB  the whole scratchpad
``small.snr_opt``                                   the whole optimizer
``small.snr_vec.l1``           VEC_LANES = 1        the whole vector unit
=============================  ===================  =======================================

The top module ``snr_npu_top`` itself (about 2,700 cells of glue between the
units) lies in no run. The parents at the end of the list are each over
40,000 cells, most of them far over, and none of them was started.

Each routed run must reach every net routed, no router DRC violation and no
negative setup or hold slack at WC and BC. The runs that finished are below.
Slack is in ps, and cells are counted after layout without fillers.

=========================  =======  =====  ========  ========  ========  ========  =======
run                        cells    DRC    setup WC  hold WC   setup BC  hold BC   result
=========================  =======  =====  ========  ========  ========  ========  =======
``small.snr_reset_sync``   42       0      +1,958.5  +43.9     +2,054.1  +6.2      pass
``small.snr_fifo``         169      0      +1,787.1  +31.3     +1,980.1  +30.0     pass
``small.snr_rr_arb``       76       0      +963.9    +45.8     +1,090.7  +23.0     pass
``small.snr_cp_ring``      1,164    0      +991.5    +60.8     +1,606.4  +35.6     pass
``small.snr_cp_stats``     5,674    0      +1,452.5  +44.0     +1,792.0  +29.7     pass
``small.snr_cp_fetch``     2,754    0      +809.5    +73.9     +1,022.9  +28.2     pass
``small.snr_cp_ctl``       1,010    0      +845.2    +60.0     +1,035.2  +28.4     pass
``small.snr_cp_job``       2,119    0      +266.4    +43.5     +752.3    +27.0     pass
``small.snr_cp_ctx``       17,300   0      +328.4    +54.1     +778.4    +29.3     pass
``small.snr_dma_agen``     2,708    0      +44.1     +54.8     +664.8    +29.2     pass
``small.snr_dma_ctl``      1,681    0      +1,066.8  +61.7     +1,128.3  +27.4     pass
``small.snr_ram_sp``       2,004    0      +1,716.3  +68.4     +1,819.4  +29.1     pass
=========================  =======  =====  ========  ========  ========  ========  =======

Every figure comes from ``make pnr-<run>`` with four cores on a machine
shared with other builds. The runs took the tree before this release's
unit changes, and the sources of the modules in the table have not changed
since. Unrouted nets and total negative slack were zero
in every run in the table. The tiny runs took 7 to 15 minutes each,
``small.snr_cp_fetch`` 25 minutes and ``small.snr_cp_stats`` 43 minutes.

The other runs that were started did not finish:

* ``small.snr_dma_rd`` (19,000 cells) was killed by the kernel for memory in
  detailed routing at 5.6 GB, with 1,017 violations left at 30% of the first
  pass.
* ``small.snr_cp_ctx`` stopped in CTS on the earlier SDC (see Constraints).
  Its second attempt passed and is in the table.
* ``small.snr_tvt_scan`` (6,324 port bits) and ``small.snr_ram_sp`` (a macro
  taller than the core) stopped in floorplan or pin placement before their
  core utilization was set per run. ``small.snr_ram_sp`` passed on its
  second attempt. ``small.snr_reset_sync`` first stopped in
  detailed placement for the same reason and passed with a larger core.
* ``small.snr_cp_seq`` was stopped in floorplan when the SDC changed.

The DMA control and address generator and the RAM wrapper then passed, as
the table shows. The overlap scan, the register file and the sequencer were
still running or queued when this release was cut, and their results are
not recorded. The GEMM, vector, optimizer, scratchpad and DMA data-path runs were
left for the RTL that is being changed in those units.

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
* Most layout runs of ``PNR_RUNS``, every parent run, and so no layout of a
  top-level unit or of the top. The table above lists what finished.
* ``make gate-test`` (see above), and so ``make gate`` as a whole.
* Hold and the routed checks of the large build, which has no layout run.
