Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it. Each finding below is a case that failed on the plan, with the fix
that the design now carries and the test or run that covers it. A later review
of the plan added the cases S1 to S5. Where the covering test does not exist
yet, the row says so. A review of the hold registers that give the extrinsic
memory networks a registered ready added T1 to T3. No case failed there, so
these rows record the cases most at risk and what covers them. A review of the
finished block's outputs, constraints and layout gate added U1 to U3, and a
review of the engine's registered neighbour outputs added U4, in which no case
failed. U5 and U6 come from the layout runs that followed.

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
     - ``test_top_crc`` (long_then_short)
   * - R2
     - With packets matched to jobs by order alone, one lost TLAST shifted
       every later packet onto the wrong job without any flag.
     - serious
     - Every input beat carries the job tag in TID and TUSER marks the first
       beat. Beats that do not start or continue the expected packet are
       discarded and counted.
     - ``test_top_framing`` (missing_tlast, lost_packet, duplicated_packet,
       early_tlast) and ``test_top_reset`` (reset_during_input)
   * - R3
     - A job whose packet stopped in mid-stream could not be aborted, so every
       job behind it waited forever.
     - serious
     - Abort names a tag and acts wherever the job is. A queued or loading job
       completes as aborted at once.
     - ``test_top_abort`` (abort_queued, abort_loading, abort_loaded,
       abort_decoding)
   * - R4
     - An all-erased block gave all-zero LLRs, both decoders chose the same
       tie, and the block was reported converged.
     - serious
     - A zero D1 a-posteriori LLR counts as a stability mismatch and blocks a
       CRC stop. The CRC initial value is a job field.
     - ``test_top_crc`` (all_erased)
   * - R5
     - A 4-bit extrinsic scale could not express 1.0, so writing 16 gave no
       extrinsic exchange.
     - minor
     - The scale is a 5-bit field with legal values 1 to 16. Other values are
       configuration errors.
     - ``test_top_algorithms`` (scales 16, 12 and 11) and ``test_top_errors``
       (configuration_errors, scales 0 and 17)
   * - R6
     - Without acquisition across a segment boundary, the last window of each
       segment started its backward recursion uniform in the first iteration.
     - serious
     - Engine p+1 copies its first window into engine p's boundary buffer at
       the start of each half, and engine p runs a W-step acquisition over it.
     - ``test_top_engines8`` (K = 200 and 1,000) and ``make accuracy``
   * - R7
     - The cycle bound ignored the drain of an earlier long packet, which a
       short job's third half had to wait for.
     - serious
     - The output buffer is double-buffered, and the bound adds the drain of
       the packet two jobs back and the previous job's final CRC.
     - ``test_top_bound`` (completion_within_bound)
   * - R8
     - A cap of N runs N full iterations and one closing D1, 2N+1 halves.
     - minor
     - Kept, because decisions must come from a natural-order half. The
       specification states it and the status reports halves.
     - ``test_top_stopping`` (iteration_caps: cap 1 and cap 15 report 3 and 31 halves)
   * - R9
     - The plan allowed only power-of-two window lengths.
     - minor
     - Any multiple of 16 from 16 to 64, with S found by a sequential
       compare-and-subtract.
     - ``test_top_sweep`` (a build with W = 48) and the W = 48 lint and elab build
   * - R10
     - An ACS loop with two carry-propagate adds in series missed 533 MHz.
     - serious
     - Maximum and correction sit in separate registers and the correction is
       folded into the next step's carry-save stage, leaving one
       carry-propagate add in the loop. LLR-tree max* nodes are split the same
       way.
     - ``make synth``, see the README for the result
   * - R11
     - A 16-bit-per-cycle CRC with a run-time polynomial cannot close timing
       when unrolled.
     - serious
     - The 16-step update matrices are built from the polynomial at job start,
       so each cycle is an AND and an XOR tree.
     - ``test_top_crc`` (crc_stop, degrees 8, 16, 24 and 32) and ``make synth``,
       which found no failing path in the CRC unit
   * - R12
     - Without read-ahead, each D2 window waited for its busiest bank and the
       network ran near 69 % efficiency.
     - minor
     - A fifth window buffer lets the reads of the next window issue while the
       current one is still landing.
     - ``test_atd_xmem`` (random_permutation) and ``make throughput``
   * - S1
     - Jobs 1 to 3 are queued and packet 1 is lost. The input stage waits for
       a first beat tagged 1 and discards packets 2 and 3 as strays, so every
       queued job hangs in turn.
     - serious
     - A first beat that carries the tag of a later queued job ends the wait:
       the waiting job is loaded as an all-erased block with its length error
       set, and the beat goes to the next job.
     - ``test_top_framing`` (lost_packet)
   * - S2
     - A long CRC job is followed by a short one. The short job's first check
       waits for the long job's final check, while its later halves run on
       and overwrite the decisions that the check was meant to read.
     - serious
     - A D1 half that writes the output buffer waits until the job's previous
       check has finished, and a job's CRC matrices are built only after the
       previous job's final check. An assertion in the iteration controller
       covers the first rule.
     - ``test_top_crc`` (long_then_short), ``test_top_crc_final``
       (delayed_check_passes_at_start, delayed_check_passes_at_barrier)
   * - S3
     - A full-length packet arrives without TLAST. Its excess-beat discard
       ran to the next TLAST and swallowed the next job's intact packet.
     - serious
     - The discard ends at a TLAST or at a first beat, whichever comes first,
       and a first beat is offered to the next job.
     - ``test_top_framing`` (missing_tlast)
   * - S4
     - A job is aborted while its packet is still upstream, and its tag is
       reused at once. The late packet was then decoded as the new job.
     - serious
     - The tag of a job that ended without its whole packet stays reserved
       until a beat of that tag with TLAST has been discarded, or until the
       host writes TAG_RELEASE.
     - ``test_top_abort`` (tag_reuse)
   * - S5
     - The host aborts a job whose packet is already leaving. The plan did not
       say whether the packet is cut, which would break the AXI4-Stream rules.
     - minor
     - Abort has no effect once the job's last half has ended, so its packet
       and status complete normally.
     - ``test_top_abort`` (abort_draining)
   * - T1
     - At eight engines a read that finds its queue full is held while every
       other engine reads the same bank and the response entries of its
       engine in that bank are taken. Ready must rise within P cycles and the
       read must be answered within 75 cycles, but the read network has no
       check of the first bound, and the second is proved at two engines
       only.
     - none
     - None needed. The longest read took 44 cycles of 75 and ready stayed
       low for at most 7 cycles of 8 at eight engines. At two engines the
       figures were 14 cycles of 21 and 2 cycles of 2.
     - ``test_atd_xmem_review`` (held_offer_and_read_latency,
       held_read_waits_on_credit, biased_bank_streams) and the
       ``ReadWithinBound`` proof at two engines
   * - T2
     - An abort arrives in the cycle in which the queue of a held request
       frees, so the held entry is pushed and cleared in the same cycle.
     - none
     - None needed. The queue drops a push made with its clear and the hold
       flag is cleared by the abort, so the next cycle finds the network idle,
       with no response and no bank access.
     - ``FlushEmpties`` proved for both networks at two engines, and
       ``test_atd_xmem`` (abort_flush, ready_ignores_address)
   * - T3
     - A request accepted into the hold register stretches the worst write
       latency from P ReqDepth + 1 to P (ReqDepth + 1) + 1 cycles, which
       could add to the drain of every half in the completion bound.
     - none
     - None needed. When an engine offers its next request in the cycle
       after each handshake, a held request enters its queue in the cycle in
       which the combinational ready would have accepted it, and the next
       request enters no earlier than before. The bank schedule is therefore
       unchanged. At eight engines ``test_atd_xmem`` took the same number of
       cycles in every half with and without the hold registers.
     - ``test_atd_xmem`` (random_permutation, window_hotspot, half_hotspot)
       and ``test_top_bound`` (completion_within_bound)
   * - U1
     - ``irq_o`` was the OR of the enabled causes, taken from the completion
       queue's count compare. When a second record entered, or IRQ_ENABLE was
       cleared in the cycle a record entered, the gates could pulse within the
       cycle, and a receiver that synchronizes ``irq_o`` to another clock would
       take the pulse for an edge.
     - serious
     - ``irq_o`` leaves a flop that holds the same function, one cycle later.
       Every other output of both tops that may be sampled on another clock
       already leaves a flop.
     - ``test_top_irq`` (cpl_rise_and_fall, enable_cleared_at_entry,
       enable_and_clear) and ``make gate``
   * - U2
     - The minimum output delay of +20 ps required data at an output only 20
       ps before the clock edge, 40 ps looser than the far flop's hold time
       that the constraints mean to charge.
     - moderate
     - The minimum output delay is -20 ps.
     - The unit layouts of ``make pnr``
   * - U3
     - ``make pnr`` laid out the engine only through its recursion unit, so it
       passed without the engine's boundary store, window buffers and
       neighbour ports.
     - moderate
     - ``make pnr`` runs ``make pnr-hier``, the whole engine around its
       hardened recursion blocks.
     - ``make pnr``
   * - U4
     - The engine's neighbour beta outputs leave flops loaded a cycle early
       from the next state of the beta tag, the converted beta and the relay.
       Cases: reset and the first cycles after it, ``start_i`` with a capture
       or a relay, a one-window segment that relays, a neighbour's beta in the
       cycle of the own tag, back-to-back halves.
     - none
     - None needed. Valid and select equal the earlier selects in every cycle
       and the data in every cycle with valid high. Only while reset is
       asserted can the data differ, with valid low, and no receiver reads it
       then. A miter of both versions with every input free was proved by abc
       pdr, outside CI.
     - ``BetaValidMatchesSelect``, ``BetaSelMatchesSelect`` and
       ``BetaMatchesSelect`` in every engine and top-level test, and
       ``make throughput``
   * - U5
     - ``make synth`` and ``make pnr`` took only the turbo decoder, so they
       could pass with the LDPC decoder never synthesized at its full size or
       laid out.
     - moderate
     - ``make synth`` synthesizes both blocks at their full sizes, and
       ``make pnr`` runs ``make pnr-ldpc`` after the turbo decoder's layouts.
     - ``make synth``, ``make pnr``
   * - U6
     - The engine's ``chan_rd_en_o`` and ``addr_req_o`` left through the fill
       gate's compares and the window buffer's request count, and were left
       with +14.0 ps at WC after global routing, behind 390 to 490 ps of clock
       insertion delay.
     - moderate
     - The fill gate and the issue ready are flops loaded with their next
       cycle's value, so both ports leave two flops and an AND gate. Yosys
       proved the old and new control and window buffer equivalent at window
       lengths 4 and 16, and the whole engine at (2, 16, 5, 64), outside CI.
       The engine has not been laid out on this RTL.
     - ``FillOpenMatches`` and ``IssueReadyMatches`` in every engine and
       top-level test

