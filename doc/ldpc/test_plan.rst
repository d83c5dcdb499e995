Athos-TDEC LDPC decoder top-level test plan
===========================================

The top-level tests drive ``atd_ldpc_top`` through its APB4 port and both
AXI4-Stream ports and compare every output beat and every status record with
the bit-true model in ``dv/model/atd_ldpc_model``. They run in cocotb on
Verilator with assertions enabled and a random initial state
(``+verilator+rand+reset+2``). Every module of one parameter set runs on one
build of ``atd_ldpc_top`` under ``build/ldpc-shared``. The first pytest worker
that needs a build makes it under a file lock, and each module runs its cocotb
tests in its own folder under ``build/ldpc``.

Testbench
---------

The tests make their own channel blocks. A codeword is drawn by the model's
encoder (with zero fillers where the code is systematic), sent as BPSK and
received with Gaussian noise set for a given Eb/N0 at the code's rate. The LLR
2y/sigma^2 is quantized with an LSB of 1/4 and clipped to -127 to 127. Some
tests use fixed LLRs instead: clean codewords, zeros, full-scale values of
random sign and ramps over every 8-bit value. Every random draw comes from a
NumPy generator seeded by ``COCOTB_RANDOM_SEED`` (1 by default), the test name
and a label, and every failure names the job, its descriptor words and its
profile.

``tb_ldpc.py`` contains the clock (1,876 ps), the reset, the register helpers,
the stream drivers, a port monitor and the scoreboard. Cycles are numbered
from the start of each test's own clock, because a test's clock starts where
the previous test of the module ended and need not fall on the earlier grid.

* Registers go through the cocotbext-apb host. Accesses that must fall in a
  given cycle (aborts swept over a decode, accesses at reset release) drive the
  APB signals directly.
* The cocotbext-axi source sends any sequence of beats. TLAST travels in the
  source's TDEST field, so a packet can lack TLAST or carry it early. The sink
  takes packets by TLAST. Seeded generators pause both streams, with occasional
  bursts, and a test can hold either stream.
* The port monitor records every accepted input beat with its cycle, every APB
  transfer, the cycles in which the sink stalls a valid beat, and checks that
  an output beat holds every field until it is taken.
* Status records are popped when ``irq_o`` rises, with only the CPL cause
  enabled, so the queue stays empty and a rise dates the entry of a record to
  within two cycles. A record found behind another is dated between the STATUS
  read before it and its sight.
* A watchdog ends any test that runs past its cycle budget, and every job must
  complete within four times its completion bound plus 20,000 cycles.

The scoreboard frames the accepted beats job by job, in push order, with the
model's ``receive``. Jobs with an error and jobs aborted while queued take no
input. A first beat whose TID names a job in the descriptor queue when it
arrives (pushed earlier, not aborted) marks a lost packet. The expected
outcome of each job comes from the model:

================================ ========================================================================
Job                              Expected outcome
================================ ========================================================================
decoded                          ``run_job`` on the beats the job took
with an error                    ``run_job`` with the profile's state at push
aborted while queued             aborted, every field 0
aborted waiting for a buffer     aborted with counts of 0, the beats in the input buffer left as strays
aborted while loading            aborted with the counts of the beats accepted 8 or more cycles before
                                 the abort, each beat of the last 8 cycles either taken or a stray
aborted while loaded, decoding   the unaborted outcome, or ``aborted_status`` after k iterations for
                                 every k below the model's iteration count
aborted while draining           the unaborted outcome
================================ ========================================================================

The checks are:

* every output beat (tdata, TID, TUSER, TLAST) and the number of beats;
* CPL0 to CPL2 exactly, reserved bits included;
* CPL3 is 0 for a job that was not decoded and at most n (2E + 16 mb + 32)
  otherwise, with n the iterations run, plus one for an aborted job;
* records in push order, except those of jobs aborted while queued or loading,
  which must enter within 4 and 8 cycles of the abort;
* packets in push order, and a packet for exactly the jobs whose record says
  converged or cap reached;
* STRAY_COUNT at the end of each test against the strays of the framing;
* STATUS reads 0 once every job is done.

