Paide-PMC formal proofs
=======================

Six properties that random simulation reaches only rarely are proved with
SymbiYosys on the units that hold them: FIFO order, unique IDs and slots from
the free lists, one grant per resource and cycle, bounded waits in two
arbiters, and the hazard table's view of lines in flight. Each proof is a small
harness in ``dv/formal`` that instantiates the unit at a reduced size where it
has parameters or include constants, drives its inputs as its parent does, and
states the property as immediate assertions. The harness starts in reset and
may assert ``rst_n`` again in any later cycle.

Every property is also written as concurrent SVA in a bound checker
(``dv/sva/pd_<unit>_fv_sva.sv``), which runs at full size in the top-level
build and in each unit testbench that contains the unit. What a harness assumes
about the parent of the unit is an assertion in that checker, so simulation
checks every assumption the proof relies on.

Running
-------

``make formal`` runs every ``dv/formal/*.sby`` into ``$(BUILD)/formal``, prints
one line per proof (proof, mode, engine, bound, result, time) and writes the
same lines to ``summary.txt`` there. The target fails if a proof fails, ends
in an error, cannot decide, or runs past ``FORMAL_TIMEOUT`` (300 s per proof).
All six proofs are unbounded: five close with ``abc pdr`` and one by
k-induction in ``smtbmc`` with yices.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1

   * - Proof
     - Unit and size
     - Property
     - Engine
     - Time (s)
   * - ``pd_fifo``
     - ``pd_fifo``, 3 entries of 4 bits
     - order and contents of every accepted entry, count, empty and full
     - abc pdr
     - 0.9
   * - ``pd_hin_free_list``
     - ``pd_hin_free_list``, 4 indexes, 3 frees a cycle
     - no index handed out twice, count exact
     - abc pdr
     - 25.3
   * - ``pd_mem_idlist``
     - ``pd_mem_idlist``, 4 IDs
     - no ID issued twice, an ID offered whenever one is free
     - abc pdr
     - 3.4
   * - ``pd_wds``
     - ``pd_wds``, full size, bank contents left out
     - one read per bank and cycle, a refused channel wins the next cycle
     - smtbmc yices, k-induction depth 4
     - 1.1
   * - ``pd_qos_arb``
     - ``pd_qos_arb``, full size (5 requesters)
     - one grant to an eligible requester, wait within 5 turns of its class
     - abc pdr
     - 1.0
   * - ``pd_haz_tbl``
     - ``pd_haz_tbl``, 2 sets of 4 ways, 2-bit tags
     - hit exactly when the line is held, on its way, inserts in flight included
     - abc pdr
     - 2.6

All six proofs pass. Times are wall-clock seconds of ``make formal`` on two
cores of the build machine (``taskset -c 0,1``), 35 s for the whole target. The
time of ``pd_hin_free_list`` varies between runs from 16 s to 25 s.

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
   when an ID is not in flight. The list of ``pd_mem_idlist`` is a ``pd_fifo``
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
   and grants one whenever any requester is eligible. A requester that stays
   behind its guarantee is granted within 5 cycles. A requester that stays
   eligible with deficit credit is granted within 5 cycles in which no
   requester is behind its guarantee. Both bounds are tight, because a bound of
   4 fails.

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
       ``a_fv_avail``
   * - ``pd_wds_fv_sva``
     - ``pd_wds``
     - ``a_fv_bank_one_read``, ``a_fv_gnt_asked``, ``a_fv_lone_wins``,
       ``a_fv_refused_next``
   * - ``pd_qos_arb_fv_sva``
     - both arbiters of ``pd_qos``
     - ``a_fv_one_grant``, ``a_fv_no_idle``, ``a_fv_guar_wait``,
       ``a_fv_share_wait``
   * - ``pd_haz_tbl_fv_sva``
     - the table of both ``pd_haz``
     - ``a_fv_check_timing``, ``a_fv_alloc_miss``, ``a_fv_free_held``,
       ``a_fv_hit``, ``a_fv_row``

In simulation the FIFO checker follows the next accepted entry each time the
previous one has left, instead of a random one. The checkers were run against
one planted fault per proof in the unit testbenches. Each fault that the
testbench reached made the matching checker fail. A frozen guarantee pointer in
``pd_qos_arb`` was not reached by the ``pd_qos`` testbench, which never keeps
two requesters behind their guarantees together, and is caught by the proof
only.

What the proofs leave out
-------------------------

The proofs hold at the sizes given. The two free lists close at 4 entries. At 8
entries the full proofs with ``abc pdr`` ran for more than four minutes without
a result, and a 20-cycle bounded run of ``pd_hin_free_list`` did not finish
within 400 s, so the full sizes rest on the simulation checkers. Each proof
covers one unit with its parent replaced by assumptions, and the assumptions
are checked only as far as simulation reaches. The arbiter proof does not
include the deficit counters and guarantee meters that decide ``behind`` and
``credit``, so it gives no bound for a requester without credit. The hazard
table proof leaves out the park buffer, the waiter chains and the insertion of
scrub write-backs in ``pd_haz``, whose order is covered by the lane model and
by simulation. The invalidation tracker of ``pd_sf`` has no proof.