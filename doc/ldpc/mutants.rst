LDPC decoder mutation testing
=============================

The LDPC decoder has its own table of 30 mutants, ``dv/mutants/ldpc_mutants.tsv``,
drawn once by the turbo decoder's script with ``python3 dv/mutants/draw.py
--ldpc`` and run by ``dv/mutants/run.py --table dv/mutants/ldpc_mutants.tsv``,
which ``make mutants`` calls after the turbo decoder's table. Each mutant is a
deliberate test bug, applied to a copy of ``rtl/`` under ``build/mutants/<id>``
and never to the product. The rules of the draw, the operators and the results
are those of the turbo decoder's table (see the mutation testing document).

The units of the draw are groups of files in ``rtl/ldpc/`` named by their
prefix:

========= ===========================================================================
Unit      Files
========= ===========================================================================
``in``    ``atd_ldpc_in``, ``atd_ldpc_in_frame``, ``atd_ldpc_in_pack``
``app``   ``atd_ldpc_app``
``prof``  ``atd_ldpc_prof``
``lpu``   ``atd_ldpc_lpu``, ``atd_ldpc_lpu_read``, ``atd_ldpc_lpu_final``,
          ``atd_ldpc_lpu_write``, ``atd_ldpc_rotate``
``ctrl``  ``atd_ldpc_ctrl``
``out``   ``atd_ldpc_out``
``regs``  ``atd_ldpc_regs``, ``atd_ldpc_desc_queue``
========= ===========================================================================

The package and the top are not drawn. The draw gave 15 control and 15
datapath lines: 7 in the input stage, 2 in the profile store, 5 in the layer
processor, 5 in the controller, 3 in the output stage, 8 in the register file
and none in the APP buffers, which have the fewest candidates.

Killing tests
-------------

Each row names the cheapest test found to kill its mutant. The top-level tests
run on the (``LANES``, L) = (32, 5) build, the layer processor's testbench at
(32, 5) and the controller's at 32 lanes. A test that begins with
``COCOTB_TEST_FILTER=<name>`` runs only the cocotb test of that name in the
module, because ``run.py`` puts leading ``NAME=value`` words into the
environment of the run. A filter that selects no test makes the row a test
error and never a kill. Every test named in the table passes on the unmutated
RTL. The results below name a top-level module without its ``test_ldpc_``
prefix, followed by the cocotb test where a filter selects one.

Nearly all of a row's CPU time goes into its Verilator build. A mutant of the
top costs about 50 CPU-seconds, of which the test, started on a finished build,
takes 5 to 7, and a mutant of the controller or the layer processor 9 to 15.
The builds collect no coverage, are compiled at ``-O1`` and copy the shared
Verilator runtime, as the other builds of the test command do.

Results
-------

