Paide-PMC test plan
===================

The block is verified at the top level by a class-based SystemVerilog
testbench that drives ``pd_top`` through its ports only. Every expected value
comes from a transaction-level reference model written from the interface
specification. Unit testbenches of the hardest units live beside it under
``dv/unit`` and are described by their own files.

The snoop-filter bench (``unit-pd_sf``) drives ``pd_sf`` through its unit
boundary with stand-ins for ``pd_haz``, ``pd_mem``, the reverse table,
``pd_dec_rev`` and four hosts, and compares it with its own reference model of
the filter (set hash, pseudo-LRU victims, the decision at ``f2`` and the
tracker). Directed cases cover set bypass, a full tracker with writes waiting,
eviction with every way held, time-out, an eviction crossing a parked write,
owner-may-hold, port reset and bad responses; random runs mix them. Seeds 1 to
3 pass. Its build takes 35 to 50 minutes, so it runs with
``make test-units-known`` and not in CI.

Testbench
---------

The testbench top (``dv/tb/tb_top.sv``) instantiates ``pd_top`` and one
interface that carries every port as the flattened vectors of the
specification. All classes are in the package ``pd_tb_pkg``. A single
environment process runs once per clock at the falling edge: it samples the
outputs of the block, decides the next inputs and records every transfer that
the following rising edge will complete. The APB agent drives 1 ns after the
falling edge and samples 1 ns before the rising edge. Random values come from a
seeded xorshift generator per component, because ``randomize()`` is slow in
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Component
     - Behaviour
   * - Host agent (x4)
     - Sends reads, full writes, partial writes and reserved opcodes with
       unique tags. A credit returned by the block is used from the next cycle
       on. The host gives 64 no-data, 64 data and 16 snoop credits when
       ``host_ready`` rises and returns each one after a programmable delay. Each
       kind can be withheld. Nothing is sent while ``host_ready`` is low, and
       both sides start from zero when it rises. The monitor checks that no
       completion arrives without a credit and that the block never returns more
       than 32 header, 128 write-data and 64 snoop-response credits. A test can
       make the host return data-completion credits one at a time at a fixed
       period, and checks after ``host_rst_n`` falls that the port sends and
       returns nothing two cycles later.
   * - Host cache (x4)
     - Keeps the lines the host read from shared blocks, with the version of
       each, and drops a random copy now and then (a dropped copy keeps its
       record in the filter). A snoop drops the copy at once, marks every own
       read or write of the line in flight, and is answered after a random
       delay that never depends on the host's own requests. The data of a
       snooped read is used once and not kept. After its own write the host
       keeps the line only if it held a valid copy when it sent the write and
       got no snoop before the completion. A host can be made silent (it never
       answers and counts as failed, as the fabric manager must treat it) or
       can withhold snoop credits. Every snoop is checked: a credit was given,
       the address maps through the host's decoders and forward map to a
       shared block the host maps, the host may be recorded for the line (it
       has read it, or it is the owner of a block that had owner-may-hold),
       its ID is not one the host still owes an answer for, and the port is
       not in reset.
   * - Traffic generator (x4)
     - Picks lines at random over the host's mapped blocks, from a small line
       set, or from addresses that must fail decode or map. The read share, the
       partial-write share, the error share, the issue rate or a fixed period
       are set per test.
   * - AXI4 memory (x2)
     - Accepts one line a cycle per channel (an AR or a W beat), returns R and
       B after 120 cycles plus optional jitter, keeps at most 256 reads and 256
       writes open and keeps the order of one ID. Random stalls on AR, AW and W
       and random gaps on R and B model backpressure. A fixed set of lines reads
       as poisoned (``axi_rresp`` SLVERR) and random reads carry the
       corrected-error flag. A test can also answer a share of writes with
       ``axi_bresp`` SLVERR or DECERR and return a share of reads with
       ``axi_rresp`` SLVERR or DECERR. Both are chosen when the request is sent,
       and a write answered with an error leaves the line unchanged. A line never
       written reads as a hash of its channel and address. Contents persist across ``rst_n``. It checks burst
       attributes, stable handshakes, ``axi_rready`` and ``axi_bready`` held
       high, and that no read and write of one line are open at once.
   * - APB agent
     - APB4 reads and writes with strobes and a varying ``PPROT``. The test
       layer predicts ``PSLVERR`` and ``RCFG_STATUS.LAST_ERR`` for every write.
       A transfer still open after four cycles of ``rst_n`` is abandoned, and
       ``PREADY`` must stay low while ``rst_n`` is low.
   * - Reference model
     - Decoders (shadow and active), forward maps, reverse table and block
       states from the register writes the testbench issued, commit checks in
       queue order (add owned block, add sharer and clear owner-may-hold with
       their refusals), the deferred sharer entries of a sharing change, the
       channel bit and channel address, and memory contents by channel line.
       Each line of a shared block keeps the list of its versions in the order
       the writes reached AXI. A dirty block keeps its contents when it is
       added, as the specification states for this release. A test can ask
       for the sanitizing behaviour instead.
   * - Scoreboard
     - Computes the outcome of every request when it is sent. It checks the tag,
       kind, status, data and poison of every completion, that every accepted
       request completes exactly once, that a write completes only after its
       AXI write response, that every AR and every W beat matches an accepted
       request of the owning host with the right strobes and data, and the load
       indicator of every data completion. Requests to shared lines are
       resolved at AXI, where hosts race: a write is known there by its data
       and strobes, and it must not reach memory before an earlier write of
       the same host to the line. A shared read must return a version no
       older than the one current when it was sent or than the host's earlier
       writes, and no newer than the one current at its completion or than
       the host's later writes. A read that was not snooped must return the
       current version, because a write that took effect after it would have
       had to snoop the reader.
   * - Watchdog
     - Fails a test when work is outstanding and nothing moves for 20,000
       cycles.

