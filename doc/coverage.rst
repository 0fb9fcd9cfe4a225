Paide-PMC coverage
==================

Coverage is measured by Verilator itself, and ``make coverage`` is the test
step of the test command. It builds the top-level testbench and every unit
testbench once with line and branch coverage (``--coverage-line``) and with the
cover properties of the bound checkers (``--coverage-user``). It runs every
unit testbench and every test of ``dv/tests/top_tests.txt`` once on its seed,
with the same assertions, checks and figures as ``make test``, each run writing
its own coverage database. The report is made from exactly those databases:
``dv/coverage/cov_report.py`` reads each of them, sums the points and reports
them per RTL file and per unit, and ``verilator_coverage`` merges them into
``$(BUILD)/cov/merged.dat`` for annotation. The report is
``$(BUILD)/cov/report.txt``. The verdict of each run is in ``$(BUILD)/cov/log``
(``summary.txt`` for the top-level tests with their figures, ``unit-NAME.txt``
for each bench), beside the logs of the top-level runs.

A run passes when the simulation ends without an error, its closing line
counts no failed check and no figure misses its target. Every run is made even
when an earlier one fails, and the longest tests (``COV_FIRST``:
``sf_omh_owned_lines``, ``bg_reset_release``, ``bg_reset_dirty_add``,
``dirty_reuse``, ``release_inflight``, ``sf_shared_flood`` and
``share_shared``) are started first.

Only the RTL under ``rtl/`` is measured. The testbench, the memory models and
the checkers under ``dv/`` are left out by a Verilator configuration file
(``dv/coverage/coverage.vlt``), which keeps their cover properties.

Verilator places a line point on every block of statements (the body of an
``always`` block or function, each arm of a ``case``) and a branch point on
each arm of an ``if`` and of a ``?:`` operator. A point is counted once per
source position. It is hit when any instance of its module reaches it in any
run, so the two lanes of ``pd_haz`` or the four ports of ``pd_hin`` count once.

The target fails when any of the following holds:

- lines or branches of the whole RTL, after the exclusions, are below 90%,
- a cover point of ``dv/coverage/cover_points.txt`` is never hit or is
  missing from the database,
- a unit testbench or a top-level test fails or does not build, or a
  performance figure misses its target,
- a run left no database, or a database cannot be read, holds no point or has
  a line that cannot be parsed,
- an exclusion no longer matches exactly one line of its file or names no
  point there.

Results
~~~~~~~

The figures below come from one ``.ci/run`` on a clean clone of this tree.
Its test command ran ``make coverage`` whole over the 17 unit testbenches and
the 115 entries of ``dv/tests/top_tests.txt``, and every run passed. It ran on
four cores shared with a layout run and other builds.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines hit
     - Branches hit
   * - ``pd_bg`` (``pd_bg``, ``pd_bg_san``, ``pd_bg_scrub``, ``pd_bg_log``)
     - 107 of 107 (100%)
     - 152 of 152 (100%)
   * - ``common``
     - 9 of 9 (100%)
     - 30 of 30 (100%)
   * - ``csr`` (``pd_csr``, ``pd_rcfg``)
     - 312 of 313 (99.7%)
     - 241 of 241 (100%)
   * - ``pd_dec``
     - 42 of 42 (100%)
     - 26 of 26 (100%)
   * - ``pd_haz``
     - 48 of 48 (100%)
     - 109 of 110 (99.1%)
   * - ``pd_hin``
     - 29 of 29 (100%)
     - 71 of 72 (98.6%)
   * - ``pd_map``
     - 12 of 12 (100%)
     - 14 of 14 (100%)
   * - ``pd_mem``
     - 27 of 27 (100%)
     - 58 of 58 (100%)
   * - ``pd_qos``
     - 48 of 48 (100%)
     - 118 of 118 (100%)
   * - ``pd_rsp``
     - 36 of 36 (100%)
     - 92 of 92 (100%)
   * - ``pd_sf``
     - 138 of 138 (100%)
     - 218 of 218 (100%)
   * - ``pd_tel``
     - 66 of 66 (100%)
     - 137 of 138 (99.3%)
   * - Total
     - 874 of 875 (99.9%)
     - 1,266 of 1,269 (99.8%)

``pd_top`` holds no point of its own, because it only connects the units.
Toggle and expression coverage are not collected. Every listed cover point was
hit, the port reset as a completion leaves 16 times and as a snoop leaves
twice.

