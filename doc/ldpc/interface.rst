Athos-TDEC LDPC decoder interface specification
===============================================

The LDPC decoder ``atd_ldpc_top`` decodes quasi-cyclic LDPC codes whose base
matrix, shifts and lifting size the host loads at run time into one of four
profiles. The host describes each codeword by a job descriptor written over
APB4, the channel LLRs arrive on a 128-bit AXI4-Stream input, and the hard
decisions, with optional soft output, leave on a 128-bit AXI4-Stream output.
Every job ends with a status record in a completion queue. Decoding follows a
layered normalized or offset min-sum schedule, chosen per job. This document
defines everything that is visible at the ports. A reference model built from
it alone must match the block bit for bit on every output beat and every status
field except the cycle count.

The block has one clock and one reset and is independent of the turbo decoder.
Jobs are decoded strictly in the order in which they were pushed.

Parameters
----------

============= ================ ======= ==============================================
Parameter     Legal values     Default Meaning
============= ================ ======= ==============================================
``LANES``     32, 64, 96, 128  96      parallel check lanes, the largest lifting size
``LLR_WIDTH`` 5, 6, 7, 8       8       stored channel LLR width (L)
============= ================ ======= ==============================================

``LANES`` changes only the largest legal lifting size. L changes input
saturation and every width derived from it below.

Ports
-----

======================= ===== ======= ==========================================================
Port                    Dir   Width   Description
======================= ===== ======= ==========================================================
``clk_i``               in    1       clock, 533 MHz target
``rst_ni``              in    1       asynchronous reset, active low
``paddr_i``             in    12      APB4 address, byte address of a 32-bit register
``psel_i``              in    1       APB4 select
``penable_i``           in    1       APB4 enable
``pwrite_i``            in    1       APB4 write
``pwdata_i``            in    32      APB4 write data
``pstrb_i``             in    4       APB4 write strobes, ignored (every write is a full word)
``pprot_i``             in    3       APB4 protection, ignored
``prdata_o``            out   32      APB4 read data
``pready_o``            out   1       APB4 ready
``pslverr_o``           out   1       APB4 error
``s_axis_tdata_i``      in    128     channel LLRs, sixteen signed 8-bit lanes
``s_axis_tvalid_i``     in    1       input valid
``s_axis_tready_o``     out   1       input ready
``s_axis_tlast_i``      in    1       last beat of a packet
``s_axis_tid_i``        in    8       job tag of the packet
``s_axis_tuser_i``      in    1       first beat of a packet
``m_axis_tdata_o``      out   128     hard decisions or soft values
``m_axis_tvalid_o``     out   1       output valid
``m_axis_tready_i``     in    1       output ready
``m_axis_tlast_o``      out   1       last beat of a packet
``m_axis_tid_o``        out   8       job tag of the packet
``m_axis_tuser_o``      out   1       soft beat
``irq_o``               out   1       interrupt, level, active high
======================= ===== ======= ==========================================================

Both streams follow the AXI4-Stream handshake. A beat transfers on a rising
edge where valid and ready are both high. Once ``m_axis_tvalid_o`` is high it
stays high, with every output field stable, until the beat transfers. The APB4
port may insert wait states by holding ``pready_o`` low.

Codes
-----

The parity-check matrix H is an mb x nb array of Z x Z blocks. Block (i, j) is
either zero or the identity matrix cyclically shifted by s, 0 <= s < Z, whose
row r has its one in column (r + s) mod Z. Row i of blocks is layer i, and
column j of blocks is column block j. Codeword bit k belongs to column block
k div Z at lane k mod Z, so check r of layer i involves bit j * Z + ((r + s) mod Z)
of every column block j in which layer i has a block. The first kb column
blocks carry the information bits, and the codeword c satisfies H c = 0 over
GF(2).

LLRs and modulation
~~~~~~~~~~~~~~~~~~~

Bits are sent as BPSK with 0 mapped to +1. Every LLR is log(P(0) / P(1)), so a
positive LLR favours 0. The hard decision of a value is 1 when the value is
negative and 0 otherwise, so a zero value decides 0. Channel LLRs are
fixed-point values with one least significant bit equal to 1/4, the scale for
which the offset b and the accuracy of the decoder are stated. A source with
another scale can be adapted with the rescale field. The arithmetic does not
depend on the scale otherwise.

