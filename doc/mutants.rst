Mutation testing
================

The unit tests are measured by planting faults in copies of the RTL and checking
that the test of the faulted unit fails. Each fault changes exactly one line. The
faults are deliberate test bugs. They are kept in one table,
``dv/mutants/mutants.tsv``, and applied only to copies of the tree under
``build/mutants/``. No switch or define in the design enables them.

Drawing the table
-----------------

``dv/mutants/draw.sh`` collects the logic lines of every unit under ``rtl/``
except ``rtl/include``, ``rtl/common`` and ``rtl/top``. A logic line is a
continuous or procedural assignment, a declaration with an assigned value, an if
or case condition, or a case item. Declarations, ports, instance connections,
comments and loop headers are not candidates. The reset test of each always
block is left out because every test fails without it, and so are the reset
values of data registers, because the design never reads a data register before
its first valid write.

A line is control logic when it is an if or case condition, a case item, holds a
conditional operator, or assigns a signal whose name contains ``vld``,
``valid``, ``stop``, ``state``, ``ptr``, ``cnt``, ``count``, ``free``, ``hold``,
``busy``, ``rst``, ``full``, ``empty``, ``pop``, ``push``, ``gnt`` or ``take``.
Every other logic line is data logic.

The control lines and the data lines are shuffled separately by ``shuf`` with
the random source ``yes "paide-pmc mutants"``, and 15 of each are taken in
shuffled order. A line gets the first operator in the list below that changes
it, and only its first match is changed. A drawn line is passed over when no
operator applies or when the faulted module gives a Verilator lint message
(``--lint-only -Wall``) that the original does not. Passed-over lines are listed
with their reason in ``dv/mutants/dropped.tsv``.

.. list-table:: Operators, in order of preference
   :header-rows: 1

   * - Name
     - Change
   * - ``eq_ne``, ``ne_eq``
     - ``==`` to ``!=`` and back
   * - ``land_lor``, ``lor_land``
     - ``&&`` to ``||`` and back
   * - ``drop_not``
     - a logical negation is removed
   * - ``ge_gt``, ``lt_le``, ``gt_ge``
     - ``>=`` to ``>``, ``<`` to ``<=``, ``>`` to ``>=``
   * - ``plus_one``, ``minus_one``
     - ``+ 1`` to ``- 1`` and back (sized constants too)
   * - ``drop_inv``
     - a bitwise inversion is removed
   * - ``and_or``, ``or_and``
     - ``&`` to ``|`` and back, reductions included
   * - ``xor_xnor``
     - ``^`` to ``~^``
   * - ``const_swap``
     - ``1'b0`` and ``1'b1`` exchanged
   * - ``index_inc``
     - a constant bit or word index raised by one
   * - ``cond_negate``
     - an if condition inverted
   * - ``rhs_invert``
     - the assigned expression inverted bitwise

The patterns are in ``dv/mutants/operators.tsv``. The test of a row is the unit
test whose testbench instantiates the faulted module, directly or below it. A
module reached from more than one testbench gets the testbench with the fewest
modules, and ``pd_map`` and ``pd_rcfg`` are tested by ``unit-pd_csr``, which
instantiates both. A row is given a top-level test only when no unit testbench
reaches its module, and its test is changed to a unit test only after that unit
test has been run on the fault and seen to fail.

The table was drawn once, when every unit folder held its modules and every unit
named in the table had its testbench. The script refuses to draw again.
``draw.sh --append N`` adds N control and N data rows with new ids, continuing
the same shuffled order past every line already drawn. ``draw.sh --append N
--unit U`` draws the rows of a unit that joined later from that unit's own
lines alone, shuffled with the same random source. A row leaves the table
only when its faulted copy does not build or its line is gone, and it then moves
to ``dropped.tsv`` with that reason.

Running
-------

``make mutants`` runs every row and ``make mutants-ci`` only the rows whose test
passes on the unmutated tree. Both take one snapshot of the tree, run each named
unit test on the snapshot, and then give every row its own copy of ``rtl/``. The
faulted line is found at its number or, if the file has changed since the draw,
as the nearest line with the old text when no other such line is as near. Runs
of blanks compare as one, because Verible realigns lines when a neighbour
changes. The row's test is built with the
``unit-%`` rule of the Makefile and run on seed 1. ``MUTANT_JOBS`` rows run at
once, one per core by default (``nproc``).

