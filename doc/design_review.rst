Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it and who read only the requirements and the plan. A second
review of the plan followed later, and a third review took the
architecture changes of the throughput and timing work (scratchpad request
slices and the response fence, vector row groups, the GEMM output skid and
the DMA store queue) from their specification, without the RTL. The split
of the DMA into a load engine and a store engine was reviewed the same way. Each row is a failing case that was
shown on the plan, with its severity, the fix that went into the plan or
the specification, and the test or run that covers it. A cover column that
says "not yet covered" means that the case is in the test plan but no test
runs it yet, and the known-issues list in the README repeats it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - #
     - severity
     - failing case
     - fix
     - covered by
   * - 1
     - high
     - A training DMA op stopped by an inference job still counted in a
       shared scoreboard, so an inference GEMM waiting on DMA deadlocked.
     - Issued and completed counts are kept per class, and a stopped op
       leaves its class's scoreboard until it is reissued.
     - Top-level test ``preempt_dma_gemm`` (inference GEMM waits on DMA while a training DMA op is stopped), the command processor's unit testbench, and the sequencer Murphi model, whose shared-scoreboard variant deadlocks.
   * - 2
     - high
     - Commit waited for earlier training ops while already
       non-preemptible, so an inference doorbell behind the shadow
       write-back missed the 5,000-cycle limit by about 7x.
     - Commit issues only after every earlier training op has completed,
       and those stay preemptible. Only the write-response drain and the
       flip are not preemptible.
     - Top-level tests ``latency_writeback`` and ``latency_commit`` (``make -C dv/tb perf``): 316 and 305 cycles to the first inference DMA.
   * - 3
     - high
     - Function-table banks shared by both classes let an inference load
       break a suspended training softmax or every later inference load.
     - Each class has its own double-buffered table set, and an op
       latches its banks for its whole life.
     - Top-level tests ``vec_table_reload`` and ``vec_table_reload_preempt``, and the vector unit's testbench.
   * - 4
     - high
     - A training DMA write with an absolute address could land on a
       committed region, so an abort changed committed weights.
     - Every DMA write goes through a tensor entry with a size check, and
       the table rejects overlapping entries.
     - Top-level tests ``err_dma_checks``, ``err_tt_program`` and ``abort_before_commit``, with committed regions compared bit for bit.
   * - 5
     - high
     - A write error response that arrived after the shadow-writing op had
       completed was not recorded, and commit published a tensor with a
       hole.
     - Write bursts carry their class, with a per-class outstanding count
       and sticky error flag. Jobs end only at zero outstanding writes,
       and commit discards on the flag.
     - Top-level test ``err_write_response`` (late ``SLVERR`` on a shadow write before commit), and the commit Murphi model.
   * - 6
     - high
     - A DMA stop inside a scratchpad line, with 16-byte aligned memory
       rows, lost or corrupted the partial line.
     - A DMA op stops only at a line boundary or a row end, shortening its
       next burst.
     - Top-level test ``preempt_dma_rows`` and the DMA unit testbench's ``stop_midline`` case.
   * - 7
     - high
     - Reset with bursts open let stale read data become the next
       descriptor and stale W beats join a new burst.
     - ``rst_n`` is the ARESETn of both AXI interfaces, so the memory side
       resets with the block.
     - Top-level test ``reg_reset_traffic`` and the DMA unit testbench's ``reset_traffic`` case.
   * - 8
     - medium
     - 32-bit vector reductions and a 48-bit loss register wrapped on
       full-scale rows.
     - Reductions are sized from operand widths and the row limit. The
       loss register is 64-bit, saturating, with a sticky flag.
     - Top-level tests ``vec_layernorm`` and ``vec_loss_saturates``, the vector unit's full-scale cases, and the accumulator assertions in ``snr_vec_chk``.
   * - 9
     - medium
     - Q16.16 masters streamed at half rate into the array.
     - The optimizer writes an INT16 working copy beside every master, and
       the stager takes only INT8 and INT16.
     - Top-level test ``e2e_train_infer`` compares the working copy with the model's rounded master, and ``util_*`` (``make -C dv/tb perf``) stream INT16 operands.
   * - 10
     - medium
     - INT32 outputs need 128 bytes per row against a 64-byte write port.
     - A skid buffer below the requantizer. Its credits are held from the
       slot's fire to the line's grant, so it is sized for that loop rounded
       up to a power of two, plus ``ARRAY + 4`` lines for two-line rows
       (128 lines in the large build, on register-file macros), not for the
       2 x ARRAY lines of the plan.
     - Top-level tests ``util_atb`` and ``util_atb_k64`` (``make perf``, 99.4% and 96.1%) with INT32 output, and ``util_atb_k2a`` (small build, ``make test``) at K = 2 x ARRAY.
   * - 11
     - medium
     - The reference step with everything resident needed about 2.3 MiB.
     - Masters and momentum stream through the optimizer, and the program
       keeps the training window within 1.5 MiB.
     - The step program keeps the training window within 1.5 MiB (``make -C dv/step run``), and ``make train20`` runs it on the large-build RTL with an inference job in every step. All 20 steps match the model bit for bit.
   * - 12
     - medium
     - An inference program preload was not checked against its window.
     - Preloads are checked against the class window.
     - Top-level test ``err_preload``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - #
     - severity
     - failing case
     - fix
     - covered by
   * - S1
     - high
     - A DMA store counted as complete before its write responses, so a
       later load of the same memory could overtake it and read stale
       gradients.
     - A store answers done only after its last write response, and a
       program sets the DMA wait bit on a dependent load.
     - Top-level test ``review_dma_reload`` (write responses held 3,000 cycles), and the sequencer Murphi model, whose variant with a store done at its last burst fails.
   * - S2
     - high
     - An aborted or failed job could end while a unit of its class was
       still writing, corrupting the next job's data or setting a dirty
       bit after the discard.
     - On abort or error every unit of the class is stopped and must
       respond, and the class's writes drain, before the dirty bits are
       cleared and the job ends.
     - Top-level tests ``review_abort_long_gemm`` (abort 64 cycles into a K = 4,096 tile, next step loads into its output lines), ``review_abort_store``, ``protocol_abort_drains_reads`` and ``protocol_failed_step_drains``, and the Murphi models' early-teardown variants.
   * - S3
     - high
     - A read error on a burst of a stopped training DMA op arrived while
       an inference op ran, and was charged to the wrong job or lost.
     - Read bursts carry their class, with a per-class sticky read-error
       flag that fails only that class's job and blocks the commit.
     - Top-level tests ``review_preempted_read_error`` and ``protocol_abort_read_error``, and the sequencer Murphi model, whose variant charging the error to the current op fails.
   * - S4
     - medium
     - A gradient saturated in the array or the vector unit before the
       optimizer did not mark the step invalid.
     - Ops carry a GRAD flag, and a saturation in a training op with the
       flag sets the step-invalid flag.
     - Top-level test ``review_grad_saturation`` (a GEMM and a vector op with GRAD that saturate discard the step, the same steps without GRAD commit).
   * - S5
     - high
     - An absolute DMA read let an inference job read a shadow region
       being written, so it saw mixed versions.
     - An absolute read that overlaps either region of a versioned entry
       fails with ``ERR_ABS_READ``.
     - Top-level test ``err_dma_checks`` (absolute read overlapping a versioned region).
   * - S6
     - medium
     - The head and interrupt could reach the host before the status word
       was written, and a delayed status write could land in a refilled
       slot.
     - The head and the interrupt cause are updated only after the status
       write's response.
     - Top-level test ``review_status_before_head`` (status writes answered 2,000 cycles late, six kinds of job end), and the Murphi models, whose variants that move the head at status issue fail.

