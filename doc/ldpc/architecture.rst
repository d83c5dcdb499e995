Athos-TDEC LDPC decoder architecture
====================================

The LDPC decoder is built from seven units around two APP buffers. A job's
descriptor passes from the register file to the input stage, which loads its
packet into a free buffer, then to the decode controller, which runs the layer
processor over that buffer, and last to the output stage, which drains the
buffer and writes the status record. Every job passes the units in push order,
and a job with an error passes them as a token that does no work.

Units
-----

================== ====================================================================
Unit               Function
================== ====================================================================
``atd_ldpc_regs``  APB4 register file, descriptor and completion queues, interrupt,
                   abort, tag reservations, checks made at push
``atd_ldpc_prof``  four profile memories, validation, locks, entry fetch
``atd_ldpc_in``    input framing, conditioning, fillers and punctures, packing into
                   column words, buffer loading
``atd_ldpc_app``   two APP buffers and their ownership
``atd_ldpc_ctrl``  entry fetch, scoreboard, read issue, layer and iteration sequencing,
                   stop decision, abort
``atd_ldpc_lpu``   layer processor with the rotators, Q FIFO, check and sign memories
``atd_ldpc_out``   drain of a decoded buffer into hard and soft beats, status record
================== ====================================================================

Register file
-------------

``atd_ldpc_regs`` answers every APB4 transfer with one wait state. In the first
access cycle it decodes the address, registers the read data and registers the
write as a one-hot command together with its data. The command takes effect in
the next cycle, in which ``pready_o`` is high, so a push, an abort or a profile
command acts in the cycle in which its write completes. An unlisted or
unaligned address gives PSLVERR from the decode. A refusal is judged on the
state in the response cycle and is formed from flops, so ``pslverr_o`` has a
short path. The refusal of a PUSH for an unfinished or reserved tag is looked
up one cycle ahead for the staged tag, from the next state of both tag maps,
which gives the same answer because a PUSH follows a write of DESC0 by at
least three cycles.

============== ==================================================================
Cycle          Action
============== ==================================================================
setup          none
first access   address decode, read data, command and write data registered
response       ``pready_o`` and ``pslverr_o``, the write takes effect
============== ==================================================================

Push and checks
~~~~~~~~~~~~~~~

A PUSH that is not refused copies the staged descriptor into the descriptor
queue with the header and state of its profile sampled in the response cycle.
A job whose profile is not valid enters with a profile error and no lock. A job
whose profile is valid pulses ``prof_lock_o`` and enters with ``locked`` set,
marked as being checked. The configuration checks run in three cycles, and the
head of the queue is not offered to the input stage while its checks run.

===== ======================================================================
Cycle Work
===== ======================================================================
p     iter_cap, scale, offset and rescale tests, Pc >= kb and N_in = 0;
      kb - Pc, nb - Pc and N_in + F registered
p + 1 (kb - Pc) * Z and (nb - Pc) * Z registered
p + 2 F >= (kb - Pc) * Z and N_in + F > (nb - Pc) * Z; the verdict is written
      into the entry
===== ======================================================================

The next command completes at least three cycles after a push, so a second
push never meets a check in progress and an abort never meets a job whose
error is still unknown.

Descriptor queue
~~~~~~~~~~~~~~~~

``atd_ldpc_desc_queue`` holds the 16 jobs in flops that collapse towards the
head at index 0. In the cycle of ``abort_valid_o`` each entry compares its tag
with the aborted tag, and a queued job without error that matches is removed at
once, the entries above it moving down by one. A head taken by the input stage
in that cycle is left to the input stage, which applies the abort itself. The
removal, the hand-over of the head and an append can fall in one cycle.
The tag and valid bit of every entry leave the unit straight from the flops,
on ``queue_tags_o`` and ``queue_valid_o``, for the input stage's framing.

