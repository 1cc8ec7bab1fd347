Formal verification
===================

We prove with SymbiYosys the properties that simulation reaches least
easily: ordering, exclusive ownership, nothing lost or duplicated, and
progress within a bound. Each proof wraps one unit in a small property
module under ``dv/formal``. The wrapper drives every input of the unit
freely, assumes only what the unit's neighbours guarantee, and states the
properties as immediate assertions, which is the form Yosys reads. Every run
starts in reset, and ``rst_n`` is free after the first cycle, so a reset in
the middle of traffic is part of every proof.

Most wrappers keep a small reference of their own, built from the interface
specification rather than from the RTL: a count of queue occupancy, one
followed element, one watched scratchpad byte, two watched table entries.
The symbolic choices (which element, which line, which entries) are free
inputs held constant for the run, so a proof covers every choice at once.

Running
-------

``make formal`` runs every task below, two at a time, and prints one line per
task with its result, bound and run time. It fails unless every task passes,
and a task that errors, times out or stays undecided counts as failed. The
same list runs alone with

.. code-block:: sh

   make -C dv/formal run BUILD_DIR=$PWD/build/formal

Work folders and logs go to ``BUILD_DIR/work``. Each task has a time limit in
its ``.sby`` file (10 to 40 minutes).

Proofs
------

Run times were measured in one ``make formal FORMAL_JOBS=2`` on the shared
8-core build machine, beside a mutant run, a coverage run and two layout
runs, with the load average between 11 and 22. The whole target took
32 minutes (1,922 s), and every task passed. The scratchpad proofs and
``cp_seq.prove`` are the longest of the list. ``cp_seq.prove`` comes after
the scratchpad and table tasks in the list, so it started 22 minutes into
the run and set its end.

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 26 14

   * - task
     - unit and size
     - engine
     - bound
     - run time
   * - ``fifo.d2_prove``, ``d3_prove``, ``d4_prove``
     - ``snr_fifo``, depth 2, 3 and 4, 2-bit data
     - abc pdr
     - unbounded
     - 1 s each
   * - ``fifo_ram.d3_prove``, ``d4_prove``, ``d5_prove``
     - ``snr_fifo_ram`` on its RAM side beside ``snr_fifo``, depth 3, 4 and 5,
       2-bit data
     - abc pdr
     - unbounded
     - 1 s, 5 s, 21 s
   * - ``rr_arb.n3_prove``, ``n10_prove``
     - ``snr_rr_arb``, 3 and 10 requesters
     - abc pdr
     - unbounded
     - 1 s each
   * - ``spad.ctl_prove``
     - ``snr_spad``, 2 KiB (16 banks of 2 rows), all 10 ports and slices
     - smtbmc, yices
     - unbounded, k-induction at depth 6
     - 7 min
   * - ``spad.b0_prove``, ``b63_prove``
     - as above, watched byte 0 and byte 63
     - smtbmc, yices
     - unbounded, k-induction at depth 6
     - 13 min (``b0``), 10 min (``b63``)
   * - ``tvt.prove``
     - ``snr_tvt``, full 64-entry table
     - smtbmc, bitwuzla
     - unbounded, k-induction at depth 3
     - 5 min
   * - ``cp_seq.prove``
     - ``snr_cp_seq`` with its ``snr_cp_dma_slot`` engine slots, all five
       units, both classes
     - abc pdr
     - unbounded
     - 10 min
   * - ``cp.prove``
     - ``snr_cp`` whole, every port free
     - smtbmc, yices
     - unbounded, k-induction at depth 3
     - 16 s

Each prove task has a cover task beside it (``fifo.d3_cover``,
``fifo_ram.d4_cover``,
``rr_arb.n3_cover``, ``rr_arb.n10_cover``, ``spad.cover``, ``tvt.cover``,
``cp_seq.cover``, ``cp.cover``) that must reach every cover statement of the
wrapper within its depth (10 to 40 cycles). The covers show that the
interesting cases happen under the assumptions: a followed element leaving a
full queue, a requester passed over N-1 times, a checked read right after a
write to the same byte, an inference read of an old pinned version, a flip of
a dirty entry, an inference op with a wait mask issued while training ops
are open and the reverse, a stopped training op recorded while inference ops
are open, two records on the load engine, the store engine holding two ops
of which one is training, and a commit of a whole training job.
``tvt.cover`` runs on a copy of the package with ``TT_ENTRIES`` set to 8, made in the work folder, because two table commands
at 64 entries take more than 45 cycles. The proof itself runs at 64. The same
small table serves ``tvt.small_bmc``, a bounded run to depth 20 that is used
only for the planted faults below. The table's own ``ENTRIES`` parameter is
not used for this, because the wrapper's reference sizes itself from the
package.

Properties
----------

``snr_fifo``:

