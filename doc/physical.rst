Physical implementation
=======================

The block is implemented with the OpenROAD flow scripts on the ASAP7 PDK at
one clock of 1875 ps. Synthesis takes the whole of ``pd_top``. Layout is done
unit by unit, because the full block is well past the size that the flow
routes in a few hours. Both use one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``), and
the make fragment ``mk/syn.mk`` provides the targets. The flow is found
through ``FLOW_HOME``.

RAM mapping
-----------

Every array is held in ``pd_ram_1p`` or ``pd_ram_1r1w``. In simulation and
lint the wrappers hold a behavioural array. When ``PD_ASAP7_MACROS`` is
defined (``rtl/common/asap7/asap7.f``, read by the flow configuration), an
array of more than 4,096 bits is tiled onto the platform's macros and smaller
arrays stay in flops. ``pd_ram_1p`` uses the one-port fakeram7 macros and
``pd_ram_1r1w`` the fakeregfile macros, which have a separate read and write
port. The tile modules in ``rtl/common/asap7`` instantiate the macros by name.

For each array the wrapper picks the macro whose tiling has the smallest
total outline, counting a 2 um halo on every side of each macro. A tiling of
more than four rows is taken only if no other fits, so the row select in
front of the output register never exceeds a four-to-one mux. Columns past
the array width are written with zeros and never read.

The macro read takes one cycle and the wrapper's output register the second,
so the read latency is two cycles in both builds. The macro output is
undefined after a cycle without a read, so the output register loads only in
the cycle after a read and holds its value otherwise, as the behavioural model
does. The row of a read is registered with it to select the tile output.
These two flops carry no reset because the wrappers have no reset port, and
they reach a defined value at the first clock edge.

.. list-table:: Arrays of the release configuration over 4,096 bits
   :header-rows: 1

   * - Array
     - Wrapper
     - Depth x width
     - Instances
     - Macro
     - Tiles each
   * - write-data store bank (``pd_wds``)
     - ``pd_ram_1r1w``
     - 128 x 576
     - 4
     - fakeregfile_128x64
     - 1 x 9
   * - read-return buffer (``pd_rsp_rbuf``)
     - ``pd_ram_1r1w``
     - 256 x 513
     - 2
     - fakeregfile_128x64
     - 2 x 9
   * - request buffer channel copy (``pd_qos_buf``)
     - ``pd_ram_1r1w``
     - 128 x 68
     - 8
     - fakeregfile_128x64
     - 1 x 2
   * - hazard tag way (``pd_haz_tbl``)
     - ``pd_ram_1r1w``
     - 256 x 23
     - 8
     - fakeregfile_128x64
     - 2 x 1
   * - park buffer descriptors (``pd_haz_park``)
     - ``pd_ram_1r1w``
     - 64 x 68
     - 2
     - fakeregfile_64x64
     - 1 x 2
   * - forward block map (``pd_map_host``)
     - ``pd_ram_1p``
     - 2,048 x 14
     - 4
     - fakeram7_2048x39
     - 1 x 1
   * - reverse ownership table (``pd_map``)
     - ``pd_ram_1p``
     - 2,048 x 53
     - 1
     - fakeram7_2048x39
     - 1 x 2

The macros have no simulation view of their own in the platform that matches
their LEF pins, so the testbench uses models in ``dv/models``. The fakeram7
model reads or writes one word per enabled cycle. The fakeregfile model writes
under its bit mask and returns the old word when a read and a write meet on one
address at the same edge, which is the wrapper's documented behaviour. Both
models drive an unknown value after a cycle without a read.

The wrappers are checked by ``make unit-pd_ram`` (behavioural) and
``make unit-pd_ram_macro`` (tiled onto the models). Both run the same
testbench over the array sizes of the table, a small array and two arrays
whose depth is not a power of two, against a reference of the contents and
the two-cycle read. The macro build also counts the tiles of each macro type
against the numbers expected from the selection rule.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 1875 ps
   * - input delay, maximum and minimum
     - 375 ps and 40 ps on every input but ``clk``
   * - output delay, maximum and minimum
     - 375 ps and -40 ps on every output
   * - timing corners
     - WC (SS libraries) for synthesis, WC and BC (FF) for repair and reports

Port delays are given relative to the clock arrival at one register clock
pin of the design (``-reference_pin``). A unit's ports face registers of the
neighbouring units on the same clock tree. Referenced to the ideal clock, every
input showed a hold violation of the full insertion delay once the clock was
propagated, and hold repair in ``pd_map`` ran out of buffers. Before clock tree
synthesis the reference adds nothing. The SDC has no timing exception.

The macros are characterized at one condition only, so the same Liberty view
is used at both corners.

Synthesis
---------

``make synth`` synthesizes ``pd_top`` through the flow's Yosys step with the
slang frontend and the macros, then times the netlist with OpenROAD at the WC
corner. The netlist is not placed and carries no wire load. Reset nets are
unbuffered at this point, so recovery and removal checks are left to layout
and only data paths are timed. The target writes ``build/syn/summary.txt``
(cell count, area, worst setup slack, total negative slack, worst hold slack
at BC and the worst paths by start and end point) and ``build/syn/timing.rpt``
(the five worst paths in full). The summary ends with one line per unit,
named by its instance in ``pd_top`` and summed over the instances of a
generate loop: cells, area, worst setup slack, failing endpoints and the start
and end of the worst path ending in the unit. It fails when a step fails or a
section of the summary is missing. The flow refuses any inferred memory of
more than 4,096 bits that is not a macro.

Layout
------