LDPC decoder
------------

The plan of the LDPC decoder was reviewed the same way before its design work,
by a reviewer with no part in it, hunting faults in ordinary operation, at
limits, errors and mode changes, and against the budgets. The tests named
below are the LDPC decoder's top-level tests in ``dv/tests/ldpc/`` unless the
row names a unit testbench or a proof.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Layer 0 = {3, 5} and layer 1 = {5, 7}. The scoreboard bit of column 5
       was set a cycle after the fetch of layer 1's first entry tested it, so
       that entry read the stale word and layer 1 overwrote layer 0's update.
     - serious
     - The bit is set at fetch in the cycle in which its test passes, and a
       write clears it so that a read can follow in the next cycle and never
       in the same one.
     - ``test_ldpc_review`` (l1_shared_column_across_layers), the scoreboard
       testbench ``test_atd_ldpc_ctrl`` and the controller proof
       ``ldpc_ctrl``
   * - L2
     - nb = 32, mb = 5, a degree-24 layer on columns 0 to 23 followed by four
       disjoint degree-2 layers. Reads never stalled, so four finalized layers
       waited in a two-entry queue, records were lost and the drain hung.
     - serious
     - The first read of a layer waits while two layers are finalized or
       being read and not yet being written. The completion bound counts the
       wait.
     - ``test_ldpc_review`` (l2_short_layers_after_long, with a degree-10
       layer followed by three degree-3 layers as well) and
       ``test_ldpc_bound``
   * - L3
     - Writes of a layer start only after its last read is finalized, so an
       entry is written about d + 8 cycles after its read. With shared columns
       placed late, waits of 10 to 15 cycles a layer boundary gave 229 to 305
       Mb/s against the 300 Mb/s target.
     - serious
     - The specification recommends an entry order with columns shared with
       the next layer first and those shared with the previous layer last.
       The budget uses d + 8 and a drain of d + 9.
     - ``test_ldpc_throughput`` on the reference code ordered by that rule
   * - L4
     - Q, its magnitude and the min finder in one stage took about 2.5 ns
       against 1.875 ns.
     - serious
     - R3 forms Q and its magnitude, and R4 holds the min finder and parity.
     - ``make synth`` of the LDPC top at full size
   * - L5
     - An abort right after an iteration drain cleared the Q FIFO while
       entries of layer 0 were still in the read stages. They were pushed into
       the cleared FIFO and the next job's first finalize wrote them into its
       own buffer.
     - serious
     - Issued entries run out with their APP writes suppressed, a partly
       read layer is closed and written out suppressed, and the buffer is
       freed and the next job started only when the pipeline, the FIFO and
       the finalize queue are empty.
     - ``test_ldpc_review`` (l5_abort_swept_over_decoding),
       ``test_ldpc_abort`` and the controller proof ``ldpc_ctrl``
   * - L6
     - A profile was locked only while its job was queued or decoding, so
       its header could change while the job loaded or drained.
     - minor
     - A profile is locked from the push of a job that names it until the
       job's status record enters the completion queue.
     - ``test_ldpc_review`` (l6_profile_locked_until_record)
   * - L7
     - A plain barrel rotator wraps at ``LANES`` instead of Z, and a proof
       that rotation and its inverse cancel would pass it.
     - minor
     - The rotator is specified and proved as out[r] = in[(r + s) mod Z].
     - ``test_ldpc_review`` (l7_rotation_within_lift), the rotator test in
       ``test_atd_ldpc_lpu`` and the proof ``ldpc_rotate``
   * - L8
     - Fillers could fall in punctured blocks, so the limit of N_in was
       wrong.
     - minor
     - F is at most (kb - Pc) * Z - 1.
     - ``test_ldpc_review`` (l8_filler_limit)
   * - L9
     - A job pushed while its profile validated had an outcome that depended
       on timing.
     - minor
     - The profile's state is sampled at push, and a profile still
       validating gives a profile error.
     - ``test_ldpc_review`` (l9_push_while_validating)
   * - L10
     - Validation and the decoder's entry fetch could compete for one profile
       memory.
     - minor
     - Each profile has its own memory.
     - ``test_ldpc_review`` (l10_validation_while_decoding)
   * - L11
     - The outcome of an abort of a job whose packet had started to drain was
       undefined.
     - minor
     - An abort has no effect once the job's last stop decision is taken.
     - ``test_ldpc_review`` (l11_abort_while_draining)