The load indicator is checked against bounds of the host's outstanding count.
A request enters the upper bound when it is sent to a mapped address and the
lower bound at its AR or W handshake, and leaves both when its data completion
is seen or in the third cycle after its write response. The indicator must
lie between the levels of the two bounds in the cycles one to five before the
completion, and may be 2 while a regulator is programmed. The window is wider
than the three cycles of the specification so that random traffic does not
depend on it, and ``load_late`` checks the exact lateness.

Lines of private blocks are reached by one host only, whose requests to one
line take effect in the order sent, so the expected data of such a read is
exact. Lines of shared blocks are checked through the version window above.

Checked invariants
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Where it is checked
   * - Every accepted request gets exactly one completion with its tag
     - Host monitor against the outstanding table, and at the end of every
       test after the drain
   * - No access outside a host's owned or shared blocks reaches AXI
     - AXI monitor, on every AR and every W beat, against the reverse table of
       the model
   * - No host reads another host's old data after a block is reassigned
     - Host monitor: a read that returns the data of another host which no
       longer owns the block fails
   * - After a shared write completes no other host holds a valid copy
     - Host cache models, when the write reaches AXI and again at its
       completion. When it reaches AXI, no other host that is up and not
       failed may still owe an answer to a snoop for the line either.

Running
-------

``make test-top`` builds the testbench into ``$(BUILD)/top`` and runs every
test of ``dv/tests/top_tests.txt`` on its seed, two at a time. It fails when a
test fails, when an assertion fires or when a performance figure misses its
target. ``make test-top-known`` runs the tests of
``dv/tests/known_tests.txt`` and never fails the build. One test runs as
``$(BUILD)/top/sim +test=NAME +seed=N +verilator+seed+N
+verilator+rand+reset+2``. Every run starts from random initial state.
``+debug`` prints the port activity, ``+windows=N`` sets the number of
share windows, and ``+no_zero_mask`` keeps the generated partial-write masks
nonzero, which only serves to tell failures apart. The log of each run is ``$(BUILD)/top/NAME-SEED.log``.

