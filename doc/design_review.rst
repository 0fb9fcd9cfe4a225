Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases through
it and reported only faults they could show. A second review of the revised
plan added the findings S1 to S6. Each row gives the failing case, its
severity, the fix, and the test or run that covers it. A covering test that
does not exist yet says so. Unit tests run with ``make unit-NAME``, top-level
tests with ``make test-top`` (name and seed in ``dv/tests/top_tests.txt``),
proofs with ``make formal``, model runs with ``make model`` and
``make model-negative``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two reads of different lines in one filter set on consecutive cycles
       pick the same invalid way, so a later write snoops nobody. The same gap
       in the hazard tags lets two grants to one line both see it free.
     - high
     - Filter and hazard lookups compare against updates still in the
       pipeline and take the newest.
     - Hazard half: ``unit-pd_haz`` (same-line grants 0 to 4 cycles apart),
       assertions ``a_alloc_unique`` and ``a_hit_unique`` in the pd_haz
       checker, top-level ``same_line``. Both halves: the ``lane`` model run,
       with ``lane_no_haz_forward`` and ``lane_no_filter_bypass`` failing as
       they must. Filter half in RTL: top-level ``sf_same_set_reads`` and
       ``sf_same_line_grants``, the ``unit-pd_sf`` set-bypass case, and the
       assertions ``a_row_unique`` and ``a_write_unique`` (no two valid ways
       of a set hold one line) in the pd_sf lane checker. The partial write against a scrub read in both orders:
       top-level ``scrub_pwr_first`` and ``scrub_pwr_second``. The hazard
       table's view of lines in flight: the ``pd_haz_tbl`` proof of
       ``make formal``.
   * - R2
     - A parked write re-injected below the hazard stage misses a pending
       eviction of its line and completes while a host holds the line.
     - high
     - Every request at the filter stage checks the tracker, including entries
       of the last two cycles, and parks behind a match.
     - The ``message`` and ``lane`` model runs, with
       ``lane_no_reinject_check`` failing as it must. Top-level
       ``sf_evict_parked_write`` and ``sf_evict_own_write``, the shared-write
       checks of ``sf_random`` on four seeds, and the
       ``unit-pd_sf`` eviction-crossing case.
   * - R3
     - A host withholding data-completion credits gets its cap back at each R
       beat and takes every read ID of a channel.
     - high
     - A read counts against its cap until its completion is sent; cap sums
       over 256 per channel are refused.
     - Top-level ``withhold_dc`` (the other hosts' throughput and latency
       against a run without withholding), ``csr`` (cap sum refusal),
       ``unit-pd_rsp`` and ``unit-pd_qos`` (read cap released at completion).
   * - R4
     - Released write slots return out of bank order, four ports write one
       bank in a cycle and a credited write is lost.
     - high
     - Port ``p`` writes only bank ``p`` of the store.
     - Top-level ``write_flood`` with every write beat checked against the
       model, ``unit-pd_hin`` four-port flood, assertions ``a_bank_own_port``
       and ``a_bank_addr`` in the pd_wds checker.
   * - R5
     - A full park buffer stalls every grant, including the scrub write-back
       that the held line needs.
     - high
     - Scrub write-back is re-injected; park quotas sum to at most 64 and are
       compared with reservations held from grant to issue.
     - Top-level ``hammer`` (hosts hammer one line each; the other hosts keep
       their throughput) and ``scrub_hammer`` (every host hammers one line
       while scrub corrects it; no watchdog fires and the other hosts keep
       0.9965 of their throughput), ``unit-pd_qos`` (reservations against
       quotas), ``unit-pd_haz`` (eight write-backs issue while the park buffer
       is full), assertions ``a_lane_bound`` and ``a_wb_take_rule`` in the
       pd_haz checker.
   * - R6
     - A port reset during another host's shared write leaves a snoop
       unanswered and three requests waiting on each other; resetting counts
       at entry underflows them.
     - high
     - The block answers snoops to a port in reset; counts stay exact;
       regulators restart at exit. The reset host's presence bits are cleared
       by a walk of the filter.
     - The ``message_reset`` model run. Top-level ``port_reset`` and
       ``port_reset_inflight`` (drain, exact counts, an access in the first
       cycle after the port leaves reset) and ``unit-pd_qos`` (restart at
       exit). Shared-write half: top-level ``sf_port_reset_write`` (a port
       reset during another host's shared write; the write completes and the
       port takes a request in the first cycle after it leaves reset).
       Presence clear: ``unit-pd_sf`` ``reset_clear`` (a port reset with
       requests in flight) and the walk checker ``pd_sf_walk_sva``.
   * - R7
     - Table commands during the initialization sweep are later cleared by it,
       and a block can be handed to a second host while still mapped.
     - high
     - Commands and commit are refused as busy until the sweep finishes.
     - Top-level ``init_busy`` and ``unit-pd_csr``.
   * - R8
     - At weights 4:2:1:1 the heaviest host needs a line a cycle and small
       per-channel queues and one tracker read port leave it short.
     - high
     - One 128-entry buffer per host with a list per channel; two tracker
       reads a cycle; credit counts of 0 to 3.
     - Top-level ``perf_share`` (every 20,000-cycle window after warmup) and
       ``unit-pd_qos`` share cases.
   * - R9
     - The regulator loop is about 3.8 ns against 1.875 ns.
     - medium
     - Meters kept as slack with conformance after 0, 1 or 2 grants
       precomputed.
     - ``unit-pd_qos`` regulator cases against an independent cell-rate model,
       top-level ``qos_reg``. Timing of pd_qos at 1875 ps: ``make synth``
       (Physical implementation, Synthesis).
   * - R10
     - The latency plan summed wrongly and the decoder range check needed an
       add and a compare in one stage.
     - low
     - Limit stored at commit; 19 cycles planned.
     - Top-level ``perf_latency``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - After ``rst_n`` the sweep frees every block, although memory keeps its
       contents, so a block written by one host can be added to another and
       read back unsanitized.
     - high
     - The sweep marks every block dirty, and adding a dirty block sanitizes
       it before its forward entry becomes valid.
     - Top-level ``dirty_reuse`` (a block written before ``rst_n`` and added
       to another host reads zeros) and ``san_rst`` (``rst_n`` during a
       sanitize leaves the block dirty); ``init_busy`` checks every block
       dirty after the sweep; ``unit-pd_bg`` (every line written once at each
       channel granularity) and ``unit-pd_csr`` (dirty add with a sanitize
       stand-in).
   * - S2
     - A snoop meeting the host's own outstanding write either deadlocks
       (acknowledgment held until the write ends) or leaves a stale copy
       (line kept after the write).
     - high
     - The host rule covers outstanding writes: acknowledge at once, drop the
       copy, keep nothing after the write completes. A copy is kept after a
       write only if it was valid when the write was sent.
     - The ``message`` model run; ``message_held_ack``, ``message_kept_write``
       and ``message_write_miss`` fail as they must. Top-level
       ``sf_crossing_writes`` (two sharers write one line together, and a
       snoop meets the host's own outstanding write), ``sf_evict_own_write``
       and ``sf_write_no_copy``, with the host cache model applying the rule.
   * - S3
     - Removing a sharer or moving a decoder leaves old requests that reach
       memory without permission and cached copies that are never snooped.
     - high
     - Block new requests of the host, drain the old epoch and sweep the
       host's filter entries through the old reverse translation before the
       change. As built, remove sharer invalidates the host's entry at commit, drains the old
       epoch and sweeps that host's filter records (the whole block when the
       last sharer leaves) before the reverse entry changes. A commit that
       moves or disables a decoder whose range holds a mapped block of its
       host is refused (code 4), so the fabric manager releases or removes
       those blocks first.
     - Top-level ``unshare_regulated`` (remove sharer while that host's read
       waits in its request buffer, held by its regulator), ``unshare_last``,
       ``dec_move`` (a decoder move with a line cached at the old address is
       refused) and ``rcfg_random``; ``unit-pd_sf`` sweep cases;
       ``unit-pd_csr`` move checks and remove-sharer work.
   * - S4
     - Park quotas counted only parked requests, so two grants in flight and a
       re-injected waiter that parks again can overfill the park buffer.
     - high
     - A park entry is reserved at grant and held until the request passes to
       memory; quotas compare reservations.
     - ``unit-pd_qos`` (reservations against quotas and the 64-entry total),
       assertion ``a_lane_bound`` in the pd_haz checker, the ``lane`` model
       run, with ``lane_parked_quota`` failing as it must.
   * - S5
     - Credits a host returns while its port still drains are lost, so the
       port opens with no completion or snoop credit.
     - high
     - A ``host_ready`` output per port; the host sends nothing before it and
       both sides start from zero credits.
     - Top-level ``port_reset_inflight`` and ``port_reset``; ``unit-pd_hin``
       port-reset case.
   * - S6
     - The guarantee meter discards lateness at each grant, so a 30% guarantee
       delivers 25%.
     - medium
     - The meter may go negative down to ``QOS_GUAR_LIM`` while the host is
       backlogged, and each grant adds the interval to that value.
     - ``unit-pd_qos`` 30% case (interval 427/256 cycles, measured share
       0.2997).

