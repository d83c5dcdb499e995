Athos-TDEC top-level test plan
==============================

The top-level tests drive ``atd_top`` through its APB4 port and both
AXI4-Stream ports and compare every output beat and every status record with
the reference model in ``dv/model``. They run in cocotb on Verilator with
assertions enabled and a random initial state. Every module of one parameter
set runs on one build of ``atd_top`` under ``build/top-shared``, and each
module runs its cocotb tests in its own folder.

Testbench
---------

The tests make their own channel blocks. The information bits of a job are
encoded by the model, sent as BPSK and received with Gaussian noise set for a
given Eb/N0 at rate 1/3, whatever the puncturing. The received value y becomes
the LLR 2y/sigma^2, quantized as round(4 LLR) and clipped to -128 to 127. Every
random draw comes from a NumPy generator seeded by ``COCOTB_RANDOM_SEED`` (1 by
default), the test name and the job index, and the seed is printed with every
failure.

``tb.py`` contains the clock and reset, the register helpers (descriptor push,
completion pop, table load with two entries per write), the stream drivers and
the scoreboard. The input source and the output sink are paused by seeded
random generators, with occasional long stalls in some tests. Status records
are popped when ``irq_o`` rises, with only the CPL cause enabled. The
scoreboard checks, in order of completion:

* every output beat (tdata, TID, TUSER, TLAST) against the model's packet,
* CPL0 and CPL1 of every status record against the model's record,
* that an output beat, once valid, holds every field until it is taken.

The model decodes each job when it is pushed, so expected values never depend
on the design. Each job must complete within a cycle bound of eight times a
schedule of one step per cycle, plus its stream beats scaled by the pause
rates and 20,000 cycles. The bound starts when the job's packet is queued or
when the previous job completes, whichever is later. It is looser than the
completion bound of the interface specification, which does not hold while
the sink pauses, because it only has to catch a job that never completes.

Running
-------

The suite is made of eight modules, ``test_top_registers``, ``test_top_blocks``,
``test_top_long``, ``test_top_algorithms``, ``test_top_puncture``,
``test_top_tables``, ``test_top_backpressure`` and ``test_top_stopping``. By
default they run at ``NUM_ENGINES`` = 1 with the other parameters at their
defaults, for example::

    python3 -m pytest -n 8 dv/tests/top -k "registers or blocks or long or algorithms or puncture or tables or backpressure or stopping"

With ``ATD_SWEEP=1`` each test runs more jobs, and the builds with
``NUM_ENGINES`` = 8 and with ``NUM_ENGINES`` = 2, ``WINDOW_LEN`` = 16,
``LLR_WIDTH`` = 6 are added. Another ``COCOTB_RANDOM_SEED`` gives another set
of blocks, tables and pauses.

Coverage
--------

