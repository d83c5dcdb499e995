Athos-TDEC interface specification
==================================

Athos-TDEC decodes rate-1/3 parallel concatenated convolutional codes built from
two identical 16-state recursive systematic encoders. The host describes each
block by a job descriptor written over APB4, the channel LLRs of the block arrive
on a 128-bit AXI4-Stream input, and the hard decisions, with optional soft
output, leave on a 128-bit AXI4-Stream output. Every job ends with a status
record in a completion queue. This document defines everything that is visible
at the ports. A reference model built from it alone must match the block bit
for bit on every output beat and every status field.

The block has one clock and one reset. Jobs are decoded strictly in the order in
which they were pushed.

Parameters
----------

================= =========================== ========= ==========================================
Parameter         Legal values                Default   Meaning
================= =========================== ========= ==========================================
``NUM_ENGINES``   1, 2, 4, 8                  8         SISO engines and extrinsic memory banks (P)
``WINDOW_LEN``    16, 32, 48, 64              32        window and acquisition length (W)
``LLR_WIDTH``     5, 6, 7, 8                  8         stored channel LLR width (L)
``MAX_BLOCK_LEN`` power of two, 64 to 16,384  16,384    largest block and table length
================= =========================== ========= ==========================================

The parameters change the results only where this document says so: P changes
the segments of the schedule and L changes input saturation.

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
``m_axis_tdata_o``      out   128     hard decisions or soft LLRs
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
port inserts wait states by holding ``pready_o`` low, as given under Registers.

Code definition
---------------

Polynomials
~~~~~~~~~~~

Each job carries a feedback polynomial g0 and a feedforward polynomial g1, each
five bits, where bit i is the coefficient of D^i. g0 must have bits 0 and 4 set.
For example the pair written as octal (31, 27) in the usual notation, with the
first octal digit's top bit as D^0, is g0 = 0b10011 (1 + D + D^4) and g1 =
0b11101 (1 + D^2 + D^3 + D^4).
Here the encoder state is four bits, bit 0 the newest register value.

Encoder
~~~~~~~

An encoder starts in state s = 0. For input bit b at each step::

    fb  = parity(g0[4:1] & s)
    a   = b xor fb
    c   = (g1[0] & a) xor parity(g1[4:1] & s)
    s'  = ((s << 1) | a) & 0xF

Encoder 1 encodes u(0..K-1). Encoder 2 encodes u'(j) = u(pi(j)) for j = 0..K-1,
where pi is the job's interleaver table. Transmitted step k carries the
systematic bit x(k) = u(k), the encoder 1 parity z1(k) and the encoder 2 parity
z2(k), so z2 is indexed in the interleaved domain.

A terminated job appends four tail steps per encoder. In a tail step the input
is b = fb, so a = 0 and the state reaches 0 after four steps. Tail step t of an
encoder carries its input b and its parity c. An unterminated job has no tail.

LLRs and modulation
~~~~~~~~~~~~~~~~~~~

Bits are sent as BPSK with 0 mapped to +1. Every LLR in the block is log(P(0) /
P(1)), so a positive LLR favours 0. Channel LLRs are fixed-point values with
one least significant bit equal to 1/4. The max* correction table below is
computed for that scale.

Puncturing and stream order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job has a puncturing period T (1 to 16) and a 48-bit keep mask. Step k uses
pattern entry e = k mod T, whose keep bits are mask[3e] for x, mask[3e+1] for
z1 and mask[3e+2] for z2. Bits of entries at or beyond T are ignored. A pattern
that keeps no bit in entries 0 to T-1 is a configuration error.

The LLRs of a block are sent in this order, which defines the LLR index n:

1. for k = 0 to K-1: x(k) if kept, then z1(k) if kept, then z2(k) if kept;
2. for a terminated job, 16 tail LLRs, never punctured: encoder 1 tail steps
   t = 0 to 3 as the pair (b, c), then encoder 2 tail steps t = 0 to 3 as the
   pair (b, c).

N is the number of LLRs so defined. The packet has ceil(N/16) beats. LLR n is
in beat n div 16, lane n mod 16, at ``tdata[8*lane+7 : 8*lane]`` as a signed
8-bit value. Lanes past N in the last beat are ignored.

Input conditioning
~~~~~~~~~~~~~~~~~~

Each received LLR v (signed 8 bits) is rescaled by the job's rescale field r
(signed, -3 to +3) and saturated:

* r >= 0: t = v * 2^r;
* r < 0: t = floor((v + 2^(m-1)) / 2^m) with m = -r, so halves round up;
* y = min(max(t, -M), M) with M = 2^(L-1) - 1.

The job's saturated count is the number of received LLRs with y != t. Its
erased count is the number of received LLRs with v = 0, plus the LLRs that are
filled in because the packet ended early. A punctured position gets y = 0 and
is counted by neither. Only LLRs with index n < N are counted.

Decoding
--------

Fixed-point formats
~~~~~~~~~~~~~~~~~~~

================== ======= ======================= ===================================
Quantity           Bits    Range                   Note
================== ======= ======================= ===================================
channel LLR        L       -M to M                 after conditioning
a-priori, X and Y  10      -511 to 511             saturated
state metric       14      modulo 2^14             wraps, never saturates
boundary metric    10      -511 to 511             relative to state 0
extrinsic Le       14      -8191 to 8191           wrapped difference, never clips
a-posteriori APP   15      exact                   Lsa + Le
soft output        8       -127 to 127             saturated APP
================== ======= ======================= ===================================

``sat_n(v)`` clips v to -(2^(n-1)-1) .. 2^(n-1)-1. ``wrap(v)`` reduces v modulo
2^14 into -8192 .. 8191. All metric arithmetic is done with ``wrap``.

Branch metrics
~~~~~~~~~~~~~~

For trellis step k let Lsa(k) be the systematic-plus-a-priori LLR and Lz(k) the
parity LLR of the decoder in use (defined per decoder below). The branch from
state s with register bit a has::

    u  = a xor parity(g0[4:1] & s)
    c  = (g1[0] & a) xor parity(g1[4:1] & s)
    s' = ((s << 1) | a) & 0xF
    gamma(s, a)  = (u == 0 ? Lsa(k) : 0) + (c == 0 ? Lz(k) : 0)
    gammac(s, a) = (c == 0 ? Lz(k) : 0)

The offset this metric has against the symmetric form is the same for every
branch of a step, so it cancels.

max*
~~~~

``maxstar(p, q)``: d = wrap(p - q); m = p if d >= 0, else q; the result is
wrap(m + corr(min(\|d\|, 15))). For the log-MAP algorithm corr is the table
below, round(4 * ln(1 + exp(-d/4))). For max-log corr is 0. The algorithm is a
field of each job. ``maxstar`` is symmetric in its operands whenever
\|wrap(p - q)\| < 8192, which the spread bound below guarantees.

===== == == == == == == == == == ===== ==
d     0  1  2  3  4  5  6  7  8  9..15
corr  3  2  2  2  1  1  1  1  1  0
===== == == == == == == == == == ===== ==

Recursions
~~~~~~~~~~