Code review
-----------

Findings from a read of the RTL after the first landing.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Five requests in flight to lines that differ only above channel line
       bit 15 (a 4 MB stride) fill one hazard set, and the fifth stalled the
       whole lane for about one memory latency.
     - high
     - Every line bit is folded into the set index, and a request that finds
       its set full queues on that set in arrival order while other sets go
       on.
     - ``unit-pd_haz`` stride and set-queue cases, assertions
       ``a_recheck_finds_room`` and ``a_queues_consistent`` in the pd_haz
       checker, top-level ``stride``. The hazard stall is gone, and the other
       hosts lose no more than with the same host at the same rate on random
       lines (0.995). Their throughput is 0.943 of a run without that host,
       short of the literal 0.97. The strider takes 0.056 of its channel,
       and the other hosts, whose requests are spread evenly over the
       channels in order, then run at the same rate on both channels, so
       0.946 is the most they can keep.
   * - C2
     - Synthesis at 1875 ps failed on the APB address decode into the QoS
       registers and on three lane paths.
     - high
     - The APB address is decoded in the setup phase and an accepted write is
       applied one cycle after its access phase. The lane paths were
       registered.
     - ``make synth`` (see the physical design document); ``unit-pd_csr``
       checks that plain registers still answer with no wait state.
   * - C3
     - The ``pd_map`` layout missed hold at the BC corner by 26.4 ps. The flow
       already repairs hold against both corners; the miss came from routed
       wire extraction after a repair with no margin, and from leaf clock
       buffers that ended long unbuffered wires in the channels between RAM
       macros.
     - medium
     - A 30 ps hold margin and clock buffers at most 30 um apart in the flow
       configuration.
     - ``make pnr`` of ``pd_map`` and ``pd_dec`` (see the physical design
       document).
   * - C4
     - CI took 29 minutes on 8 cores, 21 of them for planted faults, and would
       exceed its limit on 2 cores as units are added.
     - medium
     - Each planted fault runs against the smallest test that kills it, every
       module compiles to files of its own so that ccache rebuilds only the
       faulted module, a fault starts as soon as its test's baseline passes,
       and the runner scales with the cores.
     - ``make mutants-ci`` time in the planted-fault document and the step
       times that ``.ci/run`` prints.