``make test-sweep`` runs the random tests on further seeds, outside CI. The
tests are in ``SWEEP_TESTS`` and the seeds in ``SWEEP_SEEDS`` (101 to 124), and
the logs and ``summary.txt`` go to ``$(BUILD)/top/sweep``. A seed that fails is
added to ``dv/tests/known_tests.txt`` with its reason. Each test ends with the line ``N passed, N failed``, and each
measurement prints ``PERF name value target PASS|FAIL`` (``FIGURE name value``
for a figure without a target).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 76

   * - Test
     - Seed
     - Checks
   * - ``smoke``
     - 1
     - Host 0 to channel 0 only: writes, reads, partial writes with random and
       empty masks, then a random mix on the same lines. Channel 1 stays idle.
   * - ``all_hosts``
     - 2, 24
     - All hosts to both channels for 40,000 cycles with a few error addresses.
       The channel granularity code is the seed modulo 5.
   * - ``random_bp``
     - 3, 25
     - Random traffic with stalls on every AXI channel, R and B gaps and
       jitter, poisoned and corrected lines, reserved opcodes, error addresses,
       credit return delays, and phases in which a host withholds data or
       no-data credits and a channel holds W or AR.
   * - ``decode``
     - 4
     - The 3-way example of the specification, every ways setting at a random
       granularity and position, 3-way and 12-way at 16 KB, addresses on both
       sides of chunk and decoder edges, two decoders of one host, shadow
       decoder writes that act only at commit, and one refused commit per
       decoder fault (codes 8, 9 and 10).
   * - ``access_err``
     - 5
     - Decode misses, unmapped blocks and a wrong interleave position end in
       access errors and never reach AXI. Lines revoked by a decoder change and
       by ``rst_n`` do the same.
   * - ``proto_err``
     - 6
     - Reserved opcode, snoop response with nothing pending, write without a
       write-data credit, request without a header credit (tracker filled by
       error reads whose completions are withheld) and a data credit count
       pushed past 255. Checks ``PERR_LOG`` kind, host and tag, ``PORT_ERR``,
       the ``PROTO_ERR`` interrupt, its mask and clearing.
   * - ``csr``
     - 7
     - Identity, status and every reset value, read-write fields, byte strobes,
       refused writes to read-only and unmapped addresses, weight, cap and park
       refusals, ``CTRL`` before and after the first commit, ``COMMIT_DONE``
       interrupt, map command refusals (codes 3 to 7, kept queue, discard),
       table reads of both tables, and the reset values, writes and clearing
       of ``SF_CTRL``, ``SF_STATUS`` and ``SF_TO_CNT``.
   * - ``rst_global``
     - 8
     - ``rst_n`` in mid-traffic, ports quiet during reset, then on every port a
       read, write or partial write in exactly the cycle after the credits it
       needs arrive (access error, nothing is mapped), then the same layout
       again with the old data still readable.
   * - ``port_reset``
     - 9
     - Each port reset alone in mid-traffic while the others run. ``host_ready``
       falls, ``STATUS`` shows the port in reset, no credit or completion
       leaves, writes still reach memory, and the port does not leave reset
       before its requests have had their AXI responses. A read or a write in
       exactly the cycle after its credits arrive once ``host_ready`` rises,
       ``PORT_READY`` status and interrupt.
   * - ``port_reset_inflight``
     - 10
     - A port reset with 256 requests in flight (completion credits withheld).
       Credits start from zero on both sides when ``host_ready`` rises, and a
       read leaves in the cycle after the first header credit.
   * - ``write_flood``
     - 11
     - All four ports flood full and partial writes over 512 lines each (every
       AXI write beat checked), then every line is read back.
   * - ``init_busy``
     - 12
     - Map command and commit refused as busy during the sweep, ``INIT_BUSY``
       and ``INIT_DONE``, sweep length, acceptance in the first cycle
       ``INIT_DONE`` reads 1, an access in the first cycle after the sweep, every
       block dirty and every forward entry invalid after the sweep.
   * - ``same_line``
     - 21
     - Back-to-back writes, partial writes and reads of one host to one line on
       each lane.
   * - ``qos_reg``
     - 22
     - Load indicator at thresholds 1, 2 and 3 under load, load indicator 2
       while a regulator holds requests back, sustained and peak regulator
       limits while every host floods.
   * - ``sb_selfcheck``
     - 23
     - The environment itself: a corrupted read, a corrupted write beat, an
       access to a block the host neither owns nor shares, an unexpected AXI access, a write error
       response the scoreboard did not inject and a wrong load threshold must
       each be reported.
   * - ``hammer``
     - 19
     - Two hosts hammer one line each while two hosts run random traffic, then
       every host hammers its own line. No hang, and the random hosts keep
       their throughput (measured below).
   * - ``write_err``
     - 26
     - Random traffic with backpressure in which 6% of writes are answered with
       SLVERR or DECERR and 4% of reads come back poisoned with either code.
       Every such write ends in an access error after its write response, every
       such read is poisoned, and the write-data credits come back. Then on
       every host a failed write between good writes and reads of one line,
       which keeps its old data.
   * - ``load_thr``
     - 27
     - Host 0 holds n reads at the block and takes their completions one every
       12 cycles, so each completion sees the count n down to 1. The number of
       completions at each load value must match the thresholds exactly, for
       the reset values and n = 200, for T1, T2 and T3 each reached alone, for
       equal and unordered thresholds and for T1 = 0. Then a sustained regulator
       at one line every 32 cycles: load 2 while requests wait.
   * - ``port_reset_commit``
     - 28
     - Eight port resets, each asserted 0 to 23 cycles into a commit that maps a
       block for that host and one for the next, under traffic. The commit
       completes, the port drains and leaves reset, and its first access goes
       to the new block in the cycle after its credits arrive.
   * - ``rst_commit``
     - 29
     - ``rst_n`` asserted 0 to 19 cycles into a commit of eight map commands and
       a decoder change. No APB transfer completes during reset, every port makes
       its first access in the cycle after its credits arrive, the tables hold
       nothing of the commit, and the same commands are accepted afterwards with
       the old data still readable.
   * - ``load_late``
     - 30
     - Completions leave back to back while host 0's count falls, with the
       thresholds one apart so that the load value gives the count. Each
       completion must show the count exactly three cycles before it leaves.
   * - ``sf_same_set_reads``
     - 31
     - Two hosts read 2 to 26 lines of one filter set, queued together so the
       lane grants them back to back, some lines read by both, then a third
       host writes or partially writes every line. Every reader must have
       received a snoop for each line it read, from the write or from an
       eviction.
   * - ``sf_same_line_grants``
     - 32
     - Every host reads one shared line in consecutive grants, with a write
       among the reads, and one host reads one private line four times. At
       most one AXI read of a line is open at a time.
   * - ``sf_evict_parked_write``
     - 33
     - Host 0 reads line A, and once the read is at AXI host 1 writes A,
       which waits behind the read, and host 0 reads 15 more lines of A's set, so A is evicted while the write
       waits. Host 0 answers its snoops after 300 cycles. The write must reach
       AXI after host 0 answered the eviction snoop for A.
   * - ``sf_port_reset_write``
     - 34
     - Two hosts read a line, one of them never answers, a third writes the
       line and the silent host queues its own read of it. Its port is then
       reset under other traffic. The write must not complete before the
       reset and must complete after it, the port leaves reset, its first
       read leaves in the cycle its credits arrive, and a second write of the
       line snoops it again and completes.
   * - ``sf_crossing_writes``
     - 35
     - Two hosts read a line and then both write it in the same cycle, full
       or partial, the first writer withholding its no-data credits for 400
       cycles so the second write's snoop meets its own outstanding write.
       Both writes complete, each host is snooped, and a later read sees the
       last write.
   * - ``sf_evict_own_write``
     - 36
     - Host B reads and writes line L while another host reads 15 lines of
       L's set. The eviction snoop must reach B before B's completion, and a
       later write by a third host sends B no snoop.
   * - ``sf_write_no_copy``
     - 37
     - A host writes a line no host has read, then another host writes it.
       Nobody is snooped, and a read returns the second write.
   * - ``sf_park_quota``
     - 38
     - Park quotas summing to 64 on each lane. Every host sends reads and
       writes to 48 lines packed into four filter sets, with snoop answers
       delayed up to 200 cycles. ``SF_STATUS`` is polled, never exceeds 64 and
       must show invalidations in progress. No hang, every check of the
       scoreboard.
   * - ``sf_poison``
     - 39
     - A shared line reads as poisoned, then another host writes it. The
       poisoned reader must be snooped, and its next read returns the write.
   * - ``sf_timeout``
     - 40
     - ``SF_CTRL.TICK`` of 64 and a silent holder. The write must reach AXI
       no earlier than three ticks after it was sent and no later than four
       ticks and 60 cycles after the silent host got its snoop, and complete
       with status ok. ``SF_TO_CNT`` of the silent host counts each time-out
       and that of a host that answered stays 0, ``SNP_TIMEOUT`` and
       ``irq_fm`` rise and clear, and the late answer is a protocol error of
       kind 4 carrying the snoop ID. With a tick of zero a write waits for a
       silent host for 1,280 cycles and goes on only when it answers.
   * - ``sf_withhold_snp``
     - 41
     - A holder gives no snoop credits. Another host's write of the line must
       not reach AXI and no snoop may be sent while the holder completes 40
       requests of its own. One credit then lets the snoop go, and the write
       reaches AXI after the answer.
   * - ``sf_omh``
     - 42
     - Refusals of add sharer (code 15 for a dirty block, for the owner and
       for a second add of one host in a commit, code 6 for a mapped host
       block) and of clear owner-may-hold on an owned block (15). The owner
       reads lines while the block is private, then two sharers are added
       while a read held at AXI keeps the old epoch open: ``RCFG_BUSY`` reads
       1, ``MAP_CMD`` and ``COMMIT`` are refused with code 2, a sharer's read
       gets an access error, and ``SHARE_DONE`` rises after the drain. Forward
       and reverse entries read back as the model predicts. A sharer's write
       miss snoops the owner, an allocation records the owner, the owner's own
       write miss snoops nobody, and after clear owner-may-hold a sharer's
       write miss snoops nobody. A second clear is refused with code 15, and a
       third block is shared under traffic.
   * - ``sf_bad_srsp``
     - 43
     - While a write waits for two holders, one holder answers twice and a
       third host answers with the slow holder's ID. Each wrong answer is a
       protocol error of kind 4 with the ID and the right host, the write
       reaches AXI only after the slow holder's own answer, and ``PORT_ERR``
       shows both offending ports.
   * - ``sf_selfcheck``
     - 44
     - The environment itself: a copy planted in a host cache must be
       reported at the next shared write of the line, and a snoop for a line
       whose record the testbench erased must be reported.
   * - ``sf_random``
     - 45 to 48
     - All hosts on two private and four shared blocks (owners rotating,
       every host a sharer), half of the traffic on shared blocks, with hot
       lines every host hammers and lines packed into filter sets for
       evictions. AXI backpressure and jitter, poisoned and corrected lines,
       1% of writes answered with an error, reserved opcodes and error
       addresses. Fourteen phases, each with a port reset under traffic, a
       host withholding snoop credits for 300 to 800 cycles, a host
       withholding completion credits, or new snoop answer delays of up to
       350 cycles. At least 500 shared writes and 1,000 shared reads must be
       checked.