``make pnr`` runs the flow to the end for each of ``pd_dec``, ``pd_qos``,
``pd_haz``, ``pd_sf``, ``pd_hin``, ``pd_rsp``, ``pd_mem``, ``pd_map``,
``pd_csr``, ``pd_rcfg``, ``pd_bg`` and ``pd_tel``, each as its own design
(``DESIGN_NAME``) in ``build/pnr/<unit>``. ``PNR_UNITS`` selects a subset and
``FLOW_CORES`` the number of cores. Each run keeps its defines
(``defines.txt``) and its cores and wall-clock time (``run.txt``). After the
final report the flow records the worst slack of each path group at both
corners in ``6_corners.rpt``. ``syn/pnr_summary.sh`` then prints one line per
unit (size, cells, macros, router DRC, the four slacks, minutes and cores) and
fails if a unit has no final report or run record, a router DRC violation, or
a negative slack at either corner.

Reduced sizes
~~~~~~~~~~~~~

A unit of more than about 50,000 cells after synthesis is laid out with the
smaller tables that ``rtl/include/pd_params.vh`` gives when ``PD_REDUCED`` is
defined. The flow configuration adds the define for the units named in
``PD_REDUCED_UNITS`` (``syn/config.mk``, at present ``pd_hin``, ``pd_rsp``,
``pd_qos``, ``pd_bg``, ``pd_sf``, ``pd_tel`` and ``pd_rcfg``) and for nothing
else, so ``make synth``, lint and every simulation keep the release sizes.

.. list-table:: Sizes under ``PD_REDUCED``
   :header-rows: 1

   * - Parameter
     - Release
     - Reduced
     - Units affected
   * - ``PD_TRK_DEPTH`` (tag trackers per port)
     - 256
     - 64
     - ``pd_hin``, ``pd_rsp``
   * - ``PD_QBUF_DEPTH`` (request buffer entries per host)
     - 128
     - 64
     - ``pd_qos``, ``pd_hin``
   * - ``PD_QBUF_BG_DEPTH`` (background request buffer entries)
     - 32
     - 8
     - ``pd_qos``, ``pd_bg``
   * - ``PD_SCRUB_SLOTS`` (scrub reads per channel)
     - 8
     - 4
     - ``pd_bg``, ``pd_mem``
   * - ``PD_ERRLOG_DEPTH`` (entries per error log)
     - 8
     - 4
     - ``pd_bg``
   * - ``PD_ERRLOG_CAPQ_DEPTH`` (capture queue per error source)
     - 4
     - 2
     - ``pd_bg``
   * - ``PD_TRK_ENTRIES`` (invalidation tracker entries)
     - 64
     - 8
     - ``pd_sf``
   * - ``PD_SF_SETS`` and ``PD_SF_SET_W`` (filter sets per lane half)
     - 1,024 and 10
     - 256 and 8
     - ``pd_sf``
   * - ``PD_TEL_ROWS`` (sketch rows per channel)
     - 4
     - 2
     - ``pd_tel``
   * - ``PD_TEL_LANES`` and ``PD_TEL_LANE_W`` (counters per sketch word)
     - 8 and 3
     - 2 and 1
     - ``pd_tel``
   * - ``PD_BLOCKS`` (pool blocks held by the tables)
     - 2,048
     - 512
     - ``pd_rcfg``, ``pd_map``

The tracker index keeps its release width (``PD_TRK_W``), because the request
ID and the lane descriptor place their fields at fixed positions
(``pd_defs.vh``). The tracker tables of ``pd_hin`` and ``pd_rsp`` are
addressed by the low ``PD_TRK_ADDR_W`` bits of each index, six in the reduced
build and all eight at release. Verilator lint with ``-Wall`` reports nothing
in either unit at either size (``verilator --lint-only -Wall --top-module
pd_hin -f rtl/pd_top.f +define+PD_REDUCED``, and the same for ``pd_rsp``). A port
with 64 trackers still grants all 32 request credits, because it grants the
smaller of its free queue entries and its free trackers. The define
``PD_REDUCED_TRK``, which ``PD_REDUCED`` implies, gives this tracker
reduction alone. A ``pd_top`` with only that reduction passed the ``smoke``
(seed 1), ``all_hosts`` (2), ``random_bp`` (3), ``port_reset`` (9) and
``write_flood`` (11) tests, with the testbench built with the define and
without the bound checkers, several of which count 256 trackers. That run was
made before the other units had reduced sizes, when ``PD_REDUCED`` meant the
tracker reduction alone.

The buffer and slot indices of ``pd_qos`` and ``pd_bg`` narrow with their
tables (``PD_QBUF_W``, ``PD_SCRUB_SLOT_W``). Register fields keep the widths
of the specification and read zero in their upper bits, so
``SCRUB_STATUS.IN_FLIGHT`` reaches at most 8 and ``ERRLOG_HEAD.COUNT`` at
most 4. A host buffer of 64 entries still holds its descriptors in
``fakeregfile_64x64`` macros, because 64 x 68 bits is over the macro limit. A
smaller host buffer would fall to flops and grow. The background buffer is in
flops at both sizes. ``pd_hin`` launches at most ``PD_QBUF_DEPTH`` requests
into its host buffer and ``pd_bg`` sends at most ``PD_QBUF_BG_DEPTH``, so both
follow the smaller buffers.

Verilator lint with ``-Wall`` and slang report nothing in ``pd_qos`` or
``pd_bg`` under ``PD_REDUCED``. The scrub slot output of ``pd_mem`` takes
its width from ``PD_SCRUB_SLOT_W``, so the reduced ``pd_top`` has no width
warning on it. The ``pd_qos``, ``pd_bg`` and
``pd_bg_log`` benches pass at both sizes with their bound checkers (seed 1,
the reduced run built with ``+define+PD_REDUCED``). The reduced ``pd_top`` has
not been run with these sizes. Its testbench keeps 8 log entries and 8 scrub slots in its reference
model, so a reduced test that fills an error log or checks the peak of the
scrub slots would fail.