Review of patrol scrub and the error logs
-----------------------------------------

Patrol scrub and the error logs were reviewed after they were built, by a
reviewer who had no part in them and worked from the specification and the
microarchitecture document, reading the RTL only to confirm a case. B1 was
reproduced on the ``pd_haz`` RTL with a throwaway testbench.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With grants in every cycle, each check-stage request displaced by a
       write-back is parked as ready and re-injected three cycles later,
       where it displaces the next one. Three such chains fill every cycle
       with re-injections, and a write-back that waits behind them is never
       taken, so its line and every request to it stay held.
     - high
     - A write-back that was offered and not taken in the previous cycle
       holds the park buffer's pick, so the re-injections already picked
       drain and the write-back is taken within three cycles while
       ``sf_stop`` is low.
     - ``unit-pd_haz`` saturated-lane and ``sf_stop`` pulse cases, the
       write-back wait assertion ``a_wb_wait_bound`` in the pd_haz checker,
       top-level ``scrub_hammer``.
   * - B2
     - The error-log interrupt bit is set by each report. Software that
       drains the log and then clears the bit loses the interrupt of a report
       that arrives between its last read and the clear.
     - medium
     - The specification gives the order: clear the status bit, then drain
       the log. A report after the clear sets the bit again.
     - Specification only (Error logs, Interrupts). The top-level error-log
       tests check that every report sets the bit when it is enabled.
   * - B3
     - A write-back takes no grant, so if every scrub read returned corrected
       the memory traffic of scrub would be twice its programmed share.
     - low
     - Stated in the specification: the pacing and the share count scrub
       reads, and write-backs add at most as many writes again. Corrected
       errors are rare.
     - ``scrub_share`` measures the read rate against the programmed
       interval.
   * - B4
     - An error on a block whose owner or sharers change while the event
       waits for routing may go to the old or the new holders, and no port
       shows which, so a reference model cannot decide.
     - low
     - The specification allows either set of holders and never a host that
       held the block at neither time.
     - ``err_route`` checks the routing with no change in flight.
       ``rcfg_random_err`` injects poisoned and corrected lines into random
       reconfiguration, and ``err_release``, ``err_unshare`` and
       ``err_share`` place an error during a release, during a remove
       sharer and right after an add sharer. The reference model accepts
       either set of holders for an event while a change is in flight and
       never a mix of the two.

Review of telemetry, background defaults and port reset
--------------------------------------------------------

