Coverage
========

``make coverage`` builds every testbench again with Verilator's line, branch
and user coverage, runs it, merges the counts with ``verilator_coverage`` and
checks them against the sign-off targets: 90% of the lines and 90% of the
branches of every unit and of the whole RTL, every exclusion with a reason,
and every cover point of the test plan hit.

Flow
----

Each bench is built in a folder of its own under ``build/coverage``, so the
test builds are left alone. The flags reach Verilator through
``VERILATOR_SIM_FLAGS``, which every bench Makefile takes. On top of the
project's simulation flags we add ``--coverage-line --coverage-user`` and the
files of ``dv/coverage``:

* ``snr_coverage_dump.sv`` is bound into the bench's top RTL module (the
  ``SNR_COVERAGE_BIND`` define). Its final block calls
  ``snr_coverage_dump.cpp``, which writes the counts of that model to a file
  of its own. The benches need no change to write coverage, and a bench that
  runs many tests, in parallel or one model after another, keeps all of them.
  The top-level bench puts the test name into the file name.
* ``compile.sh`` is given to Verilator's make as ``OBJCACHE`` and appends the
  optimization level to every compile. The benches pass ``-O2`` in
  ``-CFLAGS``, which comes after ``OPT_SLOW``, and at that level the coverage
  set-up function of the top (about 10,000 calls) takes minutes to compile.
  The cold half is built at ``-O0`` and the rest at ``-O1``.

The cover module ``rtl/check/snr_cover.sv`` is bound into ``snr_npu_top``
and reaches the units through hierarchical names. It is read from
``rtl/snr_npu_check.f`` like the other checkers. While that list does not
name it, the script hands the top-level bench a copy of the list that does,
because the module must be read after the packages.

The merged data goes through ``verilator_coverage --write-info`` for the line
figure, and through the merged ``.dat`` for branches and cover points.
``dv/coverage/report.py`` prints the tables and the checks.

What is counted
---------------

* Lines are the lines of statement blocks in ``rtl/``, counted once over all
  instances and benches (a line is hit if any instance hit it).
* Branches are Verilator's branch points, both arms of every ``if`` in a
  clocked block and of every ``?:``. Case items and the arms of
  combinational blocks are counted as lines. A point is identified by file,
  line, column and arm, and summed over instances and benches.
* Checker modules in ``rtl/check/`` and all testbench code are left out of
  both figures.
* A unit is a folder of ``rtl/``. ``rtl/top`` holds only wiring and has no
  line or branch point.
* Points on an excluded line leave both figures. The exclusion file
  ``dv/coverage/exclusions.txt`` names each line by its text, and a row that
  no longer matches exactly one line, or has no reason, fails the check.

We exclude only the ``default`` arms of six state machines whose case
statement has an arm for every state the register can take.

Cover points
------------

Each row of ``dv/coverage/cover_points.txt`` is a case of the test plan or
of the design review and names the cover statements that show it, or a
top-level test whose own checks show it and which must pass in the coverage
run (``test:name``). A row fails if any of them is missing. The cover
statements of the other checkers in ``rtl/check`` must be hit as well.

Cases that the test plan gives to the ``perf`` group (latency and
utilization) are shown by cover statements on the situation they measure,
which the small-build tests reach: a doorbell during a training GEMM, during
a training store, while the commit holds the inference fetch and after the
flip, and a run of ``4 * ARRAY`` MAC cycles in each GEMM mode. The latency
and utilization figures themselves come only from ``make -C dv/tb perf``.

Results
-------

The last run was ``make coverage`` (two coverage jobs and four build jobs
on the 8-core machine, nothing else running) on a copy of the tree whose
top-level benches include the large build on the macro models. The benches
built and ran in 296 s and the whole target took 5.0 minutes. All eight
benches passed and the target ended with 70 passed and 0 failed. The
coverage step of ``.ci/run`` on a clean clone of the same tree gave the
same figures in 294 s. Every line and branch figure meets the 90% target.