Where a test enables it, every job is also checked against the completion
bound of the interface specification. A job starts at the latest of its PUSH
write, the end of its packet at the input and the record of the job pushed
before it, and ends with its own record. A job without input is taken to start
at the later of its push and the previous packet end. The bound is extended
by the cycles of the window in which the sink stalls a valid beat, counted up
to the earliest cycle in which the record can have entered. A job whose window
saw an abort complete is reported and not checked, since the bound does not
hold then.

Running
-------

The suite runs with::

    python3 -m pytest -n 2 dv/tests/ldpc --ignore=dv/tests/ldpc/lpu --ignore=dv/tests/ldpc/ctrl

============ ========== ================ =============================================
Build        ``LANES``  ``LLR_WIDTH``    Modules
============ ========== ================ =============================================
default      96         8                all
lanes32-l5   32         5                all but ``throughput``
lanes64-l6   64         6                ``smoke`` and ``traffic``
============ ========== ================ =============================================

``ATD_LDPC_EPOCHS=n`` multiplies the random traffic and steps the abort sweep
of ``review`` cycle by cycle to its end. ``ATD_LDPC_THROUGHPUT=1`` runs 24
jobs in ``throughput`` and requires the target. Another ``COCOTB_RANDOM_SEED``
gives other codewords, descriptors and pauses.

Tests
-----

The test names are given as module (without the ``test_ldpc_`` prefix) and
cocotb test.