A read of the landed RTL, tests and results, by a reviewer who had no part in
the units concerned, found the cases below. Each was confirmed on the RTL or
by recomputing the figure before it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Both channels carry a counted request in every cycle, which the
       throughput target allows. A ``CM_EST`` read and the clear or halving
       walk used only cycles in which their channel counted nothing, so the
       read held ``PREADY`` low without bound and with it the whole APB bus.
       The fabric manager could not release a block or service an interrupt
       until traffic paused.
     - high
     - Each sketch row is split into an update RAM and a walk RAM, each with
       a copy that takes the same writes and is read only by queries and the
       walk. A mark bit per word names the RAM holding the current value. A
       ``CM_EST`` read ends in the eighth cycle of its access phase and a
       clear or halving within 148 cycles, whatever the traffic. Two written
       bits per word replace the clear after ``rst_n``.
     - ``unit-pd_tel`` saturation case (both channels counted in every cycle
       from reset, back-to-back queries during clears, halvings and the
       decay timer), the query and walk bound assertions of the pd_tel
       checker, top-level ``tel_full_rate``.
   * - T2
     - The background requester reset to cap 0 and park quota 0, and the
       hosts' reset caps and quotas filled both sum limits. A release, a
       sanitize or an add of a dirty block on a freshly reset block waited
       forever, until software lowered a host's settings.
     - medium
     - The background requester resets to cap 64 and park quota 8, and the
       hosts to cap 48 and park quota 14, so the sums stay at 256 and 64. At
       the reset weights it can count on one grant in every five cycles, so a
       sanitize, release or dirty add ends within 11,000,000 cycles under any
       host traffic. A reset guarantee was tried first and dropped, because it
       let scrub reads win over idle host reads (``latency_scrub`` measured 25
       cycles against 24).
     - ``unit-pd_csr`` reset values, top-level ``bg_reset_release`` and
       ``bg_reset_dirty_add`` (a release and a dirty add, each with its
       sanitize, under a four-host flood at reset settings, checked against
       the bound as they run), and every host target of the measured
       results.
   * - T3
     - A port reset asserted as a completion or snoop leaves. With the reset
       one cycle before the completion, the completion was presented while
       ``host_ready`` was already low. With the reset in the completion's own
       cycle, ``host_ready`` was still high and the completion or snoop was
       presented at the first edge of the reset. The port presented transfers
       while the logic behind it was in reset, and telemetry did not count
       them.
     - medium
     - ``host_ready`` is formed from the synchronized port reset and falls in
       the first cycle of the reset. Completion valids of both kinds, snoop
       valids and credit returns are ANDed with it. A completion held back
       retires as the drain retires the port's other tags, and a held-back
       snoop counts as acknowledged.
     - ``unit-pd_rsp`` and ``unit-pd_sf`` port reset at offsets -2 to +2
       around a completion and a snoop, the ``a_rst_no_out`` assertion of the
       pd_top checker, top-level ``port_reset_cpl_offset`` and
       ``port_reset_snp_offset``.
   * - T4
     - With one host streaming at a 4 MB channel stride, the other hosts send
       their requests evenly over both channels in order, so in steady state
       they run at the same rate on both and keep at most 0.946 of a run
       without the strider, whatever any buffer holds. The stride test's 0.97
       over that run could not be met by any design.
     - low
     - The test passes when the other hosts keep at least 0.97 of their
       throughput over a run with the same host at the same rate on random
       lines, which isolates the cost of the stride. The ratio over the run
       without it is reported as a figure with its bound.
     - Top-level ``stride``.
   * - T5
     - A release raised a fabric-manager interrupt when done and an add of a
       dirty block did not, so software had to poll ``STATUS.RCFG_BUSY``
       through a sanitize of up to several milliseconds.
     - low
     - The fabric-manager interrupt source ``DIRTY_ADD_DONE`` is raised once
       the block is sanitized and the owner's forward entry written.
     - ``unit-pd_csr`` and top-level ``bg_reset_dirty_add``.

Review of the specification against the ports and registers
-----------------------------------------------------------

A comparison of the specification and the register header with what the RTL
shows at its ports and registers, by a verification engineer who reads no
unit body beyond its boundary, found one fault in the RTL. The other findings
were places where the specification was vague or silent, and it now states
the behaviour of the RTL (see the known issues of the README for what has no
test yet).

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A memory that still holds ``RVALID`` or ``BVALID`` when ``rst_n``
       falls has its beat taken in the first cycle of the reset, because
       ``axi_rready`` and ``axi_bready`` were constants. The requirement that
       no port accepts a transfer while the logic behind it is in reset is
       broken, and the beat is lost with the IDs the reset clears.
     - low
     - Both readies come from a flop that the reset clears and that is set
       at the first edge after the reset, the edge from which the register
       file serves APB. The input registers take a beat only with its ready.
     - ``a_resp_refused_in_reset`` in the ``pd_mem`` checker, the readies
       checked in and after reset by ``unit-pd_mem`` and by the top-level
       memory model in every test (``rst_global``, ``rst_commit``,
       ``san_rst`` reset mid-traffic).

Faults found at the reduced layout sizes
----------------------------------------

Two faults that the release size also has were found by running smaller
tables. The ``pd_sf`` testbench built with the reduced sizes of layout (8
invalidation tracker entries) found a hang. Its other failures were in the
testbench and its reference model, which had taken request IDs and some
directed cases from the release sizes. The top-level tests built with 64 read
and 64 write AXI IDs (``PD_REDUCED_IDS``) found completions sent to the wrong
tag.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Lane 0 holds every invalidation tracker entry and a shared write or an
       evicting read of lane 1 parks on the full tracker. A parked request
       was woken only by a release of its own lane, so the lane 1 request
       waited forever, and its host's tag never retired.
     - high
     - Each lane also takes the other lane's release when it has none of its
       own, which wakes its full-tracker waiters. An entry belongs to one lane
       at a time, so the other lane's ID matches no entry waiter of the lane.
     - ``unit-pd_sf`` case ``full_other_lane`` (lane 0 fills the tracker,
       a lane 1 write waits and must issue once host 3 answers), and
       ``unit-pd_sf_reduced`` (the random cases at 8 entries, where about 53
       requests were stuck in each of three runs before the fix).
   * - L2
     - ``pd_mem`` took an AXI ID at every issue without looking at its free
       list, on the assumption that the caps keep a channel's requests within
       its IDs. A scrub write-back holds a write ID but no cap, so with the
       caps of a channel full of writes an ID still in flight could be taken
       again. Its ID-table entry was overwritten, and the first completion
       went to the second request's tag.
     - high
     - The free lists count the IDs taken, and ``pd_mem`` raises
       ``mem_stop`` when the last read or write ID is taken, counting a
       write held before its ID. The stop has no slack, so every ID stays
       usable.
     - The ``pd_mem_idlist`` proof and bound checker (no ID taken with none
       free, taken count), ``unit-pd_mem`` (more requests than IDs, exactly
       256 of each in flight) and ``unit-pd_mem_ids`` (exactly 64), and the
       top-level ``all_hosts`` (seed 2) and ``write_flood`` (11), which
       failed at 64 IDs before the fix.