Profiles
--------

A profile describes one code. It has a header and up to 512 entries. An entry
names one nonzero block of H by its column block and shift, and entries are
stored layer by layer in decoding order. The last entry of each layer has its
last flag set.

================ ================================= ===============
Field            Meaning                           Legal values
================ ================================= ===============
Z                lifting size                      2 to ``LANES``
nb               column blocks                     2 to 72
mb               layers                            1 to 48
kb               information column blocks         1 to nb - 1
E                entries                           1 to 512
column           column block of an entry          0 to nb - 1
shift            shift of an entry                 0 to Z - 1
last             the entry ends its layer          exactly mb set
================ ================================= ===============

Each layer has 2 to 24 entries, and a column block appears at most once in a
layer. A block holding two shifts cannot be processed in one layer and is not
supported.

Entry order
~~~~~~~~~~~

Layers are decoded in table order, and the entries of a layer in table order.
The order of entries within a layer does not change any result, but it sets the
hazard waits and so the throughput. The recommended order sorts the entries of
layer i into three groups, kept in this order:

1. columns that also appear in layer i + 1;
2. columns that appear in neither layer i - 1 nor layer i + 1;
3. columns that appear in layer i - 1 and not in layer i + 1.

Within a group the columns are in increasing order. Layer i - 1 of layer 0 and
layer i + 1 of layer mb - 1 do not exist, so their groups are empty.

Validation
~~~~~~~~~~

A profile can be used only after it has passed validation. A write to
PROF_VALIDATE starts it. The profile reads ``validating`` from the cycle after
the write until the verdict, which is ``valid`` or ``invalid`` with the first
rule that failed. When the header passes, validation reads the entries one a
cycle and reaches its verdict between E and E + 16 cycles after the cycle in
which the write completes.
When the header fails, the verdict comes within 16 cycles. Validation applies
these checks in this order and reports the first that fails::

    rule  1  Z outside 2 .. LANES
    rule  2  nb outside 2 .. 72
    rule  3  mb outside 1 .. 48
    rule  4  kb outside 1 .. nb - 1
    rule  5  E outside 1 .. 512
    layers = 0, degree = 0, seen = {}
    for e = 0 .. E-1, with (column, shift, last) = entry e:
        rule  6  column >= nb
        rule  7  shift >= Z
        rule  8  column in seen                      (a column twice in a layer)
        add column to seen, degree = degree + 1
        rule  9  degree > 24
        if last:
            rule  9  degree < 2
            layers = layers + 1
            rule 10  layers > mb
            degree = 0, seen = {}
    rule 11  entry E-1 has no last flag
    rule 10  layers != mb

The rule code of the verdict is 0 for a profile that passed. PROF_DONE is raised
when the verdict is reached. Because a layer has at least two entries, a
profile with E = 1 always fails rule 9 or rule 11.

Any write to a profile's header or entries makes it invalid until its next
validation. Reset makes every profile invalid with rule 0. Entries that have
not been written since reset hold unknown values, and a validation that reads
them has an unknown verdict.

Locks and profile state at push
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The profile's state is sampled in the cycle in which the write to PUSH
completes. A job whose profile is not valid then (invalid or validating)
completes with a profile error and locks nothing. A job whose profile is valid
locks it from that cycle until its status record enters the completion queue,
whatever the job's outcome. While a profile is locked, a write to its header or
entries and a write to PROF_VALIDATE naming it are refused with PSLVERR and
have no effect, so a profile cannot change while a job that names it loads,
decodes or drains. A profile can be rewritten and validated while jobs that
name other profiles run.

Only one validation runs at a time. A write to PROF_VALIDATE while any profile
is validating is refused with PSLVERR. A write to the header or entries of a
profile that is validating is refused too. Writes to other profiles are
accepted while one validates.

Jobs
----

Descriptor
~~~~~~~~~~

The host writes DESC0 to DESC2 and then writes PUSH. Reserved bits are ignored
and cause no error.