The record of an aborted queued job (aborted, 0 iterations, counts of 0) goes
into a 16-entry queue that has the first claim on the completion queue. It
enters the completion queue in the cycle after the abort unless the completion
queue is full, and the tag becomes reserved in the abort cycle. A record that
waits keeps its place among the 16 jobs of the descriptor queue, so a PUSH is
refused as full when the queued jobs and the waiting records of aborted jobs
add up to 16. The two can differ only while the completion queue is full.

Completion queue
~~~~~~~~~~~~~~~~

The completion queue is an ``atd_fifo`` of 16 records without the profile and
lock fields. It takes one record a cycle in this order of priority:

======================== ================================================
Source                   Ready
======================== ================================================
aborted queued jobs      room in the queue
input stage (``in_cpl``) room and no record of an aborted queued job
output stage             room and neither of the others valid
======================== ================================================

A record entering the queue clears its tag in the unfinished map and, when its
``locked`` field is set, pulses ``prof_unlock_o`` for its profile. A CPL_POP
and an entry in the same cycle both take effect, and a record offered to a full
queue waits.

Tag maps
~~~~~~~~

Two maps of 256 bits hold the tag state. A tag is unfinished from its push
until its record enters the completion queue. A tag is reserved by
``reserve_valid_i`` from the input stage and by the abort of a queued job, and
the reservation ends with ``release_valid_i`` or a write to TAG_RELEASE. A
reservation and a release of the same tag in one cycle leave the tag reserved,
because the released packet is older than the job that made the reservation.
STATUS bit 10 is the OR of the unfinished map.

Profile commands
~~~~~~~~~~~~~~~~

Writes to PROF_HDR0, PROF_HDR1, PROF_DATA and PROF_VALIDATE become one-cycle
pulses to the profile store in the response cycle, with the profile, the entry
index and the write data. Each is refused from ``prof_locked_i`` and
``prof_state_i`` of that cycle, so a lock released by a record in the cycle
before no longer refuses it. PROF_DATA increments the index of PROF_ADDR after
an accepted write. PROF_HDR0 and PROF_HDR1 read the header of the profile that
PROF_ADDR names, straight from ``prof_hdr_i``.

Interrupt
~~~~~~~~~

STRAY and PROF_DONE are sticky bits set by ``stray_i`` and ``prof_done_i``, and
CPL is the non-empty flag of the completion queue. ``irq_o`` is registered, so
it follows a change of IRQ_STATUS or IRQ_ENABLE one cycle later. STRAY_COUNT
saturates at 2^32 - 1.

Profile store
-------------

The profile store ``atd_ldpc_prof`` holds each of the four profiles in its own
512 x 16-bit one-read-one-write memory and a header register, so that a
validation of one profile and the entry fetch of a job that decodes with
another do not compete for a port. The register file checks each command
before it passes it on, and the store carries it out as given: a header write (PROF_HDR0 or
PROF_HDR1 layout), an entry write at an index, or a validation. A header or
entry write makes the profile invalid at once and leaves its rule code alone.

The memory's read port serves the validation while the profile validates and
the controller's entry fetch otherwise. The fetched entry is valid in the cycle
after ``fetch_re_i``. Assertions check that a fetch only reads a profile that
is valid and locked, and that no write reaches a locked or validating profile.

Validation
~~~~~~~~~~

A validation copies the header into its own register and runs the rules of the
specification in order, one entry a cycle. Rules 6 to 10 of each entry are
formed from registered values only: the entry, the 72-bit map of the columns
seen in the current layer, the degree so far and the number of layers closed.
The map and the degree are cleared at each last flag. The first failing rule
is kept, and the entries that follow are still read, so the verdict of a
profile whose header passes always comes E + 5 cycles after the write.

===== ======================================================================
Cycle Action
===== ======================================================================
0     write to PROF_VALIDATE, header copied, the profile reads validating
      from cycle 1
1     rules 1 to 5 on the copied header
2     verdict when the header fails, otherwise the entry reads start
3 + e read of entry e
4 + e entry e registered from the memory
5 + e rules 6 to 10 of entry e, map, degree and layer count updated
6 + e first failure kept; for e = E - 1 the verdict, with rules 11 and 10
      when no entry failed