Performance measurements
------------------------

The memory runs without backpressure or jitter in these tests. Device-added
latency is the time from ``host_req_vld`` to ``host_dc_vld`` minus the AXI
round trip from the AR handshake to ``axi_rvalid``.

.. list-table::
   :header-rows: 1
   :widths: 16 6 44 14

   * - Test
     - Seed
     - Figure
     - Target
   * - ``perf_throughput``
     - 13
     - Lines a cycle over both channels, all hosts backlogged on random lines
       at 2:1 reads to writes, 10,000 cycles after 3,000 of warmup, as a
       fraction of two
     - at least 0.92
   * - ``perf_share``
     - 14
     - Worst relative deviation of a host's share from its weighted share at
       weights 4:2:1:1 (caps 128, 64, 32, 32), in each of four 20,000-cycle
       windows after 5,000 cycles of warmup
     - at most 0.03
   * - ``perf_guarantee``
     - 15
     - Share of host 0 with weights 1:4:4:4 and a guarantee of one line every
       2.0 cycles, over 20,000 cycles
     - at least 0.25
   * - ``perf_latency``
     - 16
     - Largest device-added latency of 200 reads of private blocks on an idle
       device, one at a time, and separately of 200 reads of a shared block
       (100 lines that each allocate a filter way, then the same lines again).
       The load indicator must read 0.
     - at most 24, each
   * - ``perf_p99``
     - 17
     - p99 read latency of host 0 issuing one read every 40 cycles (5% of a
       quarter share) while three hosts flood, over that of host 0 alone, 500
       reads each
     - at most 1.5
   * - ``withhold_dc``
     - 18
     - Throughput and mean read latency of hosts 0 to 2 while host 3 withholds
       data-completion credits, over the same figures before, 10,000 cycles
       each
     - at least 0.97, at most 1.10
   * - ``hammer``
     - 19
     - Throughput of hosts 2 and 3 while hosts 0 and 1 hammer one line each,
       over their throughput alone
     - at least 0.97