.. list-table:: Reduced units (``make pnr-<unit> PNR_TARGET=synth``)
   :header-rows: 1

   * - Unit
     - Cells, including RAM macros
     - RAM macros
     - Cells at release
   * - ``pd_qos``
     - 75,679
     - 16 (``fakeregfile_64x64``)
     - 111,386
   * - ``pd_bg``
     - 35,345
     - 0
     - 67,348
   * - ``pd_sf``
     - 45,098
     - 20 (16 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``)
     - 136,120
   * - ``pd_tel``
     - 40,101
     - 24 (``fakeregfile_128x64``)
     - 95,756
   * - ``pd_rcfg``
     - 39,626
     - 0
     - 73,654

The release figures are the unit lines of ``make synth`` on the present tree
(see Synthesis), which count the cells and RAM macros under each instance of
the flattened netlist. The reduced runs of ``pd_sf``, ``pd_tel`` and
``pd_rcfg`` used one core each (``FLOW_CORES=1``) and took 209, 198 and 436
seconds. Their areas are 11,673, 12,197 and 5,118 um2. The two scrub data buffers of ``pd_bg`` (4 x 512 bits
each, in flops) take 10,875 cells each and the error logs 9,024.

``pd_qos`` stays above 50,000 cells. The fifteen regulators take 26,016 of its
cells (1,625 for each peak or sustained regulator and about 1,950 for each
guarantee meter), each host buffer 8,266 and the background buffer 11,233.
Halving the host buffers saved 4,365 cells in each, so about 3,900 cells of a
host buffer do not depend on its depth. They are the four prefetched
descriptors of each lane, their muxes and the output registers of the two RAM
copies. Each requester has its own regulators, and their widths follow from
the interval and tolerance fields of the QoS registers. A lane needs four
prefetch slots to grant one list in every cycle, because a fetched entry is
ready three cycles after its slot is reserved. None of these parts can shrink
without a change of behaviour, so no setting of the include takes ``pd_qos``
below about 50,000 cells, even with empty buffers.

In ``pd_sf`` the snoop ID keeps its six bits (``PD_TRK_ID_W``), because it
is the 6-bit snoop ID of the host port. With 8 entries only the low three
bits name an entry. A snoop response whose ID is past the last entry is judged
bad, as one to an entry with no snoop outstanding is. The tracker keeps one
entry per way of a set, so every way of a set can still wait on an eviction.
The filter keeps every way and host, and its arrays stay on macros (8 tiles of
``fakeregfile_128x64`` per lane half). The set index is the same fold of the
line as at release, taken 8 bits at a time. ``PD_SF_PARK_DEPTH`` stays at
64, because the park reservations of ``pd_qos`` (16 per host from reset)
bound the requests parked in ``pd_haz`` and ``pd_sf`` together, and a smaller
park buffer would overflow before a reservation ran out.

In ``pd_tel`` a sketch row keeps its 128 words, so each of its four RAMs
(128 x 34 bits) stays on one macro, and the row index is 8 bits. The hash
constants are drawn for the release sketch, and the reduced one uses the
first two rows and the low 8 bits of each constant. The latency timestamp
table of a host covers every tracker index that ``PD_TRK_W`` can name, so it
stays a 256-word macro when a port has 64 trackers. At 64 words it would fall
under the macro limit and become 1,536 flops per host. The register fields
(``CM_EST``, the hot list and the host counters) keep their widths.

In ``pd_rcfg`` the pool block number keeps its 11 bits, because the address
map and the command and table registers place it at fixed positions, but a
reduced build holds 512 blocks. The tables of ``pd_map`` and the valid-bit
copy of ``pd_rcfg`` ignore the upper two bits of a block number, the
initialization sweep covers the 512 blocks, and the decoder-move check walks
4 chunks of 128 blocks. A reduced ``pd_top`` therefore aliases pool blocks
512 to 2,047 onto 0 to 511, and a test on it must allocate pool blocks below
512. The range check of a decoder commit still takes the 1,024 DPA units of
the address map.

In the reduced ``pd_sf`` the two lane halves are about 9,300 cells each, the
snoop path 8,476, the park buffers about 4,450 each and the tracker 4,554.
The lane halves are mostly pipeline registers and the input queue, which no
parameter sizes. The reduced ``pd_tel`` keeps the host counters (about 3,900
cells per host) and the register file. The reduced ``pd_rcfg`` is mostly the
decoder check (15,304 cells), which no size changes, and the valid-bit copy
of 2,048 flops (14,523 cells).

Verilator lint with ``-Wall`` reports the following at the reduced sizes, and
nothing at release. The counts are from ``verilator --lint-only -Wall
--top-module <unit> -f rtl/pd_top.f +define+PD_REDUCED`` on each unit, and
the same command on ``pd_top`` gives the 5 warnings of ``pd_map`` and
``pd_rcfg``. A table addressed by a wider index takes its low bits, in the
width that the include names (``PD_TRK_ADDR_W`` for the tag trackers,
``PD_TRK_ENTRY_W`` for the invalidation tracker, ``PD_RD_ID_ADDR_W`` and
``PD_WR_ID_ADDR_W`` for the AXI IDs). Where that leaves the upper bits of an
index unread (``pd_hin_free_list``, ``pd_rsp_ndc`` and ``pd_sf_trk``), a
waiver that is only elaborated at the reduced size gives the reason in the
source. slang reports only the two port truncations of ``pd_map``
(``slang --top pd_top -f rtl/pd_top.f -Wextra -DPD_REDUCED``).

.. list-table:: Lint warnings at the reduced sizes
   :header-rows: 1

   * - Unit
     - Warnings
   * - ``pd_rcfg``
     - 1 unused-bits warning on the upper two bits of each host's block
       number in ``pd_rcfg_dmov``
   * - ``pd_map`` (through ``PD_BLOCKS``, in a reduced ``pd_top``)
     - 2 width warnings on the reverse and forward table addresses and 2
       unused-bits warnings on their upper two bits
   * - ``pd_hin``, ``pd_rsp``, ``pd_sf``, ``pd_mem``, ``pd_tel`` and every
       other unit
     - none