===== ======================================================================

``done_o`` is high in the verdict cycle, which is the last in which the profile
reads validating. A push in that cycle therefore still sees a validating
profile. The new state and rule code are visible from the next cycle.

Locks
~~~~~

Each profile has a 6-bit count of the unfinished jobs that lock it, raised by
``lock_i`` at a push and lowered by ``unlock_i`` when the job's record enters
the completion queue. Both may come in one cycle. The profile reads locked
while its count is not zero. The count cannot overflow, because there are never
more unfinished jobs than the descriptor queue and the units behind it hold,
and assertions check both limits.

Input stage
-----------

The input stage ``atd_ldpc_in`` takes one job at a time from the register file,
claims a free APP buffer for it and writes the buffer one column word a cycle
from the job's packet. It is split into the framing unit
``atd_ldpc_in_frame``, which frames, conditions and counts the beats, and the
packer ``atd_ldpc_in_pack``, which builds the column words. A four-beat queue of
conditioned beats lies between them, so the framing of a packet never waits for
the packer.

=========== ====================================================================
State       Action
=========== ====================================================================
idle        ``job_ready_o`` high while no record of an aborted job waits
prep        (kb - Pc) * Z registered for the packer
claim       waits for a free buffer and claims the lowest free one; framing and
            packer start in that cycle, and ``load_start_o`` follows in the next
load        the packet is framed and the buffer written
token       the job waits for the token register
abort       ``load_cancel_o`` when a buffer was claimed, the record registered
=========== ====================================================================

``load_start_o`` and ``load_buffer_o`` leave flops, so that no abort compare
reaches them. The buffer leaves the free state a cycle after the claim, which
is harmless because the stage claims again only after it has taken the next
job.

A job with an error goes from idle to token and takes no input, and its tag is
reserved in the cycle after it is taken. A loaded job moves into the token
register in the cycle of its last write, in which ``load_done_o`` is high, when
the register is empty or handed over in that cycle. The token register holds
one job for the decode controller, so the next job can be taken and claim a
buffer while the previous one waits there.

The token is offered on ``loaded_valid_o`` only in a cycle that follows a cycle
in which ``loaded_ready_i`` was high and no token was offered. The controller
stays ready until it takes a token, so every offer is taken in its first cycle
and the token never changes while it is offered. A token that waits for a busy
controller is offered in the second cycle in which the controller is idle, one
cycle later than a plain valid and ready hand-over would allow.

Framing
~~~~~~~

Beats enter a two-entry ``atd_fifo``. ``s_axis_tready_o`` is formed from flops
only. It is high while the stage waits for or takes a job's packet, and while
it holds no job and none is offered, so that the first beat of a packet is not
accepted for a job that waits for a buffer or for the end of the previous load.
It is also low while a beat with TLAST is in the buffer, which keeps the next
packet out until the end of the current one has been framed, and while the
buffer holds two beats or the buffer and the beat queue together hold four. A
beat in the buffer therefore always finds room in the beat queue, and while a
job waits for or takes its packet every accepted beat is framed in the cycle in
which it reaches the head of the buffer, at most two cycles after its
acceptance, or later by the cycles of abort writes. The framing follows the
specification's rules for the beat at the head, one beat a cycle.
The TID of that beat is compared in the same cycle with the tags of the valid
entries of the descriptor queue. An entry that an abort removes in that cycle
still matches, which does no harm because no beat is framed in a cycle of
``abort_valid_i``.

========= ===================================================================
State     Beat at the head
========= ===================================================================
idle      TUSER high is held, any other beat is a stray
wait      TUSER high with the job's tag starts the packet; TUSER high with a
          queued tag ends the packet as lost and stays; any other is a stray
packet    TUSER high ends the packet early and stays; TUSER low with the job's
          tag is taken; any other is a stray
========= ===================================================================