Review of the proofs, the reset settings and the memory side
------------------------------------------------------------

A read of the tree and a clean-clone run of CI found proofs that stop short of
the events they are about, a reset setting that the reset caps make
unreachable, a memory protocol case the specification left open, three small
rule differences, a planted-fault verdict that depended on the machine's load,
literal port widths, and documents that kept the record of earlier trees.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - The coherence proof (depth 10) never reaches a shared write leaving
       for memory after its snoops, nor an eviction, and the ownership proof
       (depth 34) never reaches a request passing the map check, so their
       main assertions are not exercised. The order proof never reaches a
       queued request's recheck.
     - medium
     - Every harness carries cover statements for the events its assertions
       are about, and ``make formal`` fails on a cover not reached within the
       proof's bound (see Paide-PMC formal proofs).
     - ``make formal`` (cover tasks of every proof)
   * - V2
     - The reset load thresholds (64, 128, 192) sit above what the reset caps
       allow a host (96 out), so load alone never shows levels 2 and 3 after
       reset.
     - low
     - ``QOS_LOAD_THR`` resets to 24, 48 and 72, a quarter, a half and three
       quarters of the reset caps.
     - top-level ``load_reset`` (levels 0 to 3 at reset settings), ``csr``
       and ``unit-pd_csr`` (reset values)
   * - V3
     - The specification did not say what the block does with an R or B beat
       it never asked for. Such a beat was taken as a response, freeing an ID
       in flight or completing a request early.
     - medium
     - An R beat whose ID is not outstanding or whose ``axi_rlast`` is low,
       and a B beat whose ID is not outstanding, are accepted and dropped,
       and logged as ``MEM_PROTO`` to the fabric manager. ``pd_mem`` keeps a
       flop per ID for what is outstanding at the port.
     - top-level ``mem_proto`` (seeds 140 and 141, stray beats of every kind
       on both channels in live traffic), ``unit-pd_mem`` and
       ``unit-pd_mem_ids`` (unasked beats), ``unit-pd_bg_log``, the drop
       assertions of the ``pd_mem`` checker
   * - V4
     - ``PERR_LOG`` dropped an event that met a read popping the head of a
       full log, where the error logs keep it.
     - low
     - A pop frees its place for the events of the same cycle.
     - top-level ``perr_pop_full``, ``perr_pop``, and the full-log cases of
       ``unit-pd_csr``
   * - V5
     - A snoop time-out that fires in the first cycle of a port reset counted
       in ``SF_TO_CNT`` and raised ``SNP_TIMEOUT`` for a host whose snoops
       the block answers itself. A first fix took ``host_ready`` of the cycle
       before the report and still counted a reset that starts in the cycle
       the registers count the tick.
     - low
     - ``pd_sf`` takes out of the report every host whose ``host_ready`` is
       low in the cycle the report is counted, and sends no report left with
       no host.
     - top-level ``sf_timeout_port_reset`` (resets from 8 cycles before to 8
       after the tick), case ``timeout_port_reset`` of ``unit-pd_sf``, the
       assertions ``a_to_not_in_reset`` and ``a_to_names_host``
   * - V6
     - No bound was given from a commit or a map command to its done
       interrupt, so no test could fail a command that takes too long.
     - low
     - The Reconfiguration section gives each bound in terms of the
       background share, the tick and the traffic in flight.
     - every commit of ``csr``, ``sf_omh``, ``unshare_regulated``,
       ``unshare_last``, ``rcfg_random``, ``release_inflight``,
       ``dirty_reuse`` and ``bg_reset_release`` and ``bg_reset_dirty_add``
       checked against its bound
   * - V7
     - On four cores shared with two layout runs, the equivalence proof of
       planted fault M27 was cut off at the row's wall-clock limit, so CI
       failed on a verdict that depended on the machine's load.
     - medium
     - A proof is limited by the processor time of all its processes, and
       M27 is proved at a reduced free-list size that still holds the faulted
       line (see Mutation testing).
     - ``make mutants-ci``, and ``dv/mutants/run.sh --proofs`` run alone,
       beside a top-level build and on two busy cores
   * - V8
     - Routing time and memory follow a die sized by utilization around RAM
       macros.
     - low
     - One configuration may set a unit's utilization or core area by its
       design name.
     - ``make pnr-<unit>`` (see Physical implementation)
   * - V9
     - Ports declared with literal widths (``[69:0] sf_iss_desc``) can be
       left behind by a change of a descriptor field.
     - low
     - Every unit port takes its width from the include.
     - ``make lint`` and ``make elab``, and Yosys elaboration of ``pd_top``
       before and after at release size, ``PD_REDUCED`` and
       ``PD_REDUCED_IDS``, identical
   * - V10
     - Host requests that take tracker entries (writes to shared lines that
       another host holds, reads that evict) kept all 64 entries busy while a
       sweep ran. Every released entry went to a request that waited on the
       full tracker before the sweep step read its set again, so a release or
       remove sharer could run past its completion bound, and with the
       time-out off wait for ever.
     - high
     - From the first sweep step that finds a line it cannot snoop until the
       walk has read every set, ``pd_sf_walk`` holds ``sweep_hold`` and host
       requests take no tracker entry. They wait as on a full tracker and are
       woken by ``sweep_hold_end``. A sweep step snoops only the ways found at
       its first read of the set, so lines read beside the sweep cannot keep
       it there.
     - Case ``sweep_starved`` of ``unit-pd_sf`` (seeds 1 to 5) and
       ``unit-pd_sf_reduced`` (seeds 1 to 3). With the hold taken out of the
       lanes in a copy of the RTL, the case fails on seeds 1 to 3 at both
       sizes with the sweep still running at its bound (33,218 cycles at
       release size), where the design ends it in about 6,000. The
       assertions of the pd_sf walk checker, each shown to fire in the same case on a
       copy of the RTL with one line changed:
       ``a_hold_no_host_alloc`` (host requests ignore the hold),
       ``a_hold_in_sweep`` (the hold is set where it should clear),
       ``a_hold_rise`` and ``a_hold_after_held`` (a step that snoops is taken
       as held up), ``a_hold_end`` (the hold clears a cycle late),
       ``a_hold_kept`` (the hold clears whenever no step is held up),
       ``a_hold_wake`` (no end pulse) and ``a_sweep_way_once`` (a block sweep
       takes every way of the block at each read). The top-level ``sf_``
       tests, ``release_inflight``, ``release_snoop``, ``release_port_reset``,
       ``unshare_regulated``, ``unshare_last`` and ``rcfg_random`` (seed 57)
       pass with the checkers bound.
   * - V11
     - With host guarantees that together ask for a grant a cycle or more on
       a channel, the hosts behind their guarantees took every grant of that
       channel for as long as they stayed backlogged. The background
       requester and every host without a guarantee waited as long, and a
       release waiting for its sanitize never completed.
     - high
     - A channel makes at most 15 guarantee grants in a row while an
       eligible requester is not behind its guarantee, and the next grant
       goes to one of those requesters in the deficit order. The sanitize
       bound of Completion bounds (Reconfiguration) takes ``16 * W / Wbg`` as
       its first term for ``g`` of 1 or more.
     - The ``pd_qos_arb`` proof and bound checker (no 16th guarantee grant
       in a row, waits of at most 6 cycles behind a guarantee and 80 cycles
       with credit), the guarantee limit cases of ``unit-pd_qos``, which fail
       on an arbiter without the limit, and the top-level ``qos_oversub`` and
       ``qos_oversub_san``
   * - V12
     - The ``pd_bg_log`` bench bounded each loss by the routings it could see
       and took the time-outs and dropped beats of a burst from one source, so
       a wrong pick among the capture queues, or a wrong loss among events of
       several sources in one cycle, could pass. With a fixed-priority pick
       (one line of a copy of the RTL) the bench passed on seeds 1 to 5.
     - medium
     - The bench models capture and routing cycle by cycle from the
       microarchitecture (capture queues, round-robin pick, the router's time
       per event) and predicts every loss, every report and every register
       read of the five logs. Bursts add time-outs and dropped beats of every
       source in the same cycles, with the fabric manager's log full.
     - ``unit-pd_bg_log`` (seeds 1 to 15, bursts ``dropped beats every
       source``), which fails on the fixed-priority copy on seeds 1 to 5
   * - V13
     - The ``pd_sf`` case ``sweep_parked_write`` reached its eviction only on
       some random streams, so a change in an earlier case could make it miss
       its event and still pass.
     - low
     - The case starts from a reset with its own random stream and fixed
       sets, and hosts 0 and 1 do not answer until the walk of each lane has
       been held at a pending way. It fails when a write is not parked, no
       eviction is open or a walk is never held.
     - Case ``sweep_parked_write`` of ``unit-pd_sf`` (seeds 1 to 4) and
       ``unit-pd_sf_reduced`` (seeds 1 to 3). At release size the case ran
       alone, after the other cases and in a scratch copy with the iteration
       counts of four earlier cases changed, with the same setup cycles in
       the three runs of each seed. It fails on a copy that lets the hosts
       answer before the sweep.
   * - V14
     - The share check of ``qos_guar_below`` held host 2 to about a tenth
       of the lines it gets. It counted the idle background requester's
       weight in every deficit round and took the number of rounds from the
       lines measured, so an arbiter that gave the guaranteed hosts their
       deficit grants on top of their guarantees, leaving host 2 about a
       third of its share, would have passed.
     - low
     - Hosts 0 to 2 are each held to their share from the QoS registers as
       written. A guaranteed host gets the larger of its guarantee and its
       weight's part of the deficit rounds, because every grant raises its
       meter, and host 2 the rounds' part. The floors take off the
       guarantee term ``B``, part-rounds and the park quota (see Paide-PMC
       test plan, Guarantee shares).
     - Top-level ``qos_guar_below`` (seed 112): 2,000, 1,001 and 998 lines
       against floors of 1,976, 978 and 972. In scratch runs the check of
       every host fails with the floors raised by 3%, and host 2's fails
       with 666 lines when host 1's ``QOS_GUAR_INT`` is written as 0x300
       without the test's knowledge, where the earlier floor was 102.
   * - V15
     - ``release_snoop``, ``release_port_reset`` and ``rcfg_random`` ended
       20,000 to 30,000 cycles into the sanitize, so ``RELEASE_DONE`` of a
       release with snoops open, beside a port reset or after random
       reconfiguration under traffic was never checked against its bound.
       Run to the end, ``release_port_reset`` also showed that the testbench
       kept expecting at AXI the requests cut off by the commit whose
       completions the port reset had dropped, and took the zero writes of
       their lines as errors.
     - low
     - With ``+to_done`` each of the three runs its release on to
       ``RELEASE_DONE`` under thinned traffic and checks it against the
       bound of Completion bounds (Reconfiguration). ``make
       test-release-done`` runs them so outside CI, and the test list keeps
       the short form. When a port leaves reset, the testbench takes a
       request of it that was cut off by a commit and has not reached AXI
       as refused, because the port leaves reset only after its last
       request has retired.
     - ``make test-release-done``. Run by hand with ``+to_done`` before the
       port-up rule, ``release_snoop`` (seed 53) and ``rcfg_random`` (57)
       reach ``RELEASE_DONE`` at 0.1990 and 0.1970 of their bounds, and
       ``release_port_reset`` (54) at 0.2063 with five errors of that kind.
       The runs of the present tree have not completed (see Paide-PMC test
       plan, Release runs to the end).
   * - V16
     - The coherence proof left the sweep-hold inputs of the lane
       (``sweep_hold``, ``sweep_hold_end``) free, so it said nothing of the
       hold, and ``make formal-deep`` had not run since the sweep priority of
       ``pd_sf`` was added. The deep proof figures were of an earlier tree.
     - low
     - The coherence harness connects the lane's ``walk_held`` to
       ``pd_sf_walk`` and the hold back to the lane, as ``pd_sf`` does, and
       covers a request parked on the hold while an entry is offered. The
       deep and CI proofs ran again on the tree with the sweep priority and
       the guarantee limit.
     - ``make formal-deep`` (coherence by k-induction with its covers, order
       to depth 16, ownership to depth 61) and ``make formal`` on that tree,
       with the figures in Paide-PMC formal proofs. In the last deep run the
       cover of an evicted line installed again was stopped by the time
       limit, so that run failed.
   * - V17
     - Once placed, ``pd_rsp`` failed setup by 117.7 ps on the path from
       ``hin_port_rst`` through the port-reset logic to a read-return list
       head, and global routing left about 7,000 cells overflowing at 40%
       and at 30% utilization. Each read-return buffer held the link and
       tracker index of all 256 read IDs in flops behind 256-to-1 muxes.
     - high
     - ``hin_port_rst`` is registered at the unit's input, so completions of
       a port in reset are dropped from the second cycle of the reset (Port
       reset). Each ready list keeps two entries in flops and links the rest
       through a 256 x 17 RAM in two sublists taken in turn, so a buffer
       still sends a line every cycle to any host. The unit fell from
       67,890 to 27,688 cells at its reduced size.
     - The port-reset tests and ``unit-pd_rsp`` (drain timing, one host back
       to back from each buffer, list assertions). The hold repair of the
       data RAM write inputs could not place its buffers until the macros
       were spaced further apart, and ``make pnr-pd_rsp`` now passes (V23)
   * - V18
     - Detailed routing of ``pd_qos`` at 40% utilization outgrew the
       machine's 23 GB in two runs. The background buffer took 11,233 cells
       for 8 entries, because its two descriptor copies fell to flops
       together with the prefetch slots of each lane.
     - medium
     - The background buffer is held in flops and each lane reads its head
       directly (4,365 cells), because the background requester takes at
       most one grant a cycle. The regulators and the grant logic are
       modules of their own, so that every part can be laid out as a design
       of its own, and ``pd_qos`` is placed at 60%.
     - ``unit-pd_qos`` and the QoS top-level tests with unchanged logs, a
       Yosys equivalence proof of the split at both sizes, ``make pnr-pd_qos
       PNR_TARGET=place`` and ``make pnr-<part>`` of the parts (see Physical
       implementation)
   * - V19
     - The detailed routing of ``pd_haz`` stopped unfinished in two runs.
     - low
     - A run to the end with four router threads.
     - ``make pnr-pd_haz`` passes at release size: 35,398 cells, no router
       DRC violation, 30.5 ps of setup slack at WC and 29.1 ps of hold at BC
       (see Physical implementation)
   * - V20
     - Figures of the README and the documents came from earlier trees:
       synthesis at release size, the deep proofs, the long share runs, the
       reduced-size tests and the gate-level checks.
     - low
     - Each was run again on the release tree, or its figure was removed and
       the known issues say so. The known issues keep only what is true of
       that tree.
     - ``make formal-deep``, ``make share-long``, ``make test-reduced``,
       ``make test-release-done`` and ``make model`` on the release tree
       (figures in the README). The eviction cover of ``make formal-deep``
       was not reached within its limit in two runs, and ``make synth`` has
       not run on that tree, both listed in the README known issues