========= ======= ================== =====================================================
Word      Bits    Field              Meaning
========= ======= ================== =====================================================
DESC0     7:0     tag                job tag
DESC0     9:8     profile            profile 0 to 3
DESC0     15:10   iter_cap           iteration cap, 1 to 63
DESC0     16      stop_en            stop when converged
DESC0     17      algorithm          0 normalized min-sum, 1 offset min-sum
DESC0     21:18   scale              a, 4 to 8 for normalized min-sum (factor a/8)
DESC0     25:22   offset             b, 0 to 7 for offset min-sum
DESC0     26      out_all            0 information bits, 1 the whole codeword
DESC0     27      soft_en            send soft beats
DESC0     30:28   rescale            r, two's complement, -3 to +3
DESC0     31      reserved
DESC1     13:0    n_in               N_in, LLRs in the packet
DESC1     15:14   reserved
DESC1     22:16   punct_columns      Pc, punctured leading column blocks
DESC1     31:23   reserved
DESC2     13:0    fillers            F, filler bits at the end of the information part
DESC2     31:14   reserved
========= ======= ================== =====================================================

A job has a profile error when its profile is not valid at push. Otherwise,
with the header of its profile, it has a configuration error when any of these
holds:

* iter_cap is 0;
* algorithm is 0 and scale is outside 4 to 8;
* algorithm is 1 and offset is above 7;
* rescale is -4;
* Pc > kb - 1;
* F > (kb - Pc) * Z - 1;
* N_in is 0 or N_in > (nb - Pc) * Z - F.

The field that the algorithm does not use is ignored. A job with an error is
queued like any other, takes no input, and completes in its turn with result
profile error or configuration error, 0 iterations, counts of 0 and no packet.

Queue and tags
~~~~~~~~~~~~~~

The descriptor queue holds 16 jobs. A job is unfinished from its push until its
status record enters the completion queue. A write to PUSH is refused with
PSLVERR, and nothing is queued, when the queue is full, when an unfinished job
has the same tag, or when the tag is reserved (see Input stream). A push in the
same cycle as the completion of a job with the same tag is refused.

The completion queue holds 16 records. While it is full, further completions
wait, and none is dropped. A job aborted while queued keeps its place among the
16 entries of the descriptor queue until its status record enters the
completion queue, so a PUSH can be refused as full while such records wait.
STATUS[4:0] does not count such a job.

Jobs are taken by the input stage, decoded and completed in push order. The
exception is abort, which completes a queued or loading job at once. A job
leaves the descriptor queue when the input stage takes it, so the 16 entries do
not include the job whose packet is awaited.

Input stream
------------

LLR order
~~~~~~~~~

A job with Pc punctured column blocks and F fillers has its fillers at codeword
positions kb * Z - F to kb * Z - 1. The packet carries the LLRs of positions
Pc * Z up to nb * Z - 1 in increasing order, leaving out the filler positions.
LLR n of the packet, for n = 0 to N_in - 1, is for position::

    p(n) = Pc * Z + n          when Pc * Z + n < kb * Z - F
    p(n) = Pc * Z + n + F      otherwise

The packet has ceil(N_in / 16) beats. LLR n is in beat n div 16, lane n mod 16,
at ``tdata[8*lane+7 : 8*lane]`` as a signed 8-bit value. Lanes past N_in in the
last beat are ignored.

Input conditioning
~~~~~~~~~~~~~~~~~~

Each received LLR v (signed 8 bits) is rescaled by the job's rescale field r and
saturated:

* r >= 0: t = v * 2^r;
* r < 0: t = floor((v + 2^(m-1)) / 2^m) with m = -r, so halves round up;
* y = min(max(t, -M), M) with M = 2^(L-1) - 1.

The channel value of each codeword position is then:

* y for a position that a received LLR covers;
* M for a filler position, a known 0;
* 0 for a punctured position (the first Pc * Z positions) and for a position
  past the last LLR of the packet.

The job's saturated count is the number of received LLRs with y != t. Its
erased count is the number of received LLRs with v = 0, plus the LLRs filled in
because the packet ended early (below). Punctured positions, positions past
N_in and fillers are counted by neither.

Framing
~~~~~~~

