Formal proofs
=============

The queueing units of the decoder are proved with SymbiYosys at small
parameter values: the extrinsic write and read networks, the FIFO and
round-robin arbiter they are built from, and the descriptor queue. Each unit is
read unchanged from ``rtl/`` and instantiated in a harness
``formal/atd_fv_<unit>.sv``, which drives it with free inputs, holds the
assumptions about its environment and states the properties as immediate
assertions. Sources are read with ``read_slang -D SYNTHESIS``, so the concurrent
checks of the RTL are left out of the proofs and run in simulation instead.

``make formal`` runs every ``formal/*.sby`` from the repository root, with one
work folder per task in ``build/formal/``. It fails when a task fails, ends
undecided or cannot run, or when ``sby``, ``yosys``, ``yosys-abc``,
``yosys-smtbmc`` or ``yices-smt2`` is missing. The tasks that run with bitwuzla
(both ``count4``, ``eight_prove``, ``safety8`` and ``bound8``) also need
``bitwuzla`` and fail without it. The complete run took 11 minutes here with
two tasks at a time (``sby -j 2``) while other jobs kept the load average near
26 on eight cores. The two network files took 10.5 minutes of it, against 2
minutes measured the same way before the tasks
at four and eight engines and the ordering task were added. The longest tasks
are the eight-engine read tasks and the four-engine write count, 2 to 4 minutes
each under that load. The added tasks (``order``, ``four_prove``, ``count4``,
``eight_prove``, ``safety4``, ``bound4``, ``safety8`` and ``bound8``) stop after
10 minutes (the ``timeout`` option of sby), and a task stopped this way fails.

``make formal`` runs as many tasks at a time as the machine has cores
(``JOBS``), at most four. Pinned to two cores with ``taskset``, the proofs of
the turbo decoder took 21.6 CPU-minutes and 12 minutes of wall time two tasks
at a time, against 24.4 CPU-minutes and 13.6 minutes four at a time. One task
at a time they took 16.0 CPU-minutes.

Method
------

Reset is applied in the first cycle only. Every harness then follows one or two
entries through the unit instead of modelling its whole contents:

* The networks never look at the data word of a write or the tag of a read, so
  bit 0 marks the tracked request. An arbitrary accepted request sets it and
  every other accepted request clears it. The harness records the engine, bank,
  offset and word or tag of the marked request, counts the cycles since it was
  accepted and checks whatever leaves the unit with the mark.
* The FIFO harness picks two pushes with free inputs, records their words and
  counts the entries ahead of each.
* The descriptor queue harness marks two jobs with bits 0 and 1 of
  ``crc_init``, which the queue never looks at.

Latency is measured from the cycle in which the request is accepted to the cycle
in which it leaves the unit (a bank enable of the write network, a response of
the read network, a grant of the arbiter). A bound of N cycles means a request
accepted in cycle t has left by cycle t + N.

The network harnesses group their checks under defines (``FV_ONCE``,
``FV_BOUND``, ``FV_COUNT``, in the write harness ``FV_ORDER`` and, in the read
harness, ``FV_FLUSH`` and ``FV_ACCEPT``), so a task can run a subset of them.
The network proofs use k-induction, of depth 3 at two engines and of depth 1
at four and eight engines and for the write ordering. Their harnesses add strengthening invariants under ``FV_INDUCTION``
and read the state of the network through hierarchical references. The
invariants cover the FIFO pointers and counts, the form of the arbiter priority
masks, the place of the marked entry and a rank that bounds its remaining wait.
They are proved along with the properties, so the results do not depend on them
being assumed. The FIFO, arbiter and descriptor queue are small enough for
``abc pdr``, which needs no invariants.

The harness follows the place of the marked entry itself, as the simulation
twins do: the hold register, a queue with the number of entries ahead of it, or
a pipeline stage (commit, access, data, response queue, response register). The
invariants tie this place to the network in both directions. The register or
queue slot at the place holds the marked entry with its fields, and a marked
entry found in any register or valid slot sits at the place. Each of these
invariants speaks of one register, queue or slot, which keeps the induction
step small. An earlier form counted the marked entries over the whole network
instead, and at four engines yices did not finish the induction step of that
count in ten minutes.

The checks under ``FV_COUNT`` compare the harness's count of requests in
flight with the contents of the network, which is a sum of queue counts. The
read harness keeps its count per engine. The write harness keeps it per bank,
by the bank each write names, and checks that the bank counts add up to the
total. At four engines the count tasks run with bitwuzla. With yices their
induction step of depth 1 was stopped without a result after 2 to 12 minutes,
and bitwuzla did not finish the write count within 8 minutes while it was kept
as one sum over every queue. The eight-engine tasks also run with bitwuzla,
because yices did not finish them within 10 minutes (15 minutes for the read
latency bound).

The ordering check of the write harness covers one stream, the writes of one
engine to one bank. Bit 1 of the word marks the writes that the engine of the
marked write sends to its bank after it, and no write so marked may be
committed while the marked write is in flight. Only the first marked write
after reset or an abort is followed, because later writes of an earlier stream
could still be queued when a second one is accepted. The solver picks the
marked write, so every pair of writes of a stream is covered with the earlier
one marked.

The rank of a marked write is the number of grants its bank can make before
reaching it. The rank of a marked read is worked out from the stream it belongs
to, the reads of its engine to its bank in order. The harness gives each read
of the stream a latest grant cycle and a latest response-queue exit cycle, from
the arbiter pointers, the response entries held and the exit of the read that
frees the entry it needs, and checks that the age of the marked read plus its
latest answer cycle stays within the bound. Without the rank, ``abc pdr`` and
k-induction of depth 24 were stopped after 10 and 9 minutes without a result.

The offer bound of the read network needs no marked read. Each engine counts the
cycles in which its offer is refused (valid high, ready low) and the harness
checks that count against AcceptBound under ``FV_ACCEPT``. Its strengthening
sits under ``FV_ACCEPT_INDUCTION`` and holds the request and response
counts, the arbiter masks, the fact that a full request queue was not granted
in the cycle before, and for every loaded hold register the cycles it can still
stay loaded. These are one cycle if its queue has room, the turns of the bank
arbiter plus two if a response entry is free, and otherwise the turns of the
response arbiter plus P + 2, or 2P + 2 when the queue is full with no
response waiting. The count plus this remainder must stay within AcceptBound.
The task that shows the bound is reached leaves the strengthening out, so it
fails only on the count itself.

Environment
-----------

=================== =========================================================
Unit                Assumption
=================== =========================================================
write, read network A valid request names a bank below NumEngines and an
                    offset below BankDepth. At most one accepted request is
                    marked while the tracked one is in flight.
write network       For the ordering check only: bit 1 of the word is set
                    only on writes that the engine of the marked write sends
                    to its bank while that write is in flight, and no second
                    write is marked before the next abort.
read network        The bank returns, one cycle after its enable, a word that
                    is a function of bank and offset chosen by the solver.
descriptor queue    A pushed tag differs from the tag of every valid entry,
                    aborted entries that wait for their record included.
descriptor queue    For the bound only: ``job_ready_i`` and
                    ``retire_ready_i`` are always high and no abort is issued.
=================== =========================================================

The networks need no fairness assumption. The banks accept a write every cycle
and the engines accept every response, so a request in flight never waits on
the environment.

Results
-------

Sizes: the write network runs with NumEngines 2, 4 and 8, BankDepth 4 and
ReqDepth 4. The read network runs with NumEngines 2, 4 and 8, BankDepth 4,
ReqDepth 4, RspDepth 2 and RspDepthOwn 4, the depths that ``atd_xmem`` uses.
The FIFO holds 4-bit words.

.. list-table::
   :header-rows: 1
   :widths: 14 38 14 16 18

   * - Unit
     - Property
     - Size
     - Proof
     - SVA twin
   * - atd_fifo
     - Entries leave in push order with their words, none lost or repeated,
       the tracked entry stays counted until it leaves
     - Depth 1, 3, 4
     - unbounded, abc pdr
     - ``TrackedStillQueued``, ``TrackedLeavesInOrder``
   * - atd_fifo
     - Count within Depth, ready exactly when not full, valid exactly when not
       empty
     - Depth 1, 3, 4
     - unbounded, abc pdr
     - ``CountInRange``, ``NoPushWhenFull``, ``NoPopWhenEmpty``
   * - atd_rr_arb
     - A request held high is refused in at most NumReq − 1 advancing cycles
     - NumReq 2, 3, 5, 8
     - unbounded, abc pdr
     - ``GrantWithinNumReq``
   * - atd_rr_arb
     - Grant one-hot, only to requesters, present exactly when a request is,
       index matching the grant
     - NumReq 2, 3, 5, 8
     - unbounded, abc pdr
     - ``GrantOneHot``, ``GrantOnlyWithReq``, ``GrantSubsetOfReq``
   * - atd_xmem_wr_net
     - An accepted write is committed exactly once, in one bank, to its bank
       and offset with its word, and ``idle_o`` stays low until then
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``TrackedWriteHeld``, ``TrackedWriteQueued``, ``TrackedWriteAtHead``,
       ``TrackedWriteCommitted``, ``OneCommitPerBank``
   * - atd_xmem_wr_net
     - Same property, on traces of 6 cycles from reset
     - 4 engines
     - bounded, bmc depth 6, yices
     - as above
   * - atd_xmem_wr_net
     - No write of an engine to a bank is committed ahead of an earlier write
       of that engine to that bank
     - 2, 4, 8 engines
     - unbounded, k-induction depth 1, yices (bitwuzla at 8 engines)
     - ``TrackedWriteQueued``, ``TrackedWriteAtHead``
   * - atd_xmem_wr_net
     - An accepted write is committed within 11, 21 and 41 cycles at 2, 4 and
       8 engines
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``CommitWithinBound``
   * - atd_xmem_wr_net
     - An offer held on one bank is refused for at most P cycles (2, 4 and 8)
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``HeldOfferAccepted``
   * - atd_xmem_wr_net
     - Commits never exceed accepted writes, and ``idle_o`` means every
       accepted write is committed
     - 2, 4 engines
     - unbounded, k-induction depth 3, yices (2 engines), depth 1, bitwuzla
       (4 engines)
     - ``CommitsFollowAccepts``, ``IdleCommittedAll``
   * - atd_xmem_wr_net
     - The cycle after ``abort_i`` the network is idle and writes no bank.
       ``commit_count_o`` restarts at 0 on ``start_i`` and otherwise adds the
       bank enables
     - 2, 4 engines
     - unbounded, k-induction depth 3, yices (2 engines), depth 1, bitwuzla
       (4 engines)
     - ``FlushEmpties``, ``CommitCountRestarts``, ``CommitCountFollowsBanks``
   * - atd_xmem_rd_net
     - An accepted read is answered exactly once, on its own engine, with its
       tag and the word at its bank and offset, and ``idle_o`` stays low until
       then
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``TrackedReadHeld``, ``TrackedReadQueued``, ``TrackedReadAtHead``,
       ``TrackedReadAccess``, ``TrackedReadData``, ``TrackedReadReturned``,
       ``TrackedReadAnswered``
   * - atd_xmem_rd_net
     - An accepted read is answered within 21, 39 and 75 cycles at 2, 4 and
       8 engines
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``ReadWithinBound``
   * - atd_xmem_rd_net
     - A response comes only while the engine has a read outstanding, and
       ``idle_o`` means none is outstanding
     - 2, 4 engines
     - unbounded, k-induction depth 3, yices (2 engines), depth 1, bitwuzla
       (4 engines)
     - ``ResponseHasRequest``, ``IdleMeansNoneOutstanding``,
       ``ResponseQueueNoOverflow``
   * - atd_xmem_rd_net
     - The cycle after ``abort_i`` the network is idle, sends no response and
       reads no bank
     - 2, 4, 8 engines
     - unbounded, k-induction depth 3 (2 engines) and 1 (4, 8 engines), yices
       (bitwuzla at 8 engines)
     - ``FlushEmpties``
   * - atd_xmem_rd_net
     - An offer is refused for at most 4 cycles (2P)
     - 2 engines
     - unbounded, k-induction depth 3, yices
     - ``HeldOfferAccepted``
   * - atd_xmem_rd_net
     - An offer is refused for at most 8 cycles (2P)
     - 4 engines
     - unbounded, k-induction depth 3, yices
     - ``HeldOfferAccepted``
   * - atd_xmem_rd_net
     - An offer is refused for at most 16 cycles (2P)
     - 8 engines
     - unbounded, k-induction depth 3, yices
     - ``HeldOfferAccepted``
   * - atd_xmem_rd_net
     - A bound of 3 cycles fails, so some offer is refused for 4 cycles
     - 2 engines
     - bmc depth 16, expected to fail, yices
     - none
   * - atd_desc_queue
     - Jobs are taken in push order and only while not aborted, with their
       tag. An abort of a queued job hits it, and only aborted jobs are retired
     - Depth 2
     - unbounded, abc pdr
     - ``TrackedJobInSlot``, ``AbortFindsTrackedJob``,
       ``TrackedJobTakenLive``, ``OneAbortMatch``
   * - atd_desc_queue
     - With ready consumers and no aborts, a pushed job leaves within 3 cycles
     - Depth 3
     - unbounded, abc pdr
     - none

Every property passes, and the bounded task expected to fail fails. The
bounded task of the write network at four engines is kept beside the unbounded
one, which covers it.

Each proof was also run against a copy of the RTL with one deliberate fault
(FIFO count, arbiter pointer, write flush, write entry select, read credit,
read tag pipeline, response arbiter pointer held still, aborted head taken), and
each fault made its proof fail or end undecided. The write tasks ``order`` and
``four_prove`` were run against the write entry select fault and a FIFO that
hands out its second entry first, and the read tasks at four engines against
the read credit, read tag pipeline and response arbiter faults. Each fault made
these tasks end undecided, except that the response arbiter fault leaves every
read answered once and is caught by the latency bound only. The write flush
fault made the write ``count4`` task end undecided, and the read credit fault
the read ``count4`` task. bmc finds a trace of 4 cycles at two engines in which
that FIFO commits a later write of a stream first. At four engines it finds reads and writes that miss a latency bound set
below the unloaded latency (4 cycles for reads, 1 for writes). These runs are
not part of ``make formal``.

The SVA twins are concurrent assertions with ``ATD_ASSERT`` in the unit itself
and run in every Verilator simulation that contains the unit. The twins of the
FIFO, networks and descriptor queue follow one entry at a time, the first
accepted while none is followed, with a shadow copy of the count of entries
ahead of it. The latency and offer twins check the formulas of the network
specification in the architecture document (extrinsic memory and conflict
network section) at the size being simulated, so at eight engines
``ReadWithinBound`` checks 75 cycles, ``CommitWithinBound`` 41 cycles and
``HeldOfferAccepted`` 8 cycles in the write network and 16 in the read network.
At two, four and eight engines the formulas give the bounds proved above.

Limits
------

* The count checks under ``FV_COUNT`` were not run at eight engines, where
  they are checked in simulation only.
* The latency bounds (read 21, 39 and 75 cycles, write 11, 21 and 41 cycles)
  are proved but not shown to be reached. The read offer bound is shown to be
  reached at two engines only. The bounds of the network specification at
  other sizes are checked in simulation only.
* The eight-engine tasks were not run against the deliberate faults.
* The order proof of the descriptor queue at Depth 3 passes but takes about
  4 minutes with ``abc pdr``, so ``make formal`` runs it at Depth 2.

LDPC decoder
------------

Three units of the LDPC decoder are proved in the same way as the queueing
units: the rotator ``atd_ldpc_rotate`` from ``formal/ldpc_rotate.sby``, the
decode controller ``atd_ldpc_ctrl``, with its scoreboard, from
``formal/ldpc_ctrl.sby``, and the layer processor ``atd_ldpc_lpu`` from
``formal/ldpc_lpu.sby``. The rotator and controller tasks run with yices and the
layer processor tasks with bitwuzla.

Decoder properties
~~~~~~~~~~~~~~~~~~

The four properties below are what the LDPC proofs establish for the decoder as
a whole. A property that spans the controller and the layer processor is
proved in two parts. The controller proof assumes a layer processor that
retires issued entries in order with their columns, and the layer processor
proof shows that the real one does so for every issue sequence the controller
can give. No harness connects the two units.

.. list-table::
   :header-rows: 1
   :widths: 26 24 14 16 20

   * - Property
     - Proof
     - Size
     - Depth
     - SVA twin
   * - No column is read while a write to it is outstanding, and every issued
       read is written within a bound
     - ``ldpc_ctrl.sby`` tasks ``safety`` and ``bound``, ``ldpc_lpu.sby``
       tasks ``prove`` and ``prove8``
     - Entries 6 and Columns 4 (controller), Lanes 4 and Flight 4 and 8
       (layer processor)
     - unbounded, k-induction depth 1
     - ``NoIssueOfBusyColumn``, ``NoReadAtWrite``, ``RetireOfOutstanding``,
       ``ReadOfIssuedColumn``, ``RetireAfterLayerClose``,
       ``RetireWithinBound`` (top)
   * - Every entry is written exactly once per iteration
     - ``ldpc_ctrl.sby`` task ``safety``, ``ldpc_lpu.sby`` tasks ``prove``
       and ``prove8``
     - as above
     - unbounded, k-induction depth 1
     - ``IssueInTableOrder``, ``WholeIterationIssued``,
       ``RetireInIssueOrder``, ``WriteAtRetire``, ``EntryWrittenOnce``,
       ``IterationWrittenWhole``, ``LastIterationWrittenWhole`` (top)
   * - No write of an aborted job reaches the APP buffers after its buffer
       is freed
     - ``ldpc_ctrl.sby`` task ``safety``, ``ldpc_lpu.sby`` tasks ``prove``
       and ``prove8``
     - as above
     - unbounded, k-induction depth 1
     - ``RetiredBeforeEnd``, ``NothingOutstandingAtEnd``, ``WriteAtRetire``,
       ``RetireOfCurrentJob``, ``NoWriteAfterFree`` (top),
       ``LpuWritesDecoding`` (APP buffers)
   * - The rotator returns out[r] = in[(r + s) mod Z] for r < Z, for every Z
       and s
     - ``ldpc_rotate.sby`` tasks ``lanes8``, ``lanes12`` and ``lanes16``
     - Lanes 8, 12, 16
     - unbounded, k-induction depth 5
     - ``RotatedWord`` (each rotator), ``WriteRotation`` (write side)

The second property follows from the controller issuing each entry once per
iteration and entry 0 only when nothing is in flight, together with the layer
processor writing each issued entry exactly once, in issue order and at its
column. The third follows from ``dec_free_o`` coming only for an aborted job
and only with ``dec_end_o``, which the controller gives only when no issued
entry is left unretired, together with the layer processor writing only at
the retire of an issued entry and never while ``suppress_i`` is high.

The twins marked top live in ``atd_ldpc_top``, which records the entry and the
job of every issue in issue order. They check that every retire belongs to the
job that owns the decoding buffer and comes before its ``dec_end_o``, that no
write follows ``dec_free_o`` before the next ``dec_start_o``, that no entry is
written twice between two issues of entry 0, and that all E entries were
written when entry 0 of a later iteration is issued or a job that was not
aborted ends.

The CPU time of each task below is the sum over every process of the task
(sby, yosys and the solver), measured one task at a time while the load average
was near 30 on eight cores. The LDPC tasks take 2.6 CPU-minutes together.

=================== ========= ============ ======
File                Task      Result       CPU
=================== ========= ============ ======
``ldpc_ctrl.sby``   safety    pass         26 s
``ldpc_ctrl.sby``   bound     pass         32 s
``ldpc_ctrl.sby``   cover     all reached  20 s
``ldpc_rotate.sby`` lanes8    pass         2 s
``ldpc_rotate.sby`` lanes12   pass         4 s
``ldpc_rotate.sby`` lanes16   pass         14 s
``ldpc_lpu.sby``    prove     pass         6 s
``ldpc_lpu.sby``    prove8    pass         44 s
``ldpc_lpu.sby``    cover     all reached  7 s
=================== ========= ============ ======

Rotator
~~~~~~~

The harness ``formal/atd_fv_ldpc_rotate.sv`` gives the rotator a free lift Z of
2 to Lanes and a free shift s below Z in every cycle with ``shift_valid_i``,
one cycle ahead of a free word, as the layer processor does. It carries Z, s
and the word through a pipeline of its own and compares the output two cycles
after the word with the rotation itself: out[r] = in[(r + s) mod Z] for r < Z
and 0 for r >= Z. Z and s can change from one word to the next, so words of
different shifts back to back are covered. The check does not rest on the
inverse rotation, so a rotator that wraps at Lanes instead of Z fails it.

The rotator holds nothing but its pipeline, and k-induction of depth 5 proves
the check without strengthening. The depth lets the base case reach the first
checked word, which leaves in step 4 after reset.

The SVA twin ``RotatedWord`` sits in the rotator itself. It carries the lift
and shift of each valid shift and the word of the next cycle to the output and
compares the output with the same rotation, so every simulation checks both
rotators of the layer processor at each Z and s that its jobs use.
``WriteRotation`` in the write side checks the APP write data the same way.

Decode controller
~~~~~~~~~~~~~~~~~

The controller has no parameter for the number of columns, so it is proved at
the package limits (72 scoreboard bits, 64 entries in flight, 2 layers waiting
for the write side) and the harness ``formal/atd_fv_ldpc_ctrl.sv`` limits the
profile of each job. Its Lanes parameter is 8, which only bounds
``check_fails_i``. Each job's profile has 2 to 6 entries (Entries) on 4 column
blocks (Columns).

=================== =========================================================
Neighbour           Model
=================== =========================================================
input stage         Free tokens and aborts. A token without error has a cap
                    of 1 to 63 iterations and a profile that passes the
                    validation rules the controller relies on: every column
                    below Columns, at least two entries per layer, no column
                    twice in a layer and the last flag on entry E - 1.
profile store       The table is sampled with the token and held until the
                    next token, as the profile lock holds the memory. A read
                    returns the entry at its index in the next cycle and a
                    free value in other cycles.
layer processor     Issued entries retire in issue order, each with its
                    column. A layer closes with its last entry or, as in the
                    read side, when ``suppress_o`` rises while it is open.
                    ``layer_write_i`` and ``check_valid_i`` come once per
                    closed layer, in order, and a layer's entries retire only
                    after its ``layer_write_i``. Every delay is free, as are
                    ``retire_changed_i`` and ``check_fails_i`` up to Lanes.
output stage        ``done_ready_i`` is free.
=================== =========================================================

For the retire bound each event that the layer processor can give next (the
retire of the oldest entry, a ``layer_write_i``, a ``check_valid_i``) also
comes within Delay = 2 cycles of becoming possible, so it waits for at most
two cycles. The model admits more than the layer processor does: it can retire
an entry in the cycle after its issue, where the layer processor needs at least
ten cycles.

The harness follows one entry index of the table, chosen by the solver with
each token, and one issued entry, marked by the solver, for the retire bound.
Iterations are counted at the issues of entry 0.

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - Property
     - Proof
     - SVA twin
   * - No entry is issued while an issue of its column has not retired,
       counting the cycle of the retire, so a column is never read before or
       in the cycle of its write. At most Columns entries are in flight and at
       most two layers wait for the write side
     - unbounded, k-induction depth 1
     - ``NoIssueOfBusyColumn``, ``NoReadAtWrite``, ``RetireOfOutstanding``,
       ``InflightBound``, ``PendingBound``, ``FinalizeRoom`` (layer
       processor)
   * - An issue carries the column, shift, last flag, layer, position, first
       flag and first-iteration flag of its table entry, and the profile is
       read only below entry E and only while the job is decoding
     - unbounded, k-induction depth 1
     - ``IssueInTableOrder`` (order only)
   * - Every entry is issued exactly once per iteration: the followed index
       once between two issues of entry 0 and once in the last iteration of a
       job that is not aborted. Entry 0 is issued only when nothing is in
       flight and every layer has been written and checked. The done token
       counts the iterations started, or one fewer when the job was aborted
       during an iteration
     - unbounded, k-induction depth 1
     - ``PassStartsDrained`` (layer processor), ``IssueInTableOrder``,
       ``WholeIterationIssued``
   * - No entry is issued after an abort of the job's tag, or in a job whose
       token is aborted, until the job ends. ``dec_end_o`` comes only when
       nothing is in flight and nothing is issued, and ``dec_free_o`` only for
       an aborted job, always for an aborted token
     - unbounded, k-induction depth 1
     - ``NoIssueAfterAbort``, ``NoIssueWhileSuppressed``,
       ``RetiredBeforeEnd``, ``NothingOutstandingAtEnd``
   * - An issued entry retires within 24 cycles with Delay 2
     - unbounded, k-induction depth 1
     - ``RetireWithinBound`` in the top, against the real layer processor's
       bound of 2E + 8 mb cycles

The strengthening sits under ``FV_INDUCTION`` and ties the controller's state
to the harness through hierarchical references. It holds that the prefetch
FIFO and the read in flight hold the table entries that follow the fetch
stage, that the fetch stage's layer and position and the issue register match
the table, that the entries in flight are consecutive table entries with
distinct columns, and that each scoreboard bit is set exactly when its column
is in flight or in the issue register. The counts of entries in flight,
layers waiting and layers not yet checked equal those of the harness, and the
iteration count and the followed index are tied to the state. The harness
repeats the state encoding of ``atd_ldpc_ctrl``, which must be kept in step
with it.

The retire bound adds a rank under ``FV_BOUND``: the cycles the marked entry
can still wait. Each retire up to and including its own counts Delay + 1
cycles, less the wait already spent on the oldest, and each layer up to its own
that waits for ``layer_write_i`` counts Delay + 1, less the wait already spent.
While its layer is still open, Delay + 2 cycles are added for closing and
writing the layer, two for each entry still to pass the fetch stage and up to
two for the prefetch of the next. The age of the marked entry plus the rank must
stay within 24 cycles, the smallest value that the induction step accepts at
Delay 2 and these sizes.

The ``cover`` task shows, within 24 cycles of reset, a column read in the cycle
after its retire, an entry held at the fetch stage on the column issued in that
cycle, two layers waiting for the write side, an aborted job freed after it
issued entries, a job that ends after two iterations and a marked entry that has
waited 16 cycles.

Every property passes and every cover is reached. The controller tasks were
also run against copies of the RTL with one deliberate fault each, and each
fault made the ``safety`` and ``bound`` tasks end undecided. bmc of depth 20
finds a trace for each of the six faults that break safety:

============================================ ====================================
Fault                                        Trace
============================================ ====================================
the pass does not set its scoreboard bit     column issued while in flight, 7
                                             cycles
any retire frees the column at the fetch     column issued while in flight, 9
stage                                        cycles
an entry passes in the cycle of an abort     issue after the abort, 5 cycles
the abort run-out waits for retires only     ``dec_end_o`` with a layer not yet
                                             written or checked, 10 cycles
the read index is not reset for a new job    profile read past entry E - 1, 7
                                             cycles
the stop decision waits for retires only     entry 0 issued before the checks of
                                             the iteration, 11 cycles
============================================ ====================================

A retire that does not clear its scoreboard bit stalls the controller without
breaking safety, so only the retire bound can catch it. Its induction step
fails, and bmc of the bound was stopped after 400 seconds without a trace.
These runs are not part of ``make formal``.

Layer processor
~~~~~~~~~~~~~~~

The harness ``formal/atd_fv_ldpc_lpu.sv`` drives the whole layer processor
(read side, finalize stage and write side) at Lanes 4 and L 5. It keeps a queue
of the entries issued and not yet retired, with the column of each, whether it
opens its layer and whether it closes it, and counts the closed layers that
have not yet given ``layer_write_o`` and ``check_valid_o``. A layer closes with
its last entry or, when ``suppress_i`` rises while it is open, with the entry
issued last.

The check memory, the sign memory and the data RAM of the Q FIFO feed only the
data path. Their read data is cut (``cutpoint``), which makes it free in every
cycle, and ``splitcells`` and ``opt_clean`` then remove the data logic that no
check reads. A free word can only add behaviours, so the cut does not weaken
the proof. Without it the model kept the min finder, the rotators and the
finalize records, and yices had not finished bmc step 20 after ten minutes.

Issues follow the rules that the controller proof shows the controller keeps,
and every field that the control logic does not read is free:

=================================================== =============================
Rule                                                Controller check
=================================================== =============================
No issue while ``suppress_i`` is high               ``NoIssueWhileSuppressed``
An issue opens a layer exactly when none is open,   issue register against the
and a layer closed by its last entry has at least   table, profile validation
two entries
At most Flight entries (4 or 8) are issued and      ``InflightBound`` (64)
not retired
A layer's first entry is issued only while fewer    ``FinalizeRoom``,
than two closed layers wait for ``layer_write_o``,  ``PendingBound``
counting one given in the same cycle
``suppress_i`` falls only when no entry is in       ``RetiredBeforeEnd``
flight and every closed layer has given
``layer_write_o`` and ``check_valid_o``
Column, shift, entry, layer, position, first-       none
iteration flag, configuration and APP read data
are free
=================================================== =============================

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Property
     - SVA twin
   * - The APP buffer is read in the cycle of an issue, at its column, and in
       no other cycle
     - ``ReadOnlyAtIssue``, ``ReadOfIssuedColumn``
   * - Each retire is of the oldest issued entry not yet retired and carries
       its column, so every issued entry retires exactly once and in issue
       order
     - ``RetireInIssueOrder``, ``RetireFollowsIssue``
   * - The APP write enable is high exactly at a retire without
       ``suppress_i``, and the write goes to the retired column
     - ``WriteAtRetire``, ``WriteOfRetiredColumn``,
       ``NoAppWriteWhileSuppressed``
   * - ``layer_write_o`` and ``check_valid_o`` come once for each closed
       layer, and the first entry of a layer retires only after its
       ``layer_write_o``
     - ``LayerWriteOfClosedLayer``, ``CheckOfClosedLayer``,
       ``RetireAfterLayerWrite``
   * - Once its layer has closed, the oldest entry in flight retires within
       8 cycles
     - ``RetireAfterLayerClose``

The first four rows are the layer processor model that the controller harness
assumes, except for its delays. The wait is counted from the cycle after the
close. With the write side free, the first entry of a layer retires 9 cycles
after the close, so the bound of 8 is reached.

Every property is proved by k-induction of depth 1. The strengthening under
``FV_INDUCTION`` reads the layer processor through hierarchical references. It
places each queued entry, in issue order, in one of the write stages W3 to W1,
the head register, the RAM output, a RAM slot or one of the read stages R4 to
R1, with its column and, in the read stages, its first and last flags. It ties
the layer being popped, the finalize queue, the layer done at the read side and
the layer being accumulated to the layer ends in the queue, and the counts of
waiting layers to the finalize queue and the check count pipeline. A rank of
the oldest entry bounds its remaining wait. The last invariant states that the
write side never pops an empty head register. The entry at place p of the head
register (0), the RAM output (1) or RAM slot k (2 + k) has a cost of p cycles,
which may not exceed the number of entries the write side pops before it, plus
one while no record has been taken for it. Without it the induction step found
states in which a record was taken while its first entry was still in the RAM.

The ``cover`` task shows, within 20 cycles of reset, a retire with four entries
in flight, a retire in the cycle of a layer's first issue, two closed layers
waiting, a record taken in the cycle the previous layer pops its last entry, a
retire while ``suppress_i`` closes a layer, an issue after an aborted layer has
drained and the wait of 8 cycles.

Every task passes and every cover is reached. The ``prove`` task was also run
against copies of the RTL with one fault each, and each fault made it end
undecided. bmc of depth 20 finds a trace for each:

============================================ ====================================
Fault                                        Trace
============================================ ====================================
the head register of the Q FIFO is loaded    a retire with the column of another
only when empty, not when popped             entry, 12 cycles
the APP write is not gated by                a write under ``suppress_i``, 11
``suppress_i``                               cycles
the read side gives each layer a degree one  an entry not retired 9 cycles after
short                                        its layer closed, 12 cycles
============================================ ====================================

The degree fault keeps every retire in issue order, since the write side only
shifts the layer boundaries by one entry, and only the retire bound catches it.
These runs are not part of ``make formal``.

Limits of the LDPC proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

* The controller is proved for profiles of at most 6 entries on 4 columns. The
  limit of 64 entries in flight and the scoreboard bits from column 4 up are
  never reached. At 8 entries the safety task took 39 seconds and the bound of
  24 cycles no longer passes the induction step.
* The retire bound holds for the harness's layer processor with Delay 2. The
  real layer processor is slower. The top's ``RetireWithinBound`` follows one
  issued entry at a time and checks it against 2E + 8 mb cycles, the bound of
  an iteration in the architecture document (decode controller section).
* The retire bound of 24 cycles is proved but not shown to be reached. A wait
  of 16 cycles is reached, and a cover of a 20-cycle wait (bmc to depth 40) was
  stopped after 15 minutes without a result.
* Of the done token, only the iteration count is checked.
* ``make formal`` proves the layer processor with at most 8 entries in flight,
  against 64 in the design. The same proof at Flight 16 passes in 5
  CPU-minutes, which is too long for CI, and is not part of ``make formal``.
* The retire bound of the layer processor counts from the close of a layer. How
  long a layer stays open depends on the controller, and the bound of a whole
  iteration is checked in simulation only (``RetireWithinBound``).