================================================================ ================================================ ===========
Feature or rule                                                  Test                                             Status
================================================================ ================================================ ===========
ID, VERSION and CONFIG, one clean job converging in one          ``smoke: one_clean_job``                         pass
iteration
Back-to-back jobs on four profiles (reference code or its        ``traffic: back_to_back``,                       pass
LANES-wide twin, a small staircase, a random code, layers on     ``both_streams_stalled``
the same columns), random descriptors, a profile replaced while
the others decode, with and without pauses on both streams
Z = 2 and Z = LANES                                              ``corners: lift_extremes``                       pass
72 columns, 48 layers, 512 entries, degrees 24 and 2, shift      ``corners: profile_at_limits``                   pass
Z - 1, whole soft word
One layer, degree-2 layers, consecutive layers on the same       ``corners: layer_structures``                    pass
columns at degrees 5 and 24
All-zero packet (cap reached, not converged, every check         ``corners: erased_input``                        pass
failed), one LLR after the most puncturing, a packet cut to one
beat
Full-scale LLRs of random sign, a codeword with one block        ``corners: saturated_contradictions``            pass
inverted, both scaled by 8
Cap 63 reached, cap 1, clean blocks with stop on and off         ``corners: iteration_caps``                      pass
Every scale a from 4 to 8 and offset b from 0 to 7, the unused   ``corners: algorithms_and_factors``              pass
field out of range
out_all and soft_en with bit counts off the beat boundaries      ``corners: output_modes``                        pass
Pc of 0, 1 and kb - 1, F from 0 to its limit, full and           ``corners: punctures_and_fillers``               pass
shortened packets
Rescale -3 to +3 over every 8-bit input value                    ``corners: rescale_values``                      pass
Every validation rule, the first failing rule when several fail, ``profiles: validation_rules``                   pass
the verdict time, PROF_DONE, header read-back
Second validation and writes to a validating profile refused,    ``profiles: validation_refusals``                pass
other profiles writable, PROF_RULE kept by writes, index wrap
from 511 to 0, any write invalidates
Jobs on profiles not validated, failed, rewritten and locked     ``profiles: jobs_on_profile_states``             pass
Every configuration error between good jobs, legal corner        ``errors: configuration_errors``                 pass
values, reserved descriptor bits, the 16-cycle bound of error
jobs
Early TLAST, missing TLAST, a long packet, strays after and      ``errors: length_errors``                        pass
inside a packet, the job's own or the next first beat in mid
packet, a lost packet (also before a job with an error), a
duplicated packet, strays with no job waiting
Push refused for an unfinished tag, a tag reserved by an error   ``errors: tag_rules``                            pass
or an abort while loading until its TLAST beat or TAG_RELEASE,
a full descriptor queue
Completion queue full, records held back and popped in order,    ``errors: completion_queue_full``                pass
an aborted queued job keeping its place in the full descriptor
queue until its record enters ahead of the waiting records
Abort of a queued job, of a job waiting for a buffer (at most    ``abort: abort_at_each_stage``                   pass
two beats in the input buffer, none taken), of a loaded and of a
decoding job, mid packet with its counts, of an unknown tag and
of a job with an error
Aborts at random points of three back-to-back jobs               ``abort: abort_random_points``                   pass
Reset while jobs load, decode and drain into a held sink and a   ``reset: reset_under_traffic``                   pass
profile is being written, the reset value of every register,
tags free again after reset
APB read and write and input beats from the first cycle after    ``reset: accesses_in_first_cycle``               pass
reset, a stray counted, a first beat held (two beats in the
input buffer) until its job
L1: a column last in layer 0 and first in layer 1, at Z = 8, 2   ``review: l1_shared_column_across_layers``       pass
and LANES
L2: a degree-24 layer then four degree-2 layers, a degree-10     ``review: l2_short_layers_after_long``           pass
layer then three degree-3 layers, within the bound
L3: cycles a job on the reference code at 10 iterations, stop    ``throughput: reference_code_throughput``        pass
off, back to back, with the scoreboard waits and the other
read-side waits a layer, written to ``build/ldpc-throughput``
L5: an abort stepped cycle by cycle over the load, the layer     ``review: l5_abort_swept_over_decoding``         pass
boundaries and the first iteration drain, then past the end of
decoding, each followed by two jobs into both buffers
L6: header, entry and validate writes refused from the push to   ``review: l6_profile_locked_until_record``       pass
the record, while the job waits, loads, decodes and drains
L7: Z of 3, 17, LANES / 3, LANES / 2 + 1 and LANES - 1 with      ``review: l7_rotation_within_lift``              pass
shifts of 0, 1, Z / 2, Z - 2 and Z - 1
L8: F = (kb - Pc) Z - 1 decodes, F + 1 is a configuration error  ``review: l8_filler_limit``                      pass
L9: a push during a 512-entry validation gets a profile error    ``review: l9_push_while_validating``             pass
L10: validations of 512 entries while jobs decode on another     ``review: l10_validation_while_decoding``        pass
profile
L11: aborts before the first beat and in mid packet of a drain   ``review: l11_abort_while_draining``             pass
Completion bound with the worst hazard profile (20 layers of     ``bound: bound_with_free_sink``                  pass
degree 24 on the same columns in opposite orders), the L2
profiles alone and back to back, the reference code and the
limits profile
The same jobs behind a sink that stalls in bursts, every job     ``bound: bound_with_stalling_sink``              pass
checked with its stalled cycles added to the bound
The same jobs behind a sink that stalls about every other        ``bound: bound_with_choppy_sink``                pass
cycle, with stalls in the windows of the hazard and L2 jobs
Reserved bits, write strobes, read-only and write-only           ``registers: register_map``                      pass
registers, unlisted and unaligned addresses, CPL_POP when empty
STRAY, PROF_DONE and CPL against their enables, W1C, STRAY_COUNT ``registers: interrupts_and_strays``             pass
cleared by a write, STATUS
The smallest code (nb = 2, mb = 1, kb = 1, E = 2) at Z = 2, 3    ``rules: smallest_code``                         pass
and LANES with random descriptors and whole soft words
Bit 7 and bits 31:16 of PROF_DATA and the reserved header bits   ``rules: entry_and_header_ignored_bits``         pass
set on every write, with a valid profile and rules 6, 7 and 11,
each header read back through PROF_ADDR[17:16]
A job finished once its record enters, before the pop: STATUS,   ``rules: unfinished_until_record_enters``        pass
its profile unlocked and rewritten, an abort of its tag ignored,
its tag pushed again
TAG_RELEASE of a waiting and of a decoding job's tag, of an      ``rules: tag_release_rules``                     pass
error job's tag before the input stage takes it, of an idle tag
A packet without TLAST whose discard ends at a first beat: the   ``rules: discard_ended_by_first_beat``           pass
next packet at once, after strays, after its own first beat, and
the packet after next, which loses the next
First beats whose TID names no queued job, held before the push  ``rules: foreign_first_beats_while_waiting``     pass
or seen while the job waits, are strays
A beat taken every cycle for whole packets at Z = 16, 17,        ``rules: input_rate_at_wide_lift``               pass
LANES - 1 and LANES without puncturing or fillers
STATUS[4:0] without a job aborted while queued whose record      ``rules: aborted_queued_job_not_counted``        pass
waits in front of a full completion queue
The record of a job aborted while loading and the record of a    ``rules: aborted_loading_record_first``          pass
job with an error behind it, both waiting for room, enter in
that order after a pop
A profile locked by a queued job with a configuration error and  ``rules: locks_whatever_the_outcome``            pass
by a job aborted while queued until their records enter, a
profile never written failing rule 1 from its cleared header
An abort 3 to 8 cycles after the push of a job into an idle      ``races: abort_as_job_is_taken``                 pass
input stage, 3 being the least APB spacing: aborted with every
field 0 within 8 cycles, its tag reserved until TAG_RELEASE or
until its TLAST beat is discarded
An abort of the second queued job, and of the head, swept over   ``races: abort_behind_taken_head``               pass
the cycles in which the head leaves the queue behind a loading
job: the second aborted while queued, the head in either state,
the other job not affected
A push on a profile swept over the cycles in which the record of ``races: lock_and_unlock_together``              pass
a job with a configuration error on it enters, after that job's
push or after the abort of a loading job ahead of it: the
profile locked and its writes refused until the new job's
record, accepted afterwards
An abort swept cycle by cycle over decodes of one iteration (cap ``races: abort_at_final_decision``               pass
1 with stop off, a clean block with stop on) up to the first
output beat: aborted after 0 iterations up to the final stop
decision, not affected from it on
Q and APP at both limits of sat_{L+2} in the model's trace on a  ``races: app_and_q_saturation``                  pass
dense code (Z = 4, nb = mb = 8, degree 5) with full-scale LLRs
of random sign, one in ten zero, a = 8, stop off and cap 10
================================================================ ================================================ ===========