================================================================ ============================================== ===========
Feature or rule                                                  Test                                           Status
================================================================ ============================================== ===========
ID, CONFIG and the reset value of every register                 ``registers: identity_and_reset_values``       pass
Outputs low while reset is active                                every test                                     pass
Descriptor staging and IRQ_ENABLE read back, read-only           ``registers: staging_registers``               pass
registers ignore writes, reset clears the staging registers
Unmapped and unaligned addresses give PSLVERR and have no        ``registers: unmapped_addresses``              pass
effect
CPL_POP when empty, TBL_DATA with no load open and TBL_OPEN      ``registers: refused_commands``                pass
with a length out of range give PSLVERR
STATUS counts, CPL is read only, ``irq_o`` follows IRQ_ENABLE,   ``registers: completion_queue_and_irq``        pass
CPL0 and CPL1 read 0 when the queue is empty
VERSION reads release 1.0 after reset and after writes, its      ``version: version_register``                  pass
unaligned offsets give PSLVERR
Mixed lengths, back-to-back jobs, CRC stop, soft output and      ``macros``                                     pass
stability stop on the PDK macro models with every x random, at
(2, 16, 5, 1,024) and (8, 32, 8, 16,384), and the block lengths
test at eight engines only, because its 6,144-bit block exceeds
the two-engine build
The engine bit-exact on the PDK macro models with every x        ``atd_siso: test_atd_siso_macros``             pass
random at (1, 16, 5, 2,048). The other engine parameter sets,
among them the 64-word macros of W 48 and 64, run only with
``ATD_SISO_MACROS=all``, to keep CI short
K of 40, 41, 1000 and 6144, terminated and unterminated, with    ``blocks: block_lengths``                      pass
the stability stop
K of 16384, terminated and unterminated, with stream pauses      ``long: longest_block``                        pass
Log-MAP and max-log at scales 16, 12 and 11, cap reached with    ``algorithms: algorithms_and_scales``          pass
stopping on
Rate 1/3, rate 1/2 with z1 and z2 alternating, period 5 with x   ``puncture: puncturing_patterns``              pass
punctured, period 3 with mask bits set past the period,
period 16
Both tables loaded over APB with random permutations, odd        ``tables: both_tables``                        pass
length, TBL_STATUS, TBL_LEN, TBL_DONE, TBL_OPEN refused on a
locked table, reload of one table while the other is in use
Back-to-back jobs with input and output pauses, long output      ``backpressure: back_to_back``,                pass
stalls, starved input                                            ``output_stalls``, ``input_starved``
Soft output on and off, stability stop on and off                ``stopping: soft_output_and_stability``        pass
Caps of 1 and 15 without stopping report 3 and 31 halves         ``stopping: iteration_caps``                   pass
``NUM_ENGINES`` of 2 and 8, ``WINDOW_LEN`` of 16, ``LLR_WIDTH``  ``blocks``, ``algorithms``, ``backpressure``   pass
of 6                                                             and ``stopping`` with ``ATD_SWEEP=1``
================================================================ ============================================== ===========

The test names are given as module (without the ``test_top_`` prefix) and
cocotb test. Errors, abort, input framing, CRC, the queue limits and reset
are covered by the other modules in ``dv/tests/top``.

Errors, abort, framing and reset
--------------------------------