* ``count`` equals pushes minus pops, and stays within ``DEPTH``.
* ``in_ready`` is low exactly when the queue holds ``DEPTH`` entries and
  ``out_valid`` is high exactly when it holds any, so no write is taken when
  full and no read when empty.
* An element chosen at its push leaves after exactly the elements that were
  ahead of it, and with its own data. It is at the head, valid and unchanged,
  from the moment they are gone. With any element choosable, nothing is lost,
  duplicated or reordered.

``snr_fifo_ram``:

* With the size limit set to zero, so that even a 2-bit FIFO takes the RAM
  side, ``in_ready``, ``out_valid`` and ``count`` equal those of ``snr_fifo``
  on the same inputs in every cycle, and so does ``out_data`` whenever
  ``out_valid`` is high. The order and data properties of ``snr_fifo`` above
  therefore hold for it too. At depth 3 the RAM holds at most one entry and
  the FIFO is then full, so depths 4 and 5 are the ones that reach a push
  beside a RAM that is not empty.

``snr_rr_arb``:

* At most one grant, and only to a requester.
* Some requester is granted whenever any requests.
* A requester that holds its request sees at most N-1 grants taken by others
  before its own, and is granted when it has seen N-1. With ``advance`` high
  every cycle this is a grant within N cycles. Cycles without ``advance`` are
  not counted, because the bank holds its arbiter for one cycle during a
  partial write.

``snr_spad``:

* Each port's slice is compared with a reference queue of the requests the
  port has taken and no bank has yet granted. The slice holds at most two,
  its head is always the oldest of them (line, and for write ports mask and
  the watched data byte), a bank grants only a held request, and ready is
  low in reset and exactly when the slice is full.
* A read granted from a slice is answered on its port exactly
  ``SPAD_RD_LAT - 1`` cycles later, once, and nothing else is answered, so
  each port sees its reads in order. Write-only ports never answer.
* No bank takes two requests in one cycle. The bank of a line is computed in
  the wrapper from the scratchpad description (XOR of the line address in
  groups of four bits), not taken from the RTL.
* In the cycle after a bank takes a partial write it takes nothing, so no
  access falls between the read and the write of the merge.
* For one watched line and byte, every read returns the value of the last
  write to that byte granted before the read, whichever ports they came
  through, with full and partial writes mixed. Reset keeps the RAM, and the
  bank carries out the access it holds at the first edge of reset. A full
  write granted in the cycle before reset, or a partial write granted two
  cycles before, leaves the byte known, and only a partial write granted in
  the cycle before makes it unknown. The properties of the bank register
  also hold in that first cycle of reset.

``snr_tvt``, for two watched entries and every request:

* Committed bits change only in the cycle after a commit, and then exactly for
  the entries that were dirty. The one exception is the entry a command has
  just programmed, whose committed and dirty bits read 0.
* After a commit or a discard no entry is dirty. A discard changes no
  committed bit. An entry turns dirty only in the cycle a training write
  through it is answered without error.
* A training write through a versioned entry resolves to the region that is
  not committed, never to the committed one, and the entry is dirty when the
  answer arrives. A training read resolves to the committed region.
* An inference read resolves to the region of the version pinned at the last
  pin, whatever commits happened since.
* The error code of every request through the watched entry is exactly the
  one the specification gives (invalid entry, inference write to a versioned
  entry, footprint past the size, in that order). An absolute write is
  refused, and an absolute read that reaches a versioned region of the
  watched entry is refused.
* Two valid entries never overlap, and the two regions of a versioned entry
  never overlap each other. A command that succeeds leaves no region over
  either ring. ``bad`` is reported exactly for the alignment and size faults
  of the specification and for a region that runs past 2^40. Kind 0 always
  succeeds.
* Every request is answered once, within 20 cycles (a scan of the table), and
  every command within 42 cycles (a command can wait for a scan that was
  taken in its own cycle).

``snr_cp_seq``, with its two DMA engine slots of two ops each:

* Against a reference queue per unit, built from the op handshakes and
  responses, a GEMM, vector or optimizer slot holds at most one op and a
  DMA engine at most two, counting an op that is being presented. The
  engine's ``seq_slot_held`` equals the reference count.
* For each class and unit, issued minus completed (modulo the counter
  width) equals the ops of that class that the unit holds or is being
  presented, so completions never run ahead of issues.
  ``seq_unit_busy[c][u]`` is high exactly while unit u holds an op of
  class c.
* Every presented op carries the class of its slot, and a new training op
  is presented only after a cycle with training issue enabled.
* An op leaves the program head only when its class is enabled, its head
  is a unit op, nothing is being presented to its unit, and no op of its
  class is open on any unit of its wait mask. A training op leaves the head
  only with inference issue off, no hold and no stopped training op
  recorded. Both classes never pop in one cycle.