Almost all of a unit test's build time is spent compiling the testbench, which
no fault touches. The unit builds of ``make coverage`` and of the runner
therefore keep each module in its own generated files (Verilator
``-fno-inline`` and ``--output-groups 0``) and compiles them through one
ccache in ``$(BUILD)/ccache``. The data-flow optimizer is turned off
(``-fno-dfg``) because it numbers its temporaries across modules, so a fault
in one module would rename members of all the others and every file would
compile again. The runner builds with exactly the flags of the coverage unit
builds, coverage included, so a row recompiles only the files of its faulted
module and relinks, also when the cache was filled by ``make coverage``. The
Verilator run itself is repeated for every row, and an equivalence proof uses
``MUTANT_JOBS`` jobs. Without ccache on the path every build compiles in full.

The baseline of a test is normally the runner's own build and run of the
unmutated snapshot, all of them started at once. In CI the runner instead
takes it from the verdict that ``make coverage`` wrote for the same unit
bench (``--verdicts $(BUILD)/cov/log``), because that run is the same build
of the same tree on the same seed. It waits for each verdict while the
coverage step is running (``--while PID``), and a unit bench that left no
verdict counts as failing. A row starts as soon as the baseline of its own
test has passed and fewer than ``MUTANT_JOBS`` rows are running.

Run that way on two cores (``taskset``), at a lower priority beside
``make -j2 -k cov-units JOBS=2`` and taking its baselines from the verdicts of
those builds, ``make mutants-ci MUTANT_JOBS=2`` took 2,888 s from the common
start and 3,067 s of processor time, on a machine shared with other builds.
The unit benches took 1,030 s and 1,566 s of processor time. The rows ended
as in the table below, with 99 passed and M01 and M33 surviving under their
waivers.

.. list-table:: Row results
   :header-rows: 1

   * - Result
     - Meaning
     - Counted as
   * - killed
     - the test failed: a check, a bound assertion or the cycle watchdog
     - passed
   * - equivalent
     - the test passed and ``dv/mutants/eqy/<id>.eqy`` proves the faulted
       module equivalent to the original
     - passed
   * - survived
     - the test passed, and no proof script proved the faulted module
       equivalent within its limit
     - failed
   * - survived, waived
     - the test passed and ``dv/mutants/waivers.tsv`` gives a reason
     - failed, does not fail the target
   * - no build
     - the faulted copy does not build
     - failed
   * - timeout
     - a process of the row's build or run reached the limit of
       ``MUTANT_TIMEOUT`` (1,800 s) of processor time, or four times that in
       wall time
     - failed
   * - line gone
     - no line of the file can be taken for the old text
     - failed
   * - unit test failing, not run
     - the test fails on the unmutated tree
     - not counted

The runner prints one line per row and a closing line ``N passed, N failed``. It
exits non-zero when a row that was run ends other than killed, equivalent or
waived. ``make mutants`` also fails when a row could not run because its test
fails unmutated. ``make mutants-ci`` leaves those rows out, so a unit's rows join
CI once its own test passes. At most two waivers are accepted.

Equivalence proofs
------------------

A row whose test passes is then proved equivalent by eqy if
``dv/mutants/eqy/<id>.eqy`` exists. The proof is limited by processor time,
never by wall time alone. The runner adds up the processor time of eqy and of
every process below it, including those that have ended, and stops the proof
when the sum reaches ``MUTANT_PROOF_LIMIT`` (600 s). Each of those processes
is also held to that limit by ``ulimit -t``. Four times ``MUTANT_TIMEOUT`` of
wall time is a backstop, as for the tests. A busy machine therefore makes a
proof slower but does not change its verdict. A proof that fails, is stopped
or does not end with every partition proved leaves the row survived, and the
row's detail says which, with the processor time used. ``run.sh --proofs``
runs only the rows that have a proof script, with the baselines of their
tests.