Four later changes to the LDPC decoder's units were reviewed the same way:
the input stage's token offered only when the controller takes it at once, the
input stage's registered buffer claim, the descriptor queue's tags sent from
flops and matched in the input stage, and the minima of a layer scaled a cycle
early in the finalize part of the layer processor. No fault was shown.

.. list-table::
   :header-rows: 1
   :widths: 30 30 10 30

   * - Change and cases worked through
     - Why it holds
     - Severity
     - Test or run
   * - Token offer: an abort of a held token from seven cycles before to three
       after the controller becomes idle, the offer cycle included.
     - The controller's ready falls only when it takes a token, so every offer
       is taken at once. The input stage marks a held token, and the
       controller applies an abort in the offer cycle.
     - none
     - ``test_ldpc_races``, ``test_ldpc_abort``, ``test_ldpc_bound``
   * - Registered claim: an abort in the claim cycle and in the cycle of
       ``load_start_o``, with one buffer busy or both free.
     - The first write comes three cycles after the claim, and the buffer is
       loading from the second. A cancel never comes before its start.
     - none
     - ``test_ldpc_races`` (abort_as_job_is_taken)
   * - Tag match in the input stage: an abort of a queued job while a first
       beat with its tag waits at the head.
     - The framing holds in every abort cycle, and otherwise the compare reads
       the same flops as before.
     - none
     - ``test_ldpc_races`` (abort_behind_taken_head)
   * - Early scaling: the last entry of a layer, layers back to back, a layer
       closed by an abort, the next job accepted.
     - The finalize cycle always follows the last entry's read by one cycle,
       and the settings change only when an idle controller accepts a job.
     - none
     - ``test_atd_ldpc_lpu``, ``test_ldpc_profiles``, ``test_ldpc_traffic``