Cover points
------------

Each point below is reached by the named test, and the test confirms it at
the ports, from a record field, a register or an assertion of the test.

================================================================ ================================================
Cover point                                                      Test
================================================================ ================================================
every result code: converged, cap reached, aborted,              ``traffic``, ``abort``, ``errors``, ``profiles``
configuration error, profile error
converged 1 with result cap reached (stop off)                   ``corners: iteration_caps``
iterations 63 and 1                                              ``corners: iteration_caps``
length_error from each framing rule and from a lost packet       ``errors: length_errors``
saturated and erased counts above 0, filled LLRs counted         ``corners: rescale_values``, ``erased_input``
validation rules 0 to 11, each rule first of two failing         ``profiles: validation_rules``
Z = 2, Z = LANES, Z below LANES with shifts near Z               ``corners``, ``review: l7``
E = 512, mb = 48, nb = 72, degree 24, degree 2, mb = 1           ``corners``
read waits at every layer boundary (hazard profile)              ``bound``
finalize queue full (L2 profiles)                                ``review: l2``
abort of a queued, loading, waiting, loaded and decoding job,    ``abort``, ``review: l5``, ``l11``
after the last stop decision and during the drain
aborted record after 0, 1 and 2 iterations and unaffected        ``review: l5``
descriptor queue full, completion queue full                     ``errors``
tag reservation ended by TLAST and by TAG_RELEASE                ``errors: tag_rules``
profile locked through load, decode and drain                    ``review: l6``
push while validating                                            ``review: l9``
reset with a packet in mid drain and a profile half written      ``reset``
output sink stalled with a valid beat                            ``traffic``, ``bound``, ``l11``
================================================================ ================================================

The modules also carry cover properties written with ``ATD_COVER``. They are
listed with their meaning in ``dv/coverage/ldpc_cover_points.tsv``, and
``make coverage`` fails when one of them was never hit. The unit benches of
the controller, the layer processor and the rotator are named by their test
files.

