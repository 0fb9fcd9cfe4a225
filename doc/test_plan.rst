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
       than 32 header, 128 write-data and 64 snoop-response credits.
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
       corrected-error flag. A line never written reads as a hash of its channel
       and address. Contents persist across ``rst_n``. It checks burst
       attributes, stable handshakes, ``axi_rready`` and ``axi_bready`` held
       high, and that no read and write of one line are open at once.
   * - APB agent
     - APB4 reads and writes with strobes and a varying ``PPROT``. The test
       layer predicts ``PSLVERR`` and ``RCFG_STATUS.LAST_ERR`` for every write.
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
       request completes exactly once, and that every AR and every W beat matches
       an accepted request of the owning host with the right strobes and data.
   * - Watchdog
     - Fails a test when work is outstanding and nothing moves for 20,000
       cycles.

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
share windows. Each test ends with the line ``N passed, N failed``, and each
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
     - ``rst_n`` in mid-traffic, ports quiet during reset, an access in the first
       cycle the host holds a credit after the sweep (access error, nothing is
       mapped), then the same layout again with the old data still readable.
   * - ``port_reset``
     - 9
     - Each port reset alone in mid-traffic while the others run. ``host_ready``
       falls, ``STATUS`` shows the port in reset, no credit or completion
       leaves, writes still reach memory, and the port does not leave reset
       before its requests have had their AXI responses. An access in the first
       cycle with a credit after ``host_ready`` rises, ``PORT_READY`` status and
       interrupt.
   * - ``port_reset_inflight``
     - 10
     - A port reset with 256 requests in flight (completion credits withheld).
       Credits start from zero on both sides when ``host_ready`` rises.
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
       access outside the owned blocks and an unexpected AXI access must each be
       reported.
   * - ``hammer``
     - 19
     - Two hosts hammer one line each while two hosts run random traffic, then
       every host hammers its own line. No hang, and the random hosts keep
       their throughput (measured below).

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
   * - Back-to-back reads of different lines in one filter set
     - The snoop filter is not built.
   * - A filter eviction crossing a parked write, and crossing the same host's
       write to that line
     - The snoop filter is not built.
   * - Port reset while another host writes a shared line the reset host held
     - Sharing and the snoop filter are not built.
   * - Poison on a shared line
     - Sharing is not built.
   * - Scrub colliding with a partial write, and all hosts hammering one line
       while scrub corrects it
     - Patrol scrub is not built. The hammer test covers the lane without it.
   * - Block release with writes in flight
     - Release is not built.
   * - Random injection of write errors (``axi_bresp`` other than OKAY)
     - The memory supports a forced error on a chosen line, but no test uses
       it yet.
   * - Load indicator thresholds T1 and T2 on their own
     - Only the idle value, all three thresholds reached and the regulator
       case are checked.
