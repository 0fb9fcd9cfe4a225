Paide-PMC test plan
===================

The block is verified at the top level by a class-based SystemVerilog
testbench on Verilator 5.052 that drives ``pd_top`` through its ports only.
Every expected value comes from a transaction-level reference model written
from the interface specification, never from the design. The hardest units
also have testbenches of their own under ``dv/unit``. Bound checkers under
``dv/sva`` hold the concurrent assertions and cover properties, and run in
every unit and top-level build. Among them, ``pd_desc_sva`` follows every host
request from ``pd_map`` through the request buffers and the ordering stage to
the filter and on to ``pd_mem``, and fails when its descriptor (owner and
owner-may-hold included) differs from the one ``pd_map`` built. The proofs,
the protocol models, the planted faults and the coverage measurement are
described in the documents Paide-PMC formal proofs, Back-invalidate protocol
models, Mutation testing and Paide-PMC coverage.

The test step of the test command, ``make coverage``, runs the 17 unit
testbenches of ``dv/unit`` (``dv/tests/known_units.txt`` lists none) and the
118 entries of ``dv/tests/top_tests.txt`` on their seeds. Results quoted here
come from the most recent ``.ci/run`` unless a row names another run. That
run had the RTL, tests and proofs of this tree and passed every bench and
entry. The measured figures are in the README, Measured results.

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
A test is a task of ``pd_tests``, chosen by ``+test=NAME``, which programs
the block through the APB agent, sets up the generators and checks its own
figures.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Component
     - Behaviour
   * - Host agent (``pd_host``, x4)
     - Sends reads, full writes, partial writes and reserved opcodes with
       unique tags. A credit returned by the block is used from the next cycle
       on. The host gives 64 no-data, 64 data and 16 snoop credits when
       ``host_ready`` rises and returns each one after a programmable delay. Each
       kind can be withheld. Nothing is sent while ``host_ready`` is low, and
       both sides start from zero when it rises. The monitor checks that no
       completion arrives without a credit and that the block never returns more
       than 32 header, 128 write-data and 64 snoop-response credits. A test can
       make the host return data-completion credits one at a time at a fixed
       period, and checks from the first rising edge after ``host_rst_n`` falls
       that the port sends and returns nothing and ``host_ready`` is low.
   * - Host cache (``pd_host``, x4)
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
   * - Traffic generator (``pd_gen``, x4)
     - Picks lines at random over the host's mapped blocks, from a small line
       set, or from addresses that must fail decode or map. The read share, the
       partial-write share, the error share, the issue rate or a fixed period
       are set per test.
   * - AXI4 memory (``pd_axi_mem``, x2)
     - Accepts one line a cycle per channel (an AR or a W beat), returns R and
       B after 120 cycles plus optional jitter, keeps at most 256 reads and 256
       writes open and keeps the order of one ID. Random stalls on AR, AW and W
       and random gaps on R and B model backpressure. A fixed set of lines reads
       as poisoned (``axi_rresp`` SLVERR), and random reads or a fixed set of
       lines carry the corrected-error flag (``axi_ruser[0]``) with the true
       data. A fixed set of lines answers its next write with SLVERR, whether
       the write comes from a host or is a scrub write-back, and a test can
       answer the next zero writes of a sanitize with SLVERR. Every scrub
       write-back is recorded with its data, strobes and cycle. A test can
       also answer a share of writes with ``axi_bresp`` SLVERR or DECERR and
       return a share of reads with
       ``axi_rresp`` SLVERR or DECERR. Both are chosen when the request is sent,
       and a write answered with an error leaves the line unchanged. A line never
       written reads as a hash of its channel and address. A zero write of a
       sanitize is kept as the line's bit in the model rather than as a stored
       line, because a block has 2,097,152 lines. Contents persist across
       ``rst_n``. It checks burst
       attributes, stable handshakes, ``axi_rready`` and ``axi_bready`` low
       during ``rst_n`` and high from the third edge after it, and that no
       read and write of one line are open at once. It presents no response
       before that edge.
   * - APB agent (``pd_apb``)
     - APB4 reads and writes with strobes and a varying ``PPROT``. The test
       layer predicts ``PSLVERR`` and ``RCFG_STATUS.LAST_ERR`` for every write.
       A transfer still open after four cycles of ``rst_n`` is abandoned, and
       ``PREADY`` must stay low while ``rst_n`` is low.
   * - Reference model (``pd_ref``)
     - Decoders (shadow and active), forward maps, reverse table and block
       states from the register writes the testbench issued, commit checks in
       queue order (add owned block, add sharer and clear owner-may-hold with
       their refusals), the deferred sharer entries of a sharing change, the
       channel bit and channel address, and memory contents by channel line.
       Each line of a shared block keeps the list of its versions in the order
       the writes reached AXI. Release, remove sharer and the add of a dirty
       block wait in the model until ``RCFG_BUSY`` falls: a release invalidates
       every forward entry of its block at the commit and frees the block at
       the end, a remove sharer invalidates the host's entry at the commit and
       clears its reverse valid bit at the end (the block returns to owned,
       with shared and owner-may-hold clear, when the last sharer leaves), and
       a dirty block's forward entry becomes valid only at the end. Each
       sanitize keeps a bit per line of its block. A line whose zero write was
       seen reads zero until a host writes it. The scrub and error-log model is
       described below.
   * - Scoreboard (``pd_env``)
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
       had to snoop the reader. A full-line write of zeros to a block that
       is being sanitized is a zero write of the background requester. Each
       line of the block must get exactly one, no host access of the block may
       still wait for its AXI response at the first one, no host access of the
       block may reach AXI after it, and at the end of the sanitize every line
       must have been written and acknowledged. A request sent while a commit
       of a release or remove sharer is open, or still short of AXI when it
       starts, may end either way: mapped as before, or refused with an access
       error and never at AXI. Either outcome must still be exactly one
       completion. When a port reset drops that completion, such a request
       that has not reached AXI by the time the port leaves reset was
       refused, because the port leaves reset only after its last request
       has retired.
   * - Watchdog (``pd_env``)
     - Fails a test when work is outstanding and nothing moves for 20,000
       cycles.
   * - Telemetry model (``pd_tel_model``)
     - Has its own monitor, sampled once per cycle after the environment
       has driven the inputs. It counts reads, full writes and partial writes
       accepted at each host port, no-data completions with a status other
       than OK, poisoned data completions and data completions, and the
       latency of each read from the port to its data completion, less the
       two cycles the specification gives from the port to the launch. Every
       AR and AW handshake updates a count-min of each channel written from
       the specification (the H3 constants, 16-bit saturation, the minimum of
       four rows) and the exact count of its page. APB writes to ``TEL_CMD``,
       ``CM_THRESH`` and ``CM_DECAY_INT`` are taken from the bus with the
       cycle of their ``PREADY``. The model also holds the hot-page list of
       each channel with the specified update and replacement rules.

The load indicator is checked against bounds of the host's outstanding count.
A request enters the upper bound when it is sent to a mapped address and the
lower bound at its AR or W handshake, and leaves both when its data completion
is seen or in the third cycle after its write response. The indicator must
lie between the levels of the two bounds in the cycles one to five before the
completion, and may be 2 while a regulator is programmed. The window is wider
than the three cycles of the specification so that random traffic does not
depend on it, and ``load_late`` checks the exact lateness.

Every commit of ``csr``, ``sf_omh``, ``unshare_regulated``, ``unshare_last``,
``rcfg_random``, ``release_inflight``, ``dirty_reuse``, ``bg_reset_release``
and ``bg_reset_dirty_add`` is timed from the ``PREADY`` cycle of its
``COMMIT`` to the cycle of each done source (one cycle before ``irq_fm``
rises) and checked against the bound of the Reconfiguration section, computed
from the registers as written. The drain ends at the last AXI response to a
host request accepted before the commit. The sweep's line count is bounded by
the lines of the block that hosts read as shared since its last sweep. A grant
is not visible at the ports, so the sanitize allowance takes the longest
W-to-B time seen plus 24 cycles as the longest grant-to-response time. A sweep
beside shared traffic is checked against the sweep bound ``S`` of the
specification, which holds whatever the hosts send. A sanitize beside a host
guarantee is checked against the bound with the guarantee term. The release
tests that end before ``RELEASE_DONE`` (``release_snoop``,
``release_port_reset``, the last release of ``rcfg_random`` and
``rcfg_random_err``, and ``err_release``) check that the sanitize starts,
as ``SAN_STATUS`` shows, within ``S + 128`` cycles of the start of the
release's work, reading ``SAN_STATUS`` about every 40 cycles. With
``+to_done``, ``release_snoop``, ``release_port_reset`` and ``rcfg_random``
go on to ``RELEASE_DONE`` instead (see Release runs to the end).

Lines of private blocks are reached by one host only, whose requests to one
line take effect in the order sent, so the expected data of such a read is
exact. Lines of shared blocks are checked through the version window above. A
write of a private line that may have been refused by a release leaves the
line unknown until the line is zeroed.

After ``rst_n`` every block is dirty, and adding a dirty block sanitizes it,
which takes over two million cycles. Tests that are not about sanitizing
therefore start from a clean pool. Once ``STATUS.INIT_DONE`` reads 1, the
testbench writes state free into the reverse table entries of every dirty
block through a hierarchical reference into the table's storage (``tb_top``),
and the model marks the same blocks free. The RTL has no such switch. The
sanitize tests keep the blocks they use dirty.

Zero writes come only after the background requester has a cap and park
quota. The sanitize tests give it a cap of 96 and a park quota of 16 on each
channel and the hosts 40 and 12 each. The scrub and error-log tests take a
cap of 16 and a park quota of 8 from host 3 alone (from host 0 in
``share_scrub``, whose cap there is 128) and give them to the background
requester.

Telemetry model
~~~~~~~~~~~~~~~

Every counter of the sketch model is held as a range. A clear or halving
applies at once to the requests counted before it, but the model sees a
request only at its AXI handshake, a few cycles after it was counted. A
request whose handshake falls from two cycles before the operation's
``PREADY`` cycle up to 61 cycles after it may lie on either side, so the
counter ends between the two orders: ``(c + w) / 2`` and ``c / 2 + w`` for a
halving met by ``w`` such requests, and ``0`` and ``w`` for a clear. Where no
request met the operation, the range is one value and the estimate must equal
it. AXI requests wait 40 cycles in the model before they are applied, so a
halving that the decay timer started, found from ``TEL_STATUS.CM_BUSY``
rising, can still claim them.