The bound checkers of the three units take every size from the include, and
the formal harnesses ``pd_sf_coh`` and ``pd_sf_trk`` pass unchanged. The
``pd_sf`` testbench passes at the reduced size (``make unit-pd_sf_reduced``,
the same bench built with ``+define+PD_REDUCED``, seeds 1 and 11), and the
test command runs it beside the release-size bench. A run takes 147 s to
156 s of processor time, against 182 s to 191 s for the release-size bench,
and the two build in about the same time. Its earlier failures at that size
had four causes, three in the testbench and one in the unit.

* The bench drew request IDs from ``PD_TRK_DEPTH`` and silently dropped a
  request when a source had 64 in flight. The tracker-full cases lost the
  reads that record host 3, and the latency case sent only 398 of its 600
  private requests. The IDs now come from the whole index field, and a
  request that cannot be sent fails the run.
* The sweep case with parked writes drew four writes and four evictions per
  lane, more than 8 entries hold, and the eviction case could draw one set
  twice in 256. Both now fit the reduced tables.
* The reference model refused lane 1 an entry when lane 0 took the
  second-to-last one in the same cycle, although lane 1 needs only two
  entries free at the start of the cycle (see the microarchitecture
  document, Snoop filter). It also let requests woken by the answers of a
  port entering reset decide with that host still recorded. These caused the
  requests issued while the model held them parked on a full tracker, and
  the snoops it did not expect, in the exact random case.
* A request parked on a full tracker was woken only by a release of its own
  lane, so a lane 1 request waited forever once lane 0 held the entries it
  needed. In ``random_mixed`` (bench seed 1, run 11) a lane 1 write that
  arrived in cycle 24,946 was never issued. The hang is reachable at release
  size when lane 0 holds all but one entry, and the directed case
  ``full_other_lane`` shows it there (lane 0 holds all 64 entries, and the
  lane 1 write was still waiting 4,000 cycles after host 3 answered). Each
  lane of ``pd_sf`` now also takes the other lane's release to wake its
  full-tracker waiters.

Two host-side rules of the bench were also wrong at both sizes, and the
reduced runs, which reuse snoop IDs and end sweeps sooner, found them. The
check that no snoop of the swept block is open to a swept host at the end of
a sweep counted snoops of writes by the other hosts, such as the snoop that a
write sends the block's owner (``random_sweep``, bench seed 1, run 29). A
snoop of a line sent after a write of another host to that line arrived is no
longer counted. The bench host also answered a timed-out snoop in the cycle
in which the next snoop with that ID was presented, and then took the new
snoop as unanswered (``random_mixed``, bench seed 11, run 39). The block
takes such an answer for the new snoop, as the specification says, and so
does the bench now.

The ``pd_tel`` and ``pd_csr`` testbenches model the release sketch and the
2,048-block tables in full and are run at release size only.

Other sizes were tried and left at release:

* ``PD_RD_IDS`` and ``PD_WR_IDS`` at 64 (``+define+PD_REDUCED_IDS``): the
  ID tables of ``pd_mem`` fall under the 4,096-bit macro limit at that depth
  and become flops, which took one ``pd_mem`` to 69,530 cells.

At 64 IDs the top-level tests first failed because ``pd_mem`` took an ID at
every issue without looking at its free list, on the assumption that the caps
keep the requests of a channel within its IDs. The cap-sum check of
``QOS_CAP`` and the reset caps allow 256 requests per channel whatever the ID
count, so an ID was handed out again while in flight and its ID-table entry
was overwritten, which sent the first request's completion to the second
request's tag. The bound checker of ``pd_mem_idlist`` reports the allocation
with no ID free in ``all_hosts`` seed 2 (read IDs of channel 0) and
``write_flood`` seed 11 (write IDs of channel 1), about 2,600 cycles after
time zero. ``pd_mem`` now raises ``mem_stop`` when its last read or write ID
is taken. The same fault exists at release size for write IDs, since a scrub
write-back holds a write ID but no cap. The testbench, its AXI memory model
and the reference model do not depend on the ID count, because they match
AXI requests by address. Note that with 64 IDs and caps summing to 256, a
host that holds its data-completion credits can delay the other hosts of its
channel, because the IDs run out before its cap does. ``verilator --lint-only
-Wall --top-module pd_top -f rtl/pd_top.f +define+PD_REDUCED_IDS`` reports
nothing, and neither does slang. The ID tables of ``pd_mem`` and the return
buffers of ``pd_rsp`` take the low ``PD_RD_ID_ADDR_W`` or ``PD_WR_ID_ADDR_W``
bits of each 8-bit ID, and an ID list counts its free IDs in the width of its
depth.

The top-level runs below used a separate build made with ``make top-sim
BUILD=<dir> VERILATOR="verilator +define+PD_REDUCED_IDS"``.

.. list-table:: Top-level runs with ``PD_REDUCED_IDS``
   :header-rows: 1

   * - Test
     - Seed
     - Before the fix
     - After the fix
   * - ``all_hosts``
     - 2
     - fails, read ID allocated with none free
     - passes (195,083 checks)
   * - ``write_flood``
     - 11
     - fails, write ID allocated with none free
     - passes (53,356 checks)
   * - ``smoke``
     - 1
     - not run
     - passes (3,470 checks)
   * - ``random_bp``
     - 3
     - not run
     - passes (142,329 checks)
   * - ``all_hosts``
     - 24
     - not run
     - passes (189,480 checks)
   * - ``write_flood``
     - 101
     - not run
     - passes (53,356 checks)

