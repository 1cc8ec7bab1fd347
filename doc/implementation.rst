Implementation
==============

We implement Sunrise-NPU with the stock OpenROAD flow (OpenROAD-flow-scripts)
on ASAP7 at one clock of 320 MHz (3,125 ps). One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every run, whether it takes the whole top level or one unit. Two short
OpenROAD scripts read the flow's results: ``syn/synth_timing.tcl`` times the
synthesized netlist and ``syn/signoff.tcl`` checks a routed layout.

Runs and targets
----------------

A run is named after the build and, for a unit, the module to implement
(``small``, ``large.snr_spad``, ``small.snr_dma_op``). It works in its own
folder under ``build/syn`` on a copy of ``rtl/`` and ``syn/`` taken when it
starts, so edits to the tree during a run do not reach it. The flow is found
through ``$FLOW_HOME``, and every target fails at once without it. Runs go
one at a time with four cores.

=======================  ===================================================
target                   what it does
=======================  ===================================================
``make synth-<run>``     flow synthesis, then slow-corner timing, cell count
                         and area of the netlist. Fails on a missing report
                         line or a negative setup slack.
``make synth``           ``synth-<run>`` for every run in ``SYNTH_RUNS``
``make pnr-<run>``       flow up to ``finish``, then the routed checks at WC
                         and BC. Fails on an unrouted net, a router DRC
                         violation, a negative setup or hold slack at either
                         corner, or a missing check line.
``make pnr``             ``pnr-<run>`` for every run in ``PNR_RUNS``, then
                         ``make gate``
``make gate``            gate-level reset check of the small build's
                         synthesized netlist in Icarus
=======================  ===================================================

The file list of the build (``rtl/snr_npu_<build>.f``) gives both the
sources and the top-level parameters, so a unit run of the large build gets
``ARRAY=32``, ``SPAD_BYTES=2097152`` and ``VEC_LANES=16`` wherever the unit
declares them.

Configuration follows the project's tool notes: the slang front end,
``SYNTH_ARGS = -noabc`` with an empty ``ADDER_MAP_FILE``, ``CORNERS = WC BC``
with the RAM macros' Liberty in both corners, and a macro halo of 2 um.
Synthesis keeps hierarchy above about 5,000 gates, so reported paths carry
unit names. ``SYNTH_MEMORY_MAX_BITS`` is raised to 65,536 because FIFOs
are meant as flops. Every single-port RAM goes through
``snr_ram_sp``, which maps arrays over 4,096 bits to ``fakeram7_256x256``,
and every RAM with one read and one write port goes through
``snr_ram_1r1w``, which maps them to the shallowest of
``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``
that holds the depth. The gate-level check reads the project's own models
of these macros from ``dv/gate``.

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

The same budgets apply to a unit run, where the far side is another unit. A
path through a unit from input to output keeps 40% of the cycle. A path
shared by two units gets 70% on each side, which is optimistic, so the
top-level synthesis report, which times such paths whole, is the reference
for them.

The SDC has no timing exception. The synthesis report alone drops paths
through the reset tree (``set_false_path -through`` the nets on
asynchronous reset pins), because before placement the synchronized reset
is one unbuffered net with about 12,000 loads and a delay of about 53 ns.
Recovery, removal and the data paths that use the reset are timed in the
routed check.

Synthesis
---------

==================  ==========  ======  ============  ========  ========  =======
run                 cells       macros  area (um2)    WNS (ps)  TNS (ps)  failing
==================  ==========  ======  ============  ========  ========  =======
``small``           1,262,576   42      285,849       +558.4    0         0
``large.snr_spad``  338,046     256     757,392       +352.2    0         0
==================  ==========  ======  ============  ========  ========  =======

Slack is at WC with ideal clocks and no wire load, after synthesis and before
any buffering. Area counts the macros (2,793 um2 each). The small build has
145,676 flops, of which 11,748 have a reset. The large scratchpad figures
come from ``make synth-large.snr_spad``, which took 26 minutes.

The ``small`` figures were measured on a netlist that the flow's synthesis
step produced from the same configuration on an earlier copy of the tree,
and ``syn/synth_timing.tcl`` timed it under the constraints above. That is
what ``make synth-small`` does in one target, and the synthesis step alone
took 79 minutes on this machine, 63 of them in ABC.

The cells of the small build fall into the top-level units as follows.

======================  =========  ==========================================
instance                cells      largest parts
======================  =========  ==========================================
``u_vec``               336,000    14 multipliers (114,000), 4 lanes
``u_gemm.u_array``      266,000    64 PEs (135,000), 8 requantizers, output
                                   skid buffer (56,000)
``u_opt``               224,000    16 multipliers (120,000), output FIFO
``u_spad``              193,000    16 bank controllers (139,000), 32 macros
``u_cp``                68,000
``u_dma``               60,000
``u_tvt``               52,000
``u_gemm.u_stager``     46,000
``u_gemm.u_ctl``        14,000
top level               3,000      reset synchronizer and glue
======================  =========  ==========================================

The worst setup paths of the small build at WC, one per pair of start and end
registers, are listed below.