Every ``CM_EST`` read must have exactly seven wait states. Every
``TEL_STATUS`` read after a clear or halving written by the test, while the
decay timer is off, must show ``CM_BUSY`` set exactly until cycle
``S + 132 + q``, where ``S`` is the ``PREADY`` cycle of the ``TEL_CMD`` write
and ``q`` counts the ``CM_EST`` reads whose cycle (``PREADY`` less five) fell
in the walk, which each lengthen it by one cycle.

An estimate read under traffic must lie between the model's lower bound when
the query starts and its upper bound 68 cycles after the read. In
``tel_full_rate`` the model checks each estimate when it has passed the
read's cycles. A ``CM_EST`` read that completes in cycle ``D`` may not be
below the model after every request on AXI by cycle ``D - 7``, and may not be
above each row's counter at cycle ``D`` plus one for each request on that
counter that reaches AXI within 64 cycles after it. A clear or halving only
lowers a counter, so the upper bound holds whatever starts after the read. A
read near the start of a halving of the decay timer, which the test places
only from ``CM_BUSY`` rising, is held to the lower bound alone. An estimate
read at rest must equal the model wherever the model holds one value, and is
never below the page's true count since the last clear, unless a halving has
run since. The checks at rest take every page counted since the last clear,
or 200 to 400 of them at random, and 10 to 40 pages never counted.

A snapshot written with ``PREADY`` in cycle ``D`` must hold the completions
seen at the port up to cycle ``D - 5`` exactly, and the requests accepted at
the port up to cycle ``D - 7``. Under light traffic the ingress queues stay
empty, so the request counters, ``LAT_SUM`` and ``LAT_MAX`` must be exact as
well. Under heavier traffic a launch can come later than two cycles after the
port, so the request counters must lie between the port counts 2,000 cycles
earlier and those of cycle ``D - 7``, ``LAT_SUM`` between 120 cycles per
completion and the model's sum, and ``LAT_MAX`` between 120 and the model's
largest. ``PEAK_HELD`` and ``SUST_HELD`` must be zero over a snapshot in which
the host's regulator was off, and at most one per cycle otherwise. Each
snapshot is compared through the running sum of all snapshots, so a count
lost or counted twice between two snapshots fails the next one.

The hot-page list is compared entry by entry when every counter of its
channel is known and the channel carried reads only since the last clear that
met no traffic, because reads reach AXI in the order they were counted.
Otherwise the list must hold distinct pages, each with a recorded estimate at
or above the threshold and not above the page's estimate, and at least as
many entries as pages (up to four) whose true count reached the threshold.

Scrub and error-log model
~~~~~~~~~~~~~~~~~~~~~~~~~

The scrub model (``pd_scrub_ref``) and the error-log model (``pd_err_ref``)
are part of the reference model.

A scrub run opens when a test writes ``SCRUB_POS`` and sets
``SCRUB_CTRL.EN``, and closes once ``SCRUB_STATUS.ACTIVE`` has fallen after
``EN`` was cleared. The run's reads are then the lines from its start up to
the ``SCRUB_POS`` read at the close, in walk order and wrapping past block
2,047, that lie in blocks the model holds as owned or shared. Every such line
must be read exactly once, no other line may be read, and a wrap counts one
pass. While a run is open, an AR that no host read of its line explains is a
scrub read, and it must lie in an owned or shared block and not behind the
start. At most eight scrub reads and write-backs may be open on a channel
between the AR and the R (or the write-back's B). Because host reads of a line
and scrub reads are not told apart at AXI, a scrub read may take the name of a
host read of the same line, and the host read then settles the count when it
reaches AXI. The counts per line stay exact, which is what the checks use.

A full-line write whose data equals what memory holds for the line is a scrub
write-back. It must go to a line whose reads are corrected and not poisoned,
and when no host write of the line is open, it must also equal the model's
line. A full-line write to a line with a corrected scrub read waiting that no
host write explains is a write-back with wrong data. At the close every
corrected, unpoisoned line must have exactly one write-back per scrub read,
and every other line none. ``SCRUB_READS``, ``SCRUB_CORR`` and
``SCRUB_UNCORR`` must equal the scrub returns, corrected returns and poisoned
returns seen at AXI, and ``SCRUB_STATUS`` must read idle with the model's
pass count.

Events are formed where they are seen: a scrub read returned corrected or
poisoned, a host read returned poisoned, any write answered with an error
(host write, write-back or zero write), and, from the test, each snoop
time-out it provokes. Each event is routed at once against the model's tables.
A block in the owned or shared state gives an entry to every host whose
reverse valid bit is set, with the host address that the model's own reverse
translation through that host's active decoders gives, or with ``AVALID`` 0
where no decoder covers the host block. The fabric manager always gets an
entry with the pool address, and a time-out goes to it alone. Each log is
eight entries deep with a saturating overflow count. A log is read by popping
every entry. Each head must be the oldest held entry of its content, and no
older entry of the same source (read return or write response of a channel,
or time-out) may be passed over, because only the order among sources is
free. ``COUNT`` and ``OVERFLOW`` must equal the model's. Where events may be
lost at capture (a burst), the fabric manager's ``COUNT`` plus ``OVERFLOW``
must equal its events, a host's may not exceed its reports, and each head
must match a report in source order. ``irq_host[h]`` and the
``HOST_IRQ_STATUS`` bit must be set exactly for the hosts whose log got a
report since the last check, kept or dropped, and the monitor records every
cycle in which an interrupt output is high.

The tests of reconfiguration with errors (``rcfg_random_err``,
``err_release``, ``err_unshare``, ``err_share``) route events later, because
a report may go to the holders before or after a change of the block's
reverse entry (design review, row B4). The model keeps every earlier view of a
block's entry (state, valid bits, host block indices and the active
decoders) with the cycles between which the design may have left it. A
commit lies between its ``COMMIT`` write and ``STATUS.COMMIT_BUSY`` read as
0, and the end of the work of a release, remove sharer or dirty add between
that and ``RCFG_BUSY`` read as 0. ``err_unshare`` narrows the start of that
window to the last AXI answer of a request mapped before the commit, because
the drain waits for it. An event may be routed in any cycle from its AXI
response up to the routing bound of 400 cycles later, which is the
specification's 350 cycles behind full capture queues with some margin. Each
view that may be current at some cycle of that span gives one allowed set of
host reports. The logs are read as software reads them: a head read,
the status bit (which must be set, with ``irq_host`` high, when the log held
an entry), the status cleared, then every head read and popped. ``OVERFLOW``
must stay 0. After the last read, at least 500 cycles after the last event,
every entry read must be a report some allowed set gives, read after its
event and in source order, the fabric manager must have an entry of every
event, every event must have reached exactly the hosts of one allowed set,
and every cleared status bit must stay clear.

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
       longer owns the block fails. Reads of a block after its release or
       after a dirty add must return zeros, and the zero writes are counted
       line by line at AXI
   * - After a shared write completes no other host holds a valid copy
     - Host cache models, when the write reaches AXI and again at its
       completion. When it reaches AXI, no other host that is up and not
       failed may still owe an answer to a snoop for the line either. After a
       release no host, and after a remove sharer the removed host, may hold a
       line of the block

Unit testbenches
----------------

