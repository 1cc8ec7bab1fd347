Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it and who read only the requirements and the plan. A second
review of the plan followed later. Each row is a failing case that was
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
     - not yet covered
   * - 2
     - high
     - Commit waited for earlier training ops while already
       non-preemptible, so an inference doorbell behind the shadow
       write-back missed the 5,000-cycle limit by about 7x.
     - Commit issues only after every earlier training op has completed,
       and those stay preemptible. Only the write-response drain and the
       flip are not preemptible.
     - not yet covered
   * - 3
     - high
     - Function-table banks shared by both classes let an inference load
       break a suspended training softmax or every later inference load.
     - Each class has its own double-buffered table set, and an op
       latches its banks for its whole life.
     - not yet covered
   * - 4
     - high
     - A training DMA write with an absolute address could land on a
       committed region, so an abort changed committed weights.
     - Every DMA write goes through a tensor entry with a size check, and
       the table rejects overlapping entries.
     - not yet covered
   * - 5
     - high
     - A write error response that arrived after the shadow-writing op had
       completed was not recorded, and commit published a tensor with a
       hole.
     - Write bursts carry their class, with a per-class outstanding count
       and sticky error flag. Jobs end only at zero outstanding writes,
       and commit discards on the flag.
     - not yet covered
   * - 6
     - high
     - A DMA stop inside a scratchpad line, with 16-byte aligned memory
       rows, lost or corrupted the partial line.
     - A DMA op stops only at a line boundary or a row end, shortening its
       next burst.
     - not yet covered
   * - 7
     - high
     - Reset with bursts open let stale read data become the next
       descriptor and stale W beats join a new burst.
     - ``rst_n`` is the ARESETn of both AXI interfaces, so the memory side
       resets with the block.
     - not yet covered
   * - 8
     - medium
     - 32-bit vector reductions and a 48-bit loss register wrapped on
       full-scale rows.
     - Reductions are sized from operand widths and the row limit. The
       loss register is 64-bit, saturating, with a sticky flag.
     - not yet covered
   * - 9
     - medium
     - Q16.16 masters streamed at half rate into the array.
     - The optimizer writes an INT16 working copy beside every master, and
       the stager takes only INT8 and INT16.
     - not yet covered
   * - 10
     - medium
     - INT32 outputs need 128 bytes per row against a 64-byte write port.
     - A skid buffer of 2 x ARRAY lines below the requantizer.
     - not yet covered
   * - 11
     - medium
     - The reference step with everything resident needed about 2.3 MiB.
     - Masters and momentum stream through the optimizer, and the program
       keeps the training window within 1.5 MiB.
     - not yet covered
   * - 12
     - medium
     - An inference program preload was not checked against its window.
     - Preloads are checked against the class window.
     - not yet covered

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
     - not yet covered
   * - S2
     - high
     - An aborted or failed job could end while a unit of its class was
       still writing, corrupting the next job's data or setting a dirty
       bit after the discard.
     - On abort or error every unit of the class is stopped and must
       respond, and the class's writes drain, before the dirty bits are
       cleared and the job ends.
     - not yet covered
   * - S3
     - high
     - A read error on a burst of a stopped training DMA op arrived while
       an inference op ran, and was charged to the wrong job or lost.
     - Read bursts carry their class, with a per-class sticky read-error
       flag that fails only that class's job and blocks the commit.
     - not yet covered
   * - S4
     - medium
     - A gradient saturated in the array or the vector unit before the
       optimizer did not mark the step invalid.
     - Ops carry a GRAD flag, and a saturation in a training op with the
       flag sets the step-invalid flag.
     - not yet covered
   * - S5
     - high
     - An absolute DMA read let an inference job read a shadow region
       being written, so it saw mixed versions.
     - An absolute read that overlaps either region of a versioned entry
       fails with ``ERR_ABS_READ``.
     - not yet covered
   * - S6
     - medium
     - The head and interrupt could reach the host before the status word
       was written, and a delayed status write could land in a refilled
       slot.
     - The head and the interrupt cause are updated only after the status
       write's response.
     - not yet covered