A proof is kept small enough to finish in about a minute of one core, so that
its limit holds with a wide margin. ``M27.eqy`` proves ``pd_hin_free_list``
at eight entries, three-bit indexes and three frees a cycle, the widest free
port that ``pd_hin`` gives it. The faulted default of ``link_addr`` is the same
line at every size, and the argument that it is never read does not depend on
the sizes. At the module's default size (256 entries, two frees) the memory
maps to 300 partitions instead of 52. That proof took 133 s of processor time,
but its wall time grew with the number of processes waiting for a core, and
in a CI run on four shared cores it was cut off at a wall-time limit of
1,800 s with 179 partitions proved. ``M92.eqy`` is unchanged.

Each proof was also run against a faulted copy that its unit test kills, to
show that it can fail: ``M27.eqy`` against M85 and ``M92.eqy`` against M89
both ended with partitions not equivalent.

The figures below were taken on an eight-core machine shared with other
builds and a layout run, and give processor time with wall time in
parentheses. Alone is eqy on one job at ``nice 5`` with no other run of ours
beside it, at a load average near 29 from the other work on the machine.
Under load is the row run by ``run.sh --proofs --jobs 2``, unit test
included, beside a ``make top-sim`` build and unit benches of ours, at a load
average of 28 to 35. Two busy cores is the same run with the runner and a
``make top-sim JOBS=2`` build both held by ``taskset`` to the same two cores.
The processor time of a proof changes little with the load, while its wall
time grows with it. The proof at the default size ran alone at a load average
of 6 to 22, beside short lint runs of ours, and on the two busy cores on two
jobs, with the build beside it for the first two of its three minutes.

.. list-table:: Equivalence proofs, processor time and wall time
   :header-rows: 1

   * - Proof
     - Partitions
     - Alone
     - Under load
     - Two busy cores
   * - ``M27.eqy``
     - 52
     - 18 s (44 s)
     - 21 s (78 s)
     - 23 s (47 s)
   * - ``M92.eqy``
     - 151
     - 66 s (115 s)
     - 81 s (258 s)
     - 83 s (133 s)
   * - ``M27.eqy`` at the default size, before this change
     - 300
     - 133 s (313 s)
     - not run
     - 178 s (177 s)

Results
-------

The table holds 100 rows, 48 control and 52 data. Thirty came from the first
draw (M01 to M30), of which M05, M11 and M14 have since left the table for
``dropped.tsv``, because their units were rewritten and their lines are gone.
Three draws of five control and five data rows each added the units that
joined later: ``pd_tel`` (M31 to M40), ``pd_bg`` (M41 to M50) and ``pd_sf``
(M51 to M60). A fourth draw of the same size, made when patrol scrub and the
error logs were added to ``pd_bg``, gave M61 to M70, every one of them in
``pd_bg_log``. The same change rewrote the register answer and the buffer
count of ``pd_bg``, so M44, M46 and M49 left the table for ``dropped.tsv``.
A fifth draw of the same size (``draw.sh --append 5 --unit pd_tel``), made
when the sketch rows of ``pd_tel`` were rebuilt so that queries and walks
finish within a bound, gave M71 to M80. That change removed the lines of
M31, M32, M34 and M37, which left the table for ``dropped.tsv``.

Five more draws followed the port-reset gating, the background reset values,
the tracker's release rotation and the removal of the background requester's
reset guarantee. ``draw.sh --append 3 --unit`` gave three
control and three data rows each to ``pd_hin`` (M81 to M86), ``pd_rsp`` (M87
to M92) and ``pd_sf`` (M93 to M98) once the gating had landed, and to
``pd_csr`` (M99 to M104) once the reset values and ``DIRTY_ADD_DONE`` had
landed. M100 has since left the table for ``dropped.tsv`` (see Dropped
below). ``draw.sh --append 2 --unit pd_sf`` gave M105 to M108 after the
release rotation of ``pd_sf_trk``, and ``draw.sh --append 2 --unit pd_csr``
gave M109 to M112 after the change to ``pd_csr_qos``. A draw takes lines from the whole unit,
and only M89 fell on a line that these changes wrote. They removed no drawn
line. Every row's line was followed through the history of its file
from the commit that drew it, and each landed on an unchanged line with the
row's old text. Later changes moved many of those lines, and the line column
was then set again to where each text now stands, taking the nearest line
where a text occurs more than once. An exact search does not find the
text of M09, M12 and M17, because Verible aligns their columns with runs of
blanks, which the runner compares as one. The translation stages of
``pd_sf_snp`` are written once in a loop over the two translation pipes, so
M51, M53 to M56, M94, M95 and M106 fault both pipes at once, while M52 stays
on the host pick of pipe 0. By unit the rows are
``pd_csr`` (20, including ``pd_rcfg``), ``pd_sf`` (20), ``pd_bg`` (17),
``pd_tel`` (16), ``pd_hin`` (12), ``pd_rsp`` (6), ``pd_dec`` (4), ``pd_qos``
(3) and ``pd_haz`` (2). No line of ``pd_mem`` or ``pd_map`` was drawn. Every
row names a unit test.