* ``seq_class_stop`` follows the hold and the STOP of each class one cycle
  later, and no engine ever gets the single-unit stop.
* On each engine, a stopped training answer outside a training teardown
  becomes a record that holds its ``start`` and ``ctx``. A new training op
  always finds a free record, ``seq_slot_records`` equals the live records,
  and a record goes out again oldest first in program order with exactly
  the ``start`` and ``ctx`` of its stopped answer.
* A single-unit slot's training op register always holds a training op,
  which the proof needs to close.

``snr_cp``:

* ``cp_tt_commit`` and ``cp_tt_discard`` never fire together, and a commit
  fires only at the end of a commit drain.
* While a training job is in its commit drain or flip, the inference job is
  idle, so no inference job starts (``cp_tt_pin``) during a drain or a flip.
* The training and inference issue enables are never high together, which is
  the contract the ``snr_cp_seq`` proof assumes.
* The load and store engines always see the same class stops.

Assumptions
-----------

Each assumption is a guarantee of a neighbouring unit. The table says where
it is checked.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - proof
     - assumption
     - checked by
   * - all
     - reset is asserted in the first cycle
     - (start of every run)
   * - ``spad``
     - line addresses are below ``SPAD_BYTES / 64``, and write-only ports
       only write
     - ``snr_spad_chk``
   * - ``tvt``
     - one table command at a time, and ring base and size stay still while
       a command is open
     - ``snr_tvt_chk`` (``a_prog_one_at_a_time``), and see the gaps below
       for the rings
   * - ``tvt``
     - no commit or discard while a training request waits for its answer,
       and no pin while an inference request waits
     - ``snr_tvt_chk`` (``a_no_flip_at_write``) for the cycle of the dirty
       update only
   * - ``cp_seq``, ``cp``
     - a unit answers only an op it holds, and inference programs have
       no optimizer ops
     - ``snr_cp_chk`` (``a_rsp_in_flight``, ``a_engine_rsp_held``,
       ``a_opt_training_only``)
   * - ``cp_seq``
     - a DMA engine answers ``stopped`` only for an op that was held while
       its class stop was high, or that was held behind a failed op of its
       class
     - ``snr_cp_chk`` (``a_engine_stopped_after_stop``)
   * - ``cp_seq``
     - the two classes are never enabled together, training only without
       hold and STOP, and a class never while it is stopped
     - the ``cp`` proof, ``snr_cp_chk`` (``a_one_class_issues``,
       ``a_train_held``)
   * - ``cp_seq``
     - a class that sees an op error is stopped from the next cycle until
       it is quiet and, for training, nothing is recorded
     - no assertion. The job enters ``JOB_STOP`` on an op error, and the
       error tests of ``dv/unit/cp`` and ``dv/tb`` run that path

The scratchpad proofs do not assume that a request is held until it is
taken. A request may change or drop in any cycle, which covers more than the
requesters ever do.

Induction invariants
--------------------

The k-induction proofs close at small depth because the wrappers also assert
a few facts about the unit's own registers: the watched scratchpad byte in
its RAM row and in the access stage of its bank, the table's copy of the
watched entries, the position of the table scan and what it has compared,
and the commit reason of the training job. These are proved like every other
assertion. They name internal signals, so a change in the RTL that renames
or retimes them makes the proof fail to build or fail, and the wrapper has to
follow. A proof that fails this way is reported as failed, never skipped.

Planted faults
--------------

Every proof has been run on copies of the RTL with a fault planted, and none
of them passed. ``make -C dv/formal planted BUILD_DIR=<dir>`` repeats this.
It applies each row of ``planted.tsv`` (task, file, old text, new text) to
its own copy under ``BUILD_DIR/planted`` and fails unless the named task
fails. A row whose old text is no longer in its file exactly once is
reported as not applied, which also fails the target. ``ROWS="3 7"`` runs
some rows only.