These tests drive the input stream beat by beat, so a packet can lose its TLAST,
end early, run long or be interleaved with stray beats. Status records are
matched to the model by tag, because an abort completes a job ahead of the jobs
pushed before it. The model takes each beat when the block accepts it and
holds at most two loaded jobs, as the two channel buffers do, so a test sends
beats and aborts whenever it likes. The interface specification gives the
abort's timing against the cycle t in which PREADY is high for the write to
ABORT, so the testbench splits the beats at t. Where the ports leave a choice
(whether a loaded job had started decoding, which jobs ahead had ended, whether
an older beat was still in the input buffer), the testbench keeps every reading
that the specification allows and drops a reading once a record, a packet or a
STRAY_COUNT read contradicts it. Directed cases in ``abort`` check the cycle of
each rule (the record, ``irq_o``, STATUS, CPL0, the table lock, TBL_OPEN and
PUSH around the record, TREADY and the next job's first beat), and
``abort_fill`` checks the erased count of an abort during the fill of a packet
that ended early. A job aborted while decoding is completed in the model with the number of
halves its record reports, and the model checks that this number is below the
halves the job would have run. Every test also checks STRAY_COUNT and
the STRAY cause against the model. Each cocotb test has a watchdog on simulated
time and ends with clean jobs that must decode bit-exact.

``tb_periph.py`` holds the beat-level drivers, the scoreboard and a parser of
``sw/atd_regs.h``. Its modules and those of ``tb_multi.py`` run on one build of
``atd_top`` per parameter set, placed under ``build/top-shared``. The first
pytest worker that needs a build makes it under a file lock, the others wait
for it, and each module runs in its own folder under ``build/top-periph`` or
``build/top-multi``.

Where the interface leaves an outcome to timing, only what it fixes is checked.
Three aborts are aimed at half 4 (D1), half 7 (D2) and half 0 of a 31-half job. The test
requires an aborted record without a packet and the next job intact, and it
logs the half that was reached.

``abort`` and ``crc_final`` run at one engine and on the shipped builds with
two engines (W = 16, L = 5, K up to 1,024) and with eight engines at the
defaults. The final-check cases are aimed from the ports and from figures of
the interface specification. The cases at start and at the barrier use a long
job of K = 16,384, the capped and aborted cases one of K = 4,096, and every
case K = 1,024 at two engines. ``random_aborts`` runs 24 rounds at one engine
and 16 on the other builds, and goes on, up to four times as many, until its
aborts have found a queued, a loading, a waiting and a loaded job, cut a half
of each decoder and come once after the last half.

Where a final check fell is confirmed at the ports where the interface
specification allows it. The completion bound leaves 46 cycles for the
hand-over to the completion queue after the load and the final check. A record
is counted from the cycle after it enters the queue and ``irq_o`` follows
within two cycles, so a final check ends at most 49 cycles before the rise of
``irq_o`` for its record. A job that converges at half 2 has run three halves
of at least S + 3W cycles each before its passing check, and it decodes only
after the last half of the job ahead. The long job's final check therefore ran
under the short job when it ended after the popped record of the short job
minus three such halves. In the aborted case a converged record of three halves
shows that half 2 had ended when the abort acted, and an abort that acted (at
most three cycles after its write) more than 49 cycles before the rise of
``irq_o`` found the check still running.

The specification gives no port event for the end of a D2 half or for the
hand-over inside the iteration controller, and it allows a packet to leave
before the final check. Four checks therefore still read the controller: the
pass at the start of half 4, the pass in the cycle of the D2 barrier, the pass
before the hand-over while the completion queue is full, and the capped check
that ends after the hand-over with nothing queued behind it. In the case before
the hand-over the ports show the full completion queue (STATUS) after the
three jobs have had their completion bounds.

A check that passes at start or at the D2 barrier needs the long job's final
check and the short job's own (at most ceil(K / 16) + 18 cycles each) to
outlast the short job's first four halves (at least S + 3W cycles each), since
the short job starts after the long job's last half. At two engines that is 103
cycles against 320, so these two cases cannot occur there and are skipped. No
other choice helps. K is at most 1,024, a longer short job gains more on its
halves than on its check, and the specification bounds the check without naming
the streams. A held input or output backpressure only delays the short job, and
a full completion queue delays records, not checks. A run that forced them at
two engines saw the short job's check pass during its half 3. For the case at
start both packets are sent at once. For the case at the barrier the short job
first runs with a failing CRC (another initial value), alone and then sent at
once behind the long job. Its half 4 starts at the later of its D2 barrier and
the end of its delayed check, so the difference of the two record times gives
the delay after the long packet at which barrier and check meet, and the
passing job is sent with that delay. Alone, its packet follows the push by 100
cycles, because at eight engines a job that the input stage has not yet taken
was seen to start 18 cycles later after its packet than one that awaits it. The
aim is not robust. At seed 2 with eight engines the passing check falls at the
start of half 4, with the packet 7,206 cycles after the long packet, and the
case fails there. ``make test`` runs seed 1, where the aim holds.

For the aborted check a twin of the job with a cap of 1 runs the same block
first. Its only check follows the same three halves with no D2 after it, as
the aborted job's check does, and its record gives the cycle of the pass after
the last input beat. The abort is written (52 + ceil(K / 16)) / 2 cycles before
that cycle, because the check starts at least ceil(K / 16) cycles before the
pass, and the write is started earlier by the host's write latency, timed by
rewriting IRQ_ENABLE. The write therefore falls inside the check for K above
832. The twin does not take the job's own cap of 4, because its passing check
would then run beside a D2, which can delay its record.

================================================================ ================================================ ===========
Feature or rule                                                  Test                                             Status
================================================================ ================================================ ===========
Packet cut short without TLAST and ended by the next first beat  ``framing: short_packet``                        pass
Full packet without TLAST, then the next packet or stray beats   ``framing: missing_tlast``                       pass
up to a TLAST
Lost packet of the first of three queued jobs                    ``framing: lost_packet``                         pass
Duplicated packet discarded as strays                            ``framing: duplicated_packet``                   pass
Stray beats of other TIDs between and inside packets             ``framing: stray_beats``                         pass
Early TLAST, rest of the packet discarded                        ``framing: early_tlast``                         pass
Beats past the last LLR, ended by TLAST or by a first beat       ``framing: long_packet``                         pass
STRAY_COUNT, STRAY sticky and W1C, first beat held while no      ``framing: stray_count_and_irq``                 pass
job is queued
Abort of a queued job, tag reserved until its late packet ends   ``abort: abort_queued``                          pass
Abort while loading, counts of the LLRs taken, rest discarded    ``abort: abort_loading``                         pass
Abort of a loaded job waiting behind a decoding job              ``abort: abort_loaded``                          pass
Abort of a decoding job in a D1, in a D2 and in half 0           ``abort: abort_decoding``                        pass
Abort after the last half while the packet is stalled            ``abort: abort_draining``                        pass
Abort of unknown tags and of a job taken with an error           ``abort: abort_without_effect``                  pass
Push refused for a tag in use or reserved, TAG_RELEASE, late     ``abort: tag_reuse``                             pass
packet not taken by the job that reuses the tag
Abort of a job waiting for a channel buffer, its held packet     ``abort: abort_waiting_for_buffer``              pass
discarded by the next job
Aborts at random points, reaching queued, loading, waiting and   ``abort: random_aborts``                         pass
loaded jobs, a D1, a D2 and the end of the last half
Every configuration error between good jobs, legal corner        ``errors: configuration_errors``                 pass
values, failed tags reserved until released
Table never loaded, wrong length, loading, out-of-range and      ``errors: table_errors``                         pass
repeated entries
TBL_OPEN refused on locked tables, reload of the idle table      ``errors: table_lock``                           pass
Load abandoned by opening the other table, TBL_DATA refused      ``errors: table_load_abandoned``                 pass
with no load open and past the last entry
Descriptor queue full refuses PUSH, STATUS queued count          ``queues: descriptor_queue_full``                pass
Completion queue full holds completions back without loss, an    ``cpl_queue: completion_queue_full``             pass
aborted queued job keeps its place in STATUS
IRQ causes against every enable combination, CPL level, STRAY    ``queues: irq_causes``                           pass
and TBL_DONE sticky W1C
Cycle of the ``irq_o`` rise and fall for a record entering the   ``irq: cpl_rise_and_fall``,                      pass
empty completion queue and the pop that empties it, IRQ_ENABLE   ``enable_cleared_at_entry``,
cleared around that entry, IRQ_ENABLE writes and W1C of STRAY    ``enable_and_clear``
and TBL_DONE
Every status field set by a real job                             ``queues: status_fields``                        pass
Register offsets, CONFIG, descriptor and table fields packed     ``header: header_offsets``                       pass
with the ``sw/atd_regs.h`` shifts
Result codes and CPL fields from real completions, ABORT and     ``header: header_results``                       pass
TAG_RELEASE tag masks
Queue depths and STATUS fields of the header                     ``header: header_queue_depths``                  pass
CRC stop at degrees 8, 16, 24 and 32, with and without the       ``crc: crc_stop``                                pass
stability stop, a wrong CRC, stability alone
All-erased blocks end at the cap with every stop rule            ``crc: all_erased``                              pass
K of 6144 with CRC followed by four CRC jobs of K = 40           ``crc: long_then_short``                         pass
Contradictory LLRs at saturation with a rescale of +3            ``crc: contradictory_llrs``                      pass
Only check of a cap-1 K = 4,096 job ends after the hand-over     ``crc_final: capped_check_after_stop``           pass
Final check of a long job ends under the next job, whose own     ``crc_final: delayed_check_passes_at_start``     pass
passing check waits and ends it at start
Passing check in the cycle of the following D2 barrier           ``crc_final: delayed_check_passes_at_barrier``   pass
Check ends while a full completion queue holds the hand-over     ``crc_final: check_ends_before_handover``        pass
Abort cuts the D2 while the check of the D1 before it runs, the  ``crc_final: aborted_check_after_handover``      pass
passing check turns the job converged
Reset with no traffic                                            ``reset: reset_idle``                            pass
Reset during an input packet, tail of the packet discarded       ``reset: reset_during_input``                    pass
Reset during a stalled output packet                             ``reset: reset_during_output``                   pass
Reset during a table load                                        ``reset: reset_during_table_load``               pass
Abort and reset under traffic while a table loads                ``reset: abort_and_reset_while_table_loads``     pass
Reset during decoding, no record or beat of the old jobs         ``reset: reset_during_decoding``                 pass
APB access, input beats and output ready at reset release        ``reset_release: first_cycle_after_reset``       pass
================================================================ ================================================ ===========

The completion queue test found that STATUS stopped counting an aborted queued
job whose record waits, which is fixed. The reset release test now allows the
two-beat input buffer that the specification states.

Eight engines, sweep and throughput
-----------------------------------

These tests use the testbench of ``tb.py`` unchanged. ``tb_multi.py`` adds the
shared builds, a table loader that writes TBL_DATA on every
second cycle, and two kinds of interleaver table that aim the engines at one
extrinsic memory bank. Bank b holds the steps b*S to (b+1)*S - 1, so a table
aims a window slot at a bank when it maps the interleaved steps of that slot,
in every segment, into the bank's range. The window table does this for the
middle slot of each segment and bank 0, and is random elsewhere. The half table
does it for every slot, filling the banks in order, so that every D2 half runs
against one bank at a time. A bank holds S entries and a slot needs P*W, so for
blocks with fewer than P windows per segment (K of 200 and 1000 at eight
engines) the slot spills into the next bank.

``engines8`` runs at the default parameters (``NUM_ENGINES`` = 8). Every job
sends soft output, and each table carries a terminated log-MAP job and an
unterminated max-log job. ``short_blocks`` runs K of 40, 200 and 1000, each
with random, window and half tables. ``long_blocks`` runs K of 6143 with
random and window tables, 16383 with a window table and 16384 with random and
half tables. ``ATD_SWEEP=1`` adds
the combinations of the long blocks that the default run leaves out. The half
table at K of 6143, whose last segment is one step short of S, has its own
test, ``one_bank_ragged_segment``.

``sweep`` covers each legal value of ``NUM_ENGINES``, ``WINDOW_LEN`` and
``LLR_WIDTH`` in five builds, which are also the shipped builds checked by
``make lint elab``. Each build runs K of 40, 1000 and a length that leaves the
last segment and its last window short, with random and half tables and
rescales of -1, 0 and 1.

===== =============== ============== ============= =================
Build ``NUM_ENGINES`` ``WINDOW_LEN`` ``LLR_WIDTH`` ``MAX_BLOCK_LEN``
===== =============== ============== ============= =================
1     1               64             7             1024
2     2               16             5             1024
3     4               48             6             1024
4     8               64             5             1024
5     4               32             8             2048
===== =============== ============== ============= =================

``make throughput`` runs ``throughput``, which is skipped by ``make test``.
Six 16,384-bit jobs are sent back to back at eight engines with a random
table, rate 1/3, terminated, a cap of 6 and no stopping, so each job runs 13
halves. Neither stream pauses. The measured window runs from the first input
beat of the second job to the last output beat of the last job and is divided
by five blocks. Because the window also holds most of the decoding of the
first job, this figure is below the steady state, which is reported as well
from the spacing of the last output beats. The throughput is K bits per block
at 533 MHz and must be at least 230 Mb/s. The result is written to
``build/throughput/report.txt``. Half-iterations are not visible at the ports,
so only whole jobs are timed.

``bound`` checks the completion bound of the interface specification at eight
engines with a sink that never stalls. A monitor records the cycle of every
PUSH write, the last input beat and the last output beat of every packet, and
the rise of ``irq_o`` with only CPL enabled. Records are popped as soon as they
arrive, so a rise comes two cycles after a record entered the empty completion
queue, and the cycle before the rise, from which STATUS counts the record, is
taken as the end of its job. A record found behind another is dated by the
STATUS read that showed it, which can only lengthen the measured time. A job
starts at the latest of its PUSH write, its last input beat and the entry of
the previous record. D counts every earlier packet whose last beat leaves after
that start. The jobs are K = 2048 at a cap of 15 and -1.5 dB with the stability
and CRC stops enabled, so they run 31 halves without converging, on a half
table, then two K = 16384 jobs with soft output and three short jobs behind
them, and a last job like the first. The measured and bounded cycles of every
job are written to ``completion_times.txt`` in the build folder.

================================================================ ============================================== ===========
Feature or rule                                                  Test                                           Status
================================================================ ============================================== ===========
Eight engines, K of 40, 200 and 1000, random, window and half    ``engines8: short_blocks``                     pass
tables, terminated and unterminated, log-MAP and max-log, soft
output, CONFIG
Eight engines, K of 6143, 16383 and 16384, all three tables      ``engines8: long_blocks``                      pass
Eight engines, K of 6143 with the half table                     ``engines8: one_bank_ragged_segment``          pass
Every legal ``NUM_ENGINES``, ``WINDOW_LEN`` and ``LLR_WIDTH``,   ``sweep: sweep_blocks``                        pass
short blocks, ragged last segment, CONFIG
Throughput of at least 230 Mb/s with 16,384-bit jobs at eight    ``throughput: longest_blocks_back_to_back``    pass
engines
Completion bound with never-converging jobs at a cap of 15, the  ``bound: completion_within_bound``              pass
half table, and short jobs behind long soft-output packets
================================================================ ============================================== ===========

Rescale and mixed random traffic
--------------------------------

``rescale`` runs every rescale value from -3 to +3 at ``LLR_WIDTH`` = 8
(``NUM_ENGINES`` = 1) and at ``LLR_WIDTH`` = 5 (the shipped build with two
engines and ``WINDOW_LEN`` = 16). Its LLRs do not come from a channel. Each
takes its sign from the transmitted bit, inverted with a probability of 0.15,
and a magnitude drawn evenly from 0 to 5, 7 to 9, 15 to 17, 31 to 33, 63 to 65,
100, 127 and 128, which straddle every shift boundary. Every rescale therefore
meets zeros, inputs that round to zero and, wherever the width allows it,
inputs that saturate. At L = 8 a negative rescale cannot saturate, because
-128 / 2 is -64. Each value runs a terminated log-MAP job at rate 1/3 and an
unterminated max-log job at rate 1/2, K = 64, cap 3, with soft output. Besides
the scoreboard, the test requires that the saturated and erased counts of
every record are those of the stimulus.

``random`` runs mixed traffic at eight engines on the beat-level testbench. A
run is a number of epochs. Each epoch waits for the jobs of one table, reloads
it with a new length and pushes two to five jobs on either table. K is 40 in
the first epoch and 16,384 in the third, and otherwise half the lengths are
below 256 and 5 % are 8,192 or more. Every descriptor field is drawn:
polynomials (half the time (31, 27)), termination, table, cap (1 to 15, at
most 3 above K = 4,096), algorithm, extrinsic scale, rescale, soft output, the
stability stop, the CRC stop with a random degree, polynomial and initial
value, and a puncturing pattern of period 1 to 16 with junk past the period.
Most CRC jobs carry a message whose CRC passes. Reserved descriptor bits carry
junk, and the staging registers are read back at times.

The channel quality of a good job starts from the accuracy of the model,
BER 1e-4 at 0.92 dB for log-MAP at K = 1,024 and rate 1/3 (``make accuracy``).
The noise is set for rate 1/3, so a pattern that keeps a fraction f of the
bits adds 10 log10(1 / f) dB, and 1.5 (1 - f) dB more for the weaker punctured
code. Every step of rescale adds 0.7 dB, because it saturates or coarsens the
stored LLRs. 70 % of the jobs are drawn 1 to 3 dB above this level and 30 %
from 1.5 dB below to 0.5 dB above it. In the model alone, on two draws of 200
jobs from this distribution decoded by a script that is not kept in the
repository, 47 and 48 % of the good jobs converged, and a fifth to a quarter
of those near the waterfall. A job without a stop rule, or with a CRC that
cannot pass, never converges. The log gives the converged, early (before the
last half) and capped shares of both groups. In ``make test`` (seed 1, 10
epochs) 12 of the 22 good jobs that were not aborted converged, 9 of them
before the last half, where a uniform draw from 0.3 to 3.5 dB converges 6 of
29. Seeds 2 and 3 (10 epochs) converged 12 of 27 and 15 of 26.

Between the good jobs an epoch places configuration and table errors, aborts,
sink stalls of 200 to 4,000 cycles, changes of the IRQ causes that the record
collector serves (STRAY and TBL_DONE are cleared as they arrive), TAG_RELEASE
of failed tags and register checks (ID, CONFIG, STRAY_COUNT, IRQ_STATUS,
STATUS). The first job of epochs 1, 3, 4, 5 and 6 is a configuration error, a
table error and aborts of a queued, a decoding and a loading job, so every run
of seven epochs or more has each kind. Both streams pause at random, with
occasional long stalls, and some packets are sent up to 2,000 cycles after
their push. Reset is asserted with jobs in flight in an epoch drawn from the
later two thirds of the run, and with a probability of 0.05 in each epoch
after it. The epochs that follow a reset reload both tables and must decode
bit-exact. At a check point STRAY_COUNT is also compared in the readings where
the first one or two loaded jobs have ended, because the block frees a channel
buffer at the end of the last half, before the job's record is seen.

Only aborts whose record the ports fix are aimed. A job aborted before any of
its beats is sent gives the same record whether it was queued or awaited its
packet. Its packet is then sent as strays, followed by a good job because the
block holds its first beat while no job awaits a packet, or its tag is
released. A job aborted part way through its packet is aborted only while no
other job is unfinished, so it is sure to hold a channel buffer. A decoding
abort is written at least 4 * ceil(K / 16) + 64 cycles (the channel buffer
load of the completion bound) after the last beat of a packet of three or more
beats was taken, so the job has left the input stage. It may find the job
loaded, decoding or finished, and the model resolves it from the halves in the
record, as in ``abort``.

A wider aim is possible with the same model. ``abort: random_aborts`` writes
aborts at any time to any unfinished job, and the readings of the testbench
resolve every one of them at one, two and eight engines. The random test has
not been run with such aborts. A packet of one or two beats would still need
care, because it can sit in the input buffer while its job waits for a channel
buffer, which the ports do not tell from loading.

``make test`` runs seed 1 with 10 epochs. ``make regress`` runs more epochs
on more seeds outside CI, one seed after another, for example
``make regress SEEDS="2 3 4" EPOCHS=60``, with the log of each seed in
``build/regress``.

================================================================ ============================================== ===========
Feature or rule                                                  Test                                           Status
================================================================ ============================================== ===========
Every rescale from -3 to +3 at ``LLR_WIDTH`` of 8 and 5, inputs  ``rescale: every_rescale``                     pass
that saturate and that round to zero, saturated and erased
counts
Mixed random traffic at eight engines: every descriptor field,   ``random: mixed_traffic``                      pass
K from 40 to 16,384, errors, aborts, table reloads, IRQ
handling, stalls and a reset in mid-traffic
================================================================ ============================================== ===========

Code coverage
-------------

Simulation builds are compiled with Verilator line and user coverage
(``--coverage-line --coverage-user``), so the regression collects coverage
without a second run. After a passing run, ``dv/common/runner.py`` copies the
simulator's ``coverage.dat`` to ``build/coverage/dat``, named after the build
folder. Five top-level builds collect no coverage: the default build at eight
engines and the four that only ``sweep`` uses, (1, 64, 7, 1,024),
(4, 48, 6, 1,024), (8, 64, 5, 1,024) and (4, 32, 8, 2,048), listed as
``UNCOVERED_BUILDS`` in ``tb_multi.py``. The other builds reach every line,
branch and cover point without them, and these builds compile faster without
the counters. A change that leaves a
point reachable only on one of these builds makes ``make coverage`` fail, and
that build is then taken off the list. The top-level macro builds and the
mutation runs collect no coverage either.

``make coverage`` merges these files with ``verilator_coverage``, writes
annotated sources to ``build/coverage/annotated`` and the report, per file, per
unit and in total, to ``build/coverage/report.txt``. For ``atd_top`` at one
engine, collection adds about 10 % to the simulation time and about 30 s of
compiler CPU time to each build.

Only the files of ``rtl/atd.f`` are counted. A line is covered when any
coverage point that spans it was reached in any build, and the points of one
source line are summed over parameter sets and instances. A branch is one arm
of an ``if``, ``case`` or ``?:``, including the implied ``else`` of an ``if``
without one. Verilator reports case items and the arms of ``if`` chains as
line points and the other ``if`` arms and the ``?:`` operands as branch points,
and both kinds are counted. Expression and toggle coverage are not collected,
and runs that fail, xfail included, add no data.

Cover points are SVA cover properties written with ``ATD_COVER`` in the RTL
modules. They are listed by name and module, with their meaning, in
``dv/coverage/cover_points.tsv``, and the report gives the hit count of each.
Lines that cannot or need not be reached are listed in
``dv/coverage/exclusions.tsv`` by file and line or line range, each with the
reason. The line numbers must follow the RTL when it changes.

``make coverage`` fails when:

* line or branch coverage of the whole RTL is below 90 %,
* a listed cover point was never reached or is missing from the data,
* there is no coverage data, or a data file is older than the RTL,
* an exclusion has no reason or matches no coverage point.

Excluded lines that were reached anyway are listed in the report without
failing it, because the random state before the first reset can drive a
defensive default.

A data file stays in ``build/coverage/dat`` until it is overwritten by the same
build, so the folder is emptied before a full run after tests have been renamed
or removed.

Builds and run time
-------------------

Most of the CPU time of ``make test`` goes into Verilator builds, so a build
serves every test that uses its parameters and defines. Every top-level module
of one parameter set runs on one build of ``atd_top``, as described above. The
review tests of the extrinsic memories (``test_atd_xmem_review``) run in the
same simulation as ``test_atd_xmem`` at two and eight engines, after its own
tests, where each module had a build of its own before. The RAM wrapper tests
(``test_ram_wrappers``) place every size of one variant side by side in a
testbench that the test writes into its build folder, and ``sel_i`` picks the
wrapper under test. The flop variant and the macro variant, which also holds
the engine's array sizes, therefore take one build each instead of one build
for every size, 39 in all. The FIFO and arbiter tests (``test_atd_fifo``,
``test_atd_rr_arb``) run all their sizes at once in the same way, each
instance on its own ports of a generated wrapper, in one build each instead of
five and four.

``dv/common/runner.py`` builds every model through one Verilator runner. The
runtime objects (``verilated.o`` and the rest) are the same for every model
built with the same compiler flags, so the first build compiles them into
``build/verilated`` and every later build copies them in before make runs. This
saves about 22 s of compiler time per build, which is most of the build of a
small unit testbench. The model itself is compiled at ``-O1`` instead of the
``-Os`` of Verilator's makefile. At one engine that took 87 s of compiler time
instead of 103 s, and ``crc_final`` simulated in 75 s instead of 77 s.