Rows leave the table only for ``dropped.tsv``, which also lists the drawn
lines that were passed over: eight where no operator applies and four whose
faulted file fails lint. The rows that left are these.

.. list-table:: Rows moved to ``dropped.tsv``
   :header-rows: 1

   * - Rows
     - File
     - Reason
   * - M05
     - ``rtl/csr/pd_rcfg.v``
     - line gone after the unit was rewritten
   * - M11
     - ``rtl/csr/pd_csr_qos.v``
     - line gone after the unit was rewritten
   * - M14
     - ``rtl/hin/pd_hin.v``
     - line gone after the unit was rewritten
   * - M44, M46
     - ``rtl/bg/pd_bg.v``
     - line gone after scrub and the error logs were added
   * - M49
     - ``rtl/bg/pd_bg_san.v``
     - line gone after scrub and the error logs were added
   * - M31, M32, M34, M37
     - ``rtl/tel/pd_tel_cm.v``
     - line gone after the sketch rows were rebuilt
   * - M100
     - ``rtl/csr/pd_rcfg.v``
     - line gone after a redundant clear of the table read data was removed
   * - M90
     - ``rtl/rsp/pd_rsp_rbuf.v``
     - line gone after the ready lists moved into RAM

The figures below are from one run of ``make mutants-ci BUILD=build
MUTANT_JOBS=4`` on the table as it then stood. It took 1,648 s of wall time on four
jobs, and the last baseline passed after 637 s. The machine was shared with
other builds and layout runs, at a load average near 20 on eight cores, and
the compiler cache was warm from earlier runs of single rows of every unit
test in the same tree. The time is therefore not comparable with the earlier
figure of 436 s on eight jobs with an empty cache. The ``pd_sf`` bench is the
slowest. Its unmutated run took 604 s of simulation here and 208 s in an
earlier run on a quieter machine.

That run covered M01 to M108. Every baseline passed, so every row ran. The
run ended with 94 passed and 4 failed, and the target fails on M98 and M100.
The reset guarantee of the background requester was removed from
``pd_csr_qos`` after the run, the checker of the ownership proof was bound in
the ``pd_csr`` bench, and the ``pd_dec`` checker gained assertions. On that tree
``dv/mutants/run.sh --jobs 3`` was run on the rows of ``pd_csr`` that did not
end killed and on the new ones: M109 to M112 were killed, M01 survived and is
waived, and M100 survived. The other rows were not run again. No row lies in
``pd_csr_qos``. M98 was then killed by a new unit test and M100 was dropped
(see below).

The table below gives the result of every row of the present table, 100 rows,
from a ``.ci/run`` of this tree on a clean clone with an empty ``HOME``, on eight
cores shared with five layout runs. It ran ``make mutants-ci`` beside the
test command on all of them and ended with 98 passed and 2 failed, M01 and
M33, both surviving under their waivers. M27 and M92 were proved equivalent by
eqy in 82 s and 243 s of processor time. The run took 3,787 s on eight jobs,
and the last baseline passed after 1,356 s.

.. list-table:: Results of the whole table
   :header-rows: 1

   * - Result
     - Control
     - Data
     - Rows
   * - killed
     - 46
     - 50
     - every row but M01, M27, M33 and M92
   * - equivalent
     - 0
     - 2
     - M27, M92
   * - survived, waived
     - 2
     - 0
     - M01, M33