``perf_shared_mix`` (seed 49) reports, without a target, the pool throughput
with every host backlogged at 2:1 reads to writes and half of each host's
traffic on four shared blocks, over 10,000 cycles after 3,000 of warmup.

The share target is checked in four windows only, to keep the test list under
its run-time budget. The regulator tests hold the limit exactly, but only ask
for half the regulated rate as a floor, because deficit round robin need not
grant a requester in the first cycle it conforms.

Seed sweep
----------

The sweep was run on seeds 101 to 124 of every test in ``SWEEP_TESTS``, 312
runs in all. Every run passed. The lowest figure of the hammer test over the
sweep was a throughput ratio of 0.978 against its target of 0.97. One run
(``load_thr`` on seed 101) first failed on a testbench rule that required load 2
in every cycle a regulated host had requests waiting. That rule was wrong,
because a host is not held back in the cycles its regulator conforms, and it was
removed. All 24 ``load_thr`` seeds pass since.

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 18 6 76

   * - Test
     - Seed
     - Reason
   * - ``dirty_reuse``
     - 20
     - Host 0 writes a block, ``rst_n`` is applied and the block is added to
       host 1. Host 1 reads host 0's data, because the sanitizer is not built
       and a dirty block is added without being cleared.
   * - ``stride``
     - 50
     - The other hosts keep 0.961 of their throughput against 0.97. A host at
       the same rate on random lines costs them the same (ratio 1.02 between
       the two runs), so the loss is the strider's bandwidth and the shared
       request buffers, not the hazard table.