Every beat carries the job tag in TID. TUSER is high on the first beat of a
packet and TLAST on its last. Packets must arrive in push order. The input
stage takes one job at a time, in queue order, and loads its packet into a free
APP buffer. There are two buffers, so the next job loads while the current one
decodes. A job without an error that finds no free buffer waits for one before
it takes input, and counts as loading. Jobs with an error and aborted jobs take
no input.

While the stage waits for the packet of job J with tag T:

* a beat with TUSER high and TID = T starts the packet;
* a beat with TUSER high whose TID is the tag of a job in the descriptor queue,
  with or without an error, means that
  J's packet was lost: J is loaded as an all-erased packet (every received LLR
  0, erased count N_in) with its length error set, and the beat is then offered
  to the next job;
* any other beat is a stray and is discarded.

Within the packet, a beat with TUSER low and TID = T continues it, and any
other beat with TUSER low is a stray. The packet ends at the first of:

* the beat that holds LLR N_in - 1. If that beat lacks TLAST the length error is
  set, and later beats are discarded as strays, whatever their TID, up to and
  including a beat with TLAST. A beat with TUSER high ends the discard first
  and is offered to the next job.
* a beat with TLAST before LLR N_in - 1: the remaining LLRs up to N_in - 1 are
  filled with 0, counted as erased, and the length error is set.
* a beat with TUSER high, whatever its TID and including J's own tag: the same
  fill and length error, and the beat is then offered to the next job.

Stray beats are counted in STRAY_COUNT and raise STRAY. The input stage has a
two-beat input buffer. It accepts beats while a job waits for or takes its
packet, and while it holds no job and the descriptor queue offers none. While it
holds no job, a beat with TUSER high is held in the input buffer until a job can
take it, and any other beat is a stray. While a job taken from the queue waits
for a free buffer, or is still being written after its packet has ended, no
beat is accepted. After reset the stage discards beats until a first beat, and
those beats are strays. The stage takes a beat every cycle while it loads a
packet of a job with Z of 16 or more, except in cycles in which it writes words
that the packet does not cover (punctured blocks and fillers).

Tag reservation
~~~~~~~~~~~~~~~

A tag is reserved when its job ends without having taken its whole packet
(configuration or profile error, or abort before its last input beat). For a
job with an error the reservation starts when the input stage takes the job
from the queue, and for an aborted job with the abort. The reservation ends
when the input stage discards a beat with that TID and TLAST set, or when the
host writes the tag to TAG_RELEASE. A PUSH with a reserved tag is refused.

Decoding
--------

Fixed-point formats
~~~~~~~~~~~~~~~~~~~

================== ========= ============================ ==============================
Quantity           Bits      Range                        Note
================== ========= ============================ ==============================
channel value      L         -M to M, M = 2^(L-1) - 1     after conditioning
APP value          L + 2     -(2^(L+1) - 1) to 2^(L+1)-1  saturated
Q value            L + 2     -(2^(L+1) - 1) to 2^(L+1)-1  saturated
check magnitude    L         0 to 2^L - 1                 saturated, unsigned
soft output        8         -127 to 127                  saturated APP value
================== ========= ============================ ==============================

``sat_n(v)`` clips v to -(2^(n-1) - 1) .. 2^(n-1) - 1.

Layered schedule
~~~~~~~~~~~~~~~~

The decoder holds one APP value per codeword position, initialized to the
channel value. For a layer with entries e = 0 .. d - 1 in table order, column
block c_e and shift s_e, the value of lane r of entry e is
A_e[r] = APP(c_e * Z + ((r + s_e) mod Z)) for r = 0 .. Z - 1. Every lane r is one
check, and the lanes are independent. Each iteration runs the layers in table
order, and each layer runs these steps for every lane r::

    for e = 0 .. d-1:
        Rold_e = 0 in the job's first iteration, else R_e of this layer from the
                 previous iteration
        Q_e    = sat_{L+2}(A_e[r] - Rold_e)
        m_e    = min(|Q_e|, 2^L - 1)
        sq_e   = 1 if Q_e < 0 else 0

    min1 = min2 = 2^L - 1, idx = 0
    for e = 0 .. d-1:
        if m_e < min1:   min2 = min1, min1 = m_e, idx = e
        elif m_e < min2: min2 = m_e
    p = sq_0 xor sq_1 xor ... xor sq_{d-1}

    for e = 0 .. d-1:
        mag = S(min2) if e == idx else S(min1)
        R_e = -mag if (p xor sq_e) else mag
        APP(c_e * Z + ((r + s_e) mod Z)) = sat_{L+2}(Q_e + R_e)