================================================ ===============================================
Cover point                                      Test
================================================ ===============================================
``atd_ldpc_desc_queue.DescQueueFull``            ``errors``
``atd_ldpc_desc_queue.AbortQueueHead``           ``abort``, ``random``
``atd_ldpc_desc_queue.AbortMiddleWhileTaken``    ``races``
``atd_ldpc_desc_queue.AbortHeadWhileTaken``      ``races``
``atd_ldpc_regs.CplQueueFull``                   ``errors``, ``random``
``atd_ldpc_regs.CplSourcesCollide``              ``errors``
``atd_ldpc_regs.AbortRecordWaits``               ``errors``, ``random``
``atd_ldpc_regs.PushRefusedFull``                ``errors``
``atd_ldpc_regs.PushRefusedTag``                 ``errors``
``atd_ldpc_regs.ConfigError``                    ``errors``, ``corners``
``atd_ldpc_prof.LockAndUnlockTogether``          ``races``
``atd_ldpc_in_frame.LostPacket``                 ``errors``, ``random``
``atd_ldpc_in_frame.PacketCutShort``             ``errors``
``atd_ldpc_in_frame.EarlyTlast``                 ``errors``, ``random``
``atd_ldpc_in_frame.MissingTlast``               ``errors``, ``random``
``atd_ldpc_in.AbortWhileClaiming``               ``abort``, ``probe_buffered_packet``
``atd_ldpc_in.AbortWhileLoading``                ``abort``, ``errors``
``atd_ldpc_in.AbortAfterPacket``                 ``review``
``atd_ldpc_in.BuffersBusy``                      ``traffic``
``atd_ldpc_in_pack.BeatSpills``                  ``smoke``, ``traffic``
``atd_ldpc_in_pack.BeatCutByFillers``            ``corners``, ``traffic``
``atd_ldpc_in_pack.FillerWords``                 ``corners``, ``traffic``
``atd_ldpc_out.SinkStalled``                     ``traffic``, ``bound``
``atd_ldpc_out.CreditsExhausted``                ``traffic``, ``bound``
``atd_ldpc_app.BothBuffersBusy``                 ``traffic``
``atd_ldpc_app.LoadCancelled``                   ``abort``, ``errors``
``atd_ldpc_app.DrainBesideDecode``               ``traffic``
``atd_ldpc_app.LoadBesideDrain``                 ``traffic``, ``bound``
``atd_ldpc_ctrl.HazardWait``                     ``bound``, ``test_atd_ldpc_ctrl``
``atd_ldpc_ctrl.QFifoFullWait``                  ``test_atd_ldpc_ctrl``
``atd_ldpc_ctrl.FinalQueueWait``                 ``bound``, ``review``
``atd_ldpc_ctrl.IterationDrain``                 ``smoke``
``atd_ldpc_ctrl.NextIterationAtDecision``        ``traffic``
``atd_ldpc_ctrl.EarlyStop``                      ``smoke``, ``traffic``
``atd_ldpc_ctrl.AbortAtHandover``                ``abort``, ``review``
``atd_ldpc_ctrl.AbortAtStart``                   ``review``, ``test_atd_ldpc_ctrl``
``atd_ldpc_ctrl.AbortWhileRunning``              ``abort``, ``review``
``atd_ldpc_ctrl.AbortWhileDraining``             ``abort``, ``review``
``atd_ldpc_ctrl.AbortAtDecision``                ``review``, ``test_atd_ldpc_ctrl``
``atd_ldpc_ctrl.AbortAtFinalDecision``           ``races``
``atd_ldpc_ctrl.AbortRunOut``                    ``abort``, ``review``
``atd_ldpc_ctrl.DoneWaits``                      ``corners``, ``errors``
``atd_ldpc_lpu.SuppressedRetire``                ``abort``, ``test_atd_ldpc_lpu``
``atd_ldpc_lpu_read.AbortClosesLayer``           ``abort``, ``test_atd_ldpc_lpu``
``atd_ldpc_lpu_read.LayerOfMaxDegree``           ``corners``, ``bound``
``atd_ldpc_lpu_final.FinalQueueFull``            ``review``, ``bound``
``atd_ldpc_lpu_final.RecordWaits``               ``bound``, ``corners``
``atd_ldpc_lpu_write.LayerWaitsForWrites``       ``bound``, ``corners``
``atd_ldpc_lpu_write.LayersBackToBack``          ``bound``, ``corners``
``atd_ldpc_lpu_write.SuppressedWrite``           ``abort``, ``test_atd_ldpc_lpu``
``atd_ldpc_rotate.ZeroShift``                    ``smoke``, ``test_atd_ldpc_rotate``
``atd_ldpc_rotate.LastShift``                    ``corners``, ``test_atd_ldpc_rotate``
``atd_ldpc_rotate.WrapBelowLanes``               ``corners``, ``test_atd_ldpc_rotate``
================================================ ===============================================