Throughput of the snoop path
----------------------------

A measurement of random traffic on a shared block found that the snoop path,
not the lanes, set the pool's rate once most reads evict a filter line.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V21
     - Four hosts flood their own random lines of one shared block at 2:1
       reads to full writes, so nearly every read misses the filter and
       evicts a line recorded for one host. The translation pick took one
       host of one tracker entry a cycle for both lanes, the 64 entries
       filled behind it, and evicting reads parked on a full tracker. The
       pool delivered 0.880 to 0.917 of two lines a cycle on four seeds,
       and 0.51 with reads alone, against the throughput target of 0.92.
     - high
     - Two translation pipes, each with its own tracker line read, reverse
       table port and ``pd_dec_rev``. Pipe 1 reads a copy of the reverse
       table in ``pd_map`` that every ``pd_rcfg`` write updates with the
       first. Up to two snoops are translated a cycle (Back-invalidate and
       the host rule, in the specification).
     - ``sf_shared_flood`` (seed 113 in the test command, figure in the
       README), ``unit-pd_sf`` and ``unit-pd_sf_reduced`` with a count of
       cycles with two translation starts, the per-pipe assertions of the
       ``pd_sf`` and ``pd_map`` checkers, and ``make formal`` with both
       pipes' starts and dones in the tracker and coherence proofs