The scaling S is chosen by the job's algorithm:

* normalized min-sum: S(x) = floor(x * a / 8), a = scale;
* offset min-sum: S(x) = max(x - b, 0), b = offset.

Every layer reads the APP values that the layers before it wrote, in the same
iteration or the previous one, so the result is exactly that of running the
layers one after another. The pipeline overlaps them without changing any
value.

Checks and stopping
~~~~~~~~~~~~~~~~~~~

While layer i runs, check r < Z of the layer fails when the XOR of the hard
decisions of A_0[r] .. A_{d-1}[r] is 1, or when any of them is 0. A write
changes a lane when the new APP value is 0 or its hard decision differs from
that of the A_e[r] it replaces.

After iteration t the job has converged when no check of iteration t failed
and no write of iteration t changed a lane. The hard decisions were then
constant through iteration t and satisfy every check, so they form a codeword,
and an all-erased block never converges. With stop_en set, a job that has
converged after iteration t ends there with result converged. Otherwise it runs
iter_cap iterations and ends with result cap reached. The status reports the
iterations run, the converged flag (the test after the last iteration run,
whether or not stop_en is set) and the number of checks that failed in the last
iteration run, counted over every layer and lane r < Z.

Output stream
-------------

Each job that completes as converged or cap reached sends one packet with TID
set to its tag. Jobs with any other result send none. The packet covers B bits:
B = kb * Z - F, the information bits, when out_all is 0, and B = nb * Z, the
whole codeword including fillers, when out_all is 1. Bit k is codeword bit k
for k = 0 .. B - 1, including the bits of punctured column blocks.

The packet has ceil(B / 128) hard beats with TUSER low, in which the hard
decision of bit k is bit k mod 128 of beat k div 128. Bits past B are 0. With
soft_en set, ceil(B / 16) soft beats follow with TUSER high, in which lane i of
beat q holds sat_8 of the APP value of bit 16q + i as a signed 8-bit value at
``tdata[8i+7 : 8i]``. Lanes past B are 0. TLAST marks the last beat of the
packet. The status record of the job enters the completion queue after the last
beat of its packet has transferred.

Status record
-------------

========= ======= ================== =====================================================
Word      Bits    Field              Meaning
========= ======= ================== =====================================================
CPL0      7:0     tag                job tag
CPL0      10:8    result             0 converged, 1 cap reached, 2 aborted,
                                     3 configuration error, 4 profile error
CPL0      11      length_error       the packet ended early, ran long, lacked TLAST
                                     on its last beat, or was lost
CPL0      17:12   iterations         iterations run, 0 to 63
CPL0      18      converged          the stop test held after the last iteration run
CPL0      31:19   reserved           0
CPL1      15:0    saturated_count    saturated received LLRs
CPL1      31:16   erased_count       erased received and filled LLRs
CPL2      12:0    failed_checks      checks that failed in the last iteration run
CPL2      31:13   reserved           0
CPL3      23:0    cycles             decoding cycles, saturating at 2^24 - 1
CPL3      31:24   reserved           0
========= ======= ================== =====================================================

The cycle count runs from the cycle in which the job's first entry is read to
the cycle in which its decoding ends, and it is for information only. A model
does not predict it, and the completion bound limits it. It is 0 for a job that
was not decoded, including a job aborted before its first read.

A job with an error, or aborted while queued, reports 0 iterations, counts of
0, failed_checks 0 and cycles 0. A job aborted while loading reports 0
iterations, the counts of the LLRs it took and length_error 0. A job aborted
while loaded or decoding reports the iterations it completed, the failed checks
of the last of them (0 when none), and the counts and length error of its
packet. Every aborted job reports converged 0.

Abort
-----

A write of a tag to ABORT aborts the unfinished job with that tag. A tag that
names no unfinished job has no effect, and so does an abort of a job with an
error. The outcome depends on how far the job has come when the write
completes:

===================== ===================================================== =================
Job                   Outcome                                               Record enters
                                                                            the queue
===================== ===================================================== =================
queued                aborted, takes no input                               within 4 cycles
loading               aborted, takes no more input                          within 8 cycles
loaded or decoding    aborted, issues no more reads, no packet              in its turn
decoding ended        not affected                                          as usual
===================== ===================================================== =================

A job is queued until the input stage takes it, and loading from then,
including while it waits for a free buffer, until its packet ends. For an
abort, the packet ends when the input stage takes the beat that ends it, so a
job whose whole packet waits in the input buffer while the job waits for a
buffer is still loading, and that beat has not been taken. It is loaded
from then until its first read, and decoding until the stop decision of its
last iteration. After that, and so while its packet drains, an abort has no
effect. When the abort meets a job in the cycle in which it moves from one of
these states to the next, the outcome is that of either state. An abort in the
cycle of the stop decision of an iteration that does not end the job counts
that iteration as completed, and an abort in the cycle of the decision that
ends the job has no effect.

An aborted queued or loading job completes at once, ahead of the jobs in front
of it, while the completion queue has room. An aborted loaded or decoding job
completes in push order. Its entries already in the pipeline run out with their
APP writes suppressed, and only then is its buffer freed and the next job
started, so the abort never changes another job's result.

A beat of the job's packet that the input stage has accepted 8 or more cycles
before the abort of a loading job, after the job was taken from the queue, has
been taken by it, and its counts include that beat. The rest of the aborted
packet is discarded as strays as it arrives, and its TLAST beat
ends the reservation of the tag. A beat with TUSER high is offered to the next
job.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. An access to an
address not listed, including one that is not word-aligned, or a refused
command, completes with PSLVERR and has no effect. Reads of write-only
registers return 0. A write to a read-only register is ignored and completes
without PSLVERR. Reserved bits read as 0. ``irq_o`` follows a change of
IRQ_STATUS or IRQ_ENABLE within two cycles of the cycle in which the change is
made, which for a register write is the cycle in which the write completes.
Every access has exactly one wait state, so ``pready_o`` is high in the second
cycle of its access phase. A read returns the register's value in the first
cycle of the access phase, the cycle before ``pready_o`` is high.

======= =============== ====== ============ =================================================
Offset  Name            Access Reset        Description
======= =============== ====== ============ =================================================
0x000   ID              RO     0x4154444C   identifier
0x004   CONFIG          RO     build        [7:0] ``LANES``, [11:8] L
0x008   STATUS          RO     0            [4:0] queued jobs, [9:5] completion records,
                                            [10] some job unfinished
0x00C   IRQ_STATUS      W1C    0            [0] CPL, completion queue not empty (read only),
                                            [1] STRAY, a stray beat was discarded,
                                            [2] PROF_DONE, a validation reached its verdict
0x010   IRQ_ENABLE      RW     0            [2:0] enables of the IRQ_STATUS causes
0x014   ABORT           WO     -            [7:0] tag to abort
0x018   STRAY_COUNT     RW     0            discarded stray beats, saturating at
                                            2^32 - 1; any write clears it
0x01C   TAG_RELEASE     WO     -            [7:0] tag whose reservation ends
0x020   DESC0..DESC2    RW     0            descriptor staging, 0x020 to 0x028
0x040   PUSH            WO     -            push the staged descriptor
0x044   CPL_POP         WO     -            remove the oldest record, PSLVERR when empty
0x050   CPL0..CPL3      RO     0            oldest status record, 0x050 to 0x05C (0 when
                                            empty)
0x060   PROF_ADDR       RW     0            [8:0] entry index, [17:16] profile
0x064   PROF_DATA       WO     -            entry: [6:0] column, [14:8] shift, [15] last
0x068   PROF_HDR0       RW     0            [7:0] Z, [14:8] nb, [22:16] mb, [30:24] kb
0x06C   PROF_HDR1       RW     0            [9:0] E
0x070   PROF_VALIDATE   WO     -            [1:0] profile to validate
0x074   PROF_STATE      RO     0            [2p+1:2p] state of profile p (0 invalid,
                                            1 validating, 2 valid), [8+p] p locked