The Q FIFO holds 64 entries, and no run has filled it in the full layer
processor, so its wait is covered only by the controller bench, whose layer
processor model can hold its writes back.

Code coverage
-------------

The files of ``rtl/atd_ldpc.f`` are measured like the turbo decoder's
(Athos-TDEC top-level test plan, Code coverage), from the same runs. ``make coverage`` reports them
separately in ``build/coverage/ldpc/report.txt``, with the exclusions of
``dv/coverage/ldpc_exclusions.tsv``, and fails on the same conditions for
these files alone. A data file counts for the LDPC decoder when every listed
source file it covers is in ``rtl/atd_ldpc.f``, so the unit benches of the
controller, the layer processor and the rotator count, and so do the unit
benches of shared files such as ``atd_fifo``.

The whole suite of ``dv/tests/ldpc`` at seed 1, unit benches included, gave:

=========== ========= ======= ===========
Measure     Covered   Total   Coverage
=========== ========= ======= ===========
lines       1,677     1,690   99.2 %
branches    751       763     98.4 %
=========== ========= ======= ===========

Verilator never counts an ``if`` arm whose body ends in ``return``, so such
arms read as uncovered even when they run. This affects ``saturate`` in
``atd_ldpc_lpu_read`` and ``atd_ldpc_lpu_write``, the offset arm of
``scale`` in ``atd_ldpc_lpu_final`` and ``header_rule`` in
``atd_ldpc_prof``, which account for 11 of the uncovered lines and 10 of the
uncovered branches. The tests check rules 1 to 5 and offset min-sum at the
ports, and the model saturates both sums on dense codes with full-scale LLRs
of random sign and a scale of 8.

Random and probe tests
----------------------

``test_ldpc_random`` mixes everything at once from a seeded generator: four
random valid profiles reloaded while jobs on the others run, broken and
unvalidated profiles, random descriptors with every kind of configuration
error and random reserved bits, nine kinds of framing fault, aborts of queued,
loading and decoding jobs at random moments, bursts of stalls on both streams,
random pauses in popping and a phase that fills the completion queue. Every
job is checked against the model, STRAY_COUNT at quiet points and at the end,
and CPL3 against its bound where the sink did not stall. CI runs 120 jobs on
the (32, 5) build at seed 1. ``ATD_LDPC_EPOCHS=n`` runs n times as many jobs
with larger codes, and ``ATD_LDPC_WIDE_BUILDS=1`` adds the (64, 6) and
(128, 7) builds to every module. Runs at other seeds or longer lengths get
their own folders under ``build/ldpc``.

``test_ldpc_probe_buffered_packet`` aborts a job whose one-beat packet was
accepted into the input buffer before the job was taken, while both APP
buffers were busy. The job is still loading, so it completes at once with
counts of 0, and the held beat is discarded as a stray when the next job is
taken.

The existing tests ran on seeds 2 to 6 with ``ATD_LDPC_EPOCHS=4`` on the four
builds. Seeds 2, 3, 4 and 6 passed, and at seed 5 only a coverage check of the
traffic test failed, a test fault since fixed. Seed 7 was stopped for time, and
seeds 8 to 12 were not run. The random test passed at seeds 1 to 13 at its CI
length, seeds 2 to 13 on a version before its last fixes.