Weighted shares at the settings of the specification
----------------------------------------------------

A run of the settings that Arbitration and quality of service quotes for
weights of 4:2:1:1, on one shared block, found a weight-1 host well above its
share.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V22
     - Weights 1:4:1:2 by host index, with the quoted caps and park quotas,
       and every host backlogged on random lines of one shared block. A
       deficit round started in a cycle in which no eligible requester held
       credit, and that cycle's grants still saw the old credit, so both
       lanes granted in plain round robin after the last share winner,
       usually the weight-4 host. The weight-1 host after it took most of
       those grants, and the fixed debt floor of four lines forgave their
       charge. The same happened whenever the credit holders were eligible
       only on the other lane. The weight-1 host took 0.147 to 0.162 of the
       lines against 0.125.
     - high
     - The lane arbiters take their classes from the deficits alone: credit,
       then a renewed deficit above zero, then a renewed deficit plus the
       weight above zero. The grants of a round-start cycle therefore follow
       the new round's credit, and a lane with no eligible credit holder
       grants a requester that can borrow from the next round before any
       other. The debt floor is one line below minus the weight, so every
       borrowed grant is charged (Shares, under Arbitration and quality of
       service, in the specification).
     - ``share_shared`` (seed 114 in the test command, figure in the
       README), the three 1:4:1:2 cases of ``unit-pd_qos`` with binding caps
       and park quotas, the deficit and class-order assertions of the
       ``pd_qos`` checkers, and the ``pd_qos_arb`` and ``pd_qos_dwrr``
       proofs