``make unit-pd_mem_ids`` builds the ``pd_mem`` testbench with
``PD_REDUCED_IDS`` and passes (seeds 1 to 3). Its phase with more requests than
IDs reaches exactly 64 reads and 64 writes in flight, and the same phase at
release size (``make unit-pd_mem``, seeds 1 to 3) reaches 256 of each. At
release size the ``make top-sim`` build with the stop passes 15 entries of the
top-level list at their listed seeds, run by ``dv/tests/run_top.sh``:
``smoke``, ``all_hosts``, ``write_flood``, ``random_bp``, the five
register-timing tests (``apb_rst`` to ``port_rst_status``) and the tests that
slow the memory to 400 or 1,500 cycles (``release_inflight``,
``rcfg_selfcheck``, ``scrub_basic``, ``err_write``, ``err_release``,
``err_unshare``). The whole list then passed with the stop at its listed
seeds in a ``.ci/run`` of the present tree.
The stop's compare was rearranged for timing after these runs, with the same
result for every count the free lists can reach. ``smoke``, ``all_hosts``,
``write_flood``, ``random_bp``, ``scrub_basic`` and ``err_write`` at release
size and the first four rows of the table at 64 IDs were run again on the
final RTL and gave the same check counts.

The remaining large units cannot be brought near 25,000 cells through the
include alone:

* ``pd_qos``, for the reasons given above.
* ``pd_haz`` (31,371 cells): ``pd_csr_qos`` resets each host's park
  reservation to 16, so ``PD_PARK_DEPTH`` cannot drop below 64. The unit is
  laid out at release size.
* ``pd_mem`` (about 50,000 cells per instance) has no size that shrinks it,
  for the reason above.

Timing and repair
~~~~~~~~~~~~~~~~~

The core utilization is 40% with a placement density of 0.55 and a macro halo
of 2 um.

Hold is repaired by the flow's ``repair_timing`` after clock tree synthesis and
again after global routing. Both corners are loaded as scenes, and the repair
works on the worse slack of the two at every endpoint, which for hold is BC.
The repair works from estimated parasitics, and the hold slack on the wires
extracted after detailed routing comes out up to about 30 ps lower, so hold is
repaired with a margin of 30 ps (``HOLD_SLACK_MARGIN``). With no margin,
``pd_map`` was clean after clock tree synthesis and missed hold at BC by
26.4 ps after routing.

Clock buffers are placed at most 30 um apart on the tree
(``CTS_BUF_DISTANCE``). Without that limit the leaf buffers in the narrow
channels between the RAM macros of ``pd_map`` sat at the end of unbuffered
wires of about 110 um, and two neighbouring leaves differed by about 115 ps at
BC. A 40 ps margin on that tree left 27 ps of hold unrepaired on a ``low_s1``
to ``low_s2`` register pair, and its hold buffers could not be legally placed
in the channel.

Gate-level checks
-----------------

``make gate`` runs two checks on ``pd_top`` synthesized with the tracker
reduction alone (``PD_REDUCED_TRK``, 64 trackers per port) through the same
flow step as ``make synth`` (``make gate-netlist``, netlist in
``build/gate/flow``). The release-size netlist of ``make synth`` has not
been through either check. Neither check is part of CI.

``make gate-netlist`` always synthesizes again. The checks reuse the netlist
in ``build/gate/flow`` and synthesize only where it is missing or older than
the RTL. A netlist built elsewhere is named with ``GATE_NETLIST`` and used as
it is (``make gate-reset GATE_NETLIST=pd_top.v``).

Neither simulator copes with the cell instances of a netlist this size.
Verilator spends most of its time inlining them, and that time grows faster
than the cell count (5.5 minutes for 148,000 cells against 12 s for
18,500). Icarus needs about 250 MB to elaborate 18,500 cells with the
platform's models, which comes to about 11 GB for the whole netlist. Before either check,
``dv/gate/inline_cells.py`` therefore writes a copy of the netlist
(``build/gate/netlist/pd_top.v``) in which every standard cell is replaced by
its logic. A combinational cell becomes a continuous assignment built from the
primitive gates of its platform model. Flops become always blocks with their
Liberty functions, in which an unknown set or reset gives an unknown state.
An edge to or from x on the clock counts as a clean edge, which does not
matter here because both checks drive a known clock.
Flops that share a clock, set and reset share one block, which Icarus runs
about ten times faster than one block per flop. RAM macros and the netlist's
own modules stay as instances, and a cell of any other kind stops the script.

``make gate-cells`` compares the inlined logic of each of the 169
combinational cells with its platform model on every combination of 0, 1 and
x at its inputs, and both checks depend on it. The flop model was compared by
hand with the platform's flop tables (see Results).

``make gate-sim`` builds the top-level testbench in Verilator around the
inlined netlist, with the same scoreboard, reference model and AXI memory as
the RTL tests, and runs one test (``GATE_TEST``, default ``smoke`` with seed
1). The RAM macros use the testbench models. Verilator exits before its C++
is compiled, because it would hold about 7 GB through the compile, and the
C++ is compiled without optimization, which halves the compile time. Each
file is compiled on its own, because the default grouping into two files of
about 100 MB each takes the compiler past 2 GB apiece. The bound checkers are
left out because the modules they bind to are gone from the netlist. The
testbench backdoor that frees the pool after initialization, used by every
test, writes the state field in the testbench model of the first macro tile
of the reverse table instead of the behavioural array (``PD_GATE``).