==========  =====================================================================
slack (ps)  start and end registers
==========  =====================================================================
+558        ``u_opt/rd_operand_q`` to ``u_opt/rd_group_q``
+859        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_b.kbyte_q``
+902        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_b.tiles_left_q``
+920        ``u_opt/rd_operand_q`` to ``u_opt/rd_left_q``
+992        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.kbyte_q``
+993        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.obyte_q``
+994        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.tm_q``
+996        ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.kstep_q``
+1,002      ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.kstep_base_q``
+1,010      ``u_opt/rd_operand_q`` to ``u_gemm.u_stager/u_walk_a.tiles_left_q``
==========  =====================================================================

All ten start at the optimizer's read operand select and cross the
scratchpad arbiter combinationally. The optimizer's read line address is
added in a ripple carry chain, hashed to a bank in ``u_spad``, and
arbitrated against the other requesters. The resulting ready then comes back
to the optimizer, where ``rd_group_q`` and ``rd_left_q`` step in a second
ripple chain, and to the stager, whose address walkers (``u_walk_a``,
``u_walk_b``) advance on their own ready. The worst uses 2.48 ns of 3.08 ns
with no wire delay. The optimizer, the stager and the 16 banks are far apart
in a layout, so these are the paths we expect to fail first after placement.
A register slice on each scratchpad request port would cut them.

Large build
-----------

The large build was not synthesized whole. ABC maps each kept module on one
core, and the small build's 64 PEs alone took about 8.5 s each. The large
array has 1,024 of them (about 2.4 hours) besides four times the vector lanes
and 32 requantizers, so the whole large build needs several hours, well past
the hour this machine allows. The large array (``snr_gemm`` at ``ARRAY=32``)
is mostly those PEs, so it cannot finish on its own within the hour either,
and it was not run.

The large scratchpad (``make synth-large.snr_spad``) meets timing at WC with
352 ps to spare. Its worst paths run from a request port to the ready of
another port (``port_spad_req`` to ``spad_port_req_ready``), because ready
depends on every requester's line address through the bank hash and the
arbiter in the same cycle. That input-to-output path has 40% of the cycle
under the unit budgets. Inside the scratchpad the worst paths end in the
bank controllers (``g_bank[*].u_bank/acc_row_q``, ``acc_data_q``,
``acc_full_q`` and ``u_arb.mask_q``) with about 1.31 ns to spare.

Layout
------

The small build is 1.26 million cells, far over the 40,000 cells that lay
out in about an hour, and every top-level unit is over 40,000 cells too, so
``make pnr`` works unit by unit from one configuration and SDC. Its default
list (``PNR_UNITS``) holds the seven top-level units of the small build.
None of those was laid out here, because each would take several hours. The
runs below use the same targets on smaller modules of the small build.

========================  ===========  ==========  ==========
check                     DMA op unit  arbiter     limit
========================  ===========  ==========  ==========
cells after layout        16,904       75
unrouted nets             0            0           0
router DRC violations     0            0           0
setup WNS, WC (ps)        +544.5       +1,006.9    0
setup TNS, WC (ps)        0            0           0
hold WNS, WC (ps)         +38.2        +0.3        0
hold TNS, WC (ps)         0            0           0
setup WNS, BC (ps)        +1,010.9     +1,108.9    0
setup TNS, BC (ps)        0            0           0
hold WNS, BC (ps)         +29.8        +23.8       0
hold TNS, BC (ps)         0            0           0
========================  ===========  ==========  ==========

The two runs are ``make pnr-small.snr_dma_op`` and
``make pnr-small.snr_rr_arb``, and both pass. The DMA operation unit took 56
minutes on four cores, 34 of them in detailed routing, which cleared 3,436
violations in four passes after the first on a core of 4,500 um2 at 44%
utilization. The round-robin arbiter run is a short check of the targets
themselves.

Gate-level reset check
----------------------

``make gate`` simulates the small build's synthesized netlist in Icarus with
the platform's RVT cell models and the project's own behavioural model of
``fakeram7_256x256`` (both in ``dv/gate``). Every register starts at X. The
testbench holds ``rst_n`` low for 8 cycles with all AXI inputs idle, checks
from the third cycle that every control output (the AXI valids and readies,
``irq``) is known and low, then releases reset and checks for 64 cycles
that they stay known, with the valids and ``irq`` low.

==========================  ===========================================
figure                      result
==========================  ===========================================
control outputs in reset    all 11 known and low
after reset                 all known, ``awready``, ``wready`` and
                            ``arready`` high, the rest low
Icarus compile              6.5 minutes, 13.4 GB
simulation                  4.7 minutes, 4.8 GB
==========================  ===========================================

The netlist was the one the small synthesis figures come from, so the
compile and run were the target's own two commands on that netlist rather
than ``make gate``, which takes the netlist of ``make synth-small``. The
compile needs about 13.4 GB, so the check must not share the machine with a
layout.

What was not run
----------------

* ``make synth`` and ``make pnr`` as whole targets.
* ``make synth-small`` end to end. The small figures come from the flow's
  synthesis step and the timing script run separately, as described above.
* Synthesis of the large build whole and of the large array alone.
* Layout of any top-level unit, and so of the small build.
* ``make gate`` itself (see above).
* A top-level functional test on the synthesized netlist.