========  =============  ========  =============  ========
unit      lines                    branches
========  =============  ========  =============  ========
common    82 / 82        100.0%    61 / 62        98.4%
cp        888 / 888      100.0%    320 / 324      98.8%
dma       529 / 529      100.0%    221 / 222      99.5%
gemm      733 / 733      100.0%    282 / 282      100.0%
opt       405 / 405      100.0%    136 / 136      100.0%
spad      126 / 126      100.0%    44 / 44        100.0%
tvt       213 / 213      100.0%    86 / 88        97.7%
vec       1096 / 1096    100.0%    379 / 380      99.7%
total     4072 / 4072    100.0%    1529 / 1538    99.4%
========  =============  ========  =============  ========

Lines of a generate branch that no bench elaborates are not counted at
all. The large build's bench adds the corner turn's banks, the macro side
of the RAM wrappers and the output arms for two-line rows, which the small
build does not elaborate or does not reach.

All 51 rows of the cover-point list were hit, and all 139 cover statements
in ``rtl/check``.

A row may name a cover statement of another checker as
``<checker>:<point>``, which any bench that binds the checker can hit. One
row uses it. An inference op taken by the load engine while it still holds
a training op is shown by ``c_load_infer_behind_train`` of the DMA checker,
which the DMA unit testbench hits (``stop_class`` holds back a training
load's read data and presents an inference load behind it). The top level
does not reach this case:

* Every read of the block uses one AXI ID, so read data returns in request
  order. Training stops issuing as soon as the inference ring is not
  empty, and the inference job's descriptor read, and its program preload
  if it has one, are sent after the last burst of the training load. By
  the time the inference job can present its first load, the training
  load has all its data and only its last lines are on their way to the
  scratchpad.
* ``engines_held_load`` aims at the case. Its held training load waits
  2,500 cycles for its read data, and the descriptor read of the inference
  job waits behind that data in the same way.
* We tried two directed top-level cases outside the suite: a 64-row
  training load with the inference doorbell after eight bursts and an
  inference program already in the scratchpad (the inference load's first
  address came 24 cycles after the last training beat), and the inference
  doorbell swept 0 to 80 cycles after the training doorbell with a read
  latency of 2 cycles. Neither reached it. A test would have to hold the
  DMA's scratchpad writes back for more than about 20 cycles at that
  moment.

The store side (``c_store_infer_behind_train`` of the cover module) is hit
at the top level, because write responses do not hold back reads.

The branch points not hit at this run were:

* ``snr_ram_1r1w``: a mask bit at zero in the flop array, because every
  instance ties its write mask to ones.
* ``snr_cp_job``: a job that waits in ``JOB_SETUP`` for its context, and a
  read error flag at the end of a job that reached END or COMMIT (the
  ``ERR_RD_RESP`` arm of the end check).
* ``snr_cp_regs``: writes to ``TT_BASE0_HI`` and ``TT_BASE1_HI`` without
  byte lane 0.
* ``snr_dma_op``: a footprint past 40 bits.
* ``snr_tvt``: an absolute write request, and a request for an entry past
  the table's ``ENTRIES``. The DMA refuses absolute stores with
  ``ERR_BAD_OP`` before they reach the table, and only the reduced layout
  runs build a table with fewer than 64 entries.
* ``snr_vec_walk``: an op whose start row is at or past its row count.

What was run and what was not
-----------------------------

* The top-level bench runs its ``small`` test group, and the large build
  runs its ``large`` group on the macro models (``MACROS=1``). The
  ``perf`` group and the large build on flops are not run, because the
  flop build's compile alone takes longer than the CI budget. The
  scratchpad bench runs both builds.
* The GEMM and vector benches run their small build. The GEMM bench runs its
  three default seeds.
* Toggle coverage is not measured.
* Line counts of combinational blocks include evaluations whose result is
  not used, for example decodes of unreset operand registers before the
  first op, so those lines are a weaker measure than the branch points of
  clocked logic.

Running
-------

.. code-block:: sh

   make coverage
   make coverage COVERAGE_JOBS=3 COVERAGE_BUILD_JOBS=4

``COVERAGE_JOBS`` benches run at a time (2 by default) and each compiles
with ``COVERAGE_BUILD_JOBS`` jobs (4 by default). A bench is rebuilt when its
flags or the coverage sources change. The output folder holds a log per
bench, ``merged.dat``, ``merged.info`` (for ``genhtml``), the annotated
sources in ``annotated/`` and ``report.txt``.