``make gate-reset`` runs the inlined netlist in Icarus with plain Verilog
views of the RAM macros (``dv/gate/gate_macros.v``), whose output is unknown
after a cycle without a read. Every flop starts at X. The harness
(``dv/gate/tb_gate_reset.v``) holds every input idle and known, asserts
``rst_n`` and ``host_rst_n`` for 16 cycles, releases the ports 8 cycles after
``rst_n``, and for ``GATE_CYCLES`` cycles (default 3,000) after ``rst_n``
rises checks on every falling edge that each of the following is 0 or 1:
``host_ready``, ``pd_cdt_req``, ``pd_cdt_wd``, ``pd_cdt_snp_rsp``,
``host_ndc_vld``, ``host_dc_vld``, ``host_snp_vld``, ``axi_awvalid``,
``axi_wvalid``, ``axi_bready``, ``axi_arvalid``, ``axi_rready``,
``apb_pready``, ``irq_host`` and ``irq_fm``. It also fails if ``host_ready``
has not risen on every port by the end, which takes about 2,050 cycles for the
initialization sweep. ``make gate-reset-rtl`` runs the same harness on the RTL
as a control.

Results
-------

Synthesis
~~~~~~~~~

The figures below are from ``make synth`` on the whole design of the present
tree. Yosys took 64 minutes (3,613 s of processor time, ABC most of it) on a
machine shared with a CI run and peaked at 2.8 GB, and the whole target took
71 minutes. Timing is met at WC with 177.5 ps to spare, on the path from the
input-queue read pointer of a ``pd_sf`` lane to the read address of a filter
RAM macro. The path from the APB request register to ``apb_pslverr``, which
carries the 375 ps output delay of the constraints, has 219.2 ps. The hold
figure is taken with an ideal clock before any repair, which layout does.

.. list-table:: Synthesis of ``pd_top`` (``make synth``)
   :header-rows: 1

   * - Result
     - Value
   * - cells, including RAM macros
     - 1,061,754
   * - RAM macros
     - 294
   * - area
     - 245,947 um2
   * - worst setup slack (WC)
     - 177.5 ps
   * - total negative setup slack
     - 0
   * - worst hold slack (BC, ideal clock)
     - -10.0 ps

.. list-table:: Units (WC setup slack in ps, cells and area over all instances)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
   * - ``pd_sf``
     - 1
     - 136,120
     - 38,355
     - 177.5
     - lane 1 input-queue pointer to the read address of a filter RAM macro
   * - ``pd_rsp``
     - 1
     - 92,755
     - 22,575
     - 251.0
     - ``hin_port_rst`` of host 2 to ``g_buf[1].u_rbuf/head_q[11]``
   * - ``pd_haz``
     - 2
     - 63,226
     - 14,018
     - 304.2
     - ``set_s2[2]`` to ``u_park/slot_next_q[0]`` (lane 0)
   * - ``pd_csr``
     - 1
     - 19,011
     - 2,457
     - 366.4
     - ``req_q[0]`` to ``wr_word_q[7]``
   * - ``pd_tel``
     - 1
     - 95,756
     - 42,306
     - 370.5
     - ``g_chan[1].u_cm/phase_q`` to the write data of an update-copy RAM macro
   * - ``pd_qos``
     - 1
     - 111,386
     - 19,638
     - 421.3
     - ``g_req[0].u_buf/rd_q[1]`` to ``g_req[1].u_guar/behind``
   * - ``pd_rcfg``
     - 1
     - 73,654
     - 10,053
     - 510.3
     - ``job_pend_q[5]`` to ``u_dmov/mapped_q[3928]``
   * - ``pd_hin``
     - 4
     - 268,444
     - 35,082
     - 635.3
     - ``hin_port_rst`` to ``hin_perr_lost`` (host 1)
   * - ``pd_map``
     - 1
     - 545
     - 20,519
     - 672.3
     - ``u_rcfg/job_pend_q[5]`` to the address of a forward-map macro
   * - ``pd_dec``
     - 4
     - 9,440
     - 1,377
     - 738.5
     - ``u_hin/u_iq/rd_ptr_q[2]`` (host 0) to ``gran_s1[0]``
   * - ``pd_bg``
     - 1
     - 67,348
     - 10,302
     - 810.5
     - ``u_scrub/pace_q[0]`` to ``u_scrub/g_chan[0].line_tbl[0][21]``
   * - ``pd_mem``
     - 2
     - 100,847
     - 16,351
     - 816.8
     - ``u_sf`` input-queue pointer (lane 1) to the read-ID free list
   * - ``pd_wds``
     - 1
     - 15,871
     - 12,105
     - 869.5
     - ``u_mem/u_wpath/u_wq.rd_ptr_q[0]`` (lane 1) to a store bank macro
   * - ``pd_dec_rev``
     - 2
     - 6,640
     - 745
     - 1,023.4
     - ``gran_s1[0]`` to ``way_quot_s2[30]``
   * - ports and reset synchronizers
     - 1
     - 711
     - 64
     - 219.2
     - ``u_csr/req_q[0]`` to ``apb_pslverr``

The ``pd_bg`` count is mostly the two scrub data buffers (8 x 512 bits per
channel, at the 4,096-bit limit, so they are flops) and the five error logs.
The ``pd_rcfg`` count is mostly the valid-bit copy of the reverse table kept
for the decoder-move check (8,192 flops). Each sketch row of ``pd_tel`` is
four RAMs of 128 x 130 bits (update, walk and a copy of each), tiled onto
``fakeregfile_128x64`` macros, and the written bits and marks per word are
flops. The rebuild for bounded queries took ``pd_tel`` from 31,296 cells and
24,490 um2 to 95,480 cells and 42,272 um2.