Cover points
------------

Each cover point is reached by the test named, which fails when it is not.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test and check
   * - Reads of different lines of one filter set in consecutive grants, with
       and without a full set
     - ``sf_same_set_reads``: every reader snooped
   * - An eviction whose snoop meets the holder's read in flight
     - ``sf_evict_parked_write``: eviction snoop seen for line A
   * - A write waiting in the lane while an eviction of its line starts
     - ``sf_evict_parked_write``: write after the eviction answer
   * - An eviction snoop that meets the holder's own write
     - ``sf_evict_own_write``: the write is marked snooped before its
       completion
   * - A write snoop that meets the holder's own write
     - ``sf_crossing_writes``: both hosts snooped
   * - A write held by a snoop to a port that is then reset
     - ``sf_port_reset_write``: write open until the reset, done after it
   * - A snoop completed by the time-out, and a late answer
     - ``sf_timeout``: ``SF_TO_CNT``, ``SNP_TIMEOUT`` and ``PERR_LOG`` kind 4
   * - A snoop held for lack of a snoop credit
     - ``sf_withhold_snp``: no snoop sent and the write open until one credit
       is given
   * - Owner snooped by a sharer's write miss, owner recorded by an
       allocation, neither after clear owner-may-hold
     - ``sf_omh``: snoop counts of the owner
   * - A sharing change held by its drain
     - ``sf_omh``: ``RCFG_BUSY`` read as 1 and code 2 refusals
   * - Invalidations in progress seen in ``SF_STATUS``
     - ``sf_park_quota``: largest value above 0
   * - Poisoned read of a shared line
     - ``sf_poison``: poisoned completions counted
   * - A snoop answered twice, and an answer from a port that was not
       snooped
     - ``sf_bad_srsp``: ``PERR_LOG`` kind 4 for each

Tests not yet written
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - Scrub colliding with a partial write, and all hosts hammering one line
       while scrub corrects it
     - Patrol scrub is not built. The hammer test covers the lane without it.
   * - Block release with writes in flight, removal of a sharer
     - Release and remove sharer are not built.