Alpha k is the state metric vector before step k and beta k the one after step
k-1, so a block of K steps has alpha 0 .. K and beta 0 .. K. For each state::

    alpha[k+1](s') = maxstar over the two branches (s, a) into s' of
                     wrap(alpha[k](s) + gamma(s, a))
    beta[k](s)     = maxstar over a in {0, 1} of
                     wrap(beta[k+1](s') + gamma(s, a))

The known start vector is 0 for state 0 and -1024 for every other state. The
uniform vector is 0 for every state.

The spread of a metric vector (largest minus smallest, taken on the wrapped
differences) never exceeds 3,000 in any recursion, below a quarter of the
2^14 range, so every comparison by the sign of a wrapped difference is exact.

Extrinsic value
~~~~~~~~~~~~~~~

For step k and for u in {0, 1}, list the 16 branches with input u in order of
their start state s = 0 .. 15 (a = u xor parity(g0[4:1] & s)) and form::

    t_u[s] = wrap(alpha[k](s) + gammac(s, a) + beta[k+1](s'))

Reduce each list with a fixed tree: level 1 is maxstar(t[2i], t[2i+1]) for i =
0 .. 7, and each further level combines neighbours the same way, down to T_u.
Then Le(k) = wrap(T_0 - T_1), read as a signed value. APP(k) = Lsa(k) + Le(k),
computed exactly. The hard decision is 1 when APP(k) < 0 and 0 otherwise.

Scaled extrinsic: ``Les(k) = sat_10(floor((Le(k) * s + 8) / 16))``, where s is
the job's extrinsic scale (1 to 16, 16 meaning 1.0).

Tail metrics
~~~~~~~~~~~~

For a terminated job each decoder first forms beta K from its own encoder's
tail (encoder 1 in D1, encoder 2 in D2). beta K+4 is the known start vector.
For t = 3 down to 0, with (Lb, Lc) the conditioned LLRs of tail step t::

    beta[K+t](s) = wrap(beta[K+t+1]((s << 1) & 0xF) + gt(s))
    gt(s) = (parity(g0[4:1] & s) == 0 ? Lb : 0) + (parity(g1[4:1] & s) == 0 ? Lc : 0)

Only the a = 0 branch exists in a tail step, so no maxstar is taken. For an
unterminated job beta K is uniform.

Segments and windows
~~~~~~~~~~~~~~~~~~~~

The block is cut into segments of S = W * ceil(K / (P * W)) steps. Segment p
holds steps p*S .. min((p+1)*S, K) - 1, and A = ceil(K / S) segments are not
empty. Window m holds steps m*W .. e(m) - 1 with e(m) = min((m+1)*W, K), so
windows are aligned to W over the whole block and never cross a segment
boundary. The same cut applies in both decoders, D1 in natural order k and D2
in interleaved order j. The memories X and Y are cut the same way into P
banks, bank b holding entries b*S to (b+1)*S - 1.

Half-iterations
~~~~~~~~~~~~~~~

A job with iteration cap N runs half-iterations h = 0, 1, ..., at most 2N. Even
halves run decoder D1 and odd halves decoder D2. Two memories carry values
between halves, X (written by D1, read by D2) and Y (written by D2, read by D1),
each holding one entry per step.

D1, natural order (step k):

* Lz(k) = z1(k), and Lsa(k) = sat_10(x(k) + La(k)), where La(k) = 0 in half 0
  and La(k) = Y[k].ext otherwise.
* It writes X[k] = sat_10(x(k) + Les(k)).
* From half 2 on it produces the job's decisions and soft output, soft(k) =
  sat_8(APP(k)).

D2, interleaved order (step j):

* Lz(j) = z2(j), and Lsa(j) = X[pi(j)].
* It writes Y[pi(j)].ext = Les(j) and Y[pi(j)].dec = the hard decision of
  step j.

Start metrics
~~~~~~~~~~~~~

Each decoder keeps carried metrics from its previous half-iteration: a boundary
alpha at each segment start p*S with p >= 1, and a boundary beta at each window
start m*W. A stored value is ``b(s) = sat_10(wrap(v(s) - v(0)))`` of the
vector v that the half computed there, and it is used as a metric vector
unchanged. In the first half of each decoder (h = 0 for D1, h = 1 for D2) every
carried value is the uniform vector.

Forward recursion of segment p: alpha at p*S is the known start vector for p =
0 and the carried alpha at p*S otherwise. The recursion runs through the whole
segment. At its end the half stores alpha (p+1)*S as the carried alpha there,
for p+1 < A.

Backward recursion of window m: beta at e(m) is found as follows.

1. If e(m) = K, it is beta K (tail or uniform).
2. Otherwise let g = min(e(m) + W, K). The start vector at g is beta K if g =
   K, and the carried beta at g otherwise. An acquisition runs the beta
   recursion from g down to e(m) over the current half's branch metrics of
   those steps, which may lie in the next segment.

The recursion then runs down through the window, producing Le and APP for each
step k of the window from alpha k and beta k+1. The half stores beta at m*W as
the carried beta there.

Decisions, stopping and the cap
-------------------------------

Every D1 half from h = 2 on produces decisions. After such a half the job stops
as converged when either enabled test passes:

* Stability (job field stab_en): for every k, the D1 decision equals Y[k].dec
  as written by the D2 of half h-1, and APP(k) is not 0. A zero APP counts as a
  mismatch, so an all-erased block never looks stable.
* CRC (job field crc_en): the CRC below of the D1 decisions passes and no
  APP(k) of that half is 0.

Otherwise the job ends with result cap reached after half 2N. A stop therefore
happens only after an even half, and a cap of N runs at most 2N+1 halves. The
status reports the number of halves run, h + 1 for the half after which the job
ended. The output packet carries the decisions and soft values of that half.

The CRC of a D1 half is computed while the next D2 half decodes, and a job's
first CRC waits until the final CRC of the job before it has finished. The
result can therefore arrive after that D2 has ended, in the cycle in which it
ends, or after the job's last half, when the next job may already be decoding.
The outcome does not depend on this timing. A passing CRC ends the job at the
D1 it checked with h + 1 halves, and a D2 that ran after that D1 is discarded.

CRC
~~~

The CRC has degree d (8 to 32), a polynomial word P whose bit i is the
coefficient of x^i for i < d (x^d is implied) and a d-bit initial value I. The
register R starts at I and takes the decisions in order k = 0 .. K-1::

    f = R[d-1] xor dec(k)
    R = (R << 1) & (2^d - 1)
    if f: R = R xor P

The CRC passes when R = 0 after the last bit. Bits of crc_poly and crc_init at
and above d are ignored. The status field crc_pass reports R = 0 for the job's
final decisions whether or not an APP of that half is 0. It is 0 when crc_en is
clear and for a job that ends aborted or with an error.

Jobs
----

Descriptor
~~~~~~~~~~

The host writes DESC0 to DESC5 and then writes PUSH. Reserved bits, including
DESC3[31:16], are ignored and cause no configuration error.

========= ======= ================== =====================================================
Word      Bits    Field              Meaning
========= ======= ================== =====================================================
DESC0     14:0    block_len          K, 40 to ``MAX_BLOCK_LEN``
DESC0     15      terminated         1 when tails are sent
DESC0     20:16   g0                 feedback polynomial, bits 0 and 4 set
DESC0     25:21   g1                 feedforward polynomial
DESC0     26      table_sel          interleaver table 0 or 1
DESC0     30:27   iter_cap           N, 1 to 15
DESC0     31      algorithm          0 log-MAP, 1 max-log
DESC1     4:0     ext_scale          extrinsic scale s, 1 to 16 (16 is 1.0)
DESC1     7:5     rescale            r, two's complement, -3 to +3
DESC1     8       soft_en            send soft beats
DESC1     9       stab_en            stability stop
DESC1     10      crc_en             CRC check and stop
DESC1     16:11   crc_degree         d, 8 to 32 when crc_en is set
DESC1     20:17   punct_period_m1    T - 1
DESC1     23:21   reserved
DESC1     31:24   tag                job tag
DESC2     31:0    punct_mask[31:0]   keep bits of entries 0 to 10 and part of 11
DESC3     15:0    punct_mask[47:32]  rest of the keep mask
DESC4     31:0    crc_poly           P
DESC5     31:0    crc_init           I (bits at and above d ignored)
========= ======= ================== =====================================================

A descriptor has a configuration error when K is outside 40 to
``MAX_BLOCK_LEN``, g0 lacks bit 0 or bit 4, the pattern keeps nothing, the
scale is 0 or above 16, the cap is 0, the rescale is -4, or crc_en is set with
a degree outside 8 to 32. Such a job is queued, takes no input, and completes in
its turn with result configuration error and no packet.

A job has a table error when, at the time the input stage takes it from the
queue, its table is not valid or its length differs from K. A job with a
configuration error is not checked for a table error. The input stage takes
the next job as soon as the previous one has finished loading, whether or not a
channel buffer is free. A job without an error then waits for a free buffer
before it takes input, and counts as loading for an abort. Such a job takes
no input and completes in its turn with result table error and no packet.

Queue and tags
~~~~~~~~~~~~~~

The descriptor queue holds 16 jobs. A job is unfinished from its push until its
status record enters the completion queue. A write to PUSH is refused with
PSLVERR, and nothing is queued, when the queue is full, when an unfinished job
has the same tag, or when the tag is reserved (see below). A push in the same
cycle as the completion of a job with the same tag is refused.

The completion queue holds 16 records. While it is full, further completions
wait, and none is dropped. An aborted queued job whose record waits for room
keeps its place in the descriptor queue and is counted in STATUS[4:0]. A job's channel buffer is free again once its last
half has ended or its abort has completed.

Jobs are taken by the input stage, decoded and completed in push order. The
one exception is abort, which completes a queued, loading or loaded job at
once. A job leaves the descriptor queue when the input stage takes it, so the
16 entries do not include the job whose packet is awaited.

A tag is reserved when its job ends without having taken its whole packet
(configuration error, table error, or abort before its last input beat). For a
job with a configuration or table error the reservation starts when the input
stage takes the job from the queue. The reservation ends when the input stage
discards a beat with that TID and TLAST set, or when the host writes the tag
to TAG_RELEASE.

Abort
~~~~~

A write of a tag to ABORT aborts the unfinished job with that tag. A tag that
names no unfinished job has no effect, and so does an abort in the same cycle
as the job's completion. An abort of a job that the input stage has taken with
a configuration or table error has no effect.

Cycles in this section are counted from cycle t, the cycle in which
``pready_o`` is high for the write to ABORT. The abort takes effect in cycle t.

The outcome depends on how far the job has come in cycle t. A job is queued
until the input stage takes it from the descriptor queue. It is then loading,
also while it waits for a free channel buffer, until it has read from the input
buffer the beat that ends its packet as defined under Completion bound. From
then until its first half starts the job is loaded, and after that it is
decoding. The beats that the job has taken by cycle t are defined under Input
after an abort below.

===================== ================================================ ==========
Job in cycle t        Status record                                    Record
                                                                       enters the
                                                                       queue in
===================== ================================================ ==========
queued                aborted, 0 halves, counts of 0                   t+1
loading               aborted, 0 halves, counts of the LLRs taken,     t+3
                      no fill, length_error 0
loaded                aborted, 0 halves, counts and length_error of    t+3
                      its packet
decoding              aborted, halves completed before the abort,      t+8 or t+4
                      counts and length_error of its packet
last half ended       not affected                                     none
===================== ================================================ ==========

A decoding job stops in the half in progress, which is cut, and sends no
packet. Its record enters the queue in t+8. A half that starts in cycle t+1 is
cut as well. An abort written in the last three cycles of a half may find that
half completed, and the record then enters the queue in t+4, as it does when
the job waits to start its next half for its output buffer or a CRC check. If
the completed half was the job's last half or a D1 half that stops the job, the
job is not affected. The same holds for a D1 half whose CRC check is still
running when the abort cuts the D2 after it. When that check passes, the job
completes as converged at that D1 with its packet. A job whose last half has
ended is not affected, and its packet and status complete normally.

Completion after an abort
^^^^^^^^^^^^^^^^^^^^^^^^^

The cycles in the table hold while the completion queue has room. A record
that enters the queue in cycle X is counted in STATUS and shown in CPL0 from
cycle X+1, and ``irq_o`` rises in X+2 when CPL is enabled and the queue was
empty. While the queue is full the record waits, and the record of an aborted
queued job goes ahead of every other. The record of a decoding job enters the
queue in the cycle given in the table or three cycles after the record of the
last job ahead of it that was not aborted before decoding, whichever is later.
It also waits for a CRC check of its own last D1 half that is still running.

The job's table lock ends when its record enters the queue, so a TBL_OPEN of
that table whose access phase begins after cycle X is accepted when no other
unfinished job names the table. An abort leaves a table load in progress
unchanged. The tag of a queued or loading job is reserved from cycle t+1 or t+3
respectively, so a PUSH with that tag is refused until the reservation ends,
with no gap after the record. A TLAST beat of a loading job's packet that is
discarded in t+1 or t+2, before the reservation begins, ends it as well, and
the tag is then free from cycle X+1. The tag of a loaded or decoding job is
free from cycle X+1.

Input after an abort
^^^^^^^^^^^^^^^^^^^^

Every write to ABORT, whatever its tag, holds the input stage's two-beat input
buffer in cycle t, so no beat is read from it in that cycle. A beat accepted in
cycle c is read in c+1 at the earliest.

The beats still in the buffer in cycle t and every beat accepted in or after t
are handled as if the aborted job had never been taken from the queue. Every
earlier beat has been handled as if no abort had been written. The buffer holds
at most two beats, among them the beat accepted in cycle t-1 if there is one,
and it holds two exactly when ``s_axis_tready_o`` is low in cycle t. A beat
accepted before t-1 is still there only when the channel buffer writer has held
the input back, when a packet that ended early is being filled, or when a beat
with TUSER high has waited at the head, as a first beat whose TID names no
queued job does for one cycle. A beat accepted in cycle c that the writer holds
back is read by cycle c + 3 ceil(K/16) + 2, K being the block length of the job
being loaded, and a first beat is read by c + 22 when its job was taken, with a
channel buffer free, in or before cycle c. The writer never holds the input
back for a job with K a multiple of 8 whose pattern keeps at least 16 LLRs in
every group of eight steps 8g to 8g+7, which includes every unpunctured job
with K a multiple of 8. For example, while an unpunctured job with K = 64 takes
a packet that no stray beat precedes, every beat of the packet accepted in or
before cycle t-2 is taken by the job and every later beat is discarded.

A first beat of a later packet stays in the buffer for the next job in any
case. It ends the aborted job's packet early when it has reached the head of
the buffer in or before cycle t-1, and marks the packet as lost when it has
reached the head in or before t-2. While the job has taken no beat of its
packet, a later first beat that reaches the head in t-1 does not end the
packet. A beat accepted in cycle c reaches the head in c+1 when the buffer
holds no older beat.

From cycle t+1 the input stage discards a beat with TUSER low as a stray, one
per cycle, and holds a beat with TUSER high at the head of the buffer until the
next job begins to load. The rest of the aborted packet is therefore discarded
as it arrives, and its TLAST beat ends the reservation of the tag.

An abort lowers ``s_axis_tready_o`` only through the buffer. When the buffer
holds a beat in cycle t and another beat is accepted in t, the buffer is full
and ``s_axis_tready_o`` is low in t+1. It is high again in t+2 unless the beat
at the head has TUSER high and waits for a job, or the channel buffer writer
holds the input back. A held beat with TUSER high and a beat behind it keep
``s_axis_tready_o`` low until the next job reads the held beat.

After an abort of a loading job, the input stage takes the next queued job in
the cycle after the aborted job's record has entered the completion queue, so
in t+4 at the earliest. It begins to load that job 20 cycles after taking it
when a channel buffer is free, and reads the first beat of the job's packet in
the following cycle. A buffer that is full behind the held first beat of that
packet therefore accepts beats again from cycle t+26 at the earliest. A job
queued behind an aborted queued job moves up at the end of cycle t+1 and is
taken in turn.

An abort of a loaded or decoding job frees its channel buffer. A job that waits
for a buffer then begins to load in cycle t+1 after the abort of a loaded job,
in t+7 after the abort of a decoding job whose record enters the queue in t+8,
and in t+3 after one whose record enters in t+4. It reads its first beat in the
next cycle.

Status record
~~~~~~~~~~~~~

========= ======= ================== =====================================================
Word      Bits    Field              Meaning
========= ======= ================== =====================================================
CPL0      7:0     tag                job tag
CPL0      10:8    result             0 converged, 1 cap reached, 2 aborted,
                                     3 configuration error, 4 table error
CPL0      11      length_error       the packet ended early, ran long, lacked TLAST
                                     on its last beat, or was lost
CPL0      16:12   halves             half-iterations run, 0 to 31
CPL0      17      converged          result is converged
CPL0      18      crc_pass           CRC of the final decisions passed (0 without crc_en)
CPL0      31:19   reserved           0
CPL1      15:0    saturated_count    saturated received LLRs
CPL1      31:16   erased_count       erased received and filled LLRs
========= ======= ================== =====================================================

A job with a configuration or table error, or aborted while queued, reports 0
halves and counts of 0. A job aborted while loading, or loaded before its first
half, reports 0 halves and the counts of the LLRs it took. A job aborted while
decoding reports the halves it completed and the counts and length_error of its
packet.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. An access to an
address not listed, including one that is not word-aligned, or a refused
command, completes with PSLVERR and has no effect. Reads of write-only
registers return 0. A write to a read-only register is ignored and completes
without PSLVERR. Reserved bits read as 0. ``irq_o`` follows a change of
IRQ_STATUS or IRQ_ENABLE within two cycles.

Every access runs in the first cycle of its access phase. A read returns the
register's value in that cycle, and a write takes effect in it, except a write
to ABORT, which takes effect one cycle later, in the cycle in which
``pready_o`` is high. ``pready_o`` is high in the cycle after the access runs,
so every access has one wait state, except an accepted TBL_OPEN or TBL_DATA,
which holds ``pready_o`` low until the interleaver unit takes it. After the
unit takes a TBL_OPEN of length len, it clears the table's duplicate map, one
word of 32 entries a cycle, and computes the segment length before it takes
another command. The next TBL_OPEN or TBL_DATA therefore has at most
max(ceil(len/32), 18) wait states, 512 at a length of 16,384, and every other
accepted TBL_OPEN or TBL_DATA has two.

======= ============== ====== ============ =================================================
Offset  Name           Access Reset        Description
======= ============== ====== ============ =================================================
0x000   ID             RO     0x41544443   identifier
0x004   CONFIG         RO     build        [3:0] P, [10:4] W, [14:11] L, [19:15] log2
                                           ``MAX_BLOCK_LEN``
0x008   STATUS         RO     0            [4:0] queued jobs, [9:5] completion records,
                                           [10] some job unfinished
0x00C   IRQ_STATUS     W1C    0            [0] CPL, completion queue not empty (read only),
                                           [1] STRAY, a stray beat was discarded,
                                           [2] TBL_DONE, a table load closed
0x010   IRQ_ENABLE     RW     0            [2:0] enables of the IRQ_STATUS causes
0x014   ABORT          WO     -            [7:0] tag to abort
0x018   STRAY_COUNT    RW     0            discarded stray beats, saturating at
                                           2^32 - 1; any write clears it
0x01C   TAG_RELEASE    WO     -            [7:0] tag whose reservation ends
0x020   DESC0..DESC5   RW     0            descriptor staging, 0x020 to 0x034
0x040   PUSH           WO     -            push the staged descriptor
0x050   CPL0           RO     0            oldest status record, word 0 (0 when empty)
0x054   CPL1           RO     0            oldest status record, word 1 (0 when empty)
0x058   CPL_POP        WO     -            remove the oldest record, PSLVERR when empty
0x060   TBL_OPEN       WO     -            [0] table, [30:16] length
0x064   TBL_DATA       WO     -            [15:0] entry 2i, [31:16] entry 2i+1
0x068   TBL_STATUS     RO     0            [1:0] valid, [3:2] loading, [5:4] locked,
                                           [7:6] error, bit per table
0x06C   TBL_LEN0       RO     0            length given by the last accepted TBL_OPEN
                                           of table 0
0x070   TBL_LEN1       RO     0            length given by the last accepted TBL_OPEN
                                           of table 1
0x074   VERSION        RO     0x00010000   [15:0] minor release, [31:16] major release
======= ============== ====== ============ =================================================

``irq_o`` is driven from a flop. It is high in cycle n+1 when any bit of
IRQ_STATUS is set with its enable in cycle n, so it rises in X+2 after a record
enters the empty completion queue in cycle X, and falls in P+2 after the
CPL_POP that empties the queue runs in cycle P. A write of 1 to bit 1 or 2 of
IRQ_STATUS clears it unless the cause occurs in the same cycle, in which case
the bit stays set. A write to STRAY_COUNT clears it, and a stray beat in the
same cycle is not counted.

Interleaver tables
------------------

There are two tables, each of up to ``MAX_BLOCK_LEN`` entries, holding pi(j)
for j = 0 .. length-1. A write to TBL_OPEN opens a table for loading. It is
refused when the table is locked (a queued or unfinished job names it) or the
length is outside 40 to ``MAX_BLOCK_LEN``. Otherwise the table becomes invalid
and loading, its error flag clears, and a load still open on the other table is
abandoned, which leaves that table invalid with its error flag set.

Each TBL_DATA write carries two entries in index order, so a table of length
len takes ceil(len/2) writes. For odd len the upper half of the last write is
ignored. A TBL_DATA write while no table is loading is refused, and so is one
after the last entry of the load, even while TBL_STATUS still shows loading. When the last
entry has been written the load closes: the table is valid when every entry is
below len and no value occurs twice, and otherwise invalid with its error flag
set. TBL_STATUS shows loading until the table's state is final, and TBL_DONE is
raised then, also for an abandoned load. A load abandoned by reset leaves both tables invalid.

The block decodes only with a valid table of length K. A job names its table
when it is pushed and locks it until it completes, so a table can be reloaded
while jobs use the other one.

Input stream
------------

Every beat carries the job tag in TID. TUSER is high on the first beat of a
packet and TLAST on its last. Packets must arrive in push order. The input
stage takes one job at a time, in queue order, and loads its packet into a free
channel buffer (there are two, so the next job loads while the current one
decodes). Jobs with a configuration or table error and aborted jobs take no
input.

While the stage waits for the packet of job J with tag T:

* a beat with TUSER high and TID = T starts the packet;
* a beat with TUSER high whose TID is the tag of a later queued job means that
  J's packet was lost: J is loaded as an all-erased block (every LLR 0, erased
  count N) with its length error set, and the beat is then offered to the
  next job;
* any other beat is a stray and is discarded.

Within the packet, a beat with TUSER low and TID = T continues it, and any
other beat with TUSER low is a stray. The packet ends at the first of:

* the beat that holds LLR N-1. If that beat lacks TLAST the length error is
  set, and later beats are discarded as strays, whatever their TID, up to and
  including a beat with TLAST. A beat with TUSER high ends the discard first
  and is offered to the next job.
* a beat with TLAST before LLR N-1: the remaining LLRs are filled with 0,
  counted as erased, and the length error is set.
* a beat with TUSER high, whatever its TID and including J's own tag: the same
  fill and length error, and the beat is then offered to the next job.

Stray beats are counted in STRAY_COUNT and raise STRAY. While no job is
waiting for its packet (the queue is empty, or the job taken waits for a free
channel buffer), a beat with TUSER high is held until a job can take it, and
any other beat is a stray. The input stage has a two-beat input buffer, so up
to two beats are accepted before ``s_axis_tready_o`` falls for a held beat.
After reset the stage discards beats until a first beat, and those beats are
strays. The input stream has no effect on a job
that has been taken from the queue with an error.

Output stream
-------------

Each job that completes as converged or cap reached sends one packet with TID
set to its tag. Jobs with any other result send none. The packet has
ceil(K/128) hard beats with TUSER low, in which decision k is bit k mod 128 of
beat k div 128. Bits past K are 0. With soft_en set, ceil(K/16) soft beats
follow with TUSER high, in which lane i of beat b holds soft(16b + i) as a
signed 8-bit value at ``tdata[8i+7 : 8i]``. Lanes past K are 0. TLAST marks
the last beat of the packet.

The packet and the status record of a job are independent. The record may
enter the completion queue before, during or after the packet leaves.

Completion bound
----------------

Every job completes, converged or not, within a fixed number of cycles of its
start. The bound holds for every valid permutation, including one that sends
every engine to the same extrinsic memory bank at once, provided the output
sink never holds ``m_axis_tready_i`` low, the completion queue has room and no
abort of another job is completing at the same time.

A job starts at the latest of these cycles:

* the write to PUSH that queued it;
* the end of its packet at the input, which is the cycle in which the beat that
  holds LLR N-1 or carries TLAST is accepted, or in which the first beat of a
  later packet ends it (for a job that takes no input, the cycle in which the
  input stage takes it from the queue);
* the cycle in which the last status record of the jobs pushed before it
  enters the completion queue.

The job ends when its own status record enters the completion queue. With
S = W * ceil(K / (P * W)) and cap N, the number of cycles from start to end is
at most::

    T = (N + 1 + N * P) * (S + 3 * W) + 100 * (2 * N + 1) + 4 * ceil(K / 16) + 64 + D

The first term counts N + 1 decoder 1 halves of S + 3W cycles and N decoder 2
halves of P * (S + 3W) cycles. An engine runs a segment of S / W windows and
three more window slots of W cycles to finish the acquisition, forward and
backward passes of its last window. A decoder 2 half is limited by the
busiest extrinsic memory bank, which accepts one read and one write per
cycle. When every engine addresses the same bank, each slot therefore takes P
times as long. The term 100 * (2N + 1) covers the setup, first-window fill,
pipeline drain, barrier and restart of every half, including the hand-over of
boundary windows between neighbouring engines. The term 4 * ceil(K / 16) + 64
covers the load of the channel buffer after the end of the packet (at most
3 * ceil(K / 16) cycles when a short packet is filled with erased LLRs), the
final CRC check of at most ceil(K / 16) + 18 cycles and the hand-over to the
completion queue.

D is the time the job may wait to write its decisions into an output buffer
half whose packet is still being sent. For each earlier packet that the
output stage still holds when the job starts, D adds 8 * ceil(K' / 128) cycles
for the hard beats, ceil(K' / 16) cycles for the soft beats if that job has
soft_en set, and 8 cycles, where K' is the block length of that job. The
output stage holds at most two packets. Unless a job in between was aborted
before its third half, only the packet of the second-last earlier job that
sends one can delay the job, and D is at most 2 * ceil(K' / 16) + 16.

A job with a configuration or table error ends within 16 cycles of its start.
An aborted job ends within the bound of its cap. Waits for the decoding and
the final CRC check of earlier jobs fall before the start as defined here, so
the completion of a sequence of jobs is bounded by applying T to each job in
push order.

Reset
-----

``rst_ni`` is synchronized inside the block and released after two clock
edges. While the synchronized reset is active, ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``pready_o`` and ``irq_o`` are low. Reset clears both
queues, the staging registers, IRQ_STATUS, IRQ_ENABLE, STRAY_COUNT and every
tag reservation, marks both tables invalid with no error, and drops any job
and packet in progress. No behaviour after reset depends on RAM contents from
before it. An output packet cut by reset is not resumed.