Five earlier runs led here. The first, on the design before the snoop filter,
missed by 358.9 ps over 919 endpoints, every one from the APB address through
the register decode of ``pd_csr`` into the QoS setting registers and the
read-data mux. The address is now decoded in the setup phase and writes are
applied a cycle later. The second, with the snoop filter, missed by 12.2 ps on
eight endpoints, the tracker-index register of the channel-1 read-return
buffer. That path ran from a port's registered reset flag through the
data-credit check of the host select, the two round-robin picks of the
buffers, the head of the chosen host's ready list and the 256-way read of the
tracker-index table. The index is now read a cycle later, from the registered
read ID. The third run, before the background and telemetry units, met with
172.3 ps to spare (834,146 cells), the fourth, with every unit but scrub and
the error logs, with 146.3 ps (920,163 cells), and the fifth, with scrub and
the error logs, with 152.9 ps (994,545 cells).

The worst hold slack at BC, -10.0 ps with an ideal clock, is on ``axi_bid``,
which reaches the read address of the ``pd_mem`` write-ID table macros
(fakeregfile_128x64) with no register between. Hold repair in layout adds the
delay.

Layout
~~~~~~

The runs below were made with ``make pnr-<unit>`` on a machine shared with
other engineers' builds, so the times are long and vary. The RTL of every
unit laid out is that of the present tree. The later changes to ``pd_mem``,
``pd_sf``, ``pd_hin`` and ``pd_rsp`` touch no unit in the table, and the
table address widths added to the include are read by none of them. ``syn/pnr_summary.sh`` prints the
same fields.

.. list-table:: Completed unit layouts (``make pnr-<unit>``), slack in ps
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Macros
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Minutes
     - Cores
   * - ``pd_dec``
     - release
     - 3,002
     - 0
     - 0
     - 655.4
     - 31.6
     - 1,113.4
     - 28.0
     - 72
     - 2
   * - ``pd_csr``
     - release
     - 23,389
     - 0
     - 0
     - 33.9
     - 36.8
     - 646.3
     - 25.5
     - 124
     - 2
   * - ``pd_map``
     - release
     - 9,636
     - 6
     - 0
     - 892.4
     - 54.5
     - 1,025.5
     - 10.0
     - 137
     - 2
   * - ``pd_rcfg``
     - reduced
     - 44,564
     - 0
     - 0
     - 171.8
     - 40.6
     - 839.2
     - 26.6
     - 228
     - 2

``pd_dec`` passes. Its figures match the earlier run exactly, because the
unit has not changed. The 72 minutes against the earlier 37 come from the
load on the machine.

``pd_csr`` passes at release size with 33.9 ps of setup slack at WC. The
worst path runs from the registered APB request through the cap-sum check of
``pd_csr_qos`` to ``apb_pslverr``, which carries the 375 ps input and output
delays of the constraints, so the unit has little margin and a change to the
QoS refusal logic needs a new layout. Synthesis gave 18,546 cells and placement
and repair took it to 23,389. Global routing estimated 0.3 ps of setup slack.
Detailed routing left 5,172 violations after its first pass and none after
its fifth. The run was made from the RTL of the tree before the AXI ready change of
``pd_mem`` and the reductions of other units, none of which touch ``pd_csr``.

``pd_map`` passes at release size in its second run, with 10.0 ps of hold
slack at BC. Detailed routing left 450 violations after its first pass, 43
after its second and none after its fourth. Its first pass took 67 minutes,
detailed routing 117 minutes and 11.9 GB, for fewer than 10,000 cells, because the core is sized from the
area of the six ``fakeram7_2048x39`` macros at 40% utilization. The standard
cells fill about 1% of the free area, and the router's time and memory follow
the area of the die more than its cells. The first run of the unit was stopped
in its first detailed-routing pass.

``pd_haz`` has no finished layout after two runs, and its miss is listed in
the known issues of the README. Both runs gave the same global-route figures
(``5_1_grt.json``): 35,398 cells, 15.2 ps of setup slack and 30.8 ps of hold
slack. Neither finished the first detailed-routing pass, which had reached
9.6 GB, before the run was stopped.

``pd_rcfg`` passes at its reduced size in its second run, which took the
placed and globally routed design of the first run (44,564 cells, 142.0 ps of
setup slack on the global-route estimate) through detailed routing and the
final reports. Detailed routing left 10,973 violations after its first pass,
1,412 after its second, 924 after its third, 28 after its fourth and none
after its seventh. It took 222 minutes and peaked at 13.0 GB on a machine
shared with a test run and two other flows. The minutes in the table are
those of the second run alone. The first run's steps up to global routing
took 73 minutes.

``pd_bg`` and ``pd_tel`` at their reduced sizes were taken through global
routing (``make pnr-<unit> PNR_TARGET=grt``, one core each, 110 and 96
minutes with the two runs side by side). ``pd_bg`` came to 38,233 cells with
383.8 ps of setup slack and 30.1 ps of hold slack on the global-route
estimate, and ``pd_tel`` to 47,202 cells and 24 macros with 220.5 ps and
30.0 ps. ``pd_sf`` at its reduced size followed (90 minutes on one core) and
came to 49,114 cells with 20 macros, 3.9 ps of setup slack at WC and 4.2 ps
of hold slack at BC on the estimate. Its worst hold path ends at a filter
macro, below the 30 ps margin that hold repair aims for, and its setup slack
is small enough that detailed routing may turn it negative.
The detailed routing of the three units has not been started, because only
one unit of this size routes at a time here.

A read of the logs of these runs, with no run of its own, found where the
time goes. The router re-routes every net in its first three passes whatever
the number of violations (79 of the 84 routing minutes of ``pd_csr``), pin
access runs twice (17% of the ``pd_csr`` run), and a unit of 35,000 to
45,000 cells needs about 10 GB in detailed routing, so only one such unit can
route at a time here. Macro pin access found an access point for every pin.
The macro halo of 2 um leaves channels of 4 to 6 um between facing pin edges
of the RAM macros of ``pd_haz`` and ``pd_map``. A core sized to the macros
of ``pd_map`` rather than by utilization, and a wider halo, are the changes
expected to shorten the macro-heavy units most; neither has been tried.