M30 survived the first full run, which was
made before the table was committed. The ``pd_hin`` unit test then gained a
case that sends a snoop-response error every cycle while credit overflows and
request errors arrive. It checks that neither of those sources is starved,
and that case kills M30. The order among the three error sources of one port
is not fixed by the specification, so the case checks a bound, not the order.
M51 sets the reset value of a valid flag in the snoop translation pipeline,
which sends one translation result with no translation behind it right after
reset. The tracker ignores a result for an idle entry, so it survived until
the filter checker gained ``a_xlt_done_started``: every translation result
must answer a translation in flight. M61 inverted the default arm of the error
log's read-data select, which only the read of ``ERRLOG_CTRL`` reaches, and
that answer was also forced to zero by a second mask, so the fault could not
be seen. The redundant mask was removed. The read then answers zero with
``PSLVERR`` through the default arm alone, and the unit test, which checks
the read data of every refused read, kills M61.

M81 keeps the error-report turn of ``pd_hin`` where it is after a credit
overflow is reported, instead of handing it to request errors. It survived
its first run. With an overflow pending in every cycle, a request error then
waits without limit once the turn has passed it. The ``pd_hin`` unit test
gained a case that returns too many credits in every cycle while eight
request errors arrive, and checks each request error within the
protocol-error latency of 8 cycles. Overflows lost in the cycles a request
error is reported are allowed. That case kills M81.

Equivalent
   M27 changes the default of ``link_addr`` in ``pd_hin_free_list``. That value
   is read only where ``link_we`` is set, and the row is proved equivalent by
   ``dv/mutants/eqy/M27.eqy`` (every partition proved) at the reduced size
   given under Equivalence proofs.

   M92 changes one reduction in ``unused_rsp`` of ``pd_rsp``, a wire that only
   collects signals the unit does not read and drives nothing.
   ``dv/mutants/eqy/M92.eqy`` proves ``pd_rsp`` equivalent, with its two
   submodules as black boxes because the fault is outside them.

Waived
   M01 sends the reconfiguration state machine to an unused state code for one
   cycle after the initialization sweep, from which it returns to idle. A
   register command in that cycle gets one more wait state. ``MAP_CMD``,
   ``COMMIT`` and ``TBL_DATA0`` may insert wait states, so no behaviour at the
   ports changes, and no test can kill it without fixing a latency that the
   interface specification leaves free.

   M33 changes ``if (qry_wait_q && qry_back)`` to ``||`` in the read-data
   register of ``pd_tel``, so the register loads the query result in every
   cycle a query waits, not only in the cycle it returns. ``pd_csr`` takes
   the read data only with ``tel_csr_done``, which is set only in the return
   cycle, and both versions load the same value there. A query return
   without a waiting query cannot happen, because a query waits from the
   cycle it is issued. The change is visible only on a bus value that no one
   reads, and no equivalence proof was attempted. The rebuilt sketch left
   that line of ``pd_tel`` as it was, so the row and its waiver stay.

Killed after the runs
   M98 inverts ``grant_above`` in ``pd_sf_trk_pick``. Only the release picks
   of the tracker read it, as the pointer their rotation starts from, and
   with the fault every release pick takes the lowest done entry of its lane.
   That is the fixed-priority pick that the rotation replaced, under which a
   done entry waits for as long as lower entries of its lane keep finishing.
   The ``pd_sf`` unit test passes with it, because no done entry of its
   traffic waited past the tracker checker's bound of 5 + 64 cycles. The new
   ``unit-pd_sf_trk_pick`` checks the pick, wired with its pointer register
   as the tracker wires it, against a model of its own over 200,000 picks,
   with dense phases in which a high entry requests in every pick while lower
   ones keep requesting. It checks every grant, its index and the pointer,
   and that no request is passed over 64 times in a row. It fails on M98 with
   501,370 of its checks, and the row now names that test.

Dropped
   M100 changed ``!=`` to ``==`` in the clear of ``rcfg_rc_rdata`` in
   ``pd_rcfg`` after commands other than a table read. ``TBL_DATA0`` is
   answered in the cycle ``rcfg_rc_done`` is set, and the register is loaded
   with the table entry at the same clock edge, so the clear could change
   ``PRDATA`` only in the wait states of a ``TBL_DATA0`` read, where APB
   leaves it undefined. The clear was redundant and was removed, as the
   second mask of the error log was for M61, so the row moved to
   ``dropped.tsv`` with its line gone.