The packet ends with the beat that holds LLR N_in - 1, with an earlier TLAST or
with a beat that cuts it, and the framing then returns to idle. The idle rules
also discard the beats that follow a last beat without TLAST, so no separate
discard state is needed. A stray pulses ``stray_o`` one cycle later, and a
stray with TLAST also pulses ``release_valid_o`` with its TID. In a cycle of
``abort_valid_i`` no beat leaves the buffer, whatever the tag.

A taken beat is rescaled and saturated as it is pushed into the beat queue with
its number of LLRs (16, or fewer in the last beat, whose lanes past N_in are
zeroed). Its saturated and erased lanes are registered with it and added to
the counts in the next cycle. When a packet ends early or is lost, the fill,
N_in less 16 for every beat taken, is added to the erased count in the cycle
after the end.

Packing
~~~~~~~

The packer walks the codeword positions in order and writes each column word
exactly once, in increasing column order. Its planner decides in each cycle
what goes into the word being built, and its placer builds the word one cycle
later, so that the wide lane multiplexers are driven from flops.

============== ===============================================================
Step           Action
============== ===============================================================
punctured      columns 0 to Pc - 1, one zero word a cycle
beat           the rest of the beat at the head of the queue is placed from
               lane ptr; the word is written when it is full
zero           the packet has ended and the queue is empty; zeros up to the end
               of the word, or up to the first filler
boundary       the beat or the zeros reach the first filler: the LLRs before it,
               then M up to the end of the word, which is written
filler         the words between the boundary word and column kb, M in every
               lane, one a cycle
============== ===============================================================

For Z of 16 or more a beat is placed whole, and the lanes past the end of the
word go into a 16-lane overflow register that starts the next word, so one beat
is taken every cycle. At the boundary the lanes of the beat after the first
filler also go into the overflow register, for column kb. For Z below 16 a step
never runs past the end of the word and a beat is taken over several cycles.
The planner tracks the number of LLRs still due before the first filler, which
starts at (kb - Pc) * Z - F, and no boundary step is made when F is 0. The
input therefore waits only while punctured and filler words are written, and
for Z below 16 while a beat is spread over several words.

======= ================================================================
Cycle   Beat taken in cycle c
======= ================================================================
c       framed, conditioned and pushed into the beat queue
c + 1   planned at the earliest; its saturated and erased lanes added to
        the counts
c + 2   placed into the word register
c + 3   the word is written with ``load_we_o``
======= ================================================================

Channel values leave the word register sign-extended to L + 2 bits, and lanes
at and above Z are zero.

Abort
~~~~~

An abort of the job's tag in the prep, claim or load state before the end of
the packet stops the packer and clears the beat queue in its cycle t, and no
word is written after cycle t. In cycle t + 1 the unit pulses
``load_cancel_o`` if it had claimed a buffer and ``reserve_valid_o``, and
registers the record with the counts of every beat taken up to cycle t - 1,
which is offered on ``cpl_o`` from cycle t + 2. The next job is taken only
after the record has been accepted. A job taken in the cycle of an abort of its
tag is aborted in the same way with counts of 0. An abort after the end of the
packet sets ``aborted`` in the token, while the words are still being written,
while the job waits in the token state or in the token register before it is
offered. An abort in the cycle of the offer is applied by the controller, which
takes the token in that cycle.

Checks
~~~~~~

The unit asserts that the beat queue has room for every beat taken, that the
buffer and the queue never hold more than four beats, that no beat is taken
past the job's last beat, that the packer writes only columns below nb and only
while its job loads, that every overflow and boundary stays within the next
word, that the last word is written only after the packet has ended, that
the controller takes the token in the cycle of the offer, and that the token
and the record stay stable while they are offered.

APP buffers
-----------

``atd_ldpc_app`` holds the two APP buffers, each an ``atd_ram_1r1w`` of 72
words of ``LANES`` x (L + 2) bits addressed by column block. Each buffer has
its own state, and the state decides which unit reaches its ports.