Third review
------------

The third review found no high-severity fault. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - #
     - severity
     - failing case
     - fix
     - covered by
   * - T1
     - medium
     - A DMA store or a vector op stopped or failed with scratchpad reads
       still in flight. If the unit answered before those lines returned,
       they would arrive ahead of the next op's lines and be taken as its
       data. The specification did not say which happens.
     - The specification now states that a stopped or failed unit answers
       only after every read it requested has returned. The DMA's stop
       waits for its line credits and the vector unit's stop for its read
       queue to empty.
     - Top-level tests ``preempt_streamed_store``, ``vec_table_reload_preempt``, ``rand_scenario`` and ``rand_aborts`` (stops against the real scratchpad with bank conflicts). The unit testbenches model a fixed read latency and cannot show it, and no assertion yet checks that no line arrives without a reservation.
   * - T2
     - medium
     - ``dma_cp_rd_pending`` decides the end of a job's drain, and its
       definition had changed (lines counted per class) without a place in
       the DMA specification.
     - Defined in ``doc/dma.rst`` beside ``dma_cp_wr_pending``.
     - ``rand_scenario_s2`` and ``make soak`` (the drain fault it fixed), and the bound assertion ``a_drained_at_end``.
   * - T3
     - low
     - The DMA answers an op and a control request, which the fence must
       hold at the same time, while the note said one register per unit.
     - The fence has a separate register for the control answer, and the
       scratchpad note now says so.
     - Every top-level test with a program preload passes its answer through the control register, and ``spad_port_contention`` preloads during a store. No test is known to hold both answers at once.
   * - T4
     - low
     - The preemption section named one vector row as the work unit, while
       a stop takes effect only at a group of four rows.
     - One rule in the preemption section of ``doc/interface.rst``.
     - ``vec_table_reload_preempt`` and the random tests, which compare ``next`` through the resumed results.
   * - T5
     - low
     - The vector note allows in-place ops, and the interface specification
       says any overlap of outputs and inputs outside the optimizer gives
       undefined results.
     - Not changed in this release. Programs keep outputs apart from
       inputs, and the README lists the open point.
     - not yet covered
   * - T6
     - low
     - Row 10 described the skid size in a way that gives 256 lines, not
       the 128 of the GEMM note, and cited a run not made on this tree.
     - Row 10 now follows the GEMM note's sizing rule and cites the
       ``make perf`` run on this tree.
     - ``util_atb_k64`` in ``make perf`` (96.1%).
   * - T7
     - low
     - The GEMM note still gave a fixed read latency of four cycles and a
       checker that expects data exactly on time.
     - The note now gives the in-order, at-least-``SPAD_RD_LAT`` contract
       that the fetch checker tracks.
     - ``snr_gemm_fetch_chk`` in every test with the GEMM.
   * - T8
     - low
     - The DMA store's eight-line queue covers 32 cycles of read latency,
       and bank conflicts can stretch a read to about 41, so a store slows
       below 16 bytes a cycle under heavy conflicts.
     - Not changed. The DMA note states the bound, and the README lists it.
     - not yet covered