Each unit testbench drives its unit through the unit boundary with
stand-ins for its neighbours and compares it with a model of its own. It runs
as ``make unit-NAME`` on seed ``SEED`` (1 unless given), and the test command
runs every bench on seed 1. A bench ends with the line ``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bench
     - Checks
   * - ``pd_hin``
     - The four ports against a host and block model: credit accounting and
       return, the tag tracker, the ingress queue, the reservation limit of
       the ``pd_qos`` buffer, write data into the store (a flood from all four
       ports), and a port reset with requests in flight while the others run.
       Protocol errors of every kind, several in one cycle, an error flood in
       which each is reported once or flagged as lost, and a snoop-response
       error in every cycle while credit overflows and request errors arrive,
       in which no error source may be starved.
   * - ``pd_dec``
     - The forward decode against its own model: every ways, granularity and
       position, both sides of every chunk boundary near the start and end of
       a decoder, the 3-way example of the specification, the largest
       decoders at the bottom and top of the host space, and ``rst_n`` with
       requests in flight followed by a request in the first cycle after it.
   * - ``pd_dec_rev``
     - The reverse path from DPA to host address against a model that must
       invert itself (a hit decodes forward to the same DPA): addresses inside,
       just outside and far from a decoder, every ways and granularity, and
       the whole pool behind one decoder.
   * - ``pd_qos``
     - Regulators against its own model of the generic cell rate algorithm
       in 1/256 cycle, idle latency, full rate on one and both lanes, weighted
       shares over two windows, guarantees, caps, park quotas, restart after a
       port reset, the load indicator, regulator holds, lane stops and the
       background requester. The share cases at weights 4:2:1:1, 1:1:1:1,
       3:2:2:1, 5:3:1:1 and 100:60:25:15 send each request to the lane on
       which its host has fewer requests waiting, so that no lane runs out
       of requests, and require 1.99 grants a cycle besides the shares. The
       share cases with weights 1:4:1:2 put the
       weight-1 host 2 after the weight-4 host, give each host a cap of 24
       requests and a park quota of 7 per unit of weight, and leave the
       background requester idle at cap 64 and park quota 8. In the lane
       model a reservation is due for release 20 to 40 cycles after its grant
       and the request for retirement 140 to 160 cycles after it, both in
       grant order per requester, so caps and quotas bind at times.
       In the first case every host must be within 3% of its weighted share
       in both windows. In the other two, host 1 sends one request in eight
       to lane 0, where its park quota (3) or its cap (16) is tight, so it
       often holds credit while eligible on lane 1 only. Its share is not
       checked. Hosts 0, 2 and 3 must keep the ratio 1:1:2 among themselves
       within 3%, because every grant taken from the next round is charged to
       that round (Arbitration and quality of service, Shares).
   * - ``pd_haz``
     - Per-line order against a model in which a request issues only from
       the head of its line: same line back to back and one to four cycles
       apart, chains of waiters re-injected in order under competing traffic,
       requests to a full set queued in arrival order, a stride of 2\ :sup:`16`
       lines, one grant a cycle, scrub write-backs on the read's entry (held
       by ``sf_stop``, and with eight held scrub reads under 64 requests to
       their lines), a saturated lane and random traffic over hot, grouped and
       cold lines.
   * - ``pd_sf``
     - The snoop filter with stand-ins for ``pd_haz``, ``pd_mem``, four hosts,
       and the reverse-table port and ``pd_dec_rev`` of each of the two
       translation pipes, against its own model of the filter (set hash,
       pseudo-LRU victims, the decision at ``f2``, the tracker and the walks).
       The reverse read of pipe 0 is held off in about 30% of cycles, as by
       ``pd_rcfg`` and ``pd_bg``, and that of pipe 1 in 10%, as by ``pd_rcfg``
       writes, which hold off both. The model accepts a translation from
       either pipe. The bench fails if the two pipes start one tracker pair in
       the same cycle, or if the random runs never start two translations in
       one cycle. Directed cases cover set bypass, a full tracker
       with writes waiting, a lane 1 write waiting on a tracker that lane 0
       fills, which the releases of lane 0 must wake (``full_other_lane``),
       eviction with every way held, time-out, an eviction crossing a parked
       write, owner-may-hold, port reset, bad responses and the walks (a block
       sweep over sets holding three blocks, host sweeps, a sweep meeting
       parked writes and evictions, a sweep on a full tracker). The sweep case
       with parked writes starts from a reset, with a random stream of its own
       and fixed sets. Host 0 and then host 1 do not answer until the case
       releases them, so the writes of host 2 stay parked on their snoops and
       the evictions stay open. The case fails unless every write is parked,
       an eviction is open in each lane, and each lane's walk is held at a
       pending way (read from the lane's walk stage) while the writes wait and
       the sweep is busy. In the port reset case a write of another host meets
       a line recorded for the reset host alone before the presence clear
       reaches its set, and the model applies the clear set by set as the
       walk takes it, failing if a step clears a host with no clear due or
       the rows are compared before the clear has reached every set. Random
       runs
       mix them. A port reset whose first cycle falls from two cycles before
       to two cycles after a snoop would be presented checks that the snoop is
       presented only when the reset starts later and that the block answers
       it otherwise (``port_reset_offsets``). The bench closes ``host_ready``
       one cycle before ``hin_port_rst`` rises, as ``pd_hin`` does.
       In ``sweep_starved`` a host that withholds its snoop credits reads new
       lines in every cycle it can, each read evicting a line that only it
       holds, so the tracker stays full with up to 48 reads per lane waiting
       while a block sweep of 144 lines runs at a tick of 400 cycles. The
       sweep must end within the bound ``S`` of the specification, with
       ``F`` and the 63 entries taken at the set count and tracker size of the
       build, and the two lines that the owner reads into set 0 after the
       walk has read it must not be snooped. On the present tree, in ``make
       unit-pd_sf`` with seed 1, the sweep ended after 6,072 cycles against
       a bound of 33,218 (4,127 against 48,374 in ``pd_sf_reduced``), and
       both benches passed every check. In a scratch build that was not
       kept, with the sweep priority taken out of a copy of the RTL, the
       sweep was still running at the bound.
       The walk checker holds the rule of the priority: no host request
       takes a tracker entry while ``sweep_hold`` is high
       (``a_hold_no_host_alloc``), the hold is high only while a sweep walks
       (``a_hold_in_sweep``), it rises in the cycle after a sweep step that
       neither snoops nor leaves its set and only then (``a_hold_rise``,
       ``a_hold_after_held``), it stays high until the walk has read every
       set and falls in the next cycle (``a_hold_kept``, ``a_hold_end``), and
       ``sweep_hold_end`` pulses as it falls (``a_hold_wake``). A sweep step
       snoops only ways found at the first read of its set, each at most
       once (``a_sweep_way_once``).
   * - ``pd_sf_reduced``
     - The ``pd_sf`` bench built with ``+define+PD_REDUCED`` (8 tracker
       entries and 256 sets per lane half), the size at which the unit is laid
       out. The directed cases take the set count and tracker depth from the
       include.
   * - ``pd_sf_trk_pick``
     - The rotating pick of the invalidation tracker at 64 entries, with the
       pointer taken from the last grant, for 200,000 picks against its own
       model. Every grant, its index and the next pointer are checked, and no
       request may be passed over 64 times in a row. Half of the picks come in
       dense phases in which the highest entry requests in every pick.
   * - ``pd_mem``
     - AXI issue against the lane's requests: one read and one write-back
       alone, random traffic with backpressure on every channel with scrub
       reads and write-backs, and heavy stalls in which the ID stop holds the
       lane. A phase with more requests than IDs must reach exactly 256 reads
       and 256 writes in flight. No response is accepted in reset. B beats
       that arrive before the W handshake of their writes: in one phase every
       B comes first, and each must complete its own write while its W still
       follows with its data, strobes and slot release. A second phase mixes
       early answers into random backpressure.
   * - ``pd_mem_ids``
     - The ``pd_mem`` bench built with ``+define+PD_REDUCED_IDS``, which must
       reach exactly 64 reads and 64 writes in flight.
   * - ``pd_rsp``
     - Completions against the tracker index freed a cycle before each one,
       with stand-ins for ``pd_hin`` and the memory returns. A completion freed
       in one cycle must be presented in the next exactly when ``host_ready``
       is high. Random traffic with credit gaps, scrub reads, a host that
       withholds credits, full rate and port resets in mid-traffic. Each port
       is also reset at every offset from two cycles before to two cycles
       after one data and one no-data completion while the other hosts are
       busy: only a completion before the reset may be presented, and the
       port must leave reset with nothing outstanding.
   * - ``pd_bg``
     - Sanitize and scrub with a ``pd_qos`` stand-in that grants with random
       pauses and a memory that answers out of order with random latency and
       errors. A sanitize must write every pool line of the block exactly once
       at every channel granularity, with the whole descriptor and at most 32
       entries in the background buffer. Also the busy and done timing, the
       sanitize registers and ``rst_n`` in mid-sanitize. To reach the
       saturation of ``SCRUB_STATUS.PASSES`` the walk starts on the last line
       of the pool 65,543 times, and ``PASSES`` must read 0xFFFF and stay.
   * - ``pd_bg_log``
     - The error logs against a cycle model of capture and routing: the
       registered stage, five capture queues of 4 places, the round-robin pick
       and the time the router spends on each event. The model gives the cycle
       of every pick, report to the fabric manager and reverse read, and so
       which events are lost. Every register read of the five logs, heads,
       ``COUNT`` and ``OVERFLOW`` included, is compared with it, during
       traffic and after. A pick frees its place for an event captured in the
       same cycle, as a pop does in the logs. The pointer of the pick after
       reset is not specified, so until the first pick after a reset the bench
       presents events of one source a cycle at most. Bursts mix line events
       with time-outs and dropped beats of one source, and of every source in
       the same cycles with the fabric manager's log full, and the bench fails
       unless such cycles are reached with two or more of those events lost. A
       flood of time-outs saturates ``OVERFLOW`` of the fabric manager's log,
       and blocks that all four hosts share saturate every host log with no
       pops.
   * - ``pd_csr``
     - The register file and ``pd_rcfg`` against a reference model of the
       shadow decoders, map commands, commit refusals, jobs (add sharer,
       remove sharer, release, dirty add) with their drains, sweeps and
       sanitize requests, random writes with byte strobes, and the interrupt
       registers. The checker of the ``pd_map_own`` proof is bound in this
       bench.
   * - ``pd_tel``
     - Telemetry against its own model (the hash from the constant table, the
       four rows of both sketches, the hot-page lists, the decay timer, the
       walk slots, and the per-host counters with the snapshot boundary).
       Every register read, query and snapshot is compared with the model, and
       so is each of the four counters a query reads. ``CM_BUSY`` is compared
       in every cycle, every ``CM_EST`` read must end seven cycles after its
       request, and every walk must end exactly at ``S + 132 + q``. At each
       quiet point every counter of every row is compared through the RAM
       contents. The cases include a counted request on both channels in
       every cycle during back-to-back queries, clears, halvings and the decay
       timer, both write bypasses, the decay timer expiring at each cycle
       around a command's check, one page saturated and halved twice, and port
       resets in random windows.
   * - ``pd_ram``, ``pd_ram_macro``
     - The RAM wrappers, behavioural and tiled onto the macro models (see
       Physical implementation, RAM mapping).

The register header has a check of its own in ``make lint``
(``lint-header``). A C program built with ``sw/pd_regs.h``
(``dv/header/pd_regs_dump.c``) prints every address, field position and
width, nonzero reset, table-entry field and code of the header, and
``dv/header/check_regs.py`` compares them with the register tables of the
interface specification. It fails on a difference, on a table row it cannot
parse, on a register of either side missing from the other, and on a header
macro that the program neither prints nor uses.

``lint-tb`` reads the top-level testbench and every unit bench with slang at
``-Wextra -Werror``, except the reduced-size top-level build, which is read
at the default warnings because two map RAM ports of the RTL truncate their
address at that size.

Running
-------

``make test-top`` builds the testbench into ``$(BUILD)/top`` and runs every
entry of ``dv/tests/top_tests.txt`` (a test and its seed) through
``dv/tests/run_top.sh``, ``TOP_JOBS`` at a time, without coverage. It fails
when a test fails, when an assertion fires or when a figure misses its
target. The test command runs the same list once with coverage (``make
coverage``), and ``make test`` runs the unit benches and the list without it.
One test runs as::

   $(BUILD)/top/sim +test=NAME +seed=N +verilator+seed+N +verilator+rand+reset+2

Every run starts from random initial state. Each test ends with the line
``N passed, N failed``, and each measurement prints ``PERF name value target
PASS|FAIL``, or ``FIGURE name value`` for a figure without a target. The log
of each run is ``$(BUILD)/top/NAME-SEED.log`` and the verdicts are in
``$(BUILD)/top/summary.txt``.

.. list-table:: Plusargs of the top-level testbench
   :header-rows: 1
   :widths: 22 78

   * - Plusarg
     - Effect
   * - ``+debug``
     - prints the port activity
   * - ``+windows=N``
     - number of share windows of ``perf_share``
   * - ``+long_cycles=N``
     - runs ``perf_share`` or ``perf_guarantee`` for N cycles after warmup
       (``make share-long``), or ``share_shared`` for N cycles in place of
       its 80,000
   * - ``+flood_to_end``, ``+flood_cycles=N``
     - keep the flood of ``bg_reset_release`` and ``bg_reset_dirty_add`` to
       the end, or set its span (200,000 cycles unless given)
   * - ``+lines=N``, ``+clean_add``
     - lines of each host in ``sf_shared_flood`` (2^18 unless given), and
       a free block in place of the dirty add of ``sf_shared_flood`` or
       ``sf_omh_owned_lines``, which saves the 2.1 million cycles of the
       sanitize
   * - ``+no_zero_mask``
     - keeps the generated partial-write masks nonzero, which only serves to
       tell failures apart
   * - ``+to_done``
     - runs the release of ``release_snoop``, ``release_port_reset`` and
       ``rcfg_random`` on to ``RELEASE_DONE`` (``make test-release-done``)

Most tests run a few thousand to a few tens of thousands of cycles. The long
ones are ``bg_reset_release`` and ``bg_reset_dirty_add`` (about 2.3 million
cycles each), ``dirty_reuse`` and ``release_inflight`` (a whole sanitize of
2,097,152 lines, about 2.1 million cycles), ``sf_shared_flood`` (the sanitize
of its dirty add and about 40,000 cycles of flood), ``share_shared`` (the
sanitize of its dirty add and about 110,000 cycles of flood) and
``sf_omh_owned_lines`` (the sanitize of its dirty add and about 77,000 cycles
of traffic), which ``make coverage`` starts first, and ``rcfg_random_err``,
``share_scrub``, ``scrub_hammer``, ``latency_scrub`` and ``p99_scrub`` (47,000
to 89,000 cycles). The other release tests stop some 20,000 cycles into the
sanitize, after every check that precedes it, unless ``+to_done`` is given.
Scrub runs are pointed at the lines of interest through ``SCRUB_POS`` and
stopped after the few dozen to few hundred lines each test needs.

``make test-reduced`` builds the testbench with ``+define+PD_REDUCED`` into
``$(BUILD)/top-reduced`` and runs ``dv/tests/reduced_tests.txt``, outside
the test command. The sizes come from the parameter include, the model folds
block numbers onto the table entries a build holds, and map commands stay
below ``PD_BLOCKS`` (see Physical implementation, Reduced builds in
simulation).

``make test-top-known`` runs the entries of ``dv/tests/known_tests.txt``
and ``make test-units-known`` the benches of ``dv/tests/known_units.txt``.
Neither fails the build.

Tests
-----

Every entry of ``dv/tests/top_tests.txt`` runs in the test command on the
seed given here. The tests that measure a figure are listed under Performance
measurements.

.. list-table:: Functional tests of the top-level list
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
       sides of chunk and decoder edges, up to three decoders of one host (each
       case takes a free decoder, because a decoder with mapped blocks cannot
       move), shadow decoder writes that act only at commit, and one refused
       commit per decoder fault (codes 8, 9 and 10).
   * - ``access_err``
     - 5
     - Decode misses, unmapped blocks and a wrong interleave position end in
       access errors and never reach AXI. Disabling and moving a decoder with
       mapped blocks are refused with code 4 and the decoder's number, and its
       lines stay reachable. Lines revoked by ``rst_n`` end in access errors.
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
       table reads of both tables, the reset values, writes and clearing
       of ``SF_CTRL``, ``SF_STATUS`` and ``SF_TO_CNT``, and the reset values of
       the sanitize registers, ``SAN_ERR`` cleared by a write, and reads and
       writes of the unmapped addresses of the background region (0x0310,
       0x0338, 0x0390 and 0x03FC), each of which must answer ``PSLVERR``.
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
   * - ``port_reset_cpl_offset``
     - 63
     - Three hosts flood random lines at 2:1 reads to writes while a fourth,
       chosen by the seed, gets its data completions only from credits the
       test hands out one at a time, so a completion whose data has returned
       waits for that credit alone. The
       other hosts' reads are kept off the channel of that read, so its
       read-return buffer serves the one host. On seven tries without a
       reset, the cycles from the credit to the completion at the port must
       not vary. Between those tries the port reset is asserted two, one and
       zero cycles before the completion would be taken and one and two
       cycles after. A completion taken before the reset must be seen once, at
       its cycle, and one due at or after it never. At every rising edge at
       which a port's ``host_rst_n`` or ``host_ready`` is low, no completion,
       snoop or credit may be presented, and ``host_ready`` must be low while
       ``host_rst_n`` is. Each reset ends with a write in the first cycle
       after the header credit, which must complete. The same is done for a
       no-data completion of a write whose response has returned. The other
       hosts must complete every accepted tag exactly once, and over the
       2,000 cycles from each credit they must keep at least 0.97 of their
       throughput through the resets against the tries without one. The
       memory runs without backpressure, so their throughput varies little
       from window to window.
   * - ``port_reset_snp_offset``
     - 64
     - As ``port_reset_cpl_offset`` for a snoop. The reset host reads a line
       of a block shared with a second host, which then writes the line. The
       write must still wait after 400 cycles, because the snoop waits for a
       credit that the test hands out. The write must complete whatever the
       offset, the snoop must be seen only when the reset came after it, and
       the filter must end with no invalidation open and no time-out. Where
       the snoop leaves fewer than three cycles after its credit, the earliest
       offsets put the reset in the cycle of the credit or before it, and the
       credit, presented while the port is in reset, must be ignored.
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
   * - ``sf_omh_owned_lines``
     - 115
     - ``CTRL.CHAN_GRAN`` is 4, and a second decoder of each host maps 4 GB
       of DPA with ways, granularity and position drawn from the seed. A
       dirty block is added to host 0, which reads 512 lines of its upper
       half right after ``DIRTY_ADD_DONE``, half of them among the last 4,096
       lines of the block, and keeps every copy. After 52,000 cycles of host 0's
       private traffic, none of it to those lines, the other three hosts are
       added as sharers in one commit with owner-may-hold left set, and the
       forward and reverse entries read back as the model predicts. All four
       hosts then send traffic to the lower half of the block, half of it to
       six hot lines, with 55% reads, snoop answers after 1 to 60 cycles,
       credits returned late or withheld in turns, memory latency of 2 to 80
       cycles with backpressure, and most sharers behind a sustained
       regulator. The sharers then write every line host 0 read. Each write
       must reach memory and complete only after host 0 has answered a snoop
       for its line, and the scoreboard must find no other host holding the
       line at either point.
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
   * - ``dirty_reuse``
     - 20
     - Host 0 writes 32 lines of a block, ``rst_n`` is applied and the dirty
       block is added to host 1. The reverse entry reads sanitizing, host 1's
       reads during the sanitize end in access errors, ``SAN_SENT`` and
       ``SAN_ACKED`` are checked against the zero writes seen, and after the
       sanitize host 1 reads zeros at host 0's lines and at 32 random lines.
   * - ``san_rst``
     - 51
     - ``rst_n`` 20,000 to 40,000 cycles into the sanitize of a dirty block
       that was added. The block reads dirty after the sweep, the sanitize
       registers read zero, no zero write follows, and adding the block again
       starts a new sanitize that writes every line from the start.
   * - ``release_inflight``
     - 52
     - Host 0 releases a private block with 32 writes and partial writes at
       memory (write responses delayed 1,500 cycles) and sends a request of
       the block every 25 cycles through the release. Every write ends in
       exactly one completion, requests after the commit end in access errors,
       ``RELEASE_DONE`` rises, the tables read free, and a new owner reads
       zeros at host 0's lines. Host 1 is guaranteed one grant in four, and
       ``RELEASE_DONE`` must rise within the bound with the guarantee term.
   * - ``release_snoop``
     - 53
     - Every host reads 12 lines of a shared block, two hosts answer snoops
       400 to 1,200 cycles late, writes of half the lines wait for them, and
       the block is released while those snoops are open. The writes complete
       and no host keeps a line of the block once the sanitize has started.
       The test then watches 30,000 cycles of the sanitize and ends before
       it does, or with ``+to_done`` runs on to ``RELEASE_DONE``.
   * - ``release_port_reset``
     - 54
     - A shared block is released under traffic that hammers eight of its
       lines, and a sharer that answers snoops late is reset 0 to 399 cycles
       into the release. The sweep ends and the sanitize starts, with no host
       holding a line of the block, the port leaves reset, and its requests
       to the block end in access errors. The test ends 20,000 cycles into
       the sanitize, or with ``+to_done`` runs on to ``RELEASE_DONE``.
   * - ``unshare_regulated``
     - 55
     - Host 1's sustained regulator allows one grant every 128 cycles, and
       host 1 is removed as a sharer while eight of its reads of the block
       wait behind it. ``RCFG_BUSY`` stays set, a second remove is refused
       with code 2, the held reads complete with data, host 1 is snooped for
       every line it read and keeps none, later requests end in access
       errors, ``UNSHARE_DONE`` rises, and a write of the line no longer
       snoops host 1.
   * - ``unshare_last``
     - 56
     - The three sharers of a block leave one by one under traffic, and the
       tables read as the model predicts after each removal, down to the
       owner alone. One removal runs beside a full tracker (``SF_STATUS``
       reads at least 63 entries) and snoops 512 lines that only the removed
       host read. Every removal is checked against its bound.
   * - ``rcfg_random``
     - 57 to 59
     - Twelve phases under random traffic on private and shared blocks with
       backpressure and errors, each an add owned, add sharer, remove sharer
       or clear owner-may-hold, then the release of a random block under
       traffic, watched until 20,000 cycles into its sanitize, or with
       ``+to_done`` until ``RELEASE_DONE``.
   * - ``rcfg_random_err``
     - 63
     - ``rcfg_random`` with errors, where a drawn command with no block to
       act on becomes an add owned. Before and after each command, up to two
       hosts that map the block read a poisoned line of it, some also read a
       corrected line or write a line that answers with SLVERR. Scrub walks
       one of the shared blocks at ``INTERVAL`` 48 with a corrected or
       poisoned line every 30 to 50 lines, and the release at the end has
       errors of its block in flight. Every log is read as software reads it
       every 400 cycles and after each command, and every entry is checked by
       the routing check (see Scrub and error-log model).
   * - ``err_release``
     - 64
     - A block of host 1 shared with hosts 0 and 2 is scrubbed at ``INTERVAL``
       32 over corrected and poisoned lines, and released while reads of
       two poisoned lines and failing writes wait at a 1,500-cycle memory.
       The first zero write on each channel fails. Events more than the
       routing bound before the commit reach the three hosts. Every event
       after the commit reaches the fabric manager alone: the slow reads and
       write, the scrub of the block, which goes on to the end of the block
       because the walk entered it while it was shared, and the failed zero
       writes. No host's ``ERRLOG`` bit or ``irq_host`` rises after the
       commit, and ``SAN_ERR`` counts two.
   * - ``err_unshare``
     - 65
     - Host 1 is removed from a block of host 0 shared with hosts 1 and 2,
       while reads of poisoned lines and failing writes of the block wait at
       a 1,500-cycle memory and hold the drain open, two more reads of host 1
       are at memory, and scrub walks the block. Events of hosts 0 and 2 during the drain, up to the routing
       bound before the last of those answers, reach all three hosts, events
       after ``UNSHARE_DONE`` reach hosts 0 and 2 alone, and host 1's
       ``ERRLOG`` bit stays clear after its removal.
   * - ``err_share``
     - 66
     - Host 0 reads six poisoned lines of its private block, one every 16
       cycles from 40 cycles before host 3 is added as a sharer, so their
       answers come back around the commit, while scrub walks the block. Events more than the routing bound before the
       commit reach host 0 alone, and every event after the commit reaches
       hosts 0 and 3, although host 3 maps the block only after the drain.
       Host 3's own poisoned reads then reach both, and corrected host reads
       give no entry.
   * - ``bg_reset_release``
     - 68
     - Every QoS register of the hosts and the background requester must read
       its reset value, and is left there. Host 1 writes 16 lines of a block,
       all hosts flood at 2:1 reads to writes and the block is released. From
       the commit on, the zero writes acknowledged at AXI must keep up with
       one in every five cycles, less the spare cycles of the bound (see
       Performance measurements). After 200,000 cycles the hosts drop to 2%
       of cycles (``+flood_to_end`` keeps the flood, ``+flood_cycles=N`` sets
       the span), the sanitize must end, ``RELEASE_DONE`` must rise after the
       last zero write's answer and within the bound of 11,000,000 cycles
       from the commit write, without ``DIRTY_ADD_DONE``, and a new owner
       reads zeros at host 1's lines.
   * - ``bg_reset_dirty_add``
     - 69
     - The same for an add of a dirty block under the flood. An add of a free
       block first must leave ``DIRTY_ADD_DONE`` clear. The bit must never
       read 1 while a later read of ``STATUS.RCFG_BUSY`` still reads 1, and
       ``irq_fm`` (the only enabled source) must rise after the last zero
       write's answer and within the bound. A write of every other bit leaves
       it set, a write of 1 clears it and ``irq_fm`` falls, and the owner then
       reads zeros.
   * - ``qos_oversub_san``
     - 111
     - Hosts 0 and 1 are each guaranteed one grant every 2.0 cycles (lateness
       limit of 64 cycles), so together they ask for a grant a cycle, and
       flood channel 0 at 2:1 reads to writes with host 2, which has no
       guarantee. The background requester has weight 4 and cap 32, and the
       memory answers in 24 cycles. A dirty block is added to host 3. Every
       2,000 cycles from the commit, the zero writes acknowledged must leave
       the rest of the block room before the bound of the Reconfiguration
       section at one grant every ``I`` cycles, where the guarantee term of
       ``I`` is ``16 * 8 / 4 = 32``. After 200,000 cycles the hosts drop to 2%
       of cycles, the sanitize must end, ``DIRTY_ADD_DONE`` must rise after
       the last zero write's answer and within the bound, and host 3 reads
       zeros.
   * - ``qos_guar_below``
     - 112
     - The same with guarantees of 0.75 grants a cycle (one grant every 2.0
       and 4.0 cycles, lateness limits of 8 cycles) and reads only, where the
       guarantee term is ``(8 + 10) / (0.25 * 4) = 18`` cycles. The lines of
       hosts 0 to 2 on channel 0 are measured first (see Performance
       measurements), then a block of host 3 holding 16 written lines is
       released under the flood. ``RELEASE_DONE`` must rise within the bound and host 3, adding
       the block again, reads zeros at its lines.
   * - ``err_route_selfcheck``
     - 67
     - The routing check alone, on events and entries the test makes up: an
       entry of each log that matches the model passes, and an event that
       reached part of one allowed set, an entry for a host that held the
       block at neither time, an event missing from every log it must reach
       and entries of one source read out of order in three logs must each be
       found, seven faults in all.
   * - ``dec_move``
     - 61
     - Host 1 shares a block through its second decoder and holds eight of
       its lines. Moving that decoder is refused with code 4 and index 5, and
       host 1 still reads the lines. Host 1 is then removed as the last
       sharer, which snoops it at the old addresses and leaves the block
       owned. The move then commits, the old addresses miss, and after host 1
       is added again it reads the lines at the new addresses and a write of
       the owner snoops it there.
   * - ``rcfg_selfcheck``
     - 60
     - The environment itself: a zero write outside a sanitize, a line zeroed
       twice, a sanitize that ends short, a zero write while a host read of
       the block is at memory, a host access after the sanitize started and
       a line kept after a release must each be reported.
   * - ``tel_regs``
     - 71
     - The first APB access after ``rst_n`` finds ``CM_BUSY`` clear, a query
       returns 0 and a halving written then is accepted. Then the reset
       values of every telemetry register, ``PSLVERR`` for a read of
       ``TEL_CMD``, writes to read-only registers and accesses to seven
       unmapped addresses of the region, with ``RCFG_STATUS.LAST_ERR``
       unchanged. ``CM_THRESH``, ``CM_DECAY_INT`` and ``CM_QUERY`` read back
       their fields with ``PSTRB``. During a halving on an idle device,
       ``TEL_CMD`` writes of a clear or halving are refused and a query is
       answered. A ``TEL_CMD`` write without ``PSTRB[0]`` does nothing. After
       light traffic every estimate and counter is exact, and a second
       snapshot reads zero.
   * - ``tel_random``
     - 72
     - All hosts at 2:1 reads to writes with partial writes, error
       addresses, poisoned lines, 1% of reads returned poisoned and 1% of
       writes answered with an error, AXI response jitter and a hot-page
       threshold of 24. Six phases, each with 12 estimates and a snapshot read
       under traffic, then every estimate, every counter and the lists at
       rest.
   * - ``tel_snapshot``
     - 73
     - Ten snapshots under light traffic, each exact in every counter, with
       host 2 under a peak regulator of 6 cycles and host 3 under a sustained
       regulator of 8 cycles, whose held counts must be nonzero while the
       others stay zero. Four more under heavy traffic, then one at rest.
   * - ``tel_hammer``
     - 74
     - Four hosts read the 64 lines of one page of a shared block on both
       channels, with a memory latency of 24 cycles so each channel counts a
       request nearly every cycle, together with a second page that shares
       only its row-0 counter with the first. Estimates are read under
       traffic at a lower rate, then both pages and the others at rest.
   * - ``tel_saturate``
     - 75
     - One host reads one page with a memory latency of 16 cycles until the
       page has been counted 67,535 times. Its estimate must read 0xFFFF,
       0x7FFF after a halving, and count on from there.
   * - ``tel_full_rate``
     - 80
     - Every host reads random lines of its blocks at one request a cycle,
       6% of them on two hot pages of its own, one on each channel, so that
       neither channel gets more requests than the other. The test counts
       the requests at AXI cycle by cycle, and each channel must take one in
       all but at most one in 200 cycles of the measured run (the block
       leaves about one cycle in 500 empty at full load by itself, as in
       ``perf_throughput``). During the run over 300 estimates are read, each
       checked against the model as described under Telemetry model, a
       halving and a clear are written, and the decay timer at an interval of
       3,000 must start at least two halvings in 7,000 cycles, the first
       within 3,040 cycles of the write and the next within 3,188 cycles of
       the first. Every ``CM_EST`` read must have seven wait states.
       ``CM_BUSY`` must follow the walk of each written operation cycle by
       cycle, and must read 0 within 148 cycles of the start of every
       operation. Then every estimate and both lists at rest.
   * - ``tel_decay_clear``
     - 76
     - A halving and a clear (both command bits set) under traffic, each
       queried while it runs, with a refused ``TEL_CMD`` write that also sets
       ``SNAPSHOT``. A halving and a clear at rest must leave exact values and
       lists. The decay timer at an interval of 3,000 must start exactly one
       halving 2,996 to 3,020 cycles after ``CM_DECAY_INT`` is written, and
       under traffic at an interval of 4,000 at least two in 15,000 cycles,
       each placed from ``CM_BUSY`` rising.
   * - ``tel_hot``
     - 77
     - Reads only, over three pages a host and random lines, with thresholds
       of 40, then 150, then 0. The lists must match the model entry by entry
       after each phase, after a halving and after a clear.
   * - ``tel_port_reset``
     - 78
     - Host 1 is reset under light traffic and leaves reset. Snapshots before,
       during and after the reset are exact for every host, including host 1,
       whose launched requests are still counted and whose dropped
       completions are not.
   * - ``tel_selfcheck``
     - 79
     - The model alone: the H3 hash is linear and maps pages 0 to 1,023 to
       distinct counters of each row, the sketch equals a second computation
       from the exact counts, a saturated counter halves to 0x7FFF, every
       order of requests that meet a clear or halving lies in the model's
       range, the list rules give the result worked by hand for a sequence of
       nine updates, and the monitor's totals equal the scoreboard's under
       traffic with errors. A snapshot of zeros after traffic must be
       reported for every host.
   * - ``scrub_basic``
     - 81
     - Reset values of the scrub registers and refusals of read-only and
       unmapped addresses. A walk of 48 lines from an unaligned start in a
       block of host 2 at ``INTERVAL`` 64, with three corrected and two
       poisoned lines: every line read once and no faster than one every 64
       cycles, corrected lines written back with the line's data and all
       strobes, poisoned ones not, ``SCRUB_POS`` refused while ``EN`` is set,
       the counters, and the logs of host 2 and the fabric manager alone
       (kinds 1 and 2, ``INFO`` 4). A walk from 20 lines before the end of
       block 2,047 that wraps, skips every free block and counts a pass. A
       walk at ``INTERVAL`` 0 with a 400-cycle memory that must reach and
       never pass eight reads open on each channel.
   * - ``scrub_pwr_first``
     - 82
     - Twelve corrected lines of host 0, each partially written and then
       scrubbed from its own ``SCRUB_POS``: for six, scrub is programmed 0 to
       5 cycles after the partial write was seen at AXI, and its read must
       follow the write's response; for six, 0 to 5 cycles after the host
       sent the write, so the two are granted close together in either
       order. The partial write's bytes survive in every case.
   * - ``scrub_pwr_second``
     - 83
     - Sixteen corrected lines of host 0 scrubbed one every 1,000 cycles. Once
       each scrub read is seen at AXI, host 0 sends a partial write of its
       line 0 to 239 cycles later, so it meets the read at memory or its
       write-back. Each partial write reaches AXI after the write-back's
       response, its bytes are in memory and in a host read, and each line
       is written back once.
   * - ``scrub_hammer``
     - 84
     - A corrected line of a block shared by all hosts. Hosts 2 and 3 flood
       other lines while hosts 0 and 1 hammer the line and scrub reads it
       twice; the others keep their throughput. Then all four hosts hammer it
       while scrub reads it three more times; each read must be written back
       within 30,000 cycles while the hosts keep completing. A hammering host
       is kept at 24 requests open, more than its park quota, so the lane's
       quotas stay full without a queue that would take long to drain. Each
       write-back gives one kind 1 entry to every host and the fabric
       manager, and the corrected host reads give none.
   * - ``err_route``
     - 85
     - A block owned by host 1 and shared with host 0, through a 2-way
       decoder at 1 KB, and with host 3 at a host block no decoder of host 3
       covers. Four poisoned lines, two per channel, read by hosts 0 and 1:
       entries with kind 3 and the reader in ``INFO`` for hosts 0, 1 and 3
       (host 3 with ``AVALID`` 0), each host's own address, the pool address
       for the fabric manager, and nothing for host 2. ``irq_host`` 0, 1 and
       3 and ``irq_fm`` rise and clear. A poisoned line of a private block of
       host 2 reaches host 2 alone, and a scrub of the shared block reaches
       hosts 0, 1 and 3.
   * - ``err_write``
     - 86
     - Write errors of each source: a full write of host 1 to its block and a
       partial write of sharer 0 to a block of host 2, one per channel, a
       failed scrub write-back (the line keeps its data), and the first zero
       write on each channel of a sanitize of a dirty block, which reaches the
       fabric manager alone because the block is sanitizing, with
       ``SAN_ERR`` counting two. ``rst_n`` then stops the sanitize and a
       scrub with eight or more reads at a 400-cycle memory: every log reads
       empty, the scrub registers read their reset values, and no scrub read
       follows.
   * - ``err_overflow``
     - 87
     - Twelve poisoned reads of host 0, one at a time on one channel: host 0's
       and the fabric manager's logs hold the first eight with ``OVERFLOW``
       4. A ``POP`` and a ``CLEAR_OVF``, separately and in one write, then two
       more reports, one kept and one counted. ``POP`` of an empty log does
       nothing, and reads of ``ERRLOG_CTRL``, writes to the head registers
       and unmapped addresses are refused. A burst of 40 poisoned reads on
       both channels, where events may be lost at capture, is checked by the
       fabric manager's ``COUNT`` plus ``OVERFLOW``.
   * - ``err_timeout``
     - 88
     - Three snoop time-outs of a silent host: three fabric-manager entries of
       kind 5 with ``AVALID`` 0 and ``INFO`` naming host 1, no host entry and
       no ``irq_host``.
   * - ``scrub_share``
     - 89
     - The scrub read rate at ``INTERVAL`` 32 while all hosts flood, with six
       corrected lines written back under the flood (see Performance
       measurements).
   * - ``throughput_scrub``, ``share_scrub``, ``latency_scrub``, ``p99_scrub``
     - 90 to 93
     - The four host targets with scrub at ``INTERVAL`` 64 over host 1's first
       block (see Performance measurements). Each run's scrub reads are
       checked line by line after the run.
   * - ``bg_selfcheck``
     - 94
     - The environment and models alone: host addresses of the routing model
       for a 1-way and a 2-way decoder, worked by hand, a host block outside
       every decoder, routing of an owned and a free block, a log head out of
       source order and one never reported, a scrub read of a free block and
       one behind the start, lines a run did not read, a write-back with other
       data than the line and one of a line read clean must each be reported.
   * - ``apb_rst``
     - 95
     - Eleven APB transfers, each against its own ``rst_n`` pulse of eight
       cycles, with the setup phase opened in the cycle before the fall, set
       up while ``rst_n`` is low, or set up at the first, second or third
       rising edge after the rise. Every transfer must see ``PREADY`` exactly
       in the fourth cycle after the rise. Those set up before the third edge
       must end in ``PSLVERR``, a read of ``ID`` returning zero and a write
       of ``FM_IRQ_MASK`` leaving it at zero. Set up at the third edge, ``ID``
       and ``STATUS`` (``INIT_DONE`` 0, every port in reset) read their values
       and the write lands. A register file that answers within the first
       three cycles, takes a setup phase one edge early or late, or lets an
       early write land fails.
   * - ``perr_full``
     - 96
     - Port 0 puts four to eight reserved-opcode errors into ``PERR_LOG`` one
       at a time, and then the ports named present a reserved opcode in one
       cycle: all four against four to eight entries, ports 1 and 3 against
       seven, ports 1 to 3 against six. The log must hold the fill entries and
       then the new ones in port order while it has room, each with kind 3, its
       host and its tag, and must then read empty. ``LOST`` must be set at the
       first read alone, and only when an error found the log full.
       ``PORT_ERR`` must show every port named, whether its error was logged or
       dropped. A log that takes the ports in another order, holds more or
       fewer than eight, or loses or keeps ``LOST`` wrongly fails.
   * - ``w1c_event``
     - 97
     - A write of ones to ``PORT_ERR`` meets reserved-opcode errors of the four
       ports presented two and one cycles before the cycle ``D`` of its
       ``PREADY``, in ``D`` and one cycle after, rotated over the ports in four
       rounds. The write must take no wait state, the bits of errors presented
       before ``D`` must be cleared and the others kept. The same is done for
       ``PROTO_ERR`` in ``FM_IRQ_STATUS`` and ``irq_fm`` with one port at a
       time, from three cycles before ``D`` to two after. Writes without
       ``PSTRB[0]`` must clear neither register. A clear that takes effect a
       cycle early or late, or one that ignores ``PSTRB``, fails.
   * - ``san_err_clear``
     - 98
     - During the sanitize of a dirty block, six rounds of 16 failed zero
       writes per channel. A ``SAN_ERR`` write of a random value is placed
       after 6 to 16 of the round's error responses. After the last one,
       ``COUNT`` must equal the error responses accepted on the B channels in
       cycle ``D - 4`` or later, ``D`` being the cycle of the write's
       ``PREADY``, and ``BLOCK`` must still name the block. The test fails
       unless some round has an error response in cycle ``D - 5`` and some in
       ``D - 4``. A clear that takes one response too many or too few, or that
       changes ``BLOCK``, fails. ``rst_n`` then stops the sanitize.
   * - ``port_rst_status``
     - 99
     - Sixteen resets of idle ports, four per port, with a ``STATUS`` read
       whose ``PREADY`` falls in the cycle before the first cycle of the reset,
       in it, and one and two cycles after. ``PORT_READY`` must read 1 before,
       ``PORT_IN_RESET`` 1 after, and both 0 in the first cycle, in which
       ``host_ready`` must also be low. The other ports must read ready and not
       in reset, and the port must read ready again after it leaves reset. A
       ``PORT_READY`` that lags ``host_ready`` or a ``PORT_IN_RESET`` set a
       cycle early or late fails.
   * - ``perr_pop``
     - 100
     - Port 0 fills ``PERR_LOG`` with 0, 6, 7 or 8 reserved-opcode errors one
       at a time. Then one, two or four ports present an error in one cycle,
       so that the log takes them one cycle before a read's ``PREADY``, in
       it, or one or two cycles after, with a second read two cycles after
       the first. Four rounds of reads every other cycle against an error
       in every cycle, and 24 random rounds, follow. The testbench's own
       model of the log (pass, take, pop and ``LOST``, from the
       specification) gives every read its value, and after each round the
       log is read out to empty against the model and ``PORT_ERR`` must
       show every port that passed an event. The test fails unless some read
       meets the log taking events, once on an empty log and once with events
       dropped on a full log. A pop that makes room in its own cycle, that
       takes an entry the read did not return, or a ``LOST`` cleared or
       returned a cycle early or late fails.
   * - ``perr_pass``
     - 101
     - The block's data-completion credit count of every port is brought to
       255, so each further credit is a kind-5 error. A lone request error of
       each port makes the request source the last one passed. Request and
       credit-count errors then meet on each port in one cycle, followed by
       the request source again, the credit source again or both for three
       cycles. One such drop is met by reads every other cycle from one or two
       cycles after it. Each port then has both sources in six cycles in a row
       while the log fills, and 24 random rounds run on one or two ports.
       Every read and the log read out after each round must match the same
       model, including the entries of events that waited for the other
       source and ``LOST`` for those dropped. The test fails unless some event
       was dropped at its port and some passed late. A port that passes its
       sources in another order, drops an event whose source is free in the
       same cycle, or sets ``LOST`` a cycle early or late fails.
   * - ``cdt_same_cycle``
     - 106
     - Every port is reset and uses its first request-header, write-data and
       snoop-response credit in the cycle it is returned. Ports 1 and 3 fill
       the tracker with reads whose no-data completions are withheld, present
       a read without a credit in every cycle the host holds none, and use
       each header credit that follows in its own cycle. Port 2 runs out of
       write-data credits while the memory holds every W beat and uses the
       first returned one in its cycle. Credited requests must complete,
       uncredited ones must be dropped or end in a protocol error, and each
       port must end with its full credits.
   * - ``port_ready_edge``
     - 107
     - On each port, with the others under traffic, ``host_rst_n`` is held low
       for 1, 2, 4, 9 and 33 cycles and released at a falling edge or just
       after a rising edge. An idle port's ``host_ready`` must rise exactly
       with the third rising edge after the release, and a port with reads
       and writes still at memory no earlier. A read must complete
       afterwards.
   * - ``apb_err_zero``
     - 108
     - A ``TBL_DATA0`` read during the initialization sweep, then every
       unmapped or write-only word address below 0x2000, every mapped
       register at byte offsets 1 to 3, and aliases through address bits 13
       to 15, each read right after a nonzero register of the same region.
       Each must answer ``PSLVERR`` with zero data (2,594 reads).
   * - ``perr_drop_status``
     - 109
     - With each port's data-completion credit count at 255, a request and a
       credit-count error meet and an event of the waiting source is dropped
       in cycle ``T``. A W1C write of ``PORT_ERR`` or ``FM_IRQ_STATUS``
       completes from ``T - 1`` to ``T + 2``, and the bit and ``irq_fm`` must
       remain exactly when the write is at ``T`` or earlier. The log must
       hold the passed entries with ``LOST`` at the first read. Single ports
       and port pairs, both sources, 96 rounds.
   * - ``write_event``
     - 102
     - Writes that set and clear ``FM_IRQ_ENABLE.PROTO_ERR`` meet one port's
       reserved-opcode error, presented from two cycles before the write's
       ``PREADY`` cycle ``D`` to two after. The write must take no wait state,
       and ``PROTO_ERR`` must be set exactly when its event, one cycle after
       the error, falls in ``D + 2`` or later for a set enable and in
       ``D + 1`` or earlier for a cleared one. ``irq_fm`` must rise the same
       number of cycles after every such event. Host 1 then stays silent
       through eleven snoop time-outs on shared lines at a tick of 16
       cycles. The first time-out is placed by the rise of ``irq_fm`` with
       only ``SNP_TIMEOUT`` enabled. The write that causes each later one is
       sent a whole number of ticks after the first, and a ``SF_TO_CNT[1]``
       write is placed from two cycles before the time-out to two after.
       ``SF_TO_CNT[1]`` must read 1 exactly when the time-out falls in
       ``D + 1`` or later, and ``SF_TO_CNT[2]`` must read 0. The test fails
       unless some time-out fell in ``D`` and some in ``D + 1``.
   * - ``load_reset``
     - 103
     - With no QoS register written, host 0 holds 96 reads, its reset cap of
       48 on each channel, without data-completion credit, then takes their
       completions one every 12 cycles and, in a second pass, back to back.
       Each ``host_dc_load`` must be the level of the host's outstanding
       count three cycles before the completion leaves, against the reset
       thresholds 24, 48 and 72 (exact in the second pass), and both passes
       must show every level from 0 to 3.
   * - ``perr_pop_full``
     - 104
     - ``PERR_LOG`` is filled to 8 entries and to 7. Each of the 15 sets of
       ports passes an error in the cycle of a read's ``PREADY``, and in the
       cycles before and after it. A round of four errors a cycle meets reads
       every other cycle, and 16 random rounds start from a full log. Every
       read must match the model, in which a pop frees its place for the
       events of its own cycle. The test fails unless at least 30 events were
       kept in a freed place and 30 dropped beyond it.
   * - ``sf_timeout_port_reset``
     - 105
     - With a tick of 64, host 3 writes a shared line that host 1 (or hosts 1
       and 2) never answer. A control round places the time-out by the rise
       of ``irq_fm``. Host 1's port reset then starts 8, 3, 2 and 1 cycles
       before the cycle the time-out is counted, in it, and 1, 2, 3 and 8
       cycles after, and with two silent hosts each is reset in turn at -1, 0
       and +1. At each offset ``SF_TO_CNT``, the ``SNP_TIMEOUT`` source, the
       rise of ``irq_fm`` and the fabric manager's log must name exactly the
       silent hosts not in reset in that cycle, and the write must complete,
       not before its last snoop is answered.
   * - ``mem_proto``
     - 140, 141
     - R and B beats the block did not ask for are mixed into four-host
       traffic on private and shared blocks under backpressure: R beats with
       an ID not outstanding, with ``axi_rlast`` low on an open read, and with
       both, and B beats with an ID not outstanding, on both channels. Each
       must give one fabric manager entry of kind 6 with its ``INFO`` and
       ``AVALID`` 0, in the order of its source, and no host entry. Twelve
       without pops leave ``COUNT`` 8 and ``OVERFLOW`` 4, and a burst on all
       four sources leaves ``COUNT`` plus ``OVERFLOW`` equal to the events.
       ``FM_IRQ_STATUS.ERRLOG`` must rise, a read hit by a beat with
       ``axi_rlast`` low must complete only after its proper beat, telemetry
       must count none of the beats, and the scoreboard and every invariant
       must hold while the traffic completes. The memory model also checks in
       every test that no AR or AW reuses an ID still outstanding.

Performance measurements
------------------------

The memory serves one line a cycle per channel with 120 cycles of base
latency, and runs without backpressure or jitter in these tests.
Device-added latency is the time from ``host_req_vld`` to ``host_dc_vld``
minus the AXI round trip from the AR handshake to ``axi_rvalid``. The first
five targets are the requirements' figures. The others are bounds set by the
design review or by the test itself. Each test prints its figure with
``PERF`` or ``FIGURE`` and fails when the figure misses. The measured values
are in the README, Measured results, with the run they come from.

.. list-table::
   :header-rows: 1
   :widths: 16 6 54 24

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
     - at most 24 cycles, each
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
       each (design review, row R3)
     - at least 0.97, at most 1.10
   * - ``hammer``
     - 19
     - Throughput of hosts 2 and 3 while hosts 0 and 1 hammer one line each,
       over their throughput alone (design review, row R5)
     - at least 0.97
   * - ``stride``
     - 50
     - Throughput of hosts 1 to 3 while host 0 streams at a 4 MB channel
       stride at a cap of 8, over their throughput while host 0 reads random
       lines of the same channel at the same cap, 30,000 cycles each after
       20,000 cycles of settling. Also, without a target, the same throughput
       over that with host 0 idle.
     - at least 0.97
   * - ``perf_shared_mix``
     - 49
     - Pool throughput with every host backlogged at 2:1 reads to writes and
       half of each host's traffic on four shared blocks, 10,000 cycles after
       3,000 of warmup
     - none
   * - ``sf_shared_flood``
     - 113
     - Lines a cycle over both channels, as a fraction of two, with every
       host backlogged at 2:1 reads to full writes on random lines of its own
       quarter of one shared block (2^18 lines each), 10,000 cycles after
       3,000 of warmup. The warmup starts once the hosts have read 32,768
       lines, twice the filter, because an empty filter evicts nothing. The block is added dirty to host 0 and then shared
       with the other three, and owner-may-hold is cleared. ``CTRL.CHAN_GRAN``
       is drawn from the seed, every QoS register keeps its reset value, and
       each host answers a snoop in the cycle after it arrives. Nearly every
       read misses the filter and evicts a line recorded for one host. The
       snoops a cycle over the four ports, the cycles with snoops on two or
       more ports and the mean of ``SF_STATUS`` are printed without a target.
     - at least 0.92
   * - ``share_shared``
     - 114
     - Worst relative deviation of a host's share from its weighted share on
       one shared block at weights 1:4:1:2 by host index, so that the
       weight-1 host 2 follows the weight-4 host 1 in requester order. The
       host caps are 24, 96, 24 and 48 and the host park quotas 7, 28, 7 and
       14 on both channels, and the background requester keeps its cap of 64
       and park quota of 8. The block is added dirty to host 0 and shared
       with the other three in one commit, owner-may-hold is cleared, and
       ``CTRL.CHAN_GRAN`` is 4. Each host answers a snoop in the cycle after
       it arrives. The hosts first fill the filter as in
       ``sf_shared_flood``, on random lines of their own quarters of the
       block, and then send reads and full writes at 2:1 to 1,024 random
       lines of their quarters. Lines at AXI are counted in 10,000-cycle
       steps from 3,000 cycles after the last QoS write, and every
       20,000-cycle window that starts on a step is checked: four
       consecutive windows and the three offset by 10,000 cycles between
       them. The shares of each window are printed, and the worst deviation
       of each kind of window is the figure.
     - at most 0.03, each
   * - ``san_share``
     - 62
     - Rate of zero writes while every host floods, over the programmed
       background share of one grant every 4.0 cycles, 20,000 cycles after
       5,000 of warmup
     - within 0.03
   * - ``scrub_share``
     - 89
     - Rate of scrub reads at ``INTERVAL`` 32 while every host floods, over
       one every 32 cycles, 20,000 cycles after 3,000 of warmup
     - within 0.03
   * - ``throughput_scrub``, ``share_scrub``, ``latency_scrub``,
       ``p99_scrub``
     - 90 to 93
     - The first five figures again, with scrub running over host 1's first
       block at its reset ``INTERVAL`` of 64. Only host lines count.
     - as without scrub
   * - ``scrub_hammer``
     - 84
     - Throughput of hosts 2 and 3 while hosts 0 and 1 hammer a shared line
       that scrub corrects, over their throughput alone
     - at least 0.97
   * - ``bg_reset_release``, ``bg_reset_dirty_add``
     - 68, 69
     - Cycles from the commit to ``RELEASE_DONE`` (or ``DIRTY_ADD_DONE``)
       with every QoS register at its reset value, over the bound of
       11,000,000 cycles
     - at most 1
   * - ``qos_oversub``
     - 110
     - Lines on channel 0 of hosts 2 and 3 (no guarantee, weights 1 and 2,
       reads only) while hosts 0 and 1, each guaranteed a grant every cycle,
       flood channel 0 too, in each of three 4,000-cycle windows after 3,000
       cycles of warmup, with a 24-cycle memory. Hosts 0 and 1 stay behind,
       so their lines less their two park quotas bound their guarantee grants
       ``G`` from above, and the other grants number at least
       ``ceil(G / 15) - 1``. Hosts 2 and 3 together must reach that count less
       their park quotas, and each host must reach its weight for every whole
       deficit round in it (rounds of at most 6 grants, the five weights)
       less its park quota.
     - at least the figure of the window
   * - ``qos_guar_below``
     - 112
     - Lines on channel 0 of hosts 0, 1 and 2 over 4,000 cycles, with a
       24-cycle memory, while hosts 0 and 1 are guaranteed 0.5 and 0.25
       grants a cycle and host 2 has no guarantee, all three of weight 1
       (see Guarantee shares)
     - at least 1,976, 978 and 972

Guarantee shares
~~~~~~~~~~~~~~~~

Every grant raises the guarantee meter of its requester, so a requester with a
guarantee takes the larger of its guarantee and its weight's part of the
deficit rounds, not the sum. On a channel that the flooding requesters keep
granting every cycle, the rounds therefore give ``r`` grants a cycle per unit
of weight, where ``r`` solves ``sum(max(g_h, w_h * r)) + sum(w_j * r) = 1``
over the requesters with a guarantee (``g_h``) and those without. The test
computes ``r`` from the QoS registers as written. ``qos_guar_below`` gets
``r = 0.25``, so hosts 0 and 1 are due their guarantees of 2,000 and 1,000
lines in 4,000 cycles and host 2 the 1,000 they leave.

Each floor is that share less three terms. The first is two part-rounds of
the host's weight for each guaranteed host. The second is, for a guaranteed
host, its own term of ``B`` (``QOS_GUAR_LIM / QOS_GUAR_INT + 2``), because
deficit grants just before the window can put it ahead of its meter and it can
end the window behind. For host 2 it is all of ``B``, because the guaranteed
hosts can enter the window behind and catch up inside it. The third is the
host's park quota, because that many of its grants may not have reached AXI
when the window closes. On seed 112 the hosts get
2,000, 1,001 and 998 lines. In scratch runs that were not kept, every
host's check failed with the floors raised by 3%, and host 2's failed with
666 lines when host 1's ``QOS_GUAR_INT`` was written as 0x300 without the
test's knowledge.

``san_share`` gives the background requester a sustained regulator and a
guarantee of one grant every 4.0 cycles (tolerance and lateness limit of 128
cycles) and adds a dirty block while the hosts flood at 2:1 reads to writes.
``rst_n`` then cuts the sanitize short.

At reset the weights give the background requester one zero write in every
five cycles over both channels whatever the hosts send, and the bound of
11,000,000 cycles adds about 5% to the 10,485,760 cycles of the 2,097,152
writes. ``bg_reset_release`` and ``bg_reset_dirty_add`` therefore require,
every 10,000 cycles, that the zero writes acknowledged since the commit are
at least a fifth of the cycles elapsed beyond those 514,240 spare cycles.

``stride`` cannot reach 0.97 against the run with host 0 idle. Host 0 takes
about 0.056 of its channel, and the other hosts send their requests to both
channels evenly and in order, so in steady state they run at the same rate on
both and keep at most about 0.946 of their rate, whatever their request
buffers hold. The test prints that bound from the channel rates it measured.

The regulator tests hold the limit exactly, but only ask for half the
regulated rate as a floor, because deficit round robin need not grant a
requester in the first cycle it conforms.

Release runs to the end
~~~~~~~~~~~~~~~~~~~~~~~

A sanitize of a whole block takes about 2.1 million cycles, about ten
minutes of simulation, so ``release_snoop``, ``release_port_reset`` and
``rcfg_random`` end 20,000 to 30,000 cycles into it in the test list.
``make test-release-done`` runs them on their seeds from
``dv/tests/release_done_tests.txt`` with ``+to_done``, outside CI, with the
logs in ``$(BUILD)/top/release-done``. Each then cuts its traffic to 2% of
cycles, waits for ``RELEASE_DONE``, checks it against the bound of the
Reconfiguration section from the commit and prints the cycles taken over that
bound. The owner then takes the block back and reads zeros.
``release_port_reset`` first checks that its port-ready event was raised
and clears and disables it, so that the next rise of ``irq_fm`` is the
release's. A run takes 600 to 740 seconds of processor time.

.. list-table:: Releases run to the end
   :header-rows: 1
   :widths: 24 22 18 12 24

   * - Test and seed
     - Commit to ``RELEASE_DONE``
     - Bound
     - Over the bound
     - Result
   * - ``release_snoop`` 53
     - 2,101,551 cycles
     - 10,558,546 cycles
     - 0.1990
     - pass
   * - ``rcfg_random`` 57
     - 2,202,811 cycles
     - 11,184,157 cycles
     - 0.1970
     - pass
   * - ``release_port_reset`` 54
     - 2,201,638 cycles
     - 10,673,473 cycles
     - 0.2063
     - five errors of the testbench (below)
   * - ``rcfg_random`` 58 and 59
     - not run to the end
     -
     -
     -

These runs were made by hand with ``+to_done``, on this tree before the
testbench took the cut-off requests of a reset port as refused when the port
leaves reset. Without that rule ``release_port_reset`` took the zero writes
of five lines as errors, because requests of host 2 to those lines, cut off
by the commit and with their completions dropped by the reset, were still
expected at AXI. ``make test-release-done`` has not completed on the present
tree.

Long share runs
~~~~~~~~~~~~~~~

The share target is checked in a few windows in the test list, to keep its
run time down. ``make share-long`` runs ``perf_share``, ``perf_guarantee``
and ``share_shared`` on their seeds with ``+long_cycles=1000000`` (``SHARE_LONG_CYCLES``), outside
CI. Each test then counts the lines of every requester in 10,000-cycle steps
after the same warmup and checks every 20,000-cycle window that starts on a
step, which gives every consecutive window and every window offset by 10,000
cycles, against the same target. It prints the worst figure of each kind of
window and fails on any window that misses. The logs go to
``$(BUILD)/top/share-long``.

``make share-long`` passes on the present tree (figures in the README).

Cover points
------------

Each cover point is reached by the test named, which fails when it is not.
The cover properties that stand for them, and the runs that hit them, are
listed in Paide-PMC coverage, Cover points, and ``make coverage`` fails when
one is never hit.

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
   * - A 3-way decode of the first and of the last line of a granule
     - ``decode``: addresses on both sides of chunk edges with 3-way and
       12-way decoders, each checked against the reference decode
   * - A write held by a snoop to a port that is then reset
     - ``sf_port_reset_write``: write open until the reset, done after it
   * - A port reset asserted as a completion or a snoop of that port leaves,
       or within two cycles after
     - ``port_reset_cpl_offset``: a data and a no-data completion seen in
       their cycle with the reset asserted one and two cycles later, and
       ``port_reset_snp_offset`` the same for a snoop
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
   * - A release committed while host writes of the block wait for their
       write responses
     - ``release_inflight``: at least 8 writes at memory at the commit
   * - A release committed while snoops of the block are unanswered
     - ``release_snoop``: snoops pending at hosts 2 and 3 at the commit
   * - A remove sharer whose drain waits for reads held by the host's
       regulator
     - ``unshare_regulated``: ``RCFG_BUSY`` read as 1 and a code 2 refusal
   * - A decoder move refused for mapped blocks
     - ``dec_move`` and ``access_err``: code 4 with the decoder's number
   * - A sanitize cut short by ``rst_n``
     - ``san_rst``: more than 1,000 zero writes acknowledged before it
   * - Eight scrub reads open on each channel
     - ``scrub_basic``: largest count seen at AXI on each channel is 8
   * - A scrub walk that wraps past block 2,047 and skips free blocks
     - ``scrub_basic``: ``PASSES`` 1 and reads in the first owned block
   * - A partial write granted while the scrub read of its line is at
       memory, and while its write-back is open
     - ``scrub_pwr_second``: write at AXI after the write-back's response,
       16 lines at delays of 0 to 239 cycles
   * - A scrub read granted while a partial write of its line is at memory
     - ``scrub_pwr_first``: scrub read after the write's response
   * - A scrub write-back while every host holds more requests of the line
       than its park quota
     - ``scrub_hammer``: open requests of each host at the last three
       write-backs
   * - A host entry with ``AVALID`` 0
     - ``err_route``: host 3's entries
   * - A report to a full log, ``POP`` and ``CLEAR_OVF``
     - ``err_overflow``: ``OVERFLOW`` 4, then 1
   * - A write error of each source (host, write-back, zero write)
     - ``err_write``: entries with ``INFO`` 1, 0 and 4

Seeds and the seed sweep
------------------------

Every entry of the top-level list has a fixed seed, given in the tables
above, and ``all_hosts``, ``random_bp``, ``sf_random`` and ``rcfg_random``
run on two to four seeds. The seed sets the test's generators and
Verilator's random initial state. ``all_hosts`` also takes its channel
granularity code from its seed (the seed modulo 5), so its two seeds run at
1 KB and 4 KB.

``make test-sweep`` runs the tests of ``SWEEP_TESTS`` on the seeds of
``SWEEP_SEEDS`` (101 to 124) outside CI, with the logs and ``summary.txt`` in
``$(BUILD)/top/sweep``. ``SWEEP_TESTS`` holds 18 tests: ``all_hosts``,
``random_bp``, ``port_reset``, ``port_reset_inflight``, ``rst_global``,
``write_flood``, ``hammer``, ``access_err``, ``rcfg_random``,
``release_port_reset``, ``unshare_regulated``, ``tel_random``,
``tel_hammer``, ``proto_err``, ``write_err``, ``load_thr``,
``port_reset_commit`` and ``rst_commit``. A seed that fails is added to
``dv/tests/known_tests.txt`` with its reason.

.. list-table:: Runs beyond the listed seeds
   :header-rows: 1
   :widths: 34 20 26 20

   * - Run
     - Seeds
     - Tree
     - Result
   * - ``make test-sweep``, all 18 tests
     - 101 to 112
     - earlier, before the table address widths of the reduced units
     - 216 runs, all pass
   * - ``make test-sweep``, all 18 tests
     - 113 to 124
     - none
     - not run
   * - ``apb_rst``, ``perr_full``, ``w1c_event``, ``san_err_clear``,
       ``port_rst_status``, run by hand
     - 101 to 106
     - earlier, the tree the tests were added in
     - all pass
   * - ``perr_pop``, ``perr_pass``, ``write_event``, run by hand
     - 103 to 108
     - earlier, the tree the tests were added in
     - all pass

The table address widths leave every table address at its full width at
release size, and the release logic was shown equal to the earlier one by
equivalence, so the sweep stands for the present release logic. It has not
been repeated on the present tree.

The register-timing tests (``apb_rst`` to ``write_event``) drive their APB
transfers cycle by cycle, so each check lands on a stated cycle. In a scratch
build that was not kept, each of them failed on its seed once a rule of its
model was moved by one cycle in either direction (or the log depth by one
entry), which shows that the checks can fail.

What is not tested
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Reason
   * - A ``HOST_IRQ_ENABLE`` write meeting an error-log report
     - A report reaches the host's log about 20 cycles after its AXI
       response, a figure the specification gives only approximately, so a
       test could not aim the write at it. ``write_event`` covers the rule of
       enable registers with ``FM_IRQ_ENABLE``.
   * - An event dropped at its port that sets ``PORT_ERR`` and ``PROTO_ERR``
       at ``T`` or never, rather than at ``T + 1``
     - Its port passes another event of its own in ``T`` and ``T + 1``, which
       sets the same bits, so the ports show no difference.
   * - A snoop-response credit, or any credit at port up, counted a cycle
       early
     - A host never holds zero snoop-response credits in steady state, and
       every credit at port up returns in the cycle ``host_ready`` rises, so
       there is no earlier cycle to use it in.
   * - Snoop-response errors (kind 4) in the pass order of a port
     - A snoop response without a credit needs the port's 64 snoop-response
       credits used up, and an ID error is found by the filter some cycles
       later, so ``perr_pass`` uses the request and credit-count sources only.
   * - A B beat that arrives before the W handshake of its write, at top
       level
     - The top-level memory model never sends one. The ``pd_mem`` unit bench
       covers it.
   * - ``RELEASE_DONE`` of ``rcfg_random_err`` and ``err_release``
     - These tests end some 20,000 cycles into the sanitize. The sweep is
       checked through the start of the sanitize.
   * - The release-size netlist, and more than one test at gate level
     - Only the ``PD_REDUCED_TRK`` netlist of the present tree has run at
       gate level, with ``make gate-reset`` and ``smoke`` seed 1 (see
       Physical implementation, Gate-level checks).
   * - The seed sweep on the present tree
     - It was last run on an earlier tree (see Seeds and the seed sweep).
   * - Every point the coverage leaves open
     - Listed with the test that would reach it in Paide-PMC coverage, Gaps.

A telemetry query and a decay walk while both channels count a request in
every cycle are tested by ``make unit-pd_tel``, and at the top level, where a
channel may miss one cycle in 200, by ``tel_full_rate``.

Known issues
------------

No top-level test is listed in ``dv/tests/known_tests.txt`` and no unit
bench in ``dv/tests/known_units.txt``. A test that fails is listed there by
name and seed with its reason, stays in the suite, and is run by ``make
test-top-known`` or ``make test-units-known``. The known issues of the
design are listed in the README.