The hit counts of the cover points below are from the same run. It took
4,229 s on its four shared cores, with the planted faults running beside the
test command at a lower priority.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are written as ``cover property`` in
checkers bound to the units (``dv/sva/pd_*_cov_sva.sv``), and
``dv/coverage/cover_points.txt`` lists them for the target. The hit counts
are summed over all runs. The list also holds ``c_walk_blocked`` of the
filter walk checker, a filter walk step that waits for the read port.

.. list-table::
   :header-rows: 1
   :widths: 30 34 24 12

   * - Cover property
     - Cover point of the test plan
     - Tests that hit it
     - Hits
   * - ``c_same_set_reads``, ``c_same_set_reads_full`` (``pd_sf_lane``)
     - Reads of different lines of one filter set in consecutive grants,
       with and without a full set
     - ``sf_same_set_reads``, ``sf_random``
     - 594, 950
   * - ``c_write_meets_evict`` (``pd_sf_lane``)
     - A write waiting in the lane while an eviction of its line starts
     - ``sf_evict_parked_write``, ``sf_random``
     - 570
   * - ``c_evict_own_write`` (``pd_sf_lane``)
     - A filter eviction crossing the same host's write to the line: the
       write meets the eviction of its line, and the eviction snoops the
       writer
     - ``sf_random``
     - 254
   * - ``c_owner_snooped``, ``c_owner_installed`` (``pd_sf_lane``)
     - Owner snooped by a sharer's write miss, owner recorded by an
       allocation
     - ``sf_omh``, ``rcfg_random``
     - 4,072, 6,419
   * - ``c_reset_holds_write`` (``pd_sf_trk``)
     - A write held by a snoop to a port that is then reset
     - ``sf_port_reset_write``, ``sf_random``
     - 30
   * - ``c_snoop_timeout``, ``c_late_answer`` (``pd_sf_trk``)
     - A snoop completed by the time-out, and a late answer
     - ``sf_timeout``
     - 45, 3
   * - ``c_answer_twice``, ``c_answer_not_snooped`` (``pd_sf_trk``)
     - A snoop answered twice, and an answer from a port that was not
       snooped
     - ``sf_bad_srsp``, ``proto_err``
     - 7, 10
   * - ``c_snoop_no_credit`` (``pd_sf_snp``)
     - A snoop held for lack of a snoop credit
     - ``sf_withhold_snp``, ``sf_random``
     - 6,307
   * - ``c_sf_status_busy`` (``pd_csr``)
     - Invalidations in progress seen in ``SF_STATUS``
     - ``sf_park_quota``
     - 99
   * - ``c_share_drain`` (``pd_rcfg``)
     - A sharing change held by its drain
     - ``sf_omh``, ``rcfg_random``
     - 8,700
   * - ``c_release_inflight`` (``pd_rcfg``)
     - A release committed while host writes of the block wait for their
       write responses
     - ``release_inflight``, ``release_port_reset``, ``rcfg_random``
     - 9
   * - ``c_release_snoop`` (``pd_top``)
     - A release committed while snoops of the block are unanswered
     - ``release_snoop``, ``release_port_reset``, ``rcfg_random``
     - 6
   * - ``c_unshare_regulated`` (``pd_top``)
     - A remove sharer whose drain waits for reads held by the host's
       regulator
     - ``unshare_regulated``
     - 786
   * - ``c_dec_move_refused`` (``pd_rcfg``)
     - A decoder move refused for mapped blocks
     - ``access_err``, ``dec_move``
     - 3
   * - ``c_poison_shared`` (``pd_top``)
     - Poisoned read of a shared line
     - ``sf_poison``, ``sf_random``
     - 231
   * - ``c_dec3_gran_first``, ``c_dec3_gran_last`` (``pd_dec``)
     - A 3-way decode of the first and of the last line of a granule
     - ``decode``
     - 9,319, 9,183
   * - ``c_pwr_meets_scrub``, ``c_scrub_meets_pwr`` (``pd_top``)
     - Scrub meeting a partial write: a host partial write granted while the
       scrub read of its line is at memory, and a scrub read granted while a
       host partial write of its line is at memory
     - ``scrub_pwr_second``, ``scrub_pwr_first``
     - 10, 1
   * - ``c_port_reset_cmp``, ``c_port_reset_snp`` (``pd_top``)
     - A port reset asserted in the cycle a completion or a snoop of that port
       leaves, or within two cycles after it
     - ``port_reset_cpl_offset``, ``port_reset_snp_offset``, ``port_reset``,
       ``port_reset_commit``, ``sf_random``
     - 16, 2
   * - ``c_san_reset`` (``pd_bg_san``)
     - A sanitize cut short by ``rst_n``
     - ``san_rst``, ``san_share``
     - 4