.. list-table:: State of every unit
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Size laid out
     - State
   * - ``pd_dec``
     - 2,321
     - release
     - passes
   * - ``pd_map``
     - 1,248 and 6 macros
     - release
     - passes (second run)
   * - ``pd_haz``
     - 31,371 and 8 macros
     - release
     - detailed routing not finished in two runs
   * - ``pd_mem``
     - about 50,200
     - release
     - not run
   * - ``pd_hin``
     - about 34,000
     - reduced
     - not run
   * - ``pd_qos``
     - 75,679 and 16 macros
     - reduced
     - not run
   * - ``pd_bg``
     - 35,345
     - reduced
     - first run through global routing
   * - ``pd_tel``
     - 40,101 and 24 macros
     - reduced
     - first run through global routing
   * - ``pd_csr``
     - 18,546
     - release
     - passes
   * - ``pd_rsp``
     - 92,755 at release
     - reduced
     - not run
   * - ``pd_sf``
     - 45,098 and 20 macros
     - reduced
     - first run through global routing
   * - ``pd_rcfg``
     - 39,626
     - reduced
     - passes (second run)

The synthesized counts are from the flow's synthesis step of each unit
(``make pnr-<unit> PNR_TARGET=synth``) where one was run, and otherwise from
the unit lines of ``make synth`` divided by the number of instances (marked
"about"). ``pd_hin`` is 34,029 cells with both 64 trackers and 64 AXI IDs, and
the IDs do not reach it.

Gate-level checks
~~~~~~~~~~~~~~~~~

The netlist was synthesized by ``make gate-netlist`` on one core
(``FLOW_CORES=1``) of a machine shared with three layout runs, so the run
times below are those of a loaded machine. Its RTL holds the AXI ready
outputs low in reset and has the AXI ID stop of ``pd_mem`` and the
full-tracker wake-up of ``pd_sf``. It predates one later change, in which the
tables of ``pd_hin``, ``pd_rsp``, ``pd_mem`` and ``pd_sf`` at a reduced size
are addressed with the low bits of their indices. Under ``PD_REDUCED_TRK``
that change narrows the tracker table addresses of ``pd_hin`` and ``pd_rsp``
from 8 to 6 bits, and at release size it leaves the logic as it was. The
netlist of the RTL with that change has not been checked. Yosys took 102.6
minutes (ABC 75 minutes of it) and peaked at 2.3 GB, and the whole target
took 106 min 24 s with 53 minutes of processor time. Each check below was run alone.

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Result
   * - ``make gate-netlist``
     - ``pd_top`` with 64 trackers per port (``PD_REDUCED_TRK``)
     - 908,461 cells including 294 RAM macros (280 ``fakeregfile_128x64``,
       8 ``fakeregfile_64x64``, 6 ``fakeram7_2048x39``), 224,510 um2, flops of
       two kinds (118,745 ``DFFHQx4`` and 30,062 ``DFFASRHQNx1``)
   * - ``make gate-cells``
     - the 169 combinational cells of the platform
     - passes: no difference on any of the 19,683 input combinations
   * - ``make gate-reset``
     - the netlist above in Icarus
     - passes: 56 control outputs known in each of 3,000 cycles after reset,
       ``host_ready`` on every port from cycle 2,051. 13 min 57 s in all
       (8 min 49 s to elaborate at 5.2 GB, 4 min 25 s to load and simulate)
   * - ``make gate-sim``
     - the netlist above in Verilator
     - passes: ``smoke`` with seed 1, 3,107 checks and none failed over
       8,858 cycles. 35 min 30 s in all: Verilator 12 min 50 s at 6.7 GB
       (367 MB of C++ in 335 files), the compile 20 min 46 s on two jobs,
       the test 103 s
   * - ``make gate-sim`` build, ``csr`` run by hand
     - the netlist above in Verilator
     - passes: ``csr`` with seed 7, 1,382 checks and none failed over 3,859
       cycles, 44 s
   * - ``make gate-sim`` build, ``all_hosts`` run by hand
     - the netlist above in Verilator
     - passes: ``all_hosts`` with seed 2, 183,868 checks and none failed over
       43,110 cycles (61,447 requests from the four hosts, both channels),
       427 s
   * - ``make gate-reset-rtl``
     - the RTL of ``pd_top`` at release size in Icarus, with and without the
       change of table addresses
     - passes both times: 56 control outputs known in each of 3,000 cycles
       after reset, ``host_ready`` on every port from cycle 2,051. 28 s

The ``csr`` and ``all_hosts`` runs are the last step of ``make gate-sim``
(``dv/tests/run_top.sh``) on the build of the ``smoke`` run, because the
target builds the netlist again for every test. ``csr`` checks the reset
value of every register, the read-write fields and the byte strobes, and
``all_hosts`` sends random traffic from every host to both channels. No other
test or seed has run at gate level.

An earlier netlist of 940,874 standard cells and 286 RAM macros, synthesized
before the ready outputs, the ID stop and the wake-up, passed ``make gate-reset`` and
``make gate-sim`` (``smoke``, seed 1) with the same figures.

The harness was also run by hand on the RTL with the reset left out, as a
check that it can fail. The AXI valids, ``apb_pready`` and the interrupts
were unknown in all 100 cycles checked, and the run reported a failure.

The inlining was checked by hand on the netlist of ``pd_csr`` from the flow's
synthesis step (18,546 cells). In Icarus the inlined copy and the netlist with
the platform's cell models, started from X side by side, gave the same 0, 1
or x on every output in each of 3,000 cycles of random inputs with a reset
pulse every 97 cycles. The unit testbench of ``pd_csr`` passes on the inlined
netlist in Verilator with seeds 1, 2 and 3 (224,829 checks with seed 1). With
one gate feeding ``apb_prdata[3]`` changed from AND to OR, 1,639 of its checks
fail.
