Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it. Each finding below is a case that failed on the plan, with the fix
that the design now carries and the test or run that covers it. A later review
of the plan added the cases S1 to S5. Where the covering test does not exist
yet, the row says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The final CRC of a long job read the shared output buffer after a short
       next job had started writing decisions into it, so the long job's
       verdict was wrong.
     - serious
     - The output buffer is double-buffered, the CRC reads its own job's half,
       and a job's first CRC check waits for the previous job's final one.
     - not built yet (CRC unit and its test)
   * - R2
     - With packets matched to jobs by order alone, one lost TLAST shifted
       every later packet onto the wrong job without any flag.
     - serious
     - Every input beat carries the job tag in TID and TUSER marks the first
       beat. Beats that do not start or continue the expected packet are
       discarded and counted.
     - not built yet (framing tests with dropped TLAST, dropped and duplicated
       packets, reset in mid-packet)
   * - R3
     - A job whose packet stopped in mid-stream could not be aborted, so every
       job behind it waited forever.
     - serious
     - Abort names a tag and acts wherever the job is. A queued or loading job
       completes as aborted at once.
     - not built yet (abort tests)
   * - R4
     - An all-erased block gave all-zero LLRs, both decoders chose the same
       tie, and the block was reported converged.
     - serious
     - A zero D1 a-posteriori LLR counts as a stability mismatch and blocks a
       CRC stop. The CRC initial value is a job field.
     - not built yet (all-erased jobs with stability and CRC stopping)
   * - R5
     - A 4-bit extrinsic scale could not express 1.0, so writing 16 gave no
       extrinsic exchange.
     - minor
     - The scale is a 5-bit field with legal values 1 to 16. Other values are
       configuration errors.
     - top-level scale tests (16, 12, 11); the rejection of 0 and 17 is not
       built yet
   * - R6
     - Without acquisition across a segment boundary, the last window of each
       segment started its backward recursion uniform in the first iteration.
     - serious
     - Engine p+1 copies its first window into engine p's boundary buffer at
       the start of each half, and engine p runs a W-step acquisition over it.
     - not built yet (bit-exact tests at K = 200 and 1,000 with eight engines,
       and the accuracy run)
   * - R7
     - The cycle bound ignored the drain of an earlier long packet, which a
       short job's third half had to wait for.
     - serious
     - The output buffer is double-buffered, and the bound adds the drain of
       the packet two jobs back and the previous job's final CRC.
     - not built yet (the bound is not stated, and its test does not exist)
   * - R8
     - A cap of N runs N full iterations and one closing D1, 2N+1 halves.
     - minor
     - Kept, because decisions must come from a natural-order half. The
       specification states it and the status reports halves.
     - top-level cap tests (cap 1 and cap 15 report 3 and 31 halves)
   * - R9
     - The plan allowed only power-of-two window lengths.
     - minor
     - Any multiple of 16 from 16 to 64, with S found by a sequential
       compare-and-subtract.
     - not built yet (parameter sweep with W = 48)
   * - R10
     - An ACS loop with two carry-propagate adds in series missed 533 MHz.
     - serious
     - Maximum and correction sit in separate registers and the correction is
       folded into the next step's carry-save stage, leaving one
       carry-propagate add in the loop. LLR-tree max* nodes are split the same
       way.
     - not run yet (synthesis with timing at the slow corner)
   * - R11
     - A 16-bit-per-cycle CRC with a run-time polynomial cannot close timing
       when unrolled.
     - serious
     - The 16-step update matrices are built from the polynomial at job start,
       so each cycle is an AND and an XOR tree.
     - not built yet (CRC unit, its timing run and CRC tests of degree 8, 16,
       24 and 32)
   * - R12
     - Without read-ahead, each D2 window waited for its busiest bank and the
       network ran near 69 % efficiency.
     - minor
     - A fifth window buffer lets the reads of the next window issue while the
       current one is still landing.
     - network testbench efficiency measurement; the top-level throughput
       test is not built yet