Accuracy
--------

``make accuracy-ldpc`` (outside CI) compares the bit-true decoder with
floating-point layered decoding in the model on the reference code, with BPSK
over AWGN, 10 iterations and stop off. Random information words are encoded by
the model's encoder, and bit errors are counted on the information bits. The
bit-true decoder (L = 8) receives the LLRs 2y/sigma^2 quantized with an LSB of
1/4, the scale stated in the interface specification (LLRs and modulation),
with rescale 0. Sum-product and min-sum (scale 1, offset 0) receive the
unquantized LLRs. The bit-true algorithm and factor are the setting with the
fewest bit errors at 1.8 dB on 8,000 frames drawn apart from the curves. That
is normalized min-sum with a = 7 (BER 4.1e-4), ahead of offset min-sum with
b = 2 (4.3e-4) and a = 6 (5.5e-4). Plain min-sum (a = 8 or b = 0) has 1.6e-2.
Each decoder runs at each point until it has 100 bit errors in 50 failed
frames, or 60,000 frames. The Eb/N0 at BER 1e-4 is interpolated on log BER
between the two points that bracket it, and the run fails when the bit-true
decoder is more than 0.3 dB behind sum-product or a crossing cannot be
measured. The decoders are those of ``atd_ldpc_model.batched``, which
``test_ldpc_model_batched`` shows equal to ``decode`` and ``decode_float``.

=========================== ================== ===========================
Decoder                     Eb/N0 at BER 1e-4  Bit-true decoder behind it
=========================== ================== ===========================
floating-point sum-product  1.831 dB           0.074 dB
floating-point min-sum      2.321 dB           -0.417 dB
bit-true, a = 7             1.904 dB
=========================== ================== ===========================

The run at seed 1 took 14.5 min on four processes, sharing the machine with
other jobs, and 9.4 min of CPU time.

Formal proofs
-------------

Four properties of the decoder are proved with SymbiYosys at small sizes, as
the formal proofs document describes in its LDPC decoder section, and each is
also written as concurrent assertions that every top-level test checks.

================================ ============================== =============== ======================================== ======
Property                         Proof                          Depth           SVA twin                                 Status
================================ ============================== =============== ======================================== ======
no column read while a write to  ``ldpc_ctrl`` ``safety`` and   k-induction 1,  ``NoIssueOfBusyColumn``,                 pass
it is outstanding, every issued  ``bound``, ``ldpc_lpu``        unbounded       ``NoReadAtWrite``,
read written within a bound      ``prove`` and ``prove8``                       ``RetireAfterLayerClose``,
                                                                                ``RetireWithinBound``
every entry written exactly once ``ldpc_ctrl`` ``safety``,      k-induction 1,  ``WholeIterationIssued``,                pass
per iteration                    ``ldpc_lpu`` ``prove``,        unbounded       ``RetireInIssueOrder``,
                                 ``prove8``                                     ``EntryWrittenOnce``,
                                                                                ``IterationWrittenWhole``,
                                                                                ``LastIterationWrittenWhole``
no write of an aborted job after ``ldpc_ctrl`` ``safety``,      k-induction 1,  ``RetiredBeforeEnd``, ``WriteAtRetire``, pass
its buffer is freed              ``ldpc_lpu`` ``prove``,        unbounded       ``RetireOfCurrentJob``,
                                 ``prove8``                                     ``NoWriteAfterFree``
rotator output in[(r + s) mod Z] ``ldpc_rotate`` ``lanes8``,    k-induction 5,  ``RotatedWord``, ``WriteRotation``       pass
for every Z and s                ``lanes12``, ``lanes16``       unbounded
================================ ============================== =============== ======================================== ======

The ``smoke``, ``abort`` and ``traffic`` modules ran with these assertions on
every build that the table under Running gives them, and passed.

Findings
--------

``reset: accesses_in_first_cycle`` failed at first because the test's own APB
access left ``pwrite_i`` high, so the bench's next read of STRAY_COUNT went out
as a write and cleared the count. The test now ends its accesses with
``pwrite_i`` low and passes.
