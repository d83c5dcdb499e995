Athos-TDEC architecture
=======================

Athos-TDEC runs P radix-2 sliding-window SISO engines over one block at a
time. The engines share two extrinsic memories, X and Y, each cut into P banks
by segment, through a read network and a write network with per-bank queues.
Blocks are depunctured into a double-buffered channel memory, so the next block
loads while the current one decodes, and decisions leave from a
double-buffered output buffer, so a packet drains while the next job decodes.
The block has one clock and one reset, so there is no clock-domain crossing.

Block diagram
-------------

::

              APB4                                    irq_o
               |                                        ^
        +------v------+  jobs   +-------------+  loaded jobs  +----------------+
        |  atd_regs   |-------->| atd_in_stage|-------------->| atd_iter_ctrl  |
        |  queues,    |<--------+ depuncture, |               | halves, stop,  |
        |  registers  |  status | chan memory |<--release-----| barrier, crc   |
        +------+------+         +------+------+               +---+-------+----+
               | table port            | steps, tails             | half  | packet
        +------v------+         +------v---------------------+    | cfg   | request
        |  atd_ilv    |-------->|  atd_siso x P              |<---+       |
        |  two tables | address |  window buffers, ACS,      |            |
        +-------------+         |  LLR trees, boundary store |            |
                                +---+--------------------+---+            |
                                    | reads, writes      | units          |
                             +------v------+      +------v---------+      |
                             |  atd_xmem   |      | atd_out_stage  |<-----+
                             |  X, Y banks |      | output buffer  |---> AXI4-Stream out
                             |  networks   |      +----------------+
                             +-------------+
   AXI4-Stream in ---> atd_in_stage

Units
-----

================ ==================================================================
Module           Job
================ ==================================================================
atd_regs         APB4 register file, descriptor queue, completion queue, tag map,
                 table locks, interrupt, abort of queued jobs
atd_in_stage     stream framing by tag, conditioning, depuncturing, counts,
                 channel memory (two buffers of P banks) and tail registers
atd_ilv          two interleaver tables banked by segment, load and validation,
                 natural and interleaved address generation for every engine
atd_siso         one engine: window buffers, acquisition, forward and backward
                 recursion units, LLR trees, extrinsic datapath, boundary store
atd_xmem         memories X and Y, read network with tagged responses, write
                 network with per-bank queues and commit counting
atd_iter_ctrl    per-job sequencing of half-iterations, barrier, stop rules, CRC
atd_out_stage    output buffer (two halves of P banks) and the output stream
atd_seg_calc     segment length and active engine count by compare-and-subtract
================ ==================================================================

RAMs sit behind ``atd_ram_sp`` and ``atd_ram_1r1w``, and the reset synchronizer
behind ``atd_rst_sync``. Every shared type is in ``atd_pkg``.

Job flow
--------

A push copies the staged descriptor into the descriptor queue. The input stage
takes jobs from the queue one at a time, checks the configuration and the
table, computes the segment length, and loads the job's packet into whichever
channel buffer is free. It hands each job, loaded or failed, to the iteration
controller through a two-entry queue, so the order of completion is the order
of the queue. The iteration controller decodes a loaded job, releases its
channel buffer, asks the output stage for the packet and sends the status
record back to the register file.

Unit interfaces
---------------

All handshakes are valid/ready. Per-engine signals are unpacked arrays indexed
by engine.

Input stage to iteration controller: ``job_loaded_t`` carries the descriptor,
the error flags, the channel buffer, the segment length S, the active engine
count A and the counts. ``chan_release`` returns a buffer once the job's last
half has read it.

Iteration controller to engines: ``half_start`` is a one-cycle pulse and
``half_cfg_t`` stays stable until the next pulse. Each engine raises ``done``
when it has retired its last step and every extrinsic write and output unit it
issued has been accepted. The half ends when every engine is done and the write
network has committed K writes. ``half_abort`` stops the engines and flushes the
network.

Engine to channel memory: the engine reads step offsets of its own bank of the
buffer in ``half_cfg_t``; data returns ``ChanReadLatency`` cycles later. The
tail registers of the buffer are read directly.

Engine to interleaver unit: the engine presents a step offset within its
segment and gets, ``IlvReadLatency`` cycles later, the bank and offset of the
step's extrinsic entry: its own bank and the same offset in D1, and pi of the
step in D2.

Engine to network: a read request carries the bank, the offset and a
``rd_tag_t`` naming the window-buffer entry it fills. Responses return the tag
and always find their entry free, so the engine accepts every response. A
write request carries the bank, the offset and the word. X words use the low 10
bits, Y words add the D2 decision in bit 10.

Engine to output stage: the engine writes one ``out_unit_t`` of sixteen steps
to its own bank, at the step offset divided by 16. Each bank has one writer.

