Paide-PMC test plan
===================

The block is verified at the top level by a class-based SystemVerilog
testbench that drives ``pd_top`` through its ports only. Every expected value
comes from a transaction-level reference model written from the interface
specification. Unit testbenches of the hardest units live beside it under
``dv/unit`` and are described by their own files.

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
       queue order, the channel bit and channel address, and memory contents by
       channel line. A dirty block keeps its contents when it is added, as the
       specification states for this release. A test can ask for the
       sanitizing behaviour instead.
   * - Scoreboard
     - Computes the outcome of every request when it is sent. It checks the tag,
       kind, status, data and poison of every completion, that every accepted
       request completes exactly once, that a write completes only after its
       AXI write response, that every AR and every W beat matches an accepted
       request of the owning host with the right strobes and data, and the load
       indicator of every data completion.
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

Because only one host can own a block in this release, no two hosts ever reach
one line. Requests of one host to one line take effect in the order sent, so
the expected data of a read is exact and needs no set of candidates.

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
     - Not checked, because the snoop filter is not built

Running
-------

``make test-top`` builds the testbench into ``$(BUILD)/top`` and runs every
test of ``dv/tests/top_tests.txt`` on its seed, two at a time. It fails when a
test fails, when an assertion fires or when a performance figure misses its
target. ``make test-top-known`` runs the tests of
``dv/tests/known_tests.txt`` and never fails the build. One test runs as
``$(BUILD)/top/sim +test=NAME +seed=N +verilator+seed+N
+verilator+rand+reset+2``. Every run starts from random initial state.
``+debug`` prints the port activity and ``+windows=N`` sets the number of
share windows. The log of each run is ``$(BUILD)/top/NAME-SEED.log``.

``make test-sweep`` runs the random tests on further seeds, outside CI. The
tests are in ``SWEEP_TESTS`` and the seeds in ``SWEEP_SEEDS`` (101 to 124), and
the logs and ``summary.txt`` go to ``$(BUILD)/top/sweep``. A seed that fails is
added to ``dv/tests/known_tests.txt`` with its reason. Each test ends with the line ``N passed, N failed``, and each
measurement prints ``PERF name value target PASS|FAIL``.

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
       interrupt, map command refusals (codes 3 to 7, kept queue, discard) and
       table reads of both tables.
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
       access outside the owned blocks, an unexpected AXI access, a write error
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
     - Largest device-added latency of 200 reads on an idle device, one at a
       time. The load indicator must read 0.
     - at most 24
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

Tests not yet written
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - Host cache model with the back-invalidate rule, and the shared-write
       invariant in every random test
     - The snoop filter is not built.
   * - ``sf_same_set_reads``: two hosts read two lines of one filter set in
       consecutive grants, then a third host writes each line. Both readers are
       snooped and no two ways hold one line.
     - The snoop filter is not built. From the model run
       ``lane_no_filter_bypass``.
   * - ``sf_same_line_grants``: two hosts read one line in consecutive grants.
       At most one AXI request for the line is open at a time.
     - Sharing is not built, so two hosts never reach one line. From
       ``lane_no_haz_forward``.
   * - ``sf_evict_parked_write``: host 0 reads line A, host 1 writes A and
       parks behind the read, and host 0 reads a line of the set that evicts A.
       The write reaches AXI only after host 0 acknowledges the eviction snoop.
     - The snoop filter is not built. From ``lane_no_reinject_check``.
   * - ``sf_park_quota``: quotas summing to 64, every host sends bursts of
       reads and writes to a few lines of one set with evictions. The park
       buffer never overflows and no host holds more reservations than its
       quota.
     - Evictions need the snoop filter. From ``lane_parked_quota``.
   * - ``sf_crossing_writes``: hosts A and B read line L, then both write it.
       Both writes complete and neither host keeps L.
     - The snoop filter is not built. From ``message_held_ack``.
   * - ``sf_evict_own_write``: host B reads and then writes L, and an eviction
       of L starts before B's completion arrives. B keeps no copy, and a later
       write by another host sends B no snoop.
     - The snoop filter is not built. From ``message_kept_write``.
   * - ``sf_write_no_copy``: host A writes L without holding it, then host B
       writes L. B's write sends no snoop and no copy of L is left at A.
     - The snoop filter is not built. From ``message_write_miss``.
   * - Port reset while another host writes a shared line the reset host held
     - Sharing and the snoop filter are not built.
   * - Poison on a shared line
     - Sharing is not built.
   * - Scrub colliding with a partial write, and all hosts hammering one line
       while scrub corrects it
     - Patrol scrub is not built. The hammer test covers the lane without it.
   * - Block release with writes in flight
     - Release is not built.