=========== ============================================ =================================
State       Entered with                                 Owner
=========== ============================================ =================================
free        reset, ``load_cancel_i``, ``dec_end_i`` with none
            ``dec_free_i``, ``drain_done_i``
loading     ``load_start_i``                             input stage, writes
loaded      ``load_done_i``                              none
decoding    ``dec_start_i``                              layer processor, reads and writes
draining    ``dec_end_i`` without ``dec_free_i``         output stage, reads
=========== ============================================ =================================

The write port takes the input stage's writes while the buffer loads and the
layer processor's otherwise, and the read port takes the output stage's reads
while it drains and the layer processor's otherwise. The layer processor's
enables reach a buffer only when ``dec_buffer_i`` names it, and the output
stage's only when ``drain_buffer_i`` names it. ``buf_free_o`` is the free state
of each buffer. The read data of each port is steered by the buffer that the
port read last, so it arrives in the cycle after the read enable and stays until
the next read of that port.

Assertions check that only the owner of a buffer writes or reads it, that each
command names a buffer in the state it leaves, and that every change of state
is one of the transitions in the table.

Decode controller
-----------------

The decode controller ``atd_ldpc_ctrl`` takes the input stage's tokens one at a
time, owns the decoding buffer from ``dec_start_o`` to ``dec_end_o``, reads the
job's profile entries and issues one entry a cycle to the layer processor when
no hazard or resource limit holds it back. It counts iterations, takes the stop
decision and hands an ``ldpc_done_t`` token to the output stage. It holds no
second job: a loaded job waits in the input stage until the controller is
idle, and the input stage marks an abort that meets it in ``token.aborted``.

=========== ===================================================================
State       Action
=========== ===================================================================
idle        ``loaded_ready_o`` high; a taken token with an error goes to end
start       ``dec_start_o`` for one cycle, first entry read from the profile
run         entries issued in table order up to entry E - 1
drain       the iteration runs out, then the stop decision
abort       no issue, ``suppress_o`` high until every issued entry has retired
end         ``dec_end_o`` and the done token, once the done register is free
=========== ===================================================================

``cfg_o`` and ``dec_buffer_o`` come from the token register, which is loaded
when a token is taken, so both are stable while the job decodes. A job with an
error never starts and leaves with result configuration or profile error and
every count 0.

Entry fetch and issue
~~~~~~~~~~~~~~~~~~~~~

Entries are read from the profile store into a four-entry prefetch FIFO. A
read is made while the FIFO entries and the read in flight number fewer than
four, so the read enable does not depend on the fetch decision, and the FIFO
still passes one entry a cycle. The read index wraps from E - 1 to 0, so the
entries of the next iteration are already waiting when an iteration drains.
The entry at the head of the FIFO is in the fetch stage. Layer, position and
entry index are counted as entries leave the FIFO, which they do in table
order.

===== ==========================================================================
Stage Action
===== ==========================================================================
P     ``fetch_re_o`` with the entry index, ``fetch_entry_i`` in the next cycle
      into the prefetch FIFO
F     head of the FIFO: scoreboard test of its column, Q FIFO and finalize
      queue room, iteration window; when all pass, the entry leaves the FIFO,
      its column bit is set and the entry is registered
R0    ``issue_valid_o`` with ``issue_o`` from that register
===== ==========================================================================

The first entry of a job is read in the fourth cycle after its token is taken.

Scoreboard
~~~~~~~~~~

The scoreboard holds one bit per column block. An entry passes F only while the
bit of its column is clear, and the pass sets the bit in the same cycle, so the
next entry already sees it even when it is the next layer's first entry on the
same column. A retire clears the bit of ``retire_column_i``, and the F test
also passes when the retire of the entry's column is in the same cycle. The
read of that column then falls in the cycle after the APP write, never in the
cycle of the write, in which the one-read-one-write memory would still return
the old word. Each column appears at most once in a layer, so every read sees
the words written by every earlier layer.