A k-induction proof checks its base case only to its induction depth, so a
fault that needs a long run to show leaves that proof undecided instead of
giving a counterexample. The three scratchpad faults marked undecided show
only on a read answered after the base case depth of 6, since the request
slice added a cycle to every read. No bounded spad task reaches them yet.
The other faults of that kind are also run against a bounded task that
reaches them: ``tvt.small_bmc`` (the 8-entry table, depth 20) and
``cp.bmc`` (depth 24). Neither is part of ``make formal``. The whole target
took about 50 minutes when it was last run in full, most of it in
``tvt.small_bmc``. After the sequencer was rewritten for the two DMA
engines, only the three command processor rows were run again
(``ROWS="18 19 20"``), with the results below. Row 18 now removes the wait
mask term in front of ``head_room``, the name the slot room term took in
that rewrite.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - task
     - planted fault
     - result
   * - ``fifo.d2_prove``
     - ``in_ready`` high at ``DEPTH`` entries
     - counterexample, step 3
   * - ``fifo.d3_prove``
     - read pointer wraps to 1
     - counterexample, step 5
   * - ``fifo.d4_prove``
     - storage written on ``in_valid`` alone
     - counterexample, step 8
   * - ``rr_arb.n3_prove``
     - priority stays on the last winner
     - counterexample, step 3
   * - ``rr_arb.n10_prove``
     - fixed priority
     - counterexample, step 10
   * - ``spad.ctl_prove``
     - bank open during the read half of a partial write
     - counterexample, step 4
   * - ``spad.ctl_prove``
     - read data returned to the next port
     - undecided
   * - ``spad.b0_prove``
     - merge takes the old byte where the mask is set
     - undecided
   * - ``spad.b63_prove``
     - merge mask reversed
     - undecided
   * - ``spad.b0_prove``
     - bank row taken from the wrong line bits
     - counterexample, step 4
   * - ``spad.ctl_prove``
     - slice ready computed from the old count, so a full slice takes one more
     - counterexample, step 4
   * - ``spad.b0_prove``
     - slice head reloaded from the port instead of the second entry
     - counterexample, step 5
   * - ``tvt.prove``
     - training write resolves to the committed region
     - undecided
   * - ``tvt.small_bmc``
     - the same fault
     - counterexample, step 13
   * - ``tvt.small_bmc``
     - scan skips every entry during a command
     - counterexample, step 16
   * - ``tvt.small_bmc``
     - discard flips the dirty entries
     - counterexample, step 14
   * - ``tvt.small_bmc``
     - pin takes the committed bits with the dirty ones flipped
     - counterexample, step 14
   * - ``cp_seq.prove``
     - wait mask ignored at issue
     - counterexample, step 2
   * - ``cp.prove``
     - inference fetch not held during a commit
     - undecided
   * - ``cp.bmc``
     - the same fault
     - counterexample, step 15
   * - ``fifo_ram.d4_prove``
     - a push bypasses the RAM while the RAM holds older entries
     - counterexample, step 6

Concurrent twins
----------------

Every property above also has to hold in simulation as concurrent SVA in the
bound checkers under ``rtl/check``, which Verilator runs in every test. Most
already have a twin there (``snr_fifo_chk``, ``snr_rr_arb_chk``,
``snr_spad_chk``, ``snr_tvt_chk``, ``snr_cp_chk``). ``snr_fifo_ram_chk``
checks every head of ``snr_fifo_ram`` against a shadow queue rather than
against ``snr_fifo``. These do not have one yet:

* ``snr_fifo``: the order and data of a followed element.
* ``snr_spad``: the read-back of the last written value of a line.
* ``snr_tvt``: dirty bits rising only with a training write, no dirty bit
  after a commit or discard, no two valid entries overlapping, the exact
  ``bad`` result, the error code of every request, and the answer bounds.
* ``snr_cp_seq``: the wait mask checked at issue. The records, the engine
  depth and the class stops have twins (``a_records_first``,
  ``a_reissue_order``, ``a_engine_two_ops``, ``a_class_stop``).
* Between units: no commit or discard while a training request is open at
  the table, and no pin while an inference request is open. The table proof
  assumes this.

What is left out
----------------

* The scratchpad is proved at 2 KiB, the smallest size the RTL accepts,
  which still has all 16 banks, both rows of a bank and every port colliding.
  Larger sizes add row address bits and fold more line address bits into the
  bank number, and no proof runs at those sizes. The read-back is proved for
  bytes 0 and 63 of a symbolic line. A proof with a symbolic byte did not
  finish in 20 minutes.
* The RAM wrapper is proved in its behavioural form. The ASAP7 macro tiling
  is not part of any proof.
* The table proof relies on the scan comparing four entries a cycle (the
  default of ``snr_tvt_scan``), which sets the answer bounds. It does not
  prove that ``overlap`` is reported only for a real overlap, so a table
  that refused too much would pass.
* The command processor proofs cover the sequencer alone and the commit and
  pin rules of the whole unit. The sequencer proof shows that a record goes
  out again with the index of its stopped answer, but not that the unit
  resumes there. That, the abort rules, the ring pointers and the registers
  are left to simulation and to the protocol models.
* No proof spans two units. The contracts between them are the assumptions
  above, and the scratchpad's own requesters, the DMA, the GEMM and the
  vector unit have no proof here.

Gaps
----

* A ring's base and size can be rewritten while its ring is empty and its
  class idle, and nothing compares the new ring with the table. The table
  checks rings only when an entry is programmed, so a ring moved onto an
  existing entry, or moved during a table command, is accepted, and the
  completion write-back could then land in a versioned region. The
  specification states only the check at programming time.
* The specification does not say what a table command with a region that runs
  past 2^40 returns. The table reports ``bad``.