Three of them stand for their cover point only approximately, because the
unit that decides does not see the whole condition. ``c_release_inflight``
counts every request of the old epoch, reads as well as writes, and asks for
at least eight. ``c_release_snoop`` counts any open invalidation, not only
those of the released block. ``c_unshare_regulated`` asks that the removed
host's regulator holds back the head of its request buffer while the drain
waits. The test named for each cover point in the test plan still checks the
exact case.

The cover points of patrol scrub and of the error log are written on the
ports of ``pd_bg_scrub`` and ``pd_bg_log``.

.. list-table::
   :header-rows: 1
   :widths: 34 54 12

   * - Cover property
     - Case
     - Hits
   * - ``c_scrub_slots_full``
     - all sixteen scrub slots in use, eight on each channel
     - 4,679
   * - ``c_scrub_wrap``
     - the walk passes block 2047 and ``PASSES`` counts
     - 1
   * - ``c_scrub_skip``
     - the walk jumps past a block it does not scrub
     - 136
   * - ``c_host_entry_no_addr``
     - a translation miss gives a host entry with ``AVALID`` 0
     - 6
   * - ``c_log_overflow``
     - a head read with a nonzero ``OVERFLOW``
     - 38
   * - ``c_log_pop``, ``c_log_clear_ovf``
     - a pop, a clear of ``OVERFLOW``
     - 553, 9
   * - ``c_write_err_host``, ``c_write_err_wb``, ``c_write_err_zero``
     - a write error on a host write, a scrub write-back and a zero write
     - 1,246, 1, 196

``c_scrub_slots_full`` counts a slot from the send to ``pd_qos`` to the
return or the write-back's response, so it is held longer than the reads open
at AXI that ``scrub_basic`` counts.

The following cover points of the test plan are not written as cover
properties:

- An eviction whose snoop meets the holder's read in flight, and a write
  snoop that meets the holder's own write. The meeting happens at the host.
  Inside the block the snoop and the host's request are independent and no
  unit holds both, so only the host model of the testbench sees it. The
  eviction that meets the holder's own write is covered inside the block by
  ``c_evict_own_write``, once the write reaches the filter lane.
- A partial write granted while the write-back of a scrub read of its line is
  open, and a scrub write-back while the park buffer is full. Each needs the
  park buffer level or the write-back state in ``pd_haz``, which no checker
  states yet.

The part "neither after clear owner-may-hold" of the owner-may-hold cover
point is a check that something never happens, which a cover property cannot
state. ``sf_omh`` checks it.

Exclusions
~~~~~~~~~~

Each exclusion is listed in ``dv/coverage/exclusions.txt`` by file, by the
text of its line or range and by the kind of point, with its reason. The
report prints every exclusion and the number of points it removed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Where
     - Points
     - Reason
   * - ``pd_ram_1p``, tile functions
     - 30
     - The functions that choose the macro tiling are evaluated as
       constants during elaboration and never run in simulation.
   * - ``pd_ram_1r1w``, tile functions
     - 17
     - As for ``pd_ram_1p``.
   * - ``pd_rcfg``, default arm of the state case
     - 1
     - The state register is reset to ``ST_INIT`` and only loaded with one
       of the twelve named states.
   * - ``pd_csr_qos``, ``QOS_LOAD_THR`` write of requester 4
     - 1
     - ``pd_csr`` decodes the background requester's registers only up to
       ``QOS_PARK``, so this write never names requester 4.
   * - ``pd_csr_qos``, default arm of the write case
     - 1
     - ``pd_csr`` passes a write only for the ten QoS register words, and
       each has its own arm.

Gaps
~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Point
     - What reaches it
     - Test that would reach it
   * - ``pd_rcfg``, ``COMMIT`` write with neither ``GO`` nor ``DISCARD``
     - A write of ``COMMIT`` with both bits clear, which answers OKAY and
       changes nothing
     - ``csr``
   * - ``pd_hin``, snoop-response error ID taken from the port
     - A snoop response sent beyond the host's snoop-response credits, so
       the error is found by the port and not by the filter
     - ``proto_err``
   * - ``pd_haz_park``, requeue of a slot in flight
     - A waiter that is checked again and parked back into its own slot
     - the ``pd_haz`` unit testbench
   * - ``pd_tel_host``, saturation of an event counter
     - 2\ :sup:`32` - 1 events of one kind between two snapshots
     - none in simulation time; the counter has no preload
