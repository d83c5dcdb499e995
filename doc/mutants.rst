Athos-TDEC mutation testing
===========================

Mutation testing checks that the testbenches notice a fault in the RTL. Each
mutant is a deliberate test bug: one line of one RTL unit, changed by a fixed
operator. It is applied to a copy of ``rtl/`` under ``build/mutants/<id>``,
never to the product sources, and the copy is built and run against the test
named for it. A mutant is killed when that test fails, whether through a
scoreboard check, an SVA assertion or a testbench cycle watchdog. A build
error or a wall-clock time-out is not a kill.

Drawing the lines
-----------------

``dv/mutants/draw.py`` lists the candidate lines of the units ``in``, ``ilv``,
``siso``, ``xmem``, ``ctrl``, ``out``, ``regs`` and ``common``. Packages, the
RAM and reset wrappers and the top level are not drawn. A candidate is an
``assign`` or procedural assignment line, a continuation line of one, or the
condition of an ``if`` or ``case``. Declarations, loops, generate conditions,
assertion macros and the reset condition are never drawn, and a reset value
only when it belongs to a control signal.

A line is control when it is an ``if`` or ``case`` condition, or when the
signal it assigns has a state, handshake, counter or enable word in its name
(the list is ``CONTROL_WORDS`` in the script). Every other line is datapath.

Each class gets 15 lines, split over the units by largest remainder in
proportion to the unit's number of candidates of that class. Each unit's share
is drawn with ``shuf -n N --random-source=dv/mutants/seed.bin``, so the draw
can be repeated from the committed seed file and the RTL it was drawn from.
The ``common`` unit has 32 control and 5 datapath candidates, below a share of
one in either class, so it received no line.

The fault of a line is the first operator of the following list that applies,
at its first match to the right of the assignment.

===== ========= =========================================================
Order Operator  Change
===== ========= =========================================================
1     eq        ``==`` and ``!=`` swapped
2     lt        ``<`` and ``<=`` swapped (comparisons only)
3     gt        ``>`` and ``>=`` swapped
4     logic     ``&&`` and ``||`` swapped
5     bitwise   binary ``&`` and ``|`` swapped
6     arith     binary ``+`` and ``-`` swapped
7     const     a literal outside a select plus one (``'0`` and ``'1``
                swapped, sized literals wrap at their width)
8     invert    the condition of an ``if`` negated
9     index     a constant bit select moved by one (down, or up from 0)
10    zero      the right-hand side of a one-line assignment replaced by
                ``'0``, unless it is a named constant
===== ========= =========================================================

The table ``dv/mutants/mutants.tsv`` was committed before any mutant ran. Its
first line states that the rows are deliberate test bugs applied only to
copies. A row leaves the table only when it does not build or its line is
gone, and it then moves to a ``# removed`` line with the reason.
``draw.py --add`` draws a replacement of the same unit and class from the
lines not yet used, so later draws only add rows. ``draw.py --check`` confirms
that every old text is still at its line, and names the new line of a text
that an RTL edit has moved.

Running
-------

``make mutants`` runs ``dv/mutants/run.py`` over the table, as many rows at a
time as the machine has cores (``JOBS``) and at most six. For each row the
script copies ``rtl/`` to ``build/mutants/<id>/rtl``, replaces the line, and
runs the row's pytest node with ``ATD_RTL_ROOT`` set to the copy.
``dv/common/runner.py`` then reads the file list, the sources and the include
directory from the copy, and builds under ``build/mutants/<id>/build``,
which the script removes once the row has its result, because the builds of
both tables would take about 8 GB. Testbench sources still come from the
repository. The script sets
``ATD_COVERAGE=0``, so the mutated builds collect no coverage, which nothing
reads, and compile faster. A row whose old text is not at its line is reported as not
applied. The wall-clock limit is 2400 s per row. The log of each row is
``build/mutants/<id>/run.log`` and the summary is also written to
``build/mutants/results.tsv``.

The script closes with ``N passed, M failed``. Killed, equivalent and waived
rows pass, and a survivor, a build error, a time-out or a row that was not
applied fails, so the target fails on any of them. ``--only M04,M27`` and
``--units siso,xmem`` select rows.

A test can begin with ``NAME=value`` words, which the script puts into the
environment of the run. ``COCOTB_TEST_FILTER=<name>`` then runs one cocotb
test of the module, which the rows of ``top_mutants`` use to run only the test
written for them.

The column ``test_after_review`` holds the outcome of the review of a
survivor. It can name the pytest node of a new test, which is then run instead
of the original one, ``eqy:<module>`` for an equivalence proof, or ``waived``.
A waiver needs its reason on a ``# waived`` line of the table, and the script
refuses more than two waivers.

For an ``eqy:`` row the script reads the repository as gold and the mutated
copy as gate with ``read_slang -D SYNTHESIS``, both at the module's default
parameters, and runs eqy with the ``sby`` strategy (smtbmc with yices, depth
5). The ``sat`` strategy is not used, because in a trial it reported a
deliberately different comparison in ``atd_ext_out`` as equivalent, where the
``sby`` strategy found the difference. ``eqy:<module> whole`` proves the
module as one partition. Without it eqy cuts the module at every matched net
and runs the solver once for each partition, 327 times for ``atd_ext_out``.