Read-side stalls
~~~~~~~~~~~~~~~~

Besides the scoreboard, F holds an entry back for three reasons.

* Q FIFO: the entries that have passed F and not yet retired are counted, and
  an entry passes only while fewer than 64 are counted or a retire is in the
  same cycle.
* Finalize queue: the layers whose first entry has passed F and that the layer
  processor has not yet reported with ``layer_write_i`` are counted. A layer's
  first entry passes only while fewer than two are counted or a
  ``layer_write_i`` is in the same cycle.
* Iteration drain: after entry E - 1 has passed, the next iteration waits
  until no entry is unretired, no layer waits for the write side and every
  layer that started has given ``check_valid_i``. The stop decision is taken in
  that cycle, and when decoding goes on, the first entry of the next iteration
  passes F in the same cycle.

The wire ``hazard_wait`` is high in each cycle in which the head of the FIFO
is in the issue window and its column bit holds it back, whatever the other
limits. Nothing in the controller reads it, so synthesis removes it. The
throughput test counts it, and puts the other cycles without an issue down to
the first of the limits above that holds.

Stop decision
~~~~~~~~~~~~~

During an iteration ``check_fails_i`` is summed into a 13-bit count and
``retire_changed_i`` is collected into one flag. At the decision after
iteration t, the iteration converged when the count is 0 and the flag is clear.
The job ends with result converged when stop_en is set and the iteration
converged, with result cap reached when t equals iter_cap, and goes on
otherwise. The done token gives t, the converged test of iteration t and its
count of failed checks. The count and the flag are cleared for the next
iteration.

The cycle count starts in the first cycle in which an entry of the job is read
and ends with the decision that ends the job, both counted, or with the last
cycle of an abort run-out. It saturates at 2^24 - 1.

Abort
~~~~~

An abort of the job's tag applies from the start cycle until the decision that
ends the job. In its cycle no entry passes F, and from the next cycle
``suppress_o`` is high, no entry is read and no entry is issued. A layer that
was partly read when ``suppress_o`` rose is closed by the layer processor. The
controller waits until every issued entry has retired, every started layer has
been reported by ``layer_write_i`` and every check by ``check_valid_i``, and
then gives ``dec_end_o`` with ``dec_free_o``. ``suppress_o`` stays high up to
and including that cycle, and the next token is taken no earlier than the
cycle after it. The done token has result aborted, the iterations completed
before the abort, the failed checks of the last of them (0 when none) and
converged 0. An abort that meets a non-final decision counts that iteration as
completed.

A token with ``aborted`` set, or taken in the cycle of an abort of its tag,
starts and ends at once: ``dec_start_o`` in the start cycle, ``dec_end_o`` with
``dec_free_o`` two or more cycles later, no entry read and 0 iterations. The buffer
then ends free. A job with an error ignores aborts.

Completion bound
~~~~~~~~~~~~~~~~

Let X be the cycle of an iteration's first read and W(i) the cycle of the last
APP write of layer i, of degree d(i). The write side takes the layers in order
and writes a layer's d(i) entries in consecutive cycles, the first of them 9
cycles after the layer's last read or in the cycle after W(i - 1), whichever is
later. After W(i - 1) every column of layer i is free, no earlier entry is in
flight and no earlier layer waits, so layer i is read by W(i - 1) + d(i) at the
latest, and

* W(0) = X + 2 d(0) + 7;
* W(i) <= W(i - 1) + 2 d(i) + 8.

Summed over the layers, the last write of the iteration is at most
X + 2E + 8 mb - 1. The checks arrive by the last write, the decision follows in
the next cycle and the next iteration reads in the cycle after that, so an
iteration takes at most 2E + 8 mb + 1 cycles. With a distance of D cycles from
a layer's last read to its first write the bound is 2E + (D - 1) mb + 1, within
the specification's 2E + 16 mb + 32 for any D up to 17. The job adds 4 cycles
from the token to its first read and 1 from the final decision to
``dec_end_o`` and the done token, which is valid in the cycle after.

