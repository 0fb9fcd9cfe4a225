Paide-PMC formal proofs
=======================

Eleven properties that random simulation reaches only rarely are proved with
SymbiYosys on the units that hold them: FIFO order, unique IDs and slots from
the free lists, one grant per resource and cycle, bounded waits in two
arbiters, the charge of every grant to the weighted shares, the hazard table's
view of lines in flight, same-line order through ``pd_haz``, the life of an
invalidation tracker entry, coherence at the snoop filter and exclusive
ownership of pool blocks. Each proof is a small harness in ``dv/formal`` that
instantiates the unit at a reduced size where it has parameters or include
constants, drives its inputs as its parent does, and states the property as
immediate assertions. The harness starts in reset and may assert ``rst_n``
again in any later cycle.

Every property is also written as concurrent SVA in a bound checker
(``dv/sva/pd_<unit>_fv_sva.sv``), which runs at full size in the top-level
build and, except for the coherence checkers, in each unit testbench that
contains the unit. What a harness assumes
about the parent of the unit is an assertion in that checker, so simulation
checks every assumption the proof relies on.

Running
-------

``make formal`` runs every task of every ``dv/formal/*.sby`` into
``$(BUILD)/formal``, prints one line per proof and task as the task ends
(proof, task, mode, engine, bound, result, wall-clock and processor time) and
writes the same lines in file order to ``summary.txt`` there. Up to
``FORMAL_JOBS`` tasks run at once (1 by default, which CI uses). The processor
time is that of the task's processes, solvers included. The target fails if a
task fails, ends in an error or cannot decide, if one of its processes uses
more than ``FORMAL_TIMEOUT`` seconds of processor time (300 s, which ends the
task in an error), or if it runs past four times that in wall-clock time (a
time-out). The limit is processor time because a
machine shared with layout and test runs can stretch the wall-clock time of a
task several times over, as in the ``make formal-deep`` run below. A file
without tasks runs once and shows ``-`` as its task.

Each harness also carries cover statements for the events its assertions are
about, and its ``.sby`` file declares the proof (``prove`` or ``bmc``) and a
``cover`` task, which runs ``smtbmc`` in cover mode to a depth of its own.
``pd_sf_coh`` has a second cover task, ``cover_omh``, for the owner-may-hold
path. A cover that is not reached within that depth ends the cover task in
FAIL, so a bounded proof whose bound stops short of its events fails the
target. Cover statements have no twin in the simulation checkers.

``make formal-deep`` runs ``dv/formal/deep/*.sby`` in the same way into
``$(BUILD)/formal-deep``, with ``FORMAL_DEEP_TIMEOUT`` (3,600 s) per task, and
is not part of CI. It holds the proofs whose bound must be deeper than CI can
afford to reach their events. A deep proof reads the harness of its CI proof
with ``PD_FV_DEEP`` defined, which adds the covers that only the deeper bound
reaches, and CI keeps the shorter proof with the covers of what it reaches.

Eight proofs are unbounded: five close with ``abc pdr`` and three by
k-induction in ``smtbmc`` with yices. The same-line order proof of ``pd_haz``
is a bounded check of 11 cycles from reset in CI and of 16 cycles in
``make formal-deep``. The coherence and ownership proofs are bounded checks of
10 and 40 cycles, and the ownership proof runs to 61 cycles in
``make formal-deep``, for the reasons given under What the proofs leave out.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1

   * - Proof
     - Unit and size
     - Property
     - Engine
     - Processor (s)
   * - ``pd_fifo``
     - ``pd_fifo``, 3 entries of 4 bits
     - order and contents of every accepted entry, count, empty and full
     - abc pdr
     - 0.9
   * - ``pd_hin_free_list``
     - ``pd_hin_free_list``, 4 indexes, 3 frees a cycle
     - no index handed out twice, count exact
     - abc pdr
     - 10.3
   * - ``pd_mem_idlist``
     - ``pd_mem_idlist``, 4 IDs
     - no ID issued twice, an ID offered whenever one is free, count of IDs
       in flight exact
     - abc pdr
     - 2.7
   * - ``pd_wds``
     - ``pd_wds``, full size, bank contents left out
     - one read per bank and cycle, a refused channel wins the next cycle
     - smtbmc yices, k-induction depth 4
     - 0.7
   * - ``pd_qos_arb``
     - ``pd_qos_arb``, full size (5 requesters)
     - one grant to an eligible requester, guarantees first with no 16th
       guarantee grant in a row while a requester not behind is eligible,
       then the four share classes in order, each class in turn after its
       last winner, waits within 6 cycles behind a guarantee and within 5
       share grants and 80 cycles in a share class while no higher class is
       granted
     - smtbmc yices, k-induction depth 2
     - 3.3
   * - ``pd_qos_dwrr``
     - ``pd_qos_dwrr``, full size (5 requesters)
     - the three class vectors from the deficit and the registered weight,
       the next deficit with the round start, one line charged per grant and
       cut only at the floor, full charge of the grants the specification
       protects, deficit within ``-(QOS_WEIGHT + 1)`` and 255
     - smtbmc yices, k-induction depth 4
     - 2.9
   * - ``pd_haz_tbl``
     - ``pd_haz_tbl``, 2 sets of 4 ways, 2-bit tags
     - hit exactly when the line is held, on its way, inserts in flight included
     - abc pdr
     - 2.5
   * - ``pd_haz``
     - ``pd_haz`` with its table and park buffer, 2 sets of 4 ways, 3-bit
       tags, 2 park slots
     - requests to one line leave in arrival order, write-backs included, and
       at most one request per line is in memory
     - smtbmc bitwuzla, depth 11 (16 in ``make formal-deep``)
     - 4.6
   * - ``pd_sf_trk``
     - ``pd_sf_trk``, 4 entries, 2 hosts, 2-bit lines, 2 translation pipes,
       tick of 1 to 3 cycles
     - every entry handed out free and released once, by its own lane, within
       4 ticks and 5 cycles, and no line held twice in a lane
     - abc pdr, covers smtbmc yices to depth 12
     - 13.0, covers 5.4
   * - ``pd_sf_coh``
     - ``pd_sf_lane`` with ``pd_sf_trk`` and ``pd_sf_walk``, 2 hosts, 2 sets
       of 8 ways, 5-bit lines, 4 tracker entries, 4 park slots, 2
       translation pipes
     - a write waits for the snoops of every other holder, the owner of a
       block with owner-may-hold included, a holder stays recorded until it
       answers, no request passes and no evicted line returns while its
       snoops are owed (unbounded in ``make formal-deep``)
     - abc bmc3, depth 10, covers smtbmc yices to depth 10 and 20
     - 72.2, covers 40.6 and 109.1
   * - ``pd_map_own``
     - ``pd_map`` with ``pd_rcfg``, 2 hosts, 4 blocks, 2 queued commands
     - one owner per block, forward entries listed in the reverse table, map
       check only to a listing block, no entry of a released or removed host,
       both copies of the reverse table equal
     - abc bmc3, depth 40 (61 in ``make formal-deep``)
     - 48.2

The cover tasks check the events below. Each is a cover statement of the
harness, and the step in parentheses is the cycle, counted from 0 at reset, in
which the cover task first reached it. Every cover task passes, so every event
is reached within the bound of its proof.

.. list-table:: Covers and the step each is first reached
   :header-rows: 1

   * - Proof
     - Cover depth
     - Events
   * - ``pd_fifo``
     - 10
     - a push and a pop on a full queue (4), the followed entry popped from a
       full queue (4), a full queue drained to empty (7)
   * - ``pd_hin_free_list``
     - 8
     - an index freed and handed out again (3), three frees and an allocation
       in one cycle (4), every index held (5)
   * - ``pd_mem_idlist``
     - 8
     - every ID in flight, an ID returned and issued again, an ID returned
       while none is free (all 5)
   * - ``pd_wds``
     - 6
     - two reads granted in one cycle (1), both channels asking for one bank
       (1), a channel refused on a bank conflict and granted in the next cycle,
       for each channel (2 and 3)
   * - ``pd_qos_arb``
     - 85
     - the 15th guarantee grant in a row while a requester not behind is
       eligible (15), the first and the last requester granted at the limit
       (16), a grant of the second and of the third share class at the limit
       (16), each requester granted after its longest wait behind a
       guarantee (17), and, in each of the four share classes, the first and
       the last requester granted after their longest waits in share grants
       (6 and 5) and in cycles (81 and 80)
   * - ``pd_qos_dwrr``
     - 8
     - a requester without credit granted with the new round's credit at a
       round start (1), the unspent credit of an ineligible requester cut to
       its weight at a round start (2), two grants of the second class
       outside a round start and two of the third class at a round start
       each charged in full down to the floor (2), a grant of the third
       class outside a round start and one of the last class cut at the
       floor (2), ``credit_next`` set by the weight of the cycle before where
       the present weight would clear it (2), a port reset in debt (2), a
       grant charged in full down to a floor of -3 or lower (3), a deficit of
       255 (3), a deficit below -4 (4)
   * - ``pd_haz_tbl``
     - 10
     - a hit on a line inserted in the cycle before (4) and two cycles before
       (5), a way freed and taken again in the next cycle (5), a full set (7)
   * - ``pd_haz``
     - 11
     - two requests to the watched line in the lane (3), a re-injection from
       the park buffer (6), a write-back issued while a request to its line
       waits (6), a request queued on its set (9)
   * - ``pd_haz`` (deep)
     - 16
     - the four above, and a queued request checked again after a way frees
       and taking that way (15)
   * - ``pd_map_own``
     - 40
     - a forward entry of each host turning valid (32), a request of host 0
       passing the map check (39)
   * - ``pd_map_own`` (deep)
     - 61
     - the three above, a release pending after its commit (48), a
       request of host 1 passing after one of host 0 has passed (60), a
       request of host 0 refused on a host block that passed before, after a
       release has finished (60)

The ``make formal`` run below was made on the tree with the three class
vectors of ``pd_qos``, one task at a time. All eleven proofs and their cover
tasks passed, in 382 s of processor time in all. Processor times vary by up
to a factor of two between runs on the shared build machine, so times are
compared only within one run.

The ``make formal-deep`` run below was made on the tree before the second
pipe, with the sweep priority of ``pd_sf`` and the guarantee limit of
``pd_qos``. It ran three tasks at a time and took 184 minutes of
processor time and 150 minutes of wall-clock time. Six of its seven tasks
passed. The ``cover_end`` task of ``pd_sf_coh`` reached the shared write that
goes to memory after its snoops (cycle 24) and was then stopped by the
processor-time limit, with the watched line back in the filter after its
eviction not reached, so the run failed. Layout and test runs held the 8 cores of the build machine at
a load average of 20 to 30 during that run, so its wall-clock times are two to
three times its processor times. The ``cover_end`` task was then run alone on
the same tree with the same limits (3,600 s of processor time per process),
at a load average of about 13 to 19. It again reached the shared write at
cycle 24 and was stopped at 3,602 s of processor time (77 minutes of
wall-clock time) without the line back in the filter, so that cover is not
reached on this tree after two runs.

.. list-table:: Last run of ``make formal`` (``summary.txt``)
   :header-rows: 1

   * - Proof
     - Task
     - Engine
     - Bound
     - Result
     - Wall-clock (s)
     - Processor (s)
   * - ``pd_fifo``
     - ``prove``
     - abc pdr
     - unbounded
     - PASS
     - 0.8
     - 0.9
   * - ``pd_fifo``
     - ``cover``
     - smtbmc yices
     - depth 10
     - PASS
     - 0.6
     - 0.7
   * - ``pd_haz``
     - ``bmc``
     - smtbmc bitwuzla
     - depth 11
     - PASS
     - 5.2
     - 5.5
   * - ``pd_haz``
     - ``cover``
     - smtbmc bitwuzla
     - depth 11
     - PASS
     - 4.9
     - 5.4
   * - ``pd_haz_tbl``
     - ``prove``
     - abc pdr
     - unbounded
     - PASS
     - 2.1
     - 2.1
   * - ``pd_haz_tbl``
     - ``cover``
     - smtbmc yices
     - depth 10
     - PASS
     - 1.1
     - 1.3
   * - ``pd_hin_free_list``
     - ``prove``
     - abc pdr
     - unbounded
     - PASS
     - 11.1
     - 11.2
   * - ``pd_hin_free_list``
     - ``cover``
     - smtbmc yices
     - depth 8
     - PASS
     - 0.6
     - 0.7
   * - ``pd_map_own``
     - ``bmc``
     - abc bmc3
     - depth 40
     - PASS
     - 65.6
     - 65.9
   * - ``pd_map_own``
     - ``cover``
     - smtbmc yices
     - depth 40
     - PASS
     - 82.6
     - 85.3
   * - ``pd_mem_idlist``
     - ``prove``
     - abc pdr
     - unbounded
     - PASS
     - 1.9
     - 2.0
   * - ``pd_mem_idlist``
     - ``cover``
     - smtbmc yices
     - depth 8
     - PASS
     - 0.5
     - 0.6
   * - ``pd_qos_arb``
     - ``prove``
     - smtbmc yices
     - k-induction 2
     - PASS
     - 2.8
     - 3.3
   * - ``pd_qos_arb``
     - ``cover``
     - smtbmc yices
     - depth 85
     - PASS
     - 113.8
     - 116.0
   * - ``pd_qos_dwrr``
     - ``prove``
     - smtbmc yices
     - k-induction 4
     - PASS
     - 2.0
     - 2.9
   * - ``pd_qos_dwrr``
     - ``cover``
     - smtbmc yices
     - depth 8
     - PASS
     - 1.4
     - 1.6
   * - ``pd_sf_coh``
     - ``bmc``
     - abc bmc3
     - depth 10
     - PASS
     - 70.6
     - 72.2
   * - ``pd_sf_coh``
     - ``cover``
     - smtbmc yices
     - depth 10
     - PASS
     - 38.6
     - 40.6
   * - ``pd_sf_coh``
     - ``cover_omh``
     - smtbmc yices
     - depth 20
     - PASS
     - 106.2
     - 109.1
   * - ``pd_sf_trk``
     - ``prove``
     - abc pdr
     - unbounded
     - PASS
     - 17.8
     - 17.9
   * - ``pd_sf_trk``
     - ``cover``
     - smtbmc yices
     - depth 12
     - PASS
     - 7.2
     - 8.0
   * - ``pd_wds``
     - ``prove``
     - smtbmc yices
     - k-induction 4
     - PASS
     - 0.7
     - 0.9
   * - ``pd_wds``
     - ``cover``
     - smtbmc yices
     - depth 6
     - PASS
     - 0.8
     - 0.9

The ``pd_sf_coh`` rows come from a later run of its three tasks alone, one
at a time with the same limits, on the harness with owner-may-hold, while
other jobs loaded the machine. The ``bmc`` task of the harness before
owner-may-hold took 62 s of processor time under the same load.

.. list-table:: Last run of ``make formal-deep`` (``summary.txt``)
   :header-rows: 1

   * - Proof
     - Task
     - Engine
     - Bound
     - Result
     - Wall-clock (s)
     - Processor (s)
   * - ``pd_haz``
     - ``bmc``
     - smtbmc bitwuzla
     - depth 16
     - PASS
     - 402.7
     - 255.1
   * - ``pd_haz``
     - ``cover``
     - smtbmc bitwuzla
     - depth 16
     - PASS
     - 54.3
     - 37.6
   * - ``pd_map_own``
     - ``bmc``
     - abc bmc3
     - depth 61
     - PASS
     - 3,136
     - 1,256
   * - ``pd_map_own``
     - ``cover``
     - smtbmc yices
     - depth 61
     - PASS
     - 5,841
     - 2,506
   * - ``pd_sf_coh``
     - ``prove``
     - smtbmc boolector
     - k-induction 2
     - PASS
     - 3,194
     - 1,235
   * - ``pd_sf_coh``
     - ``cover``
     - smtbmc yices
     - depth 28
     - PASS
     - 4,162
     - 2,154
   * - ``pd_sf_coh``
     - ``cover_end``
     - smtbmc yices
     - depth 28
     - ERROR
     - 5,388
     - 3,587

Four tasks of ``make formal-deep`` were run again on the two-pipe tree, one
or two at a time, each by the same ``sby`` call and with the same limits as
in the target. The proof of ``pd_sf_coh`` by k-induction, the bounded
``pd_map_own`` proof to 61 cycles and the deep ``cover`` of ``pd_sf_coh``
(all its covers at cycle 24) passed. The deep ``cover`` of ``pd_map_own``
reached the forward entries (32), the request of host 0 (39) and the release
pending after its commit (48), and its solver was then ended by a SIGTERM at
1,718 s of processor time while it searched step 57, with layout runs
holding 22 of the 23 GB of the machine. The two covers of cycle 60 were
therefore not reached in that run, and ``cover_end`` of ``pd_sf_coh`` was
not run again.

.. list-table:: Deep tasks run again on the two-pipe tree
   :header-rows: 1

   * - Proof
     - Task
     - Engine
     - Bound
     - Result
     - Wall-clock (s)
     - Processor (s)
   * - ``pd_map_own``
     - ``bmc``
     - abc bmc3
     - depth 61
     - PASS
     - 1,805
     - 1,791
   * - ``pd_map_own``
     - ``cover``
     - smtbmc yices
     - depth 61
     - ERROR
     - 1,718
     - 1,718
   * - ``pd_sf_coh``
     - ``prove``
     - smtbmc boolector
     - k-induction 2
     - PASS
     - 1,080
     - 1,069
   * - ``pd_sf_coh``
     - ``cover``
     - smtbmc yices
     - depth 28
     - PASS
     - 1,636
     - 1,638

Properties
----------

FIFO order
   The harness picks one accepted entry at random and counts the entries ahead
   of it. When that count reaches zero the entry must be at the head with the
   data it was pushed with. The occupancy must match a model count, and empty
   and full must follow it. A push into a full queue is accepted only together
   with a pop, as the interface of ``pd_fifo`` states. Three entries are used
   because a depth that is not a power of two exercises the explicit pointer
   wrap. Together the assertions show that no entry is lost, duplicated,
   reordered or altered.

Free lists
   Users of ``pd_hin_free_list`` allocate only while ``free_count`` is not zero
   and free only indexes they hold, each at most once a cycle. Under these rules
   an allocated index is never one already held, and ``free_count`` plus the
   number of held indexes is the depth in every cycle. The two together mean
   that every freed index comes back. When a single index is not held, the
   count offers one, and the next allocation can only return that index.
   ``pd_mem_idlist`` is proved in the same way, with ``avail`` asserted exactly
   when an ID is not in flight and ``taken`` equal to the number of IDs in
   flight. The list of ``pd_mem_idlist`` is a ``pd_fifo``
   of the same depth, which is included in the proof.

Write-data store reads
   Two reads granted in one cycle name different banks, a grant goes only to a
   request, a lone request is always granted, and a channel that is refused and
   still requests in the next cycle is granted then. The bank RAMs are replaced
   by a wrapper without contents, because data plays no part in the rule. Each
   bank's write port is wired to its own host port, so the write side of the
   bank rule holds by construction and is checked in simulation by
   ``pd_wds_sva``.

Grant arbiter
   ``pd_qos_arb`` grants at most one requester a cycle, only an eligible one,
   and grants one whenever any requester is eligible. Requesters behind their
   guarantee go first, but no 16th guarantee grant in a row is made while an
   eligible requester is not behind. The harness counts the guarantee grants
   in a row from the ports (a grant to a requester that is behind), clears
   the count at any other grant and keeps it over a cycle without a grant. At
   the limit the grant goes to a requester that is not behind. A grant
   outside the guarantee class goes to the first of four share classes that
   holds an eligible requester that is not behind: the credit holders
   (``credit``), those with renewed credit (``credit_next``), those that can
   borrow (``borrow_next``) and any other. Within its class the grant goes to
   the first requester after the last winner of the class, and the four share
   classes share one last winner. The harness keeps both last winners from
   the ports and checks the turn once the class has made a grant since
   reset, because the specification does not say who goes first after reset.

   A requester that stays behind its guarantee is granted within 6 cycles,
   because four guarantee grants to the other requesters and one grant at the
   limit can come first. A requester that stays eligible, not behind and in a
   share class is granted within 5 grants outside the guarantee class, and so
   within 80 cycles, since each of those grants follows at most 15 guarantee
   grants. These counts start again at a grant of a higher class, because in
   the arbiter alone higher classes that keep turning up can pass a lower one
   without limit. The cover task reaches each bound less one cycle or grant,
   followed by the grant, for the first and the last requester and every
   share class, so the bounds and the limit of 15 are tight. A requester that
   turns behind while it waits starts its count again, because a grant at the
   limit can pass over it while it is behind.

   The proof closes by k-induction of depth 2. Its invariants, asserted with
   the properties, tie the arbiter's run count and last winners to those the
   harness keeps, bound each wait by the distance from the last winner of the
   class to the waiting requester (one grant more for a guarantee wait that
   contains a share grant), and bound each wait in cycles by 16 cycles per
   share grant plus the present run. ``abc pdr`` took 216 s of processor
   time on an earlier form of the harness without the invariants and 307 s
   with them, because it reached the 80-cycle waits one frame at a time.

   An arbiter without the renewed-credit class, or one that ranks the
   borrowing class ahead of it, fails the proof at step 1, and one whose
   renewed-credit class follows the pointer of the guarantee class fails the
   share turn at step 2. An arbiter without the limit fails at step 16, and
   one that grants at the limit after 14 guarantee grants fails at step 15.
   One whose count is not cleared by a grant outside the guarantee class
   fails at step 3, on the invariant of the run count. The proof task leaves
   faults beyond its base case of two steps undecided, which fails the
   target, and their steps are those of a bounded check of 20 cycles on the
   same harness.

Deficit accounting
   The harness drives ``pd_qos_dwrr`` at full size (5 requesters) as
   ``pd_qos_grant`` does. Each channel grants at most one requester a cycle,
   and only one that is eligible on a channel, so a requester takes 0, 1 or 2
   lines a cycle. Eligibility, weights and port resets (``restart``) are free
   in every cycle. The harness keeps the weight of the cycle before (1 out of
   reset), reads the deficits in the unit and works out from the
   specification (Arbitration and quality of service, Shares) the renewed
   deficit and the round start. The renewed deficit is the deficit when below
   zero, or zero, plus that weight. The assertions are:

   * ``credit`` is set exactly when the deficit is above zero,
     ``credit_next`` exactly when the renewed deficit is above zero, and
     ``borrow_next`` exactly when the renewed deficit plus the weight is.
   * The next deficit is the deficit, or at a round start the renewed
     deficit, less one line per grant, raised to the floor
     ``-(QOS_WEIGHT + 1)`` of the weight of the cycle before when below it,
     and zero after a port reset.
   * A requester granted while it showed ``credit`` or ``credit_next``, or
     ``borrow_next`` in a round-start cycle, is charged one line for each
     grant and is never raised to the floor.
   * A deficit is at most 255 and at least the floor of the cycle before.

   A weight written lower can leave a deficit below the new floor for one
   cycle, after which it is raised to the floor, so the lower bound uses the
   floor of the cycle before.

   The assertions hold by k-induction at depth 4 in ``smtbmc`` with yices,
   with no strengthening invariant, because the deficits and the registered
   weight terms are the whole state of the unit. Depth 4 lets the base case
   reach the floor faults below. A counter whose deficits and class tests
   take the present weight instead of the registered one fails at step 1.
   One that floors every deficit at minus four lines, or at ``-QOS_WEIGHT``,
   fails at step 3.

Hazard table
   The harness feeds ``pd_haz_tbl`` as ``pd_haz`` does. The busy row is read
   one cycle after the lookup, the check follows two cycles after it, a miss
   with a free way may allocate that way, and the read and write responses free
   any two different entries in flight. A shadow table kept from the
   allocations and frees gives the expected result. Every check must hit
   exactly when the shadow holds its line, on the way that holds it, including
   lines inserted in the two previous cycles (design review R1), and full,
   spare and the free way must match the shadow's busy row. A line is never held
   by two ways of its set. The proof uses the real RAM wrapper and a parameter
   include with ``PD_HAZ_LINES`` 8 and ``PD_CLINE_W`` 3, so two requests to one
   line meet within a few cycles.

Same-line order
   The harness drives ``pd_haz`` as ``pd_qos``, ``pd_bg`` and the memory side
   do and watches one line, chosen freely and fixed for the run. Each grant to
   that line carries its arrival number (modulo 4) in the descriptor, which the
   parameter include cuts down to that number, a 4-bit line and the shared
   bit. A granted request to the watched line must leave on ``haz_iss_*`` with
   the number its line's next issue expects, never ahead of its grants, and
   only while no earlier request to the line is in memory. A request is in
   memory from its issue to the ``mem_r_vld`` or ``mem_b_vld`` of its entry,
   and no granted request may be issued on an entry in memory. A scrub
   write-back must be issued in the cycle after it is taken, on the entry and
   with the descriptor it was offered with.

   The environment keeps at most 2 requests between grant and issue (the park
   quota of the lane), offers a write-back only for an entry in memory, once,
   with the line of the request that holds it, and holds the offer until it is
   taken. It retires only entries in memory, and an entry with a write-back
   only by its B after the write-back has issued. ``sf_stop`` is free. Because
   the scrub read keeps its entry until the write-back's B, the assertions
   also mean that a write-back takes effect after its scrub read and before
   every request to the line granted after that read. Four ways and 4-bit
   lines let a fifth line meet a full set, and two park slots are the fewest
   at which two requests to one line wait together. The watched line can be
   any line, so the proof covers every line.

Invalidation tracker
   The harness keeps a shadow of the entries from ``lane_alloc_*`` and
   ``trk_rel_*`` and drives ``pd_sf_trk`` as the two lanes and the snoop path
   do. Each lane allocates only the entry offered to it. An allocation for the
   request in ``f2`` names the line that was in ``f1`` in the cycle before and
   is made only when the compare missed and the lane did not allocate that line
   in the cycle before. A hit on the entry released in the cycle before counts
   as a miss, as in the lane. An eviction or a sweep names a line that no live
   entry of the lane holds, which is the filter's own rule. Each of the two
   translation pipes starts a translation only for a state that needs one and
   answers one only while it is in flight, in any order and after any delay,
   and the two starts of one cycle name different states, as do the two
   answers. A start and an answer of one state never meet in a cycle, because
   the answer needs the state in flight and the start needs it not in flight.
   Snoops are sent only for queued states of hosts not in reset. Host
   responses, port resets and ``csr_sf_tick`` are free.

   An offered entry is never held, the two lanes are never offered the same
   entry, a release names an entry held by its own lane and never the same
   entry twice in a cycle, and ``sf_trk_count`` equals the number of entries
   held. ``trk_hit`` and ``trk_hit_id`` name exactly the live entries of the
   lane that hold the ``f1`` line, leaving out one released in ``f2``, and
   ``trk_way_pend`` names exactly the ways of the lane's write entries in the
   ``f1`` set. No two held entries of one lane hold one line. While the tick
   has not changed since an entry's allocation and is not zero, the entry is
   released within ``PD_SF_TO_TICKS`` + 1 ticks and 5 cycles, not counting
   the cycles in which a translation for it is in flight, because the reverse
   table port can hold a translation back without limit. The 5 cycles are
   tight: a bound of 4 fails when four idle entries of one lane wait for the
   release pick together. With four entries both lanes allocate while others
   are live, and two hosts let one answer while the other times out.

   The cover task of the proof (smtbmc with yices, depth 12) shows that the
   assertions are reached. Its cover statements and the cycle from reset in
   which each was first reached are listed below.

   .. list-table:: Covers of ``pd_sf_trk``
      :header-rows: 1

      * - Cover
        - Cycle
      * - an entry taken with snoops to send, by each lane
        - 1
      * - both pipes start a translation in one cycle
        - 2
      * - both pipes answer a translation with a hit in one cycle
        - 3
      * - both lanes release an entry in one cycle
        - 4
      * - an entry taken again after its release
        - 5
      * - a request of each lane takes an entry for the line released in the
          cycle before
        - 5
      * - an entry whose snoops were acknowledged owes nothing more
        - 6
      * - a time-out
        - 6
      * - an entry released with its snoops acknowledged and a request
          waiting on it
        - 8

Coherence at the filter
   The harness holds lane 0 of ``pd_sf`` with the invalidation tracker and the
   walk control, and watches one line chosen freely at reset. ``pd_haz`` is
   replaced by inputs that present a candidate one cycle before its issue,
   issue at most three requests after ``sf_stop`` rises, and keep at most one
   request per line between ``pd_haz`` and ``pd_mem`` (the same-line ordering
   of ``pd_haz``). The snoop path is replaced by the inputs of two
   translation pipes, each of which starts a translation only for a host and
   entry that need one and answers only one in translation, and which never
   start or answer the same host and entry in one cycle, and by inputs that
   send only a queued snoop of a port not in reset. Host
   responses, ``mem_stop``, the tick, sweeps (one at a time) and the other
   lane's use of the tracker and the walk control are free. The sweep
   priority is connected as in ``pd_sf``: the lane's ``walk_held`` goes to
   ``pd_sf_walk``, whose ``sweep_hold`` and ``sweep_hold_end`` go back to the
   lane, and the other lane's held step is a free input. The ports are
   connected rather than constrained because the walk control is already part
   of the harness, so the proof runs with the hold that the design makes and
   adds no assumption that simulation would have to check. A port leaves reset only with none of
   its requests in the lane. A host may keep the watched line from the cycle a
   shared read of it passes the filter until a snoop of the line to that host
   is answered by the host or the block, completed by the time-out or dropped
   by a port reset of the host, so the host rule of the specification
   (Back-invalidate and the host rule) covers a read whose data returns after
   the snoop. The owner and the owner-may-hold flag of the watched line's
   block are also chosen freely at reset, and every host request to the line
   carries them. With owner-may-hold set, the owner may keep the line from
   reset on, as a copy made while the block was owned, of which the filter
   has no record. The assertions are:

   * A shared write of the line issues to ``pd_mem`` only when no other host
     may keep it.
   * A host that may keep the line has its presence bit set in the filter
     RAM, or a snoop of the line to it is owed by a tracker entry. With
     owner-may-hold set, the owner may also keep the line while the line is
     in no way of its set, because only a read that installs the line records
     the owner.
   * No request to the line passes ``f2`` while a snoop of it is owed.
   * While an eviction or sweep entry of the line owes a snoop, the line is
     in no way of its set.

   The specification replaces an evicted way at once and keeps the evicted
   line in the tracker (Back-invalidate and the host rule), so the way itself
   is reused before its snoops are answered. What is proved instead is that
   the evicted line does not come back and no request to it passes until they
   are. Eight ways are used because the pseudo-LRU tree of
   ``pd_sf_lane_row`` is written for eight, and 5-bit lines give 16 lines a
   set, so a set can overflow.

   The harness also assumes that the lane never parks a request while every
   park slot is taken. The park quotas of ``pd_qos`` ensure this, and
   ``a_park_room`` of ``pd_sf_lane_park_sva`` checks it in simulation.
   Without it a request could be dropped in the harness, a case the design
   never meets. A private request that issues in the cycle it arrives leaves
   its line free for the next request. An earlier version of the harness kept
   such a line busy for the rest of the run, which hid every later request to
   it. The harness further assumes that every host request to the watched line
   carries the owner and owner-may-hold flag of its block, as ``pd_map`` sets
   them from the forward entry. In simulation the bound checker ``pd_desc_sva``
   asserts that every host request reaches ``pd_sf``, and leaves it for
   ``pd_mem``, with the descriptor ``pd_map`` built for it.
   ``pd_sf_coh_fv_sva`` does not yet count the owner as a holder.

   The assertions are proved for every depth by k-induction. The induction
   holds with the following strengthening invariants, which are assertions of
   the harness like the four above and are therefore proved as well:

   * The count of the input queue matches its pointers, is at most 4 while
     ``sf_stop`` is low, and leaves room for the issues still allowed after it
     rose.
   * Every request in the lane (input queue, ``f1``, ``f2``, park slots and
     output register) is counted once in its host's count, and the watched
     line has a request in the lane exactly when the harness marks it busy.
   * Each park slot is in one state at most. The slots in flight are the
     picks in the two read stages of the park buffer, and the descriptor and
     decided flag read for them are those of the slot.
   * The filter is read once per stage. The row read for ``f1`` and the row
     used at ``f2`` equal the filter RAM, apart from the write of the cycle
     before, which the bypass supplies. The ``f2`` fields match the
     descriptor.
   * The tracker compare given to ``f2`` for the watched line names exactly
     the entry of the lane that held it in the cycle before, and the pending
     ways are those of the lane's write entries in the ``f2`` set. The lane's
     record of its allocation and release of the cycle before matches the
     tracker.
   * A tracker entry that owes a snoop or has a translation in flight is held
     and not done, and a done or released entry owes nothing. Every entry of
     the lane holds a line of its own set.
   * At most one entry of the lane holds the watched line. The filter holds
     the watched line in one way at most, never while an eviction or sweep
     entry holds it, and while a write entry of the line is live, only in the
     way of that entry.
   * While a write of the watched line that took its own entry waits on it,
     every other host that may keep the line is owed a snoop, and the entry
     it waits on holds the line. Once the entry has woken the write, and once
     the write has passed ``f2``, no other host may keep the line. A write
     that took its own entry never waits on a full tracker.
   * Every request past the input queue is shared and comes from a host or
     the background requester. Host requests to the watched line carry the
     owner and owner-may-hold flag of its block. A write of the line by a
     host other than the owner that reaches ``f2`` without the owner-may-hold
     snoop leaves the owner no copy. The owner's copy from before sharing is
     added only in the first cycle of the clear after reset.
   * One walk step of the lane is in flight at most, and the lane walks only
     while the walk control runs a walk that the lane has not finished.
   * During the clear after reset no request is past the input queue, no
     walk step is in flight, and the rows already cleared are zero.

   The invariants about the watched line hold for every line, because the
   line is free. The cover statements of the harness show that the
   assertions are reached on the paths they are about. The ``cover`` task
   runs in ``make formal``, and deep ``cover`` and ``cover_end`` run in
   ``make formal-deep``.

   .. list-table:: Covers of ``pd_sf_coh``
      :header-rows: 1

      * - Cover
        - Task
      * - a host may keep the watched line
        - ``cover`` and deep ``cover``
      * - a write entry of the line owes a snoop to a host that may keep it
        - ``cover`` and deep ``cover``
      * - a host request parks as on a full tracker while the sweep hold is
          set and the tracker offers an entry
        - ``cover``
      * - an eviction entry of the line owes a snoop to a host that may keep
          it
        - deep ``cover``
      * - a write entry, acknowledged by a host that may keep the line, owes
          nothing more
        - deep ``cover``
      * - the same for an eviction entry
        - deep ``cover``
      * - a shared write of the line issues to ``pd_mem`` after its snoops
          were answered
        - ``cover_end``
      * - the line is in the filter again after its eviction entry was
          answered
        - ``cover_end``
      * - a write of the line by a host other than the owner, with
          owner-may-hold set, takes an entry that snoops the owner
        - ``cover_omh``
      * - that write issues to ``pd_mem`` after the owner acknowledged the
          snoop
        - ``cover_omh``

   The deep cover tasks search only cycles 24 to 27 and keep the search
   to shared host requests to the set of the watched line, each issued in
   the cycle after its candidate, with no sweep, port reset, time-out,
   ``mem_stop`` or use of the tracker by the other lane
   (``PD_FV_COVER_QUIET``). A trace found under these assumptions is a trace
   of the full harness, so the covers are reached there too. Without them
   the search did not pass cycle 11 within 20 minutes. The cover of the sweep
   hold is left out of these two tasks because they run no sweep. The
   ``cover_omh`` task of ``make formal`` keeps the same assumptions, and
   requests to the watched line alone. It searches to depth 20 and reaches
   the entry for the owner's snoop at cycle 5 and the write that follows the
   acknowledgment at cycle 18.

Exclusive ownership
   The harness holds ``pd_map`` and ``pd_rcfg`` at 2 hosts, 4 blocks and a
   queue of 2 map commands, so two commands of one commit can name one block.
   The decoder and move checks of a commit (``pd_rcfg_dchk``,
   ``pd_rcfg_dmov``) and the epoch counters (``pd_rcfg_epoch``) are replaced
   by stubs with free outputs, so a commit may pass or be refused and a drain
   may end in any cycle. Sweep and sanitize completions, register requests
   (one at a time) and reverse-table reads of both snoop pipes and ``pd_bg``
   are free. Each decoder is a 5-stage pipeline that takes a request only while
   its host is not held. After the initialization sweep:

   * Two hosts that map one pool block both map it as sharers, with the same
     owner.
   * A valid forward entry is listed in the reverse entry of its block (state
     owned or shared, the host's valid bit set, the host block index equal to
     the entry's own index, the same owner), and a host other than the owner
     maps a block only in state shared.
   * A request passes the map check only to a block whose reverse entry lists
     its host.
   * From the end of the commit of a release or remove sharer until its work
     is done, no forward entry of a released or removed host names the block.
   * The second copy of the reverse table, which only the second snoop pipe
     reads, holds the same entries as the first.

   After that work the reverse entry no longer lists the host, so the second
   assertion carries the last one on. The harness reads the tables from the
   RAM wrappers. Every block is dirty after reset, so the first forward entry
   needs a dirty add with its sanitize and turns valid 32 cycles after reset.
   The script maps the RAM wrappers to flops (``memory_map``) before the model
   is written. With the tables as arrays, yices, bitwuzla and boolector each
   ran for minutes on the single cover step 33 without an answer, while the
   whole cover task takes about 30 s with the tables mapped.

Simulation checkers
-------------------

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Assertions
   * - ``pd_fifo_fv_sva``
     - every ``pd_fifo``
     - ``a_fv_count``, ``a_fv_order``
   * - ``pd_hin_free_list_fv_sva``
     - both lists of every ``pd_hin``
     - ``a_fv_take_offered``, ``a_fv_free_held``, ``a_fv_free_once``,
       ``a_fv_alloc_unique``, ``a_fv_count``
   * - ``pd_mem_idlist_fv_sva``
     - read and write ID lists of both ``pd_mem``
     - ``a_fv_take_offered``, ``a_fv_free_busy``, ``a_fv_alloc_unique``,
       ``a_fv_avail``, ``a_fv_taken``
   * - ``pd_wds_fv_sva``
     - ``pd_wds``
     - ``a_fv_bank_one_read``, ``a_fv_gnt_asked``, ``a_fv_lone_wins``,
       ``a_fv_refused_next``
   * - ``pd_qos_arb_fv_sva``
     - both arbiters of ``pd_qos``
     - ``a_fv_one_grant``, ``a_fv_no_idle``, ``a_fv_guar_run``,
       ``a_fv_guar_first``, ``a_fv_limit_share``, ``a_fv_credit_first``,
       ``a_fv_next_first``, ``a_fv_ahead_first``, ``a_fv_guar_turn``,
       ``a_fv_share_turn``, ``a_fv_inv_pointers``, ``a_fv_guar_wait``,
       ``a_fv_inv_guar_wait``, ``a_fv_wait``, ``a_fv_cycles``,
       ``a_fv_inv_wait``, ``a_fv_inv_cycles``
   * - ``pd_qos_dwrr_fv_sva``
     - the deficit counters of ``pd_qos``
     - ``a_fv_grants``, ``a_fv_grant_elig``, ``a_fv_floor``,
       ``a_fv_ceiling``, ``a_fv_credit``, ``a_fv_credit_next``,
       ``a_fv_borrow_next``, ``a_fv_next``, ``a_fv_charge``
   * - ``pd_haz_tbl_fv_sva``
     - the table of both ``pd_haz``
     - ``a_fv_check_timing``, ``a_fv_alloc_miss``, ``a_fv_free_held``,
       ``a_fv_hit``, ``a_fv_row``
   * - ``pd_haz_fv_sva``
     - both ``pd_haz``
     - ``a_fv_arrival_room``, ``a_fv_order``, ``a_fv_line_single``,
       ``a_fv_entry_idle``, ``a_fv_wb_held``, ``a_fv_wb_entry``,
       ``a_fv_wb_retire``
   * - ``pd_sf_trk_fv_sva``
     - ``pd_sf_trk``
     - ``a_fv_offer_free``, ``a_fv_offer_apart``, ``a_fv_release_held``,
       ``a_fv_release_apart``, ``a_fv_count``, ``a_fv_hit``, ``a_fv_way_pend``,
       ``a_fv_line_unique``, ``a_fv_retire``, ``a_fv_alloc_offered``,
       ``a_fv_xlt_start``, ``a_fv_xlt_done``, ``a_fv_xlt_start_apart``,
       ``a_fv_xlt_done_apart``, ``a_fv_send_queued``
   * - ``pd_sf_coh_fv_sva``
     - each lane of ``pd_sf``
     - ``a_fv_write_waits``, ``a_fv_keep_recorded``, ``a_fv_pass_not_owed``,
       ``a_fv_evicted_out``, ``a_fv_write_owes``, ``a_fv_write_passed``
   * - ``pd_sf_coh_env_fv_sva``
     - ``pd_sf``
     - ``a_fv_port_rst_empty``, ``a_fv_send_queued``, ``a_fv_xlt_start``,
       ``a_fv_xlt_done``, ``a_fv_xlt_start_apart``, ``a_fv_xlt_done_apart``
   * - ``pd_sf_inv_fv_sva``
     - each lane of ``pd_sf``
     - ``a_fv_inv_inq``, ``a_fv_inv_slot_state``, ``a_fv_inv_fly``,
       ``a_fv_inv_read_one``, ``a_fv_inv_rows``, ``a_fv_inv_same_set``,
       ``a_fv_inv_decode``, ``a_fv_inv_compare``, ``a_fv_inv_way_pend``,
       ``a_fv_inv_alloc_last``, ``a_fv_inv_release``, ``a_fv_inv_entries``,
       ``a_fv_inv_filter``, ``a_fv_inv_walk``, ``a_fv_inv_sweep``
   * - ``pd_map_own_fv_sva``
     - ``pd_rcfg``
     - ``a_fv_fwd_listed``, ``a_fv_one_owner``, ``a_fv_req_listed``,
       ``a_fv_dropped``
   * - ``pd_map_rev_copy_fv_sva``
     - ``pd_map``
     - ``a_fv_rev_copy``

In simulation the FIFO checker follows the next accepted entry each time the
previous one has left, instead of a random one. The checkers of the first six
proofs were run against one planted fault per proof in the unit testbenches.
Each fault that the testbench reached made the matching checker fail. A frozen
guarantee pointer in ``pd_qos_arb`` makes ``a_fv_inv_pointers`` fail after
the first guarantee grant of the ``pd_qos`` testbench (seed 1), and
``a_fv_guar_turn``, ``a_fv_guar_wait`` and ``a_fv_inv_guar_wait`` later on.

The ``pd_qos`` testbench (seed 1), built with both checkers of ``pd_qos``,
was also run with five planted faults of the shares, with
``+verilator+error+limit+200``. An arbiter without the renewed-credit class,
or one that ranks the borrowing class ahead of it, makes
``a_fv_next_first`` and ``a_fv_share_turn`` fail. A deficit counter that
floors every deficit at minus four lines makes ``a_fv_floor`` and
``a_fv_next`` fail, one that floors at ``-QOS_WEIGHT`` makes
``a_fv_charge`` and ``a_fv_next`` fail, and one whose deficits and class
tests take the present weight makes ``a_fv_credit_next`` and
``a_fv_borrow_next`` fail.

The order checker keeps every request granted and not yet issued, in arrival
order, and checks each issue against the oldest request to its line, so it
follows every line at once. Both new checkers were run in the ``pd_haz`` and
``pd_sf`` unit testbenches (``make unit-pd_haz`` and ``make unit-pd_sf``, seed
1) and in 16 top-level tests from ``dv/tests/top_tests.txt`` with their listed
seeds: ``hammer``, ``write_flood``, ``same_line``, ``port_reset``,
``scrub_hammer``, ``scrub_pwr_first``, ``sf_same_line_grants``,
``sf_timeout``, ``sf_withhold_snp``, ``sf_crossing_writes``,
``sf_evict_parked_write``, ``sf_evict_own_write``, ``sf_park_quota`` and
``sf_random`` with seeds 45, 46 and 47. Every run passed with no assertion
failure. The top level was built with ``--coverage-user`` added, so that the
cover properties were counted.

.. list-table:: Cover properties of the new checkers in those top-level runs
   :header-rows: 1

   * - Cover
     - Hits
     - Reached in
   * - ``c_fv_order_behind``
     - 26,089
     - all 16 tests
   * - ``c_fv_handover``
     - 24
     - ``write_flood``, ``sf_park_quota``, ``sf_random``
   * - ``c_fv_wb_behind``
     - 5
     - ``scrub_hammer``
   * - ``c_fv_hit_release``
     - 6
     - ``sf_random``
   * - ``c_fv_timeout_release``
     - 1
     - ``sf_timeout``
   * - ``c_fv_alloc_after_release``
     - 0
     - none

A request that allocates a tracker entry for its line in the cycle after the
entry holding that line was released (``c_fv_alloc_after_release``) was not
reached in these runs, so at full size that window rests on the proof at 4
entries.

Each lane's coherence checker watches the line of a shared read that passes the
filter while no line is watched, and lets it go once no host may keep it and no
snoop of it is owed, or after 1,024 cycles with no snoop of it owed, so that a
line that is read and never written does not hold the watch for a whole test.
It rebuilds the row of that line's set from the filter RAM writes. The
ownership checker keeps a copy of both tables from their writes, with the
number of valid forward entries of each host that name each block, and checks
the blocks written in the previous cycle, so every change of the tables is
checked. ``pd_map_rev_copy_fv_sva`` compares, at every read of the second
snoop pipe, the entry of the copy with the entry of the first copy at that
address, for every entry written since reset. It reads both entries from the
RAM wrappers rather than keeping its own table from the writes, because the
top-level testbench marks pool blocks free through a backdoor into the RAM.
Two planted faults were run in the top-level build, each in ``sf_random``
(seed 45) and ``sf_timeout`` (seed 40). A second pipe that may start the pair
that the first starts in the same cycle makes ``a_fv_xlt_start_apart``
fail, and a copy written with a wrong bit makes ``a_fv_rev_copy`` fail. The
same copy fault fails the ``pd_map_own`` proof.
``pd_sf_coh_env_fv_sva`` checks what the coherence proof assumes of
``pd_sf_snp`` and of port reset. The coherence checkers are bound in the
top-level build only, because the ``pd_sf`` unit testbench lets a port leave
reset with requests of that host still in the lanes, which the specification
(Port reset) does not allow and which ``a_fv_port_rst_empty`` reports. The
other assumptions of the two proofs are assertions of existing checkers
(``pd_haz_sva`` for one request per line, ``pd_sf_lane_sva`` for the issues
after ``sf_stop``, ``pd_rcfg_sva`` and ``pd_csr_sva`` for sweeps and register
requests).

``pd_sf_inv_fv_sva`` asserts the lane and tracker invariants of the
coherence proof at full size, for every line and entry. It is bound in the
top-level build and, unlike the coherence checkers, in the ``pd_sf`` and
``pd_sf_reduced`` unit testbenches. It counts the issues after
``sf_stop`` rises itself, as the harness does. The invariants that rest on
the harness's count of requests per host and per line have their simulation
counterparts in ``a_conservation`` of ``pd_sf_lane_sva`` and in the one
request per line of ``pd_haz_sva``. The two invariants about a write of the
watched line and the hosts that may keep it are ``a_fv_write_owes`` and
``a_fv_write_passed`` of ``pd_sf_coh_fv_sva``, for the line that checker
watches. When these checkers were written, the top-level build with them ran
32 tests of the test list with their listed seeds: every test whose name
begins with ``sf_``, ``release_``, ``unshare_`` or ``rcfg_random`` except
``release_inflight``, and ``hammer``, ``write_flood``, ``same_line``,
``port_reset``, ``scrub_hammer`` and ``scrub_pwr_first``. Every test passed
with no assertion failing. No planted fault has been run against the new
assertions.

The top-level build takes every checker in ``dv/sva`` (``TOP_SVA`` in
``make top-sim`` and in the top-level build of ``make coverage``), so the
coherence and ownership checkers run in every top-level test, and the test
command runs every test of ``dv/tests/top_tests.txt``. The ownership checker
is also bound in the ``pd_csr`` unit testbench.

When the two checkers were written, they were run in the top-level build on
the 25 tests of the test list whose names begin with ``sf_``, ``release_``,
``unshare_`` and ``rcfg_random``, each with its seed from the list, and every
test passed with no assertion failing. ``release_inflight``, which runs a
whole sanitize of 2.1 million cycles, passed with an earlier build of the same
assertions (before the watch limit and the counts). The ownership checker also
passed the ``pd_csr`` unit testbench for seeds 1 and 2. Those runs were made
on the RTL before the release pick of the tracker was made rotating. Run with
``+fv_counts``, the checkers print how often each antecedent was reached. The
sums over those 25 tests and both lanes are:

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover property
     - Cycles hit
   * - ``pd_sf_coh_fv_sva``
     - ``c_fv_write``, a shared write of the watched line issued
     - 515
   * - ``pd_sf_coh_fv_sva``
     - ``c_fv_write_after_snoop``, the same after a host that may keep the
       line answered a snoop
     - 67
   * - ``pd_sf_coh_fv_sva``
     - ``c_fv_keep_owed``, a host may keep the line, is not recorded and is
       owed a snoop
     - 30,300
   * - ``pd_sf_coh_fv_sva``
     - ``c_fv_pass_after_owed``, a request passes after snoops of the line
       were owed
     - 148
   * - ``pd_sf_coh_fv_sva``
     - ``c_fv_evicted``, an eviction or sweep entry of the line owes a snoop
     - 6,437
   * - ``pd_map_own_fv_sva``
     - ``c_fv_shared_write``, a reverse entry written in state shared
     - 166
   * - ``pd_map_own_fv_sva``
     - ``c_fv_two_mappers``, two hosts map a changed block
     - 220
   * - ``pd_map_own_fv_sva``
     - ``c_fv_release_pending``, a release pending after its commit
     - 160,246
   * - ``pd_map_own_fv_sva``
     - ``c_fv_remove_pending``, a remove sharer pending after its commit
     - 72,856

What the proofs leave out
-------------------------

The proofs hold at the sizes given. The two free lists close at 4 entries. At 8
entries the full proofs with ``abc pdr`` ran for more than four minutes without
a result, and a 20-cycle bounded run of ``pd_hin_free_list`` did not finish
within 400 s, so the full sizes rest on the simulation checkers. Each proof
covers one unit with its parent replaced by assumptions, and the assumptions
are checked only as far as simulation reaches. The arbiter proof does not
include the deficit counters and guarantee meters that decide ``behind`` and
the three class vectors, so it gives no bound for a requester while
requesters of a higher share class keep being granted. The deficit proof
takes any grants that the parent may make and says nothing about which
requester gets them. Together the two proofs show that a grant outside the
guarantee class is cut at the floor only while no eligible requester on its
channel that is not behind shows ``credit`` or ``credit_next``, and in a
round-start cycle none shows ``borrow_next`` either, but no single proof
states it, and neither says whether the
shares follow the weights, which rests on the share tests. The hazard
table proof leaves out the rest of ``pd_haz``, which the same-line order proof
includes.

The same-line order proof is bounded. With ``abc pdr`` it did not close
within 10 minutes with 4 park slots or within 15 minutes with 2, and shorter
runs with 3-bit lines, with the ``scorr`` pass of ABC ahead of ``pdr``, and
with the assertions joined into one did no better. K-induction would need
invariants of the park lists, which have not been written. A queued request
is first checked again after a way frees in cycle 15, because four requests
must hold the ways of one set in memory while the lane admits only two between
grant and issue. CI therefore checks 11 cycles, which reach the four events
listed in the cover table, and ``make formal-deep`` checks 16 cycles with
bitwuzla, which reach the recheck as well and took 255 s of processor time in
the run above. ``abc bmc3`` was slower on this harness.
Longer sequences and the full size rest on ``pd_haz_fv_sva`` in simulation.

The tracker proof holds at 4 entries. At 64 entries no release bound is
proved. The release pick of each lane rotates from the entry it released
last, so an idle entry waits for at most 63 other releases of its lane, and
the simulation checker allows ``PD_SF_TO_TICKS`` + 1 ticks and 5 + 64
cycles. The pick was fixed priority when this proof was written, and lower
entries that kept becoming idle could then have held a higher one without
limit. The proof was run again on the rotating pick and passes. The rule that an
evicted or swept line has no live entry is assumed by the proof and asserted
at every allocation in simulation (``a_fv_line_unique``). The lane's rule for a
request's own allocation is not asserted as such, because the ports of
``pd_sf_trk`` do not tell it from an eviction, but ``a_fv_line_unique``
checks the outcome of both.

Each new proof was run against a one-line fault in a copy of the RTL.
Allocating a hazard entry on a hit (``alloc_s2`` without ``!hit_s2`` in
``pd_haz``) makes the order proof fail at step 5, with a request issued on an
entry in memory. Comparing the ``f1`` line with allocated instead of live
entries (``alloc_q`` for ``live`` in the compare of ``pd_sf_trk``) makes the
tracker proof fail at step 5 with a stale hit. Both proof runs were repeated
on the tree of the runs above with the same results. The same two faults
were run in the unit testbenches with seed 1, on an earlier tree. In ``unit-pd_haz`` the table checker
stops the run first, and with ``+verilator+error+limit+200``
``a_fv_order``, ``a_fv_line_single`` and ``a_fv_entry_idle`` fail as well. In
``unit-pd_sf`` the first assertion to fail is ``a_fv_hit``.

The coherence and ownership proofs of ``make formal`` are bounded. With ``abc
pdr`` the ownership harness ran 300 s at 4 blocks and 2 queued commands, and
900 s at 2 blocks or with 1 queued command, without a result, and the
coherence harness without its invariants reached frame 8 in 250 s. The
ownership harness lacks the strengthening invariants that an induction would
need (the table state that each pending command's later steps rely on). The
bounds are the depths that finish well inside the time limit on the loaded
build machine. Depth 40 of the ownership proof covers the initialization sweep,
a dirty add with its sanitize, the first forward entry turning valid (cycle
32) and the first request that passes the map check (cycle 39), so the third
assertion is exercised in CI on that request. A second host, a release and a
remove sharer need more cycles. ``make formal-deep`` runs the same harness to
depth 61, which reaches a request of each host passing the map check and, in
cycle 60, a request refused after a release of its block. Its bounded check
took 1,256 s of processor time in the run above and its cover task 2,506 s.
A refusal
after a remove sharer needs an add owned with its sanitize, an add sharer with
its drain and a remove sharer with its sweep, and is not reached by either
proof. A search for it with ``abc bmc3``, in a copy of the harness with the
assertions left out, found none within 81 cycles in 540 s, so that path rests
on the simulation checker. Depth 10 of the coherence proof reaches a host
that may keep the line after its read (cycle 6), a write entry that owes a
snoop while a host may keep the line (cycle 9) and a write by a host other
than the owner that takes an entry for the owner-may-hold snoop (cycle 5).
It does not reach the write that then goes to memory (cycle 18 after the
owner's snoop) or an eviction (9 reads of one set). A bounded check of 16
cycles of the harness with owner-may-hold, without the invariants that
only the induction needs, passed in 1,190 s of processor time, of which
the first 11 cycles took 172 s and the first 12 took 290 s, close to the
limit of a CI task. The
coherence proof is therefore also run without a bound in ``make formal-deep``,
described below. The coherence proof leaves out the snoop path
(``pd_sf_snp``) and the second lane. It includes the sweep priority but
states nothing about progress, so that the hold lets a sweep finish rests on
the checkers of ``pd_sf_walk_sva`` and the ``sweep_starved`` case of
``unit-pd_sf``. The ownership proof leaves out the decoder checks, the
move check and the epoch counts, each replaced as described under Properties.

``make formal-deep`` runs ``dv/formal/deep/pd_sf_coh.sby`` on the same
harness. Its proof task closes every assertion of the harness, the four
coherence assertions and the invariants, by k-induction of depth 2 with
smtbmc and boolector, so the coherence proof holds at every depth on the tree
of the runs above, with the sweep hold driven by the walk control. Its two
cover tasks share the seven covers of the harness that need no sweep. The
``cover_end`` task holds the two at the end of the paths, the shared write
that goes to memory after its snoops were answered and the watched line back
in the filter after its eviction entry was answered. In the run above it
reached the write at cycle 24 and was stopped by the time limit before it
reached the line back in the filter. The ``cover`` task reaches the other five at cycle
24. One search
for all seven together reached six of them within 38 minutes and was stopped
at 40 minutes, which is why they are split. By the timing of the lane and
tracker, the shortest trace to the line back in the filter takes about 22
cycles: nine reads of one set evict the line at cycle 13, the snoop is
acknowledged at cycle 17, the entry is released at cycle 20, and a read of
the line installs it again in cycle 21. The cover tasks search cycles 24 to
27 (``skip 24``, depth 28). In the run above the proof task took 1,235 s of
processor time, the ``cover`` task 2,154 s and the ``cover_end`` task 3,587 s
when it was stopped, and 3,602 s in the second run alone.

With invariants close to the final ones, depth 1 of the induction ran 13
minutes with boolector and 8 minutes with yices without a result, and depth 2
with yices ran 7 minutes without one. The invariants are proved together with
the assertions, not one by one. The harness with owner-may-hold needs the
invariants about requests past the input queue, the owner and flag they
carry, and the write woken by its own entry. Without them the induction
failed within a few minutes, each time on a state that reset cannot
reach. With them the proof task, run alone with the limits of the target,
passed in 1,433 s of processor time.

Each bounded proof was shown to fail on a planted fault applied to a copy of
the RTL, with the CI task of the proof on the tree of the runs above. In the
ownership proof, an add owned of a dirty block that writes the forward entry
at commit (``&& !res_dirty[cmd]`` removed in ``pd_rcfg_cmd``) fails at cycle
21. In the coherence proof, a read miss that installs without the reader's
presence bit (``f1_host |`` removed from ``install_s2`` in ``pd_sf_lane``)
fails at cycle 5 on the invariant that the ``f2`` fields match the
descriptor, and a write hit that snoops only hosts in port reset
(``~req_skip`` made ``req_skip`` in ``pd_sf_lane_row``) fails at cycle 9 on
the assertions that a write waits for the snoops of every other holder and
that a holder stays recorded or owed a snoop. A write that never takes the
owner-may-hold snoop (``owner_snoop_s2`` forced low in ``pd_sf_lane``) fails
at cycle 5 on the invariant that a write of another host that reaches ``f2``
without that snoop leaves the owner no copy. On the harness before those
invariants were added it failed at cycle 6, when the write issues while the
owner may keep the line.