Results
-------

The first run used the test of each row as drawn. M17 (``'0`` assigned to an
unpacked array) and M25 (``'0`` assigned to an enum, Verilator ``ENUMVALUE``)
did not build and were replaced by M31 and M32. Nine mutants survived. Six are
killed by the new tests in ``dv/tests/top/test_top_mutants.py``, one was proved
equivalent with eqy and one is waived. The line of the ninth, M29, was removed
later, and M33 was drawn in its place. The line of M09 went when the recursion unit
started to read its branch selects from a registered copy, and M34 was drawn in
its place. The line of M11 went when the neighbour beta outputs of the boundary
store were registered, and M35 was drawn in its place. M35 survived and is
waived as equivalent.

===== ===== ======== ======== ============ ============ ===========================
Id    Unit  Class    Operator First run    Final        Test
===== ===== ======== ======== ============ ============ ===========================
M01   in    datapath zero     killed       killed       ``top_puncture``
M02   in    control  eq       killed       killed       ``top_puncture``
M03   in    control  logic    killed       killed       ``top_puncture``
M04   in    datapath zero     survived     killed       ``top_mutants``
M05   in    control  invert   killed       killed       ``top_blocks``
M06   ilv   control  invert   killed       killed       ``top_tables``
M07   ilv   control  const    killed       killed       ``top_tables``
M08   ilv   datapath const    survived     waived       none
M09   siso  datapath index    killed       removed      none
M10   siso  datapath zero     killed       killed       ``atd_siso[2-64-8-1024]``
M11   siso  control  logic    killed       removed      none
M12   siso  control  gt       survived     equivalent   eqy on ``atd_ext_out``
M13   siso  datapath eq       killed       killed       ``atd_siso[1-16-5-2048]``
M14   siso  control  zero     killed       killed       ``atd_siso[1-16-5-2048]``
M15   siso  datapath eq       killed       killed       ``atd_siso[2-64-8-1024]``
M16   siso  datapath zero     killed       killed       ``atd_siso[1-16-5-2048]``
M17   xmem  datapath zero     build error  removed      none
M18   xmem  control  arith    killed       killed       ``atd_xmem[1-32-512]``
M19   ctrl  datapath zero     survived     killed       ``top_mutants``
M20   ctrl  datapath zero     survived     killed       ``top_mutants``
M21   ctrl  control  eq       killed       killed       ``top_stopping``
M22   ctrl  datapath arith    survived     killed       ``top_mutants``
M23   ctrl  control  logic    killed       killed       ``top_stopping``
M24   ctrl  control  zero     killed       killed       ``top_stopping``
M25   out   control  zero     build error  removed      none
M26   out   datapath const    survived     killed       ``top_mutants``
M27   regs  datapath bitwise  survived     killed       ``top_mutants``
M28   regs  datapath const    killed       killed       ``top_registers``
M29   regs  control  zero     survived     removed      none
M30   regs  control  zero     killed       killed       ``top_registers``
M31   out   control  zero     killed       killed       ``top_stopping``
M32   xmem  datapath zero     killed       killed       ``atd_xmem[1-32-512]``
M33   regs  control  logic    killed       killed       ``top_registers``
M34   siso  datapath eq       killed       killed       ``atd_siso[1-16-5-2048]``
M35   siso  control  eq       survived     waived       none
===== ===== ======== ======== ============ ============ ===========================

Names starting with ``top_`` are ``dv/tests/top/test_<name>.py`` at
``NUM_ENGINES`` = 1. ``atd_siso`` and ``atd_xmem`` are the unit testbenches in
``dv/tests/siso`` and ``dv/tests/xmem`` with their parameters in brackets.

Each row runs the cheapest test known to kill it. The engine rows were drawn
against ``atd_siso[2-64-8-1024]``, and M13, M14, M16 and M34 are also killed
by the one-engine build ``atd_siso[1-16-5-2048]``, which compiles in about half
the time. M10 and M15 survive at one engine, because their lines only act
between neighbouring engines, so they keep the two-engine build and run only
its cocotb test ``algorithms_and_scales``, which fails on both within a
few seconds, where a hung decoder holds the others until their watchdogs
expire. M18 and M32 are killed by the smallest memory build,
``atd_xmem[1-32-512]``. The rows of
``top_mutants`` run only the cocotb test written for them:
``abort_after_last_beat`` (M04), ``crc_with_short_last_unit`` (M19, M20, M26),
``abort_at_half_end`` (M22) and ``abort_waiting_jobs`` (M27).

Survivors
---------

M04 (``atd_in_frame``, ``ended_d`` held at 0) lets the end-of-frame flag fall
one cycle after the last beat, so a job aborted after its last beat but before
its load completes reserves its tag. ``abort_after_last_beat`` aborts jobs
one to four cycles after the last beat is taken and then pushes the same tag,
which must be accepted.

M19 and M20 (``atd_crc``) break the bit-serial steps of a last CRC unit shorter
than sixteen decisions. No drawn test enabled the CRC.
``crc_with_short_last_unit`` runs jobs of 100 and 41 bits with a correct CRC of
degree 8, 16 and 24 and one with a wrong CRC.

M22 (``atd_iter_ctrl``) changes the halves reported when an abort arrives in
the cycle its half reaches the barrier. ``abort_at_half_end`` aborts 25 copies
of one job, each one cycle later, across the end of a half, and requires the
reported halves to rise once, from the cut half to the next, and never fall.

M26 (``atd_out_stage``) sets the soft lanes past K to all ones. The drawn test
uses only block lengths that are multiples of 16, and
``crc_with_short_last_unit`` sends soft output for K = 100 and K = 41.

M27 (``atd_desc_queue``) never marks a queued job as aborted.
``abort_waiting_jobs`` keeps both channel buffers busy, so a fourth job stays
in the descriptor queue, and aborts it and the job the input stage holds.

M29 (``atd_regs``) sent the data requests of a table load with table 0
whatever table was opened. The interleaver takes the table from the open
request, so the packet and status stayed the same, and only a check of the
internal request port could kill it. The table select was then dropped from
the data requests, which removed the line and the check with it.

M12 (``atd_ext_out``, ``>`` made ``>=`` in the soft-output clamp) is
equivalent, because an APP value equal to the clamp limit gives the same soft
value on either branch. eqy proves ``atd_ext_out`` equivalent with the mutant.

Waivers
-------

====== ==================================================================
Id     Reason
====== ==================================================================
M08    Equivalent. ``issued_all_q`` is read only in ``StLoad``, and the only
       way into ``StLoad`` is a table open, which clears it, so the value
       the mutant leaves after a completed load is never seen. eqy fails on
       the partition of ``issued_all_d``, and with ``issued_all_*`` left
       unmatched it fails on ``req_ready_o``, because the state is then a
       free input of the partition and the invariant spans the
       ``StPrepare`` cycles.
M35    Equivalent. The trellis selects and the LLR tree wiring of
       ``atd_siso_ctrl`` are read only by the recursion steps and the LLR
       leaves, which run in ``StRun``. The mutant skips the load in
       ``StBase`` and loads the same ``cfg_q`` in ``StRel`` and every
       later state, so the copies in the recursion units hold the new
       half's values from the fourth cycle after ``half_start``, at least
       a window before the first step. Every engine test and
       ``top_blocks``, ``top_random`` and ``top_engines8`` pass with the
       mutant. ``atd_siso_ctrl`` alone is not equivalent, because its
       wiring outputs differ while the engine is idle, in ``StBase`` and in
       ``StRel``.
====== ==================================================================

Run time
--------

``make mutants`` over the reviewed table took 12 min 37 s of wall time on an
8-core machine shared with other builds (load average 50 to 87). The first run
of the drawn table, with the shorter original tests, took 9 min.

CPU time (user plus system) was measured with ``/usr/bin/time`` while other
jobs kept the load average near 20 on eight cores. Run one row at a time,
before the mutated builds left out coverage and shared the Verilator runtime,
the table took 61 CPU-minutes: 100 to 170 s per top-level row, 90 to 130 s per
engine row, 55 to 70 s per memory row and 300 s for the eqy proof of M12. With
those changes ``make mutants`` took 44 CPU-minutes and 22.5 min of wall time on
two cores (``taskset -c 0,1``, two rows at a time): 70 to 90 s per top-level
row, 73 to 132 s per engine row, 17 s per memory row and about 500 s for M12,
whose eqy run starts four solvers at once on the two cores.

The rows whose test changed were run again one at a time on each of three
cores under a load average of 30 to 50. The figures before are those of the
two-core run above, and the ones after include the copy of ``rtl/``.

===== ================================= ================ ===============
Id    Test                              CPU time before  CPU time after
===== ================================= ================ ===============
M04   ``abort_after_last_beat``         89 s             65 s
M10   ``algorithms_and_scales``         76 s             78 s
M11   ``algorithms_and_scales``         84 s             81 s
M12   eqy on ``atd_ext_out``, whole     480 s            115 s
M13   ``atd_siso[1-16-5-2048]``         73 s             42 s
M14   ``atd_siso[1-16-5-2048]``         75 s             44 s
M15   ``algorithms_and_scales``         132 s            84 s
M16   ``atd_siso[1-16-5-2048]``         83 s             51 s
M18   ``atd_xmem[1-32-512]``            17 s             13 s
M19   ``crc_with_short_last_unit``      89 s             64 s
M20   ``crc_with_short_last_unit``      88 s             72 s
M22   ``abort_at_half_end``             89 s             71 s
M26   ``crc_with_short_last_unit``      78 s             68 s
M27   ``abort_waiting_jobs``            78 s             71 s
M32   ``atd_xmem[1-32-512]``            16 s             12 s
M34   ``atd_siso[1-16-5-2048]``         79 s             49 s
===== ================================= ================ ===============

The build takes most of every row, and its time varies with the load by more
than the few seconds that M10 and M11 gain from the shorter run. Together the
rows save about 11 CPU-minutes, which brings the table to about 33
CPU-minutes.