Checks
~~~~~~

The unit asserts that no entry is issued while its column has a read without a
retire (checked against a separate record of issues and retires), that no
entry is issued while ``suppress_o`` is high or after an abort, that at most 64
entries are unretired and at most two layers wait, that no retire,
``layer_write_i`` or ``check_valid_i`` arrives without a matching issue, and
that every issued entry has retired when ``dec_end_o`` is given.

Layer processor
---------------

The layer processor ``atd_ldpc_lpu`` works on ``LANES`` check lanes and takes
one entry, a circulant of Z lanes, per cycle. Its read side
(``atd_ldpc_lpu_read``) rotates the column word, forms Q and runs the min
finder. The finalize stage (``atd_ldpc_lpu_final``) scales the layer's record,
writes it into the check memory and queues it. The write side
(``atd_ldpc_lpu_write``) forms the new APP values and writes them back. Both
sides run at once, the write side on an earlier layer, and the write side never
stalls.

Both rotations use ``atd_ldpc_rotate``. It takes the shift s a cycle ahead of
the word, so that the shift amounts leave flops, and returns
out[r] = in[(r + s) mod Z] for r < Z and 0 for r >= Z two cycles after the word.
It forms a rotation down by s and one up by Z - s, each split over the two
stages, and merges them by lane. The write side rotates by (Z - s) mod Z.

Pipeline
~~~~~~~~