=== ==== ======== ======== =========== =========================================== =====
Id  Unit Class    Operator Result      Test                                        CPU s
=== ==== ======== ======== =========== =========================================== =====
N01 in   datapath logic    killed      ``traffic`` ``back_to_back``                50
N02 in   control  invert   killed      ``smoke``                                   47
N04 in   control  const    killed      ``smoke``                                   48
N05 in   datapath const    killed      ``smoke``                                   53
N06 in   datapath lt       killed      ``corners`` ``rescale_values``              52
N07 in   control  invert   killed      ``smoke``                                   52
N08 prof control  lt       killed      ``profiles`` ``validation_refusals``        51
N09 prof datapath const    killed      ``smoke``                                   43
N10 lpu  datapath eq       killed      ``test_atd_ldpc_lpu`` ``random_jobs``       14
N11 lpu  control  lt       waived      none                                        0
N12 lpu  datapath const    killed      ``test_atd_ldpc_lpu`` ``directed_profiles`` 14
N13 lpu  datapath zero     killed      ``test_atd_ldpc_lpu`` ``random_jobs``       15
N14 lpu  control  zero     killed      ``test_atd_ldpc_lpu`` ``random_jobs``       13
N15 ctrl control  eq       killed      ``test_atd_ldpc_ctrl`` ``cap_limit``        11
N16 ctrl datapath zero     killed      ``test_atd_ldpc_ctrl`` ``cap_limit``        9
N17 ctrl control  const    killed      ``test_atd_ldpc_ctrl`` ``finalize_queue``   10
N18 ctrl control  zero     killed      ``test_atd_ldpc_ctrl`` ``cap_limit``        9
N19 ctrl datapath const    killed      ``test_atd_ldpc_ctrl`` ``shared_column``    11
N20 out  control  invert   killed      ``smoke``                                   51
N21 out  control  zero     killed      ``smoke``                                   54
N22 out  datapath zero     killed      ``corners`` ``output_modes``                54
N23 regs datapath eq       equivalent  eqy on ``atd_ldpc_desc_queue``              166
N24 regs control  const    killed      ``smoke`` (assertion ``AbortOfLockedJob``)  41
N25 regs datapath zero     waived      none                                        0
N27 regs control  index    killed      ``smoke``                                   52
N28 regs control  gt       killed      ``errors`` ``tag_rules``                    53
N29 regs datapath zero     killed      ``smoke``                                   50
N30 regs datapath const    killed      ``errors`` ``tag_rules``                    53
N31 regs datapath index    killed      ``registers`` ``register_map``              51
N32 in   control  logic    killed      ``traffic``                                 55
=== ==== ======== ======== =========== =========================================== =====

Each row was run alone with ``run.py --only <id>``. The CPU column is the user
and system time of the whole row, build included, taken while the machine's
load average was near 40. The table took 19.8 CPU-minutes, against about 26
when every row ran the whole module of its unit.

Earlier runs counted N23, N24, N25, N27, N28 and N30 as killed only because
the top-level runner failed after their tests had passed: it copied a coverage
file that a build without coverage does not write. The runner now copies
coverage only from builds that collect it, and N27, N28 and N30 are killed by
the tests in the table.

N23 turns ``==`` into ``!=`` in ``checking_match`` of the descriptor queue,
which only the assertion ``AbortAfterChecks`` reads. Synthesis leaves the
assertion out, and its antecedent never holds, because an abort reaches the
queue at least three cycles after a push and the checks take two. eqy proves
``atd_ldpc_desc_queue`` equivalent with the mutant in its 114 partitions.

N24 sets the default of ``abort_locked_o`` to 1, so the port differs in every
cycle without an abort hit. The abort queue stores the bit only on a hit, and
every entry that an abort can hit holds a locked profile, so no test saw it.
eqy cannot prove it on the descriptor queue alone, because the port itself
differs. The queue now carries the assertion ``AbortOfLockedJob``, which states
that an abort removes only jobs that locked their profile and reports a lock
exactly for a removal, and which the mutant fails in the first cycle after
reset. The assertion was written after the mutant had survived.

N25 clears the top entry of the queue in a cycle that takes the head, where the
old value was kept. That entry's valid bit is cleared in the same cycle, every
reader of an entry is qualified by its valid bit, and a push writes every field
before the entry is valid again. eqy fails on the partition of ``entry_d``,
because each entry's tag is a port of the queue. It is waived as equivalent,
the second of the two waivers.

N03 named a line of the input stage's hand-over that a later change rewrote to
keep an offered token stable. Its line was gone, so it left the table and N32,
a control line of the same unit (``fresh_q || fill_q`` in the framing), was
drawn in its place.

N26 did not build (``'0`` assigned to an enum), so it left the table and N31,
a datapath line of the same unit, was drawn in its place. N11 changes
``4 * q + p < Groups`` into ``<=`` in the failed-check count of the finalize
stage. Groups is ``LANES`` / 8 and a multiple of four for every legal
``LANES``, so the index never reaches Groups and the mutant is equivalent. eqy
proved it equivalent at the default ``LANES`` = 96 in 13 minutes of wall time
on four cores, which is too long to repeat in every CI run, so the row is
waived with that reason.