Neighbouring engines: engine p hands its end-of-segment alpha to engine p+1,
engine p+1 hands the betas at the starts of its first two windows to engine p,
and engine p+1 copies the branch inputs of its first window into engine p's
boundary buffer while it fills that window. The alpha and beta outputs to the
neighbours are driven directly from flops of the boundary store.

Window schedule
---------------

Each engine moves windows through five window buffers in a slot rotation of W
cycles. In slot s window s is filled, the acquisition runs over window s-1 in
reverse, the forward recursion runs over window s-2 and writes its alphas to
one of two alpha buffers, and the backward recursion runs over window s-3 and
produces the extrinsic values. The fifth buffer lets the reads of window s+1
issue while the responses of window s are still arriving. The rotation stalls as
a whole when the write network refuses a value.

In the macro build the window buffers, the boundary buffer and both alpha
buffers are placed in macros at every window length (``MaxFlopBits`` set to 0
on their wrappers), although most of them are smaller than the 4,096 bits up to
which the wrappers otherwise use flops. A channel, response or boundary array
takes one ``fakeregfile_32x46`` at W = 16 and 32 and one ``fakeregfile_64x64``
at W = 48 and 64, and an alpha buffer one ``fakeram7_64x256``. In flops even the
smallest of them, the 16-word response array, takes 1,007 cells and 140 µm²
(``make synth SYNTH_DESIGN=atd_ram_1r1w VERILOG_TOP_PARAMS="Depth 16 Width
11"``), against 210 µm² for a ``fakeregfile_32x46`` with its 2 µm halo. The
area is close and the cells decide, because the engine's cell count is what
keeps it from being laid out. At its defaults the engine synthesizes to 80,393
cells and 16 macros, against 123,412 cells and 5 macros with these buffers in
flops, and at the sizes of the layout build to 84,777 cells and 13 macros,
against 140,096 cells and none (``make synth SYNTH_DESIGN=atd_siso``, the
second with ``VERILOG_TOP_PARAMS="NumEngines 2 WindowLen 16 LlrWidth 5
MaxBlockLen 64"``). At the slow corner before placement the worst setup slack
of the engine at its defaults was +223.4 ps, against +193.7 ps with the buffers
in flops. Since the recursion unit registers its ports it is +253.4 ps at 81,041
cells. The worst path from a macro output has +753.2 ps, so the macros' 218 ps
clock-to-output is not critical. The window buffers keep the read hold
flops, because a
recursion unit that reads a word just before a stall takes it only when the
rotation moves on.

The add-compare-select loop keeps the selected maximum and the max* correction
of each state in separate registers. The next step adds metric, correction and
branch metric through a carry-save stage and computes the candidate difference
from the same registered operands, so one carry-propagate add closes the loop.
Metrics are 14 bits with modulo normalization.

A recursion unit (``atd_acs``) registers its own inputs and outputs, so that
its loop is the only long path when it is laid out alone. The branch inputs,
the configuration and every output meet one of the registers below directly,
and the start vector and the strobes pass only through the load selection of a
register.

========================== =================== ================================
Register                   Loaded              Read by
========================== =================== ================================
``branch_q``               on the enable       the step, the boundary copy
                                               (acquisition) and the LLR leaves
                                               (backward)
``sel_q``, ``max_log_q``   every cycle         the step
``metric_q``               on a load or a step the alpha buffers (forward) and
                                               the LLR leaves (backward)
``cap_q``                  on ``cap_i``        the backward start vector
                                               (acquisition) and the boundary
                                               store (forward and backward)
========================== =================== ================================

The acquisition and forward branch metric units leave their sum stage
unregistered, because the recursion unit's ``branch_q`` is that stage. The
backward unit runs one stage behind the acquisition, so its branch metric unit
keeps its own output register in front of ``branch_q``. ``cap_i`` is raised
with the last step of a window in the acquisition and backward units, and with
the final step of the segment in the forward unit of every engine but the last.
The boundary store converts a captured vector in the cycle after the strobe.

The copies of the trellis selects and of the max-log flag have no reset. They
hold the new half's values from the third cycle after ``half_start``, and the
rotation starts in the fourth at the earliest. The assertion
``StepOnSettledConfig`` checks that no step sees a stale copy.

Engine stall
------------

The rotation of an engine advances on a single enable. The step tokens, the
branch metric units, the three recursion units, the alpha buffers, the LLR
trees and the extrinsic datapath all hold while it is low. The window fill,
the read requests and the responses run on their own handshakes and keep
going.

The enable is decoded from registers only: the engine's run state, the count
of the four-entry write queue in front of the network, the cycle within the
slot, and a flag registered one cycle ahead that lets a slot end only when the
next window, the boundary copy and the tail metrics are ready. The write
network's ready only pops the queue and never reaches the enable in the same
cycle. An extrinsic value enters the queue only in a cycle with the enable
high, and the enable is low while the queue is full, so every value is queued
once and leaves once. The rotation stops while the queue is full and restarts
in the cycle after the network takes a value.

Output stage
------------

Each half of the output buffer has one bank per engine, and a bank word holds
one ``out_unit_t``, the sixteen decisions and sixteen soft values of a unit.
The engine writes its word through the bank's write port. The bank's single
read port serves the hard beats, the soft beats and the CRC reads. A hard beat
takes eight unit reads and a soft beat one. A read is issued only when the
output FIFO has an entry reserved for its beat, so the drain never stalls
between the read and the push.

The CRC unit reads one unit per cycle in natural order, and the output stage
finds the bank by comparing the unit index with the bank bases of the half.
The iteration controller requests a packet only after the final check of its
job, and a half is not written again until its packet has left, so the CRC and
the drain never read the same half in one cycle (assertion
``CrcReadsOtherHalf``).

Both readers take their word in the cycle after the bank read, so the banks are
built without the wrapper's read hold flops (``HoldRead`` clear). At full size a
bank is 128 words of 144 bits, which the wrapper maps onto three
``fakeregfile_128x64`` macros.

Extrinsic memory and conflict network
-------------------------------------

``atd_xmem`` holds X and Y as P banks each, bank b holding the entries of
segment b. A bank is one single-port RAM per memory, so in every cycle it can
serve one read of the memory being read and one write of the other one (D1
reads Y and writes X, D2 reads X and writes Y). In D1 each engine reads and
writes its own bank only. In D2 the interleaver sends the requests of every
engine to any bank, and the read and write networks resolve the conflicts.

Both networks take requests the same way. An accepted request is pushed into
the queue of its engine and bank, a FIFO of ReqDepth entries. A request that
finds that queue full is accepted all the same into the engine's hold
register, which is offered ahead of the engine's next request and drops the
engine's ready until the queue has room. Ready is the inverted hold flag, so it
never depends on the address of the request being offered. Every bank has a
round-robin arbiter over the heads of the P queues that address it.

Write network: the granted write is registered and written to its bank in the
next cycle. ``commit_count_o`` counts the bank writes since ``half_start``.

Read network: a read is granted only while its engine has a free entry for the
response. Every bank keeps a response queue per engine, of RspDepthOwn entries
for the engine that owns the bank and RspDepth entries for the others, and a
grant takes an entry from the moment it is made. The granted read passes an
access stage (bank enable and address) and a data stage (bank word) and is
pushed into its response queue. Every engine has a round-robin arbiter over its
P response queues, whose grant is registered onto ``rd_rsp_*_o``. The engine
accepts every response, so no response waits on the engine.

``half_abort`` empties the hold registers, queues and stages in one cycle.

======================= ===== ==========================================
Parameter               Value Use
======================= ===== ==========================================
ReqDepth                4     request queue per engine and bank, both
                              networks
RspDepthOwn             4     response queue of a bank for its own
                              engine, covers the credit loop in D1
RspDepth                2     response queue of a bank for other engines
======================= ===== ==========================================

Latency is counted from the cycle in which a request is accepted, t, to the
cycle in which a read response is on ``rd_rsp_valid_o`` or a write is on the
bank write enable.

=========================== ============= ================================= ===== =====
Path                        Unloaded      Bound                             P = 2 P = 8
=========================== ============= ================================= ===== =====
read, accepted to response  t + 5         t + P (ReqDepth + RspDepthOwn     21    75
                                          + 1) + 3
write, accepted to bank     t + 2         t + P (ReqDepth + 1) + 1          11    41
write offer held            0 cycles      P cycles                          2     8
read offer held             0 cycles      2P cycles                         4     16
=========================== ============= ================================= ===== =====

The offer rows give the longest run of cycles in which an engine's ready is
low, so an offer first refused in cycle t is taken by t plus the bound. The
read offer bound depends on neither ReqDepth nor RspDepthOwn. A hold register
is loaded only when the queue of its engine and bank is full, and its read
moves into the queue the cycle after that queue's head is granted. A full queue
was not granted in the cycle before, because it could not have taken a push
then, so the access stage holds no read of that engine and bank. If no response
entry of the pair is free, the data stage and the response queue hold them all,
and with two or more entries at least one response is in the queue when the
hold register is loaded. That response leaves within P cycles, and the head is
granted within P cycles of the entry being freed. A one-entry response queue
(RspDepth 1) adds a cycle, because its only response can still be in the data
stage. ``HeldOfferAccepted`` allows for it, but ``make formal`` proves the
bound only at the depths above, at two, four and eight engines, and shows at
two engines that it is reached.

The read bound holds for the queue depths above. It follows from the schedule
of one engine's reads to one bank: each read is granted within P - 1 cycles of
reaching the head of its queue with a response entry free, reaches its response
queue three cycles after the grant and leaves it within P - 1 cycles of
reaching the head. With two entries per response queue the stream to another
bank is limited by the entries, with four entries the stream to the own bank
by the response arbiter.