===== ==========================================================================
Stage Operations
===== ==========================================================================
R0    APP read of the column, check-memory read at the layer's first entry and
      sign-memory read of the entry (neither in a job's first iteration), shift
      amounts registered for the rotator
R1    rotation by the low shift bits, choice of the R_old magnitude by idx and
      its sign
R2    rotation by the high shift bits and merge, R_old negated
R3    Q = sat(A - R_old) with its magnitude clipped to 2^L - 1, hard decision
      and zero test of A
R4    push of Q and the hard decision of A into the Q FIFO, Q signs into the
      sign memory, min finder, parity and check accumulation; the min finder's
      next min1 and min2 are scaled into flops of the finalize stage
F     after the layer's last entry: the record into the finalize queue, first
      level of the failed-check count, check-memory write of the record in the
      next cycle
W0    Q from the head of the Q FIFO, R_new and the new APP value
W1    rotation by the low shift bits, change test of each lane
W2    rotation by the high shift bits and merge, change flags combined
W3    APP write and retire
===== ==========================================================================

The record of a layer is handed to the write side in the cycle before its first
W0, bypassing the finalize queue when it is empty, so W0 of the
first entry can follow F by one cycle. Without waits an entry at position k of
a layer of degree d is then written d + 8 cycles after its read, because its
read is d - 1 - k cycles before the last read of the layer, F is five cycles
after that and W3 is k + 4 cycles after F. A wait for the write side to finish
an earlier layer adds to this distance. The unit adds no stage to the
distance assumed by the completion bound.

The scaling is a cycle ahead of F so that a record handed over in F leaves
flops, with no path from the read side or ``cfg_i`` through the scaling to
the write side within the cycle. It uses the settings of R4 of the layer's last
entry, which are the job's, because the controller holds ``cfg_i`` while any
entry of the job is in flight.

``layer_write_o`` is high in W0 of a layer's first entry, three cycles before
its first retire. ``check_valid_o`` is high three cycles after F, at least two
cycles before the layer's last retire, with the failed checks of lanes r < Z.

Storage
~~~~~~~

=================== ================================== ============================
Store               Size                               Use
=================== ================================== ============================
check memory        48 x ``LANES`` x (2L + 6)          S(min1), S(min2), idx and p
                                                       of each layer, written in
                                                       F + 1, read in R0
sign memory         512 x ``LANES``                    sign of Q of each entry,
                                                       written in R4, read in R0
Q FIFO              64 x ``LANES`` x (L + 3)           Q and the hard decision of
                                                       A, with 64 x 19 bits of
                                                       column, shift and position
                                                       in flops
finalize queue      2 records                          finalized layers waiting
                                                       for the write side, a packed
                                                       array in flops
write-side record   1 record                           the layer being written
=================== ================================== ============================

The Q FIFO is read two entries ahead, into the RAM output and a head register,
so W0 starts from flops. The controller keeps at most 64 entries unretired and
issues a layer's first entry only while fewer than two earlier layers wait for
the write side, so neither the Q FIFO nor the finalize queue can overflow.

Abort
~~~~~

While ``suppress_i`` is high every entry that reaches W3 retires without its
APP write. When ``suppress_i`` rises while a layer is partly read, the unit
closes that layer as though its last issued entry ended it. The layer is then
finalized and written out like any other, with ``layer_write_o`` and
``check_valid_o`` given for it, so that every issued entry retires. The check
memory keeps the partial record, which no later job reads, because the first
iteration of a job reads neither the check memory nor the sign memory.


Output stage
------------

The output stage ``atd_ldpc_out`` takes the controller's tokens one at a time
and in order. A token whose result is converged or cap reached has a packet.
The stage works out the packet length B from the job's header and descriptor
in two cycles (a product, then the fillers taken off), sends the hard beats and
then, with soft_en, the soft beats, and hands the status record to the register
file once the last beat has transferred. Any other token yields the record
alone. The next token is taken after the record has been accepted.

Each phase reads column words 0, 1, ... of the job's buffer and feeds their
lanes into a gearbox, as bits for hard beats and as 8-bit saturated values for
soft beats. A phase is a sequence of steps. A step reads at most one word and
sends at most one beat (128 bits or 16 values). A word carries Z lanes, or
fewer for the word holding bit B - 1, and the lanes past them are cleared, so
no bit at or past B reaches a beat whatever the buffer holds there. The hard
phase reads a word every step. The soft phase reads a word only while less than
one beat is held, so with Z of 16 or more it sends a beat every step. A final
step without a read sends the last, partly filled beat. The buffer is read once
for each phase and freed (``drain_done_o``) in the cycle in which the data of
its last read arrives.

Pipeline
~~~~~~~~

===== ==========================================================================
Stage Operations
===== ==========================================================================
I     step: buffer read, fill count, beat decision, FIFO entry reserved
R     read data: lane mask, hard decisions placed by a multiple of 16 bits;
      soft values saturated to -127 .. 127 and masked
S     hard bits placed by 0 to 15 bits, soft values by 0 to 15 values
M     merge with the bits or values held, beat into the output FIFO
===== ==========================================================================

The fill count, the number of bits or values held after a step, is kept in I,
so that every later stage works from flops and the placement needs no wide
shifter in one cycle. A hard word lands behind at most 127 held bits and a soft
word behind at most 15 held values. M keeps the remainder: at most 127 bits or
``LANES`` - 1 values.

A step is taken only while one of the six entries of the output FIFO can be
reserved for it, so the pipeline does not stall and a beat can leave four
cycles after its step. The FIFO drives the stream, TID comes from the token and is
stable through the packet, TUSER marks soft beats and TLAST the last beat. With
a sink that never stalls, a packet of W words takes W steps for the hard beats
and, with soft_en, the larger of W and ceil(B / 16) for the soft beats. The
record is offered five cycles after the last step, nine cycles more than the
steps after the token was taken.

Storage
~~~~~~~

================== ======================================= ======================
Store              Size                                    Use
================== ======================================= ======================
token              one ``ldpc_done_t``                     the job being drained
hard path          ``LANES`` + 112, ``LANES`` + 127 and    placed bits in R and
                   127 bits                                S, bits held in M
soft path          8 x ``LANES``, 8 x (``LANES`` + 15) and values in R and S,
                   8 x (``LANES`` - 1) bits                values held in M
output FIFO        6 x 130 bits                            beats with TLAST and
                                                           TUSER
================== ======================================= ======================