0x078   PROF_RULE       RO     0            [4p+3:4p] first failed rule of profile p
0x07C   VERSION         RO     0x00000001   [15:0] minor release, [31:16] major release
======= =============== ====== ============ =================================================

``irq_o`` is high when any bit of IRQ_STATUS is set with its enable. A write of
1 to bit 1 or 2 of IRQ_STATUS clears it unless the cause occurs in the same
cycle, in which case the bit stays set. A write to STRAY_COUNT clears it, and a
stray beat in the same cycle is not counted.

PROF_HDR0 and PROF_HDR1 read and write the header of the profile that
PROF_ADDR[17:16] names. A write to PROF_DATA stores the entry at index
PROF_ADDR[8:0] of that profile and then increments the index, from 511 to 0.
Bits 7 and 31:16 of PROF_DATA are ignored. A write to PROF_HDR0, PROF_HDR1 or
PROF_DATA is refused when the profile is locked or validating, and the index
then stays. PROF_RULE holds the rule code of each profile's last verdict and is
not changed by writes to the profile. A write to TAG_RELEASE ends the
reservation of its tag, if there is one, and has no other effect, also when an
unfinished job has that tag.

Where requests meet
-------------------

======================================== ================================================
Requests                                 Outcome
======================================== ================================================
PUSH and the verdict of its profile's    the state before the verdict counts, so a
validation in the same cycle             profile still validating gives a profile error
PUSH of a tag and the completion of a    the push is refused
job with that tag in the same cycle
ABORT and the completion of the job in   no effect
the same cycle
a reservation of a tag and the end of    the tag stays reserved
its reservation in the same cycle
a record from an aborted queued or       the aborted job's record enters first
loading job and another record in the
same cycle
CPL_POP and a record entering the queue  both take effect; a record that enters a
in the same cycle                        full queue waits
profile write or validation and a job    refused while the job is unfinished
that names the profile
validation of one profile and decoding   independent, each profile has its own memory
with another
loading of one job and draining of an    independent, they use the two buffers
earlier one
======================================== ================================================

Completion bound
----------------

Every job completes, converged or not, within a fixed number of cycles of its
start plus the cycles in which the output sink stalls it, provided the
completion queue has room and no abort of another job is completing at the
same time.

A job starts at the latest of these cycles:

* the write to PUSH that queued it;
* the end of its packet at the input, which is the cycle in which the beat that
  holds LLR N_in - 1 or carries TLAST is accepted, or in which the first beat of
  a later packet ends it (this cycle does not apply to a job that takes no
  input);
* the cycle in which the status record of the job pushed before it enters the
  completion queue.

The job ends when its own status record enters the completion queue. With E
entries and mb layers in its profile, cap N and B output bits, the number of
cycles from start to end is at most::

    T = N * (2 * E + 16 * mb + 32) + 4 * nb + ceil(B / 128) + S + 64 + H

where S is ceil(B / 16) when soft_en is set and 0 otherwise, and H counts the
cycles from start to end in which ``m_axis_tvalid_o`` is high and
``m_axis_tready_i`` is low. An iteration reads
E entries. Every read-side wait (a hazard on a column still to be written, a
full Q FIFO, a full finalize queue and the drain at the iteration's end) lasts
only until the write side, which never stalls, has written an earlier layer, so
all waits of an iteration add up to at most E cycles plus 16 cycles a layer and
32 at its end. The term 4 * nb covers the words that the input stage writes
after the end of the packet and the drain of the buffer, and the beat terms and
64 cover the output packet and the hand-over to the completion queue. A job
with an error ends within 16 cycles of its start.

Reset
-----

``rst_ni`` is synchronized inside the block and released after two clock
edges. While the synchronized reset is active, ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``pready_o`` and ``irq_o`` are low. Reset clears both
queues, the staging registers, PROF_ADDR, the profile headers, IRQ_STATUS,
IRQ_ENABLE, STRAY_COUNT and every tag reservation, makes all four profiles
invalid with rule 0 and unlocked, and drops any job and packet in progress. No
behaviour after reset depends on RAM contents from before it, except the
verdict of a validation that reads entries not written since reset. An output
packet cut by reset is not resumed.