Layout of every unit
--------------------

A run of ``make synth`` and ``make pnr`` from a clean checkout, on eight
cores and 24 GB, stopped at the first unit whose flow failed.

.. list-table::
   :header-rows: 1
   :widths: 5 28 7 27 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V23
     - ``make pnr-pd_rsp`` stopped in clock tree synthesis, because detailed
       placement found no site for some of the hold buffers on the
       write-data pins of the read-return RAM macros. Every pin of those
       macros is on one edge, and with the default 2 um halo two facing
       macros left no placement row between them.
     - high
     - ``pd_rsp`` places its macros with a 4 um halo across the pin edge at
       30% utilization, which leaves at least 4 um of rows between facing
       macros.
     - ``make pnr-pd_rsp`` passes: 57,174 cells, no router DRC violation,
       60.9 ps of setup slack at WC and 16.0 ps of hold slack at BC
   * - V24
     - ``make pnr`` stopped at its first failed unit and so reported none
       of the units after it, and ``pd_wds`` and ``pd_dec_rev`` had no
       layout at all.
     - medium
     - ``make pnr`` runs every unit that ``pd_top`` instantiates, goes on
       past a failed unit, and fails at the end if any failed. ``pd_dec_rev``
       takes a die sized for its 1,365 ports. ``pd_wds`` is spaced like
       ``pd_rsp``, with a 6 um halo, and takes a larger hold-repair buffer
       count
       (``syn/hold_repair.tcl``), because all 2,304 of its macro write-data
       pins are driven from ports.
     - ``make pnr-pd_dec_rev`` passes. ``make pnr-pd_wds`` repairs hold
       through clock tree synthesis and global routing, and its detailed
       routing has not been run (README known issues)
   * - V25
     - ``syn/pnr_summary.sh`` passed a layout whose corner report had lost a
       path group at one corner, a line it could not parse, or a corrupt
       metrics file, and did not check the clock period or the port delays
       of the final layout, or that every net was routed.
     - medium
     - The summary fails on each of these, and on a route log with an error
       or without the report that the route step prints once every net is
       routed.
     - 21 doctored copies of the reports of a finished layout, each failing
       the summary, of which the previous summary passed 14
   * - V26
     - Detailed routing of ``pd_tel`` with eight threads was stopped by the
       out-of-memory killer, and ``pd_sf``, ``pd_mem``, ``pd_qos`` and
       ``pd_rsp`` need 17.8 to 24.2 GB with four to six.
     - medium
     - ``make pnr`` runs ``pd_qos``, ``pd_rsp``, ``pd_wds``, ``pd_sf``,
       ``pd_mem`` and ``pd_tel`` on at most four cores, whatever
       ``FLOW_CORES`` gives.
     - Not run with eight cores on this tree. ``pd_rsp`` routed with four
       threads alone at a peak of 24.2 GB