Review of the two-engine DMA
----------------------------

The DMA became two execution units, a load engine and a store engine, each
holding up to two ops of either class. One reviewer read the requirements,
the plan and the interface and unit notes and worked cases through them.
Both findings changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - #
     - severity
     - failing case
     - fix
     - covered by
   * - 13
     - high
     - A training store that has sent its last burst waits 2,500 cycles for
       its write responses, so its engine still holds it and the training
       stop stays up. The inference job's output store is taken behind it,
       is the op issuing bursts, and was stopped at index 0. Nothing resumes
       inference ops, so the job ended done without its output or waited at
       ``END``. The load engine, the teardown of an aborted or failed
       training job during inference, and a resumed training op taken
       behind a held one meet the same race.
     - Stop carries a class. The training stop is raised only while
       training is held or torn down and drops when the hold ends, and an
       engine applies it only to the op of that class that is issuing
       bursts. An op that has sent every burst finishes.
     - Top-level tests ``engines_held_store``, ``engines_held_load`` and
       ``engines_held_abort``, with the write responses or read data of a
       held training op 2,500 cycles late and the doorbell after its last
       burst, and ``engines_held_resume``, in which training resumes while
       its resent store waits 2,500 cycles for its last responses and the
       next store is taken behind it. Each compares every result with the
       model. Responses return in order in each direction, so no inference
       job can end while a training store's responses are out, and the
       inference load of ``engines_held_load`` follows the held load's data
       on the bus and meets only its last lines on their way to the
       scratchpad. The command processor testbench's ``held_train``,
       ``resume_held`` and ``abort_held`` run the same cases against
       behavioural engines.
   * - 14
     - medium
     - A training load stopped at burst 24 is sent again from 24, and a new
       doorbell stops it again during its resolution, before its first
       burst. Answering stopped at index 0 made the next resume move bursts
       0 to 23 again, so a finished work unit was redone and
       ``BYTES_LOADED`` no longer matched the model.
     - An op stopped before its first burst answers stopped at its own
       start index, so it keeps its place however often it is stopped.
     - Top-level tests ``engines_restop_sweep`` (the second doorbell in each
       of 32 cycles up to the resent load's first burst, one run each) and
       ``engines_two_stopped_sweep`` (33 cycles around the end of the resent
       load's bursts, where the engine takes the next load). Each run checks
       that no read burst is sent twice and compares memory, status words
       and ``BYTES_LOADED`` with the model. The restop sweep first failed
       with the second tail write taken in the cycle in which the first
       job's head advanced, when the checker saw a record sent again out of
       order. It passes since the two fixes of the record order that the
       sequencer proof found, and its reduced case
       ``engines_restop_edge_s1`` stays in the suite. The command processor
       testbench's ``bell_window`` rings a doorbell in each cycle from 3
       before to 3 after a 12-cycle resolution window and checks the resume
       index.
