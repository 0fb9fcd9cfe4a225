Physical implementation
=======================

The block is implemented with the OpenROAD flow scripts on the ASAP7 PDK at
one clock of 1875 ps. ``make synth`` synthesizes and times the whole of
``pd_top`` at release size. ``make pnr`` lays the block out unit by unit,
because the whole block (about 1.06 million cells) is far past the size that
the flow routes in a few hours, and the units of more than about 50,000 cells
are laid out at reduced sizes. Synthesis and every layout use one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The targets are in ``mk/syn.mk`` and find the flow
through ``FLOW_HOME``. None of them is part of CI.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes ``pd_top`` through the flow's Yosys step with the slang
       frontend and the RAM macros, then times the netlist with OpenROAD
       (``syn/sta.tcl``). Writes ``build/syn/summary.txt`` and
       ``build/syn/timing.rpt``.
   * - ``make pnr``
     - Runs ``make pnr-<unit>`` for every unit of ``PNR_UNITS``, going on
       past a unit whose flow fails, then ``syn/pnr_summary.sh`` over them.
       Fails if any flow run or the summary fails.
   * - ``make pnr-<unit>``
     - One flow run of the unit as its own design (``DESIGN_NAME``) in
       ``build/pnr/<unit>``, to the flow step named by ``PNR_TARGET``
       (``finish`` unless given, ``synth`` or ``grt`` for a partial run), on
       ``FLOW_CORES`` cores (all of the machine's unless given), at most
       four for ``pd_qos``, ``pd_rsp``, ``pd_wds``, ``pd_sf``, ``pd_mem`` and
       ``pd_tel``. Keeps the
       defines of the run (``defines.txt``) and its cores and wall-clock
       seconds (``run.txt``).
   * - ``make gate-netlist``
     - Synthesizes ``pd_top`` with ``PD_REDUCED_TRK`` alone through the same
       flow step as ``make synth`` (``build/gate/flow``).
   * - ``make gate-cells``
     - Compares the inlined logic of each combinational cell with its platform
       model.
   * - ``make gate-sim``
     - One top-level test on the inlined netlist in Verilator (``GATE_TEST``
       and ``GATE_SEED``, ``smoke`` and 1 unless given).
   * - ``make gate-reset``
     - The inlined netlist in Icarus from X, checking that every control
       output is known after reset (``GATE_CYCLES``, 3,000 unless given).
   * - ``make gate-reset-rtl``
     - The same harness on the RTL, as a control.
   * - ``make gate``
     - ``gate-sim`` and ``gate-reset``.

``PNR_UNITS`` holds every unit that ``pd_top`` instantiates: ``pd_dec``,
``pd_dec_rev``, ``pd_wds``, ``pd_qos``, ``pd_haz``, ``pd_sf``, ``pd_hin``,
``pd_rsp``, ``pd_mem``, ``pd_map``, ``pd_csr``, ``pd_rcfg``, ``pd_bg`` and
``pd_tel``. Outside them ``pd_top`` holds only its reset synchronizers (ten
flops) and a few gates between units, which are timed by ``make synth``
alone.

Detailed routing holds most of the memory of a run. ``pd_sf`` needed
20.3 GB with six router threads, ``pd_mem`` 17.8 GB and ``pd_tel`` 17.9 GB
with four, ``pd_rsp`` 24.2 GB with four, and ``pd_qos`` had reached
17.8 GB with four when its run was stopped. ``pd_tel`` was stopped by the
out-of-memory killer with eight threads. These units, and ``pd_wds``, which
has as many RAM macros as ``pd_rsp`` (36), therefore run on at most four cores
(``PNR_MAX_CORES_<unit>`` in ``mk/syn.mk``), so that ``make pnr``, which
runs one unit at a time, fits a machine of 24 GB.

The flow's run target pipes through ``tee`` and hides the exit status, so
``make synth`` removes the summary first and fails afterwards when a section
of it is missing or it holds no timed path. ``syn/pnr_summary.sh`` prints one
line per unit (size, cells, macros, router DRC, WC and BC setup and hold
slack, minutes, cores, the clock period as timed, and the faults found). It
fails when a unit lacks any of its reports, records or results, and on any of
the following:

* a router DRC violation, or a metric that is not a count
* a route log with an error, or without the design report that the route
  step prints only once every net is routed (the flow records no count of
  unrouted or open nets, and its route step stops on either)
* a clock period in the final SDC other than that of
  ``syn/constraints.sdc``
* a port of the final layout without both its minimum and maximum delay at
  the values of ``syn/constraints.sdc``
* a line of the corner report that does not parse, or a path group that is
  not timed for setup and hold at both corners
* a negative setup or hold slack at either corner

Each of these was shown to fail the summary on a doctored copy of the
reports of a finished layout (21 cases), and the summary before these checks
passed 14 of them.

Configuration
-------------

.. list-table:: Flow settings (``syn/config.mk``)
   :header-rows: 1
   :widths: 30 30 40

   * - Setting
     - Value
     - Note
   * - ``PLATFORM``
     - ``asap7``
     -
   * - ``VERILOG_FILES``, ``VERILOG_DEFINES``
     - ``rtl/common/asap7/asap7.f`` and ``rtl/pd_top.f``
     - ``asap7.f`` defines ``PD_ASAP7_MACROS``
   * - ``PD_REDUCED_UNITS``
     - ``pd_hin``, ``pd_rsp``, ``pd_qos``, ``pd_bg``, ``pd_sf``, ``pd_tel``,
       ``pd_rcfg`` and the parts of ``pd_qos`` (``PD_QOS_PARTS``)
     - these designs get ``-D PD_REDUCED``
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``, ``SYNTH_HIERARCHICAL``
     - ``slang``, ``-noabc``, 1
     -
   * - ``ADDER_MAP_FILE``
     - empty
     -
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the nine fakeram7 and three fakeregfile macros the wrappers can tile
     - ``GDS_ALLOW_EMPTY = fake.*``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - WC for synthesis, both for repair and reports
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's NLDM libraries and the macro libraries
     - the macros are characterized at one condition, so both corners use
       the same macro view
   * - ``HOLD_SLACK_MARGIN``
     - 30 ps
     - 50 ps for ``pd_map`` (``PD_HOLD_SLACK_MARGIN_pd_map``), see Timing
       repair
   * - ``CTS_BUF_DISTANCE``
     - 30 um
     - see Timing repair
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40%, 0.55
     - a unit may set its own utilization as
       ``PD_CORE_UTILIZATION_<unit>``, or its die and core as
       ``PD_DIE_AREA_<unit>`` and ``PD_CORE_AREA_<unit>``, keyed by its
       design name. ``pd_qos`` is placed at 60%, ``pd_rsp`` at 30%, and
       ``pd_wds`` and ``pd_dec_rev`` at 20%
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
     - 4 um by 2 um for ``pd_map`` and ``pd_rsp``, 6 um by 2 um for
       ``pd_wds`` (``PD_MACRO_PLACE_HALO_<unit>``)
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/hold_repair.tcl``
     - only for a unit that sets ``PD_MAX_BUFFER_PERCENT_<unit>`` (60 for
       ``pd_wds``), to let timing repair insert buffers up to that share of
       the instances instead of the tool's 20%
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/corners.tcl``
     - writes the worst slack of every path group at each corner to
       ``6_corners.rpt``

Constraints
-----------

.. list-table:: ``syn/constraints.sdc``
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 1875 ps
   * - input delay, maximum and minimum
     - 375 ps and 40 ps on every input but ``clk``
   * - output delay, maximum and minimum
     - 375 ps and -40 ps on every output

Port delays are given relative to the clock arrival at one register clock pin
of the design (``-reference_pin``), because a unit's ports face registers of
the neighbouring units on the same clock tree. Referenced to the ideal clock,
every input would show a hold violation of the full insertion delay once the
clock is propagated. Before clock tree synthesis the reference adds nothing.
The SDC has no timing exception.

RAM mapping
-----------

Every array is held in ``pd_ram_1p`` or ``pd_ram_1r1w``. In simulation and
lint the wrappers hold a behavioural array. When ``PD_ASAP7_MACROS`` is
defined, an array of more than 4,096 bits is tiled onto the platform's macros
and smaller arrays stay in flops. ``pd_ram_1p`` uses the one-port fakeram7
macros and ``pd_ram_1r1w`` the fakeregfile macros, which have a separate read
and write port. The tile modules in ``rtl/common/asap7`` instantiate the
macros by name.

For each array the wrapper picks the macro whose tiling has the smallest total
outline, counting a 2 um halo on every side of each macro. A tiling of more
than four rows is taken only if no other fits, so the row select in front of
the output register never exceeds a four-to-one mux. Columns past the array
width are written with zeros and never read.

The macro read takes one cycle and the wrapper's output register the second,
so the read latency is two cycles in both builds. The macro output is
undefined after a cycle without a read, so the output register loads only in
the cycle after a read and holds its value otherwise, as the behavioural model
does. The row of a read is registered with it to select the tile output.
These two flops carry no reset because the wrappers have no reset port, and
they reach a defined value at the first clock edge.

.. list-table:: Data-path arrays over 4,096 bits at release size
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
     - 256 x 512
     - 2
     - fakeregfile_128x64
     - 2 x 8
   * - ready-list links (``pd_rsp_rbuf``)
     - ``pd_ram_1r1w``
     - 256 x 17
     - 2
     - fakeregfile_128x64
     - 2 x 1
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
   * - reverse ownership table and its copy (``pd_map``)
     - ``pd_ram_1p``
     - 2,048 x 53
     - 2
     - fakeram7_2048x39
     - 1 x 2

The arrays of ``pd_sf``, ``pd_tel``, ``pd_mem`` and the tag trackers are
tiled by the same rule and are not listed here. Synthesis counts 296 macros
in the whole design.

The macros have no simulation view of their own in the platform that matches
their LEF pins, so the testbench uses models in ``dv/models``. The fakeram7
model reads or writes one word per enabled cycle. The fakeregfile model writes
under its bit mask and returns the old word when a read and a write meet on
one address at the same edge, which is the wrapper's documented behaviour.
Both models drive an unknown value after a cycle without a read.

The wrappers are checked by ``make unit-pd_ram`` (behavioural) and ``make
unit-pd_ram_macro`` (tiled onto the models), both in the test command. They
run one testbench over the array sizes of the table, a small array and two
arrays whose depth is not a power of two, against a reference of the contents
and the two-cycle read. The macro build also counts the tiles of each macro
type against the numbers expected from the selection rule.

Synthesis
---------

``make synth`` runs the flow's synthesis of ``pd_top`` and then
``syn/sta.tcl``, which times the netlist unplaced and without wire load at
the WC corner. Reset nets are unbuffered at this point, so recovery and
removal checks are left to layout and only data paths are timed. The hold
figure is taken at BC with an ideal clock before any repair, which layout
does. The summary gives the cell count, the area, the worst setup slack per
path group, the total negative slack, the failing endpoints, the worst hold
slack and the worst paths, and ends with one line per unit, named by its
instance in ``pd_top`` and summed over the instances of a generate loop:
cells, area, worst setup slack, failing endpoints and the start and end of the
worst path ending in the unit. The flow refuses any inferred memory of more
than 4,096 bits that is not a macro.

The figures below are from ``make synth`` on this tree. Yosys took 38
minutes and peaked at 2.9 GB on a shared machine, and the timing step took
about 7 minutes.

.. list-table:: Synthesis of ``pd_top`` (``make synth``)
   :header-rows: 1

   * - Result
     - Value
   * - cells, including RAM macros
     - 1,054,873
   * - RAM macros
     - 296
   * - area
     - 249,851 um2
   * - worst setup slack (WC)
     - 85.0 ps
   * - total negative setup slack
     - 0
   * - worst hold slack (BC, ideal clock)
     - -10.0 ps

The worst setup path runs from a deficit counter of ``pd_qos_dwrr`` through
a class test and a lane arbiter to the grant, and on to the guarantee meter
of a requester, which the grant updates in the same cycle. It crosses the
grant logic and the regulator bank, so the layouts of the parts of
``pd_qos`` do not time it (see Parts of pd_qos). The path from
``apb_pstrb`` to ``apb_pslverr``, which carries the 375 ps input and output
delays, has 159.7 ps. The worst hold slack is on ``axi_bid``, which reaches
the read address of the ``pd_mem`` write-ID table macros with no register
between, and is left to hold repair in layout.

.. list-table:: Units in ``make synth`` (cells and area over all instances, WC setup slack in ps)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
   * - ``pd_qos``
     - 1
     - 101,361
     - 17,981
     - 85.0
     - ``u_grant/u_dwrr`` deficit of requester 0 to ``u_regulators.g_req[1].u_guar/behind``
   * - ``pd_haz``
     - 2
     - 63,490
     - 14,028
     - 312.2
     - ``set_s2[0]`` to ``u_park/slot_tail_q[21]`` (lane 0)
   * - ``pd_sf``
     - 1
     - 170,720
     - 41,387
     - 323.5
     - ``u_trk/st_q[374]`` to ``u_trk/xlt_q[38]``
   * - ``pd_tel``
     - 1
     - 95,575
     - 42,304
     - 325.9
     - ``g_chan[0].u_cm/phase_q`` to the write data of an update-copy RAM macro
   * - ``pd_csr``
     - 1
     - 18,779
     - 2,437
     - 355.9
     - ``apb_pstrb[2]`` to ``wr_data_q[14]``
   * - ``pd_rsp``
     - 1
     - 50,898
     - 16,929
     - 483.5
     - ``g_ndc[1].u_ndc/ptr_q[1]`` to ``g_ndc[1].u_ndc/pend_q[211]``
   * - ``pd_rcfg``
     - 1
     - 73,755
     - 10,064
     - 514.8
     - ``job_pend_q[7]`` to ``u_dmov/mapped_q[6072]``
   * - ``pd_hin``
     - 4
     - 268,444
     - 35,082
     - 590.5
     - ``hin_port_rst`` to ``hin_perr_lost`` (host 3)
   * - ``pd_map``
     - 1
     - 601
     - 27,312
     - 722.2
     - ``u_rcfg/job_pend_q[7]`` to the address of a forward-map macro
   * - ``pd_dec``
     - 4
     - 9,440
     - 1,377
     - 738.5
     - ``u_hin/u_iq/rd_ptr_q[2]`` (host 0) to ``gran_s1[0]``
   * - ``pd_bg``
     - 1
     - 67,718
     - 10,342
     - 830.4
     - ``u_scrub/pace_q[0]`` to ``u_scrub/scrub_passes[9]``
   * - ``pd_mem``
     - 2
     - 107,387
     - 17,308
     - 853.3
     - ``u_sf`` input-queue pointer (lane 1) to the read-ID free list
   * - ``pd_wds``
     - 1
     - 15,871
     - 12,105
     - 869.5
     - ``u_mem/u_wpath/u_wq.rd_ptr_q[0]`` (lane 1) to a store bank macro
   * - ``pd_dec_rev``
     - 3
     - 9,960
     - 1,118
     - 1,023.4
     - ``gran_s1[0]`` to ``way_quot_s2[30]``
   * - ports and reset synchronizers
     - 1
     - 874
     - 79
     - 159.7
     - ``apb_pstrb[2]`` to ``apb_pslverr``

The ``pd_bg`` count is mostly the two scrub data buffers (8 x 512 bits per
channel, at the 4,096-bit limit, so they are flops) and the five error logs.
The ``pd_rcfg`` count is mostly the valid-bit copy of the reverse table kept
for the decoder-move check (8,192 flops). Each sketch row of ``pd_tel`` is
four RAMs of 128 x 130 bits (update, walk and a copy of each), tiled onto
``fakeregfile_128x64`` macros, and the written bits and marks per word are
flops.

Layout
------

Reduced sizes
~~~~~~~~~~~~~

A unit of more than about 50,000 cells after synthesis is laid out with the
smaller tables that ``rtl/include/pd_params.vh`` gives under ``PD_REDUCED``.
The flow configuration adds the define for the units of
``PD_REDUCED_UNITS`` and for nothing else, so ``make synth``, lint and every
simulation keep the release sizes.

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

``PD_REDUCED`` implies ``PD_REDUCED_TRK``, which gives the tracker reduction
alone. Indices keep their release widths, because the request ID, the lane
descriptor and the registers place their fields at fixed positions. A smaller
table is addressed by the low bits of its index, in the width the include
names (``PD_TRK_ADDR_W`` for the tag trackers, six bits at 64 entries, and
``PD_TRK_ENTRY_W`` for the invalidation tracker). Register fields keep the
widths of the specification and read zero in their upper bits, so
``SCRUB_STATUS.IN_FLIGHT`` reaches at most 8 and ``ERRLOG_HEAD.COUNT`` at
most 4.

.. list-table:: Reduced units (``make pnr-<unit> PNR_TARGET=synth``)
   :header-rows: 1

   * - Unit
     - Cells, including RAM macros
     - RAM macros
     - Cells at release (``make synth``)
   * - ``pd_qos``
     - 69,978
     - 16 (``fakeregfile_64x64``)
     - 111,386, before the background buffer was reduced
   * - ``pd_bg``
     - 35,345
     - 0
     - 67,348
   * - ``pd_rsp``
     - 27,688
     - 36 (``fakeregfile_128x64``)
     - not rerun since the ready lists moved into RAM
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

``pd_hin`` came to 34,029 cells with 64 trackers in a synthesis of an
earlier tree. The notes below give what each reduction keeps.

* ``pd_hin`` and ``pd_rsp``. A port with 64 trackers still grants all 32
  request credits, because it grants the smaller of its free queue entries and
  its free trackers. ``pd_rsp`` keeps its 256 read IDs per channel. Each
  read-return buffer is about 6,200 cells besides its 18 macros, of which
  3,309 are the output register and row select of the data RAM, each
  no-data completion set about 2,050, and the host select and output
  registers the remaining 7,000.
* ``pd_qos``. It stays above 50,000 cells, and no setting of the include
  takes it lower, even with empty buffers. The fifteen regulators take 26,985
  of its cells (1,785 for each peak or sustained regulator and 1,827 for each
  guarantee meter) and each host buffer 8,316. About 3,900 cells of a host
  buffer do not depend on its depth: the four prefetched descriptors of each
  lane, which a lane needs to grant one list in every cycle, their muxes and
  the output registers of the two RAM copies. A host buffer of 64 entries
  still holds its descriptors in ``fakeregfile_64x64`` macros. A smaller one
  would fall to flops and grow. The parts of the unit are listed below.
* ``pd_bg``. The two scrub data buffers take 10,875 cells each and the error
  logs 9,024.
* ``pd_sf``. The snoop ID keeps its six bits, and with 8 entries only the low
  three name an entry. A snoop response whose ID is past the last entry is
  judged bad, as one to an entry with no snoop outstanding is. The tracker
  keeps one entry per way of a set, so every way of a set can still wait on
  an eviction. The filter keeps every way and host, and its arrays stay on
  macros. ``PD_SF_PARK_DEPTH`` stays at 64, because the park reservations of
  ``pd_qos`` (16 per host from reset) bound the requests parked in ``pd_haz``
  and ``pd_sf`` together. The two lane halves are about 9,300 cells each,
  mostly pipeline registers and the input queue, the snoop path 8,476, the
  park buffers about 4,450 each and the tracker 4,554.
* ``pd_tel``. A sketch row keeps its 128 words, so each of its four RAMs
  (128 x 34 bits) stays on one macro. The reduced sketch uses the first two
  rows of hash constants and the low 8 bits of each. The latency timestamp
  table of a host covers every tracker index, so it stays a 256-word macro.
  The host counters (about 3,900 cells per host) and the register fields keep
  their size.
* ``pd_rcfg``. The pool block number keeps its 11 bits, but a reduced build
  holds 512 blocks. The tables of ``pd_map`` and the valid-bit copy of
  ``pd_rcfg`` ignore the upper two bits of a block number, so a reduced
  ``pd_top`` aliases pool blocks 512 to 2,047 onto 0 to 511. The decoder
  check (15,304 cells), which no size changes, and the valid-bit copy (14,523
  cells) make up most of the unit.

``pd_haz`` (31,371 cells) is laid out at release size. ``pd_csr_qos`` resets
each host's park reservation to 16, so ``PD_PARK_DEPTH`` cannot drop below
64. ``pd_mem`` (about 50,000 cells per instance) has no parameter that
shrinks it. With ``PD_RD_IDS`` and ``PD_WR_IDS`` at 64
(``+define+PD_REDUCED_IDS``) its ID tables fall under the macro limit and
become flops, which takes one ``pd_mem`` to 69,530 cells, so that define is
not used for layout.

Verilator lint with ``-Wall`` reports the warnings below at the reduced
sizes of the present tree and nothing at release, with ``verilator
--lint-only -Wall --top-module <unit> -f rtl/pd_top.f +define+PD_REDUCED`` on
each unit and on ``pd_top``. Where a narrowed table leaves the upper bits of
an index unread (``pd_hin_free_list``, ``pd_rsp_ndc`` and ``pd_sf_trk``), a
waiver that is elaborated only at the reduced size gives the reason in the
source. slang (``slang --top pd_top -f rtl/pd_top.f -Wextra -DPD_REDUCED``)
reports only the two port truncations of ``pd_map``. Under
``PD_REDUCED_IDS`` the ID tables of ``pd_mem`` and the return buffers of
``pd_rsp`` take the low ``PD_RD_ID_ADDR_W`` or ``PD_WR_ID_ADDR_W`` bits of
each 8-bit ID, and neither tool reports anything on ``pd_top``.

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
   * - every other unit
     - none

The parts of ``pd_qos`` (below) report nothing at either size with the same
command.

Parts of pd_qos
~~~~~~~~~~~~~~~

``pd_qos`` is built from parts that can each be laid out as a design of its
own (``make pnr-<part>``) from the same configuration and SDC, for use where
detailed routing of the whole unit does not fit the machine's memory. The
parts take the reduced sizes of ``pd_qos`` (``PD_QOS_PARTS`` in
``PD_REDUCED_UNITS``), and one host buffer stands for the four. Outside the
parts, ``pd_qos`` holds only the port-reset register (four flops) and the
wiring between them.

.. list-table:: Parts of ``pd_qos`` at the reduced size (``make pnr-<part> PNR_TARGET=synth``)
   :header-rows: 1

   * - Part
     - Contents
     - Instances in ``pd_qos``
     - Cells, including RAM macros
     - RAM macros
   * - ``pd_qos_buf``
     - one host request buffer
     - 4
     - 8,333
     - 4 (``fakeregfile_64x64``)
   * - ``pd_qos_regulators``
     - the peak and sustained regulators and the guarantee meter of every
       requester
     - 1
     - 25,595
     - 0
   * - ``pd_qos_grant``
     - caps, park counts, eligibility, the lane arbiters, the deficit
       counters, the grant outputs and the load indicator
     - 1
     - 7,619
     - 0
   * - ``pd_qos_bg_buf``
     - the background request buffer
     - 1
     - 4,365
     - 0

Synthesis does not map a module to the same number of cells in every
design. Before the class vectors were added, the grant logic came to 4,210
cells inside ``pd_qos`` against 5,208 alone, and a peak or sustained
regulator to 1,785 against 1,625.

A part laid out alone is timed at its ports against the input and output
delays of the SDC, not against the logic of the part on the other side. Two
kinds of path cross parts within one cycle: the list heads of a buffer
(``head_rdy`` and ``head_desc``) through eligibility and the lane arbiters of
``pd_qos_grant``, and the grants (``gnt`` and ``gnt_cnt``) of
``pd_qos_grant`` into the buffer pops and the regulator updates. The worst
path of ``pd_qos`` in ``make synth`` runs from the read pointer of a buffer
through the arbiters to a guarantee meter and crosses three parts. Such
paths are timed whole only by ``make synth`` and by a layout of the whole
unit.

.. list-table:: Layouts of the parts of ``pd_qos`` (``make pnr-<part> FLOW_CORES=2``)
   :header-rows: 1

   * - Part
     - Cells
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Minutes
   * - ``pd_qos_grant``
     - 9,573
     - 0
     - 238.9
     - 33.8
     - 741.4
     - 27.2
     - 21
   * - ``pd_qos_bg_buf``
     - 4,725
     - 0
     - 742.2
     - 37.2
     - 1,145.2
     - 37.9
     - 30
   * - ``pd_qos_buf``
     - 9,707
     - 0
     - 616.1
     - 46.2
     - 1,199.0
     - 30.6
     - 47

The parts were laid out on two cores shared with other runs, and detailed
routing peaked at 2.1, 3.0 and 3.9 GB for ``pd_qos_bg_buf``, ``pd_qos_grant``
and ``pd_qos_buf``. The worst setup path of ``pd_qos_grant`` runs from a
registered weight term through a class test of the deficit counters and a
lane arbiter to ``gnt_cnt`` and its 375 ps output delay. The buffer part holds its 4 RAM macros.
``pd_qos_regulators`` (25,595 cells after synthesis) has not been laid out.

Background buffer
~~~~~~~~~~~~~~~~~

In a synthesis of the previous tree (``make pnr-pd_qos PNR_TARGET=synth``,
75,521 cells) the background buffer took 11,233 cells at 8 entries, more
than a host buffer of 64 entries (8,266). It was then an instance of
``pd_qos_buf``. Its two descriptor copies (8 x 70 bits each) are below the
4,096-bit macro limit, so they fell to flops, each with the read register of
the flop array and the output register of the wrapper, 1,400 flops in all.
The four prefetch slots of each lane added 560 flops, and the write enables
and read muxes of both kept most of the remaining cells. A host buffer holds
its copies in macros and pays only for the prefetch slots.

The background requester needs none of that. It takes at most one grant a
cycle over both channels (Arbitration and quality of service, and Sanitize,
in the specification), and ``pd_bg`` sends at most one request a cycle, so
each lane list must give up at most one head a cycle, and a flop array has
no read latency to hide. ``pd_qos_bg_buf`` keeps one array of descriptors
and links in flops and a head pointer per lane list, and reads each head
descriptor directly. It keeps the depth (8 reduced, 32 at release), and its
head and backlog outputs are the same as before in every cycle, because the
prefetch of the old buffer never left a lane without its head. It takes
4,365 cells at 8 entries (584 data flops), and ``pd_qos`` fell from 75,521
to 69,978 cells. ``make unit-pd_qos`` on seeds 1 to 4 and the nine QoS,
share, sanitize and scrub tests of the top-level list (``perf_throughput``,
``perf_share``, ``perf_guarantee``, ``qos_reg``, ``qos_oversub``,
``qos_oversub_san``, ``qos_guar_below``, ``san_share`` and ``scrub_share``)
print the same results as before the change.

Timing repair
~~~~~~~~~~~~~

Hold is repaired by the flow's ``repair_timing`` after clock tree synthesis
and again after global routing. Both corners are loaded as scenes, and the
repair works on the worse slack of the two at every endpoint, which for hold
is BC. The repair works from estimated parasitics, and the hold slack on the
wires extracted after detailed routing comes out up to about 30 ps lower, so
hold is repaired with a margin of 30 ps (``HOLD_SLACK_MARGIN``), and with
50 ps in ``pd_map`` (see Results).

Clock buffers are placed at most 30 um apart (``CTS_BUF_DISTANCE``). Without
that limit the leaf buffers in the narrow channels between the RAM macros of
``pd_map`` sit at the end of unbuffered wires of about 110 um, neighbouring
leaves differ by about 115 ps at BC, and the hold buffers that repair needs
cannot be placed legally in the channel.

Results
~~~~~~~

Every layout below was made with the configuration and the SDC above, on a
machine shared with other builds, so the run times are long and vary. The
layouts of ``pd_dec`` and ``pd_rcfg`` were made before their
ports took named widths, which leaves their logic unchanged (the elaborated
design is identical). Slack is in ps. The figures of a passing unit
are the fields of ``syn/pnr_summary.sh``. The figures of a unit taken through
global routing only are the cells, macros and worst setup and hold slack of
the flow's global-route report, which are estimates. That report gives one
worst setup and one worst hold slack, and the table places them in the WC
setup and BC hold columns, the corners at which every passing unit has its
worst slack. The router DRC column counts the violations left after detailed
routing.

.. list-table:: Layout of every unit
   :header-rows: 1
   :widths: 9 14 7 5 5 7 7 7 7 32

   * - Unit
     - Size
     - Cells
     - Macros
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - State
   * - ``pd_dec``
     - release
     - 3,002
     - 0
     - 0
     - 655.4
     - 31.6
     - 1,113.4
     - 28.0
     - passes (``make pnr-pd_dec``)
   * - ``pd_dec_rev``
     - release
     - 4,457
     - 0
     - 0
     - 378.4
     - 32.2
     - 950.7
     - 29.8
     - passes (``make pnr-pd_dec_rev``)
   * - ``pd_csr``
     - release
     - 24,180
     - 0
     - 0
     - 44.4
     - 34.0
     - 645.4
     - 26.4
     - passes (``make pnr-pd_csr``)
   * - ``pd_map``
     - release
     - 20,648
     - 8
     - 0
     - 886.0
     - 34.9
     - 1,024.6
     - 8.5
     - passes (``make pnr-pd_map``)
   * - ``pd_rcfg``
     - reduced (``PD_BLOCKS`` 512)
     - 44,564
     - 0
     - 0
     - 171.8
     - 40.6
     - 839.2
     - 26.6
     - passes (``make pnr-pd_rcfg``)
   * - ``pd_haz``
     - release
     - 35,398
     - 10
     - 0
     - 30.5
     - 57.0
     - 805.5
     - 29.1
     - passes (``make pnr-pd_haz``)
   * - ``pd_bg``
     - reduced (``PD_QBUF_BG_DEPTH`` 8, ``PD_SCRUB_SLOTS`` 4,
       ``PD_ERRLOG_DEPTH`` 4, ``PD_ERRLOG_CAPQ_DEPTH`` 2)
     - 40,577
     - 0
     - 0
     - 375.7
     - 43.1
     - 934.2
     - 26.2
     - passes (``make pnr-pd_bg``)
   * - ``pd_tel``
     - reduced (``PD_TEL_ROWS`` 2, ``PD_TEL_LANES`` 2)
     - 50,021
     - 24
     - 0
     - 252.3
     - 26.5
     - 1,139.3
     - 24.1
     - passes (``make pnr-pd_tel``)
   * - ``pd_sf``
     - reduced (``PD_TRK_ENTRIES`` 8, ``PD_SF_SETS`` 256)
     - 55,370
     - 20
     - 0
     - 141.6
     - 39.4
     - 815.3
     - 27.6
     - passes (``make pnr-pd_sf``)
   * - ``pd_qos``
     - reduced (``PD_QBUF_DEPTH`` 64, ``PD_QBUF_BG_DEPTH`` 8)
     - 79,841 (after global routing)
     - 16
     - not routed
     - 4.5 (after global routing)
     -
     -
     - 30.0 (after global routing)
     - detailed routing stopped in its first pass (``make pnr-pd_qos
       FLOW_CORES=4``), a listed miss
   * - ``pd_hin``
     - reduced (``PD_TRK_DEPTH`` 64, ``PD_QBUF_DEPTH`` 64)
     - 36,127
     - 0
     - 0
     - 403.8
     - 48.7
     - 751.9
     - 25.7
     - passes (``make pnr-pd_hin``)
   * - ``pd_rsp``
     - reduced (``PD_TRK_DEPTH`` 64)
     - 57,174
     - 36
     - 0
     - 60.9
     - 29.4
     - 750.1
     - 16.0
     - passes (``make pnr-pd_rsp``)
   * - ``pd_wds``
     - release
     - 47,524 (after global routing)
     - 36
     - not routed
     - 432.8 (after global routing)
     -
     -
     - 31.3 (after global routing)
     - routed globally, detailed routing not run, a listed miss
   * - ``pd_mem``
     - release
     - 59,028
     - 4
     - 0
     - 416.2
     - 47.1
     - 951.0
     - 23.6
     - passes (``make pnr-pd_mem``)

``pd_mem`` was laid out from the RTL of this tree on four cores in 61
minutes. Detailed routing took 40 minutes at a peak of 17.8 GB, with 12,290
violations after the first pass and none after the fifth. The steps before
detailed routing took about 16 minutes and less than 2 GB.

``pd_sf`` was laid out with its two snoop translation pipes, from the RTL
before the pool-line function of ``pd_sf_snp`` was declared automatic. That
keyword only keeps the function's two calls from sharing static storage in
elaboration, and a Yosys equivalence check of the two versions of
``pd_sf_snp`` (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` after
``proc``, ``flatten`` and ``memory_map``) proved them equal at the reduced
size. The steps up to global routing took 56 minutes on three shared cores
(``PNR_TARGET=grt``), and the rest 84 minutes on six, resumed from the
globally routed design. Detailed routing took 77 minutes at a peak of
20.3 GB, with 12,913 violations after the first pass, 1,730, 999, 22 and 2
after the next four and none after the sixth. The unit grew from 50,920 to
55,370 cells.

The twelve passing units have no router DRC violation and no negative slack at
either corner. Earlier runs took 72 (``pd_dec``), 124 (``pd_csr``) and 228
(``pd_rcfg``) minutes on two cores. The ``pd_rcfg`` run
resumed from the placed and globally routed design of an earlier run of the
same RTL, whose steps up to global routing took 73 minutes more. The layouts
made before the summary checked the route log, the clock period, the port
delays and the path groups of every corner were judged by the checks that
came before, and their build folders were not kept, so only ``pd_dec_rev`` and
``pd_rsp`` have been judged by the present summary. Apart from the port widths named
above, which leave the logic unchanged, no RTL has changed since those
layouts.

``pd_tel`` was laid out from the RTL of this tree. Its steps up to global
routing took 38 minutes on eight shared cores (global routing 24 of them).
Detailed routing with eight threads was stopped by the machine's
out-of-memory killer at 19.2 GB in its second pass. The run was resumed from
the globally routed design with four threads (``FLOW_CORES=4``), and detailed
routing then took 55 minutes at a peak of 17.9 GB, with 10,581 violations
after the first pass, 1,087 after the second and none after the eighth. The
summary line gives the 59 minutes of the resumed run.

``pd_csr`` was laid out again from the RTL of this tree, with the
``PERR_LOG`` room on a pop and the reset values of ``QOS_LOAD_THR``. The
steps up to global routing took 10 minutes on two cores, and the rest 16
minutes on five, of which detailed routing took 14 minutes at a peak of
7.5 GB, with 5,566 violations after the first pass and none after the
fifth.

``pd_hin`` was laid out from the RTL of this tree on four cores shared with
two other layout runs, in 82 minutes. Detailed routing took 64 minutes at a
peak of 11.5 GB, with 9,560 violations after the first pass, 1,202 after the
second and none after the seventh.

``pd_qos`` has no finished layout. Two runs of an earlier RTL at 40% core
utilization were stopped by the machine's out-of-memory killer in the first
pass of detailed routing, so the unit is placed at 60%
(``PD_CORE_UTILIZATION_pd_qos``), which gives it two thirds of the core area
that 40% would. Global placement raises its target density from 0.55 to 0.68
by itself. Detailed placement once left a flop beside a macro unplaced in the
default search window, so the configuration doubles that window for this
unit. ``make pnr-pd_qos FLOW_CORES=4`` on this tree took synthesis (5
minutes), placement (about 25), clock tree synthesis (9) and global routing
(33) to a die of 149.8 um by 149.8 um with 79,841 instances and the 16
macros. The slack estimated after global routing is 4.5 ps of setup and
30.0 ps of hold. The worst setup path runs from a deficit term of
``pd_qos_dwrr`` (``two_less_q``) to a sustained regulator
(``g_req[2].u_sust/slack_q``), the path that crosses the parts of the unit
and is also the worst of ``make synth``. Detailed routing with four threads
reached 80% of its first pass in 32 minutes at 17.8 GB, with 10,184
violations, and was then stopped, because the machine's memory could not
hold it beside the routing of ``pd_rsp``. Whether the unit routes within
24 GB, and whether its setup slack stays positive on the routed wires, is
therefore not known.

``pd_rsp`` is 27,688 cells with 36 RAM macros after synthesis at its reduced
size, below the 50,000 cells past which a unit is split, so it is laid out
as one design. Each read-return buffer (``pd_rsp_rbuf``) holds 18
``fakeregfile_128x64`` macros and about 6,200 cells. Every pin of these
macros is on its left edge, and the platform cuts the placement rows 2 um
around every macro. The unit's read-data inputs (``mem_r_data``, 40 ps
minimum input delay) reach the write-data pins of the data RAM with no
register between, against the macros' 50 ps hold time, so hold repair after
clock tree synthesis puts a buffer or more on nearly every one of those
pins. With the default halo of 2 um two macros whose edges face leave no
row between them, and detailed placement found no site for some of those
buffers, at 40% and at 30% utilization alike. The unit therefore places its
macros with a halo of 4 um across the pin edge at 30% utilization
(``PD_MACRO_PLACE_HALO_pd_rsp``, ``PD_CORE_UTILIZATION_pd_rsp``), which
leaves at least 4 um of rows between facing macros on a die of 218.5 um. A
halo of 6 um at 40% left the macro placer no tiling. Clock tree synthesis
then inserted 3,401 hold buffers for 3,236 failing endpoints and placed them
all, and global routing inserted 646 more. The setup slack estimated after
global routing is 1.2 ps, on the path from ``hin_dc_cdt_ok[3]`` (375 ps
input delay) through the host select and the front count of a ready list to
the read address of a data RAM macro. The
steps up to global routing took 68 minutes on two shared cores, synthesis
included, with the halo and utilization of this configuration given on the
command line. Detailed routing with four threads, resumed from the globally
routed design (``make pnr-pd_rsp FLOW_CORES=4``), took 116 minutes at a peak
of 24.2 GB, with 10,644 violations after the first pass, 1,427 after the
second and none after the eighth, and the unit passes with 60.9 ps of setup
slack at WC and 16.0 ps of hold slack at BC. The summary line gives the 123
minutes of the resumed run.

``pd_wds`` is laid out at release size. Each of its four banks is 128 x 576
bits on nine ``fakeregfile_128x64`` macros, and all 2,304 write-data pins of
the 36 macros are driven from the unit's ports. It is spaced like ``pd_rsp``,
with a 6 um halo, at 20% utilization, a die of 248.0 um. Clock tree synthesis
builds the macro clock pins a tree of their own, whose clock at BC arrives up
to about 120 ps after the register clock pin that the port delays are taken
from, so before repair 2,182 macro pins fail hold by up to 112.5 ps against
the 30 ps margin. The tool's hold repair stops at a buffer count of 20% of the
instances, which it reached at 7,320 buffers with 41.2 ps still to repair.
``syn/hold_repair.tcl`` raises that count for a unit that sets
``PD_MAX_BUFFER_PERCENT_<unit>``, 60% for ``pd_wds``, and clock tree synthesis
then repaired every endpoint to the margin with 10,864 buffers. It changes how
many buffers repair may insert, not what is checked. Other settings of clock
tree synthesis (macro clusters of two and four sinks at 30 um and 20 um,
balanced levels, buffers every 15 um, register clusters of ten sinks at 25 um)
left the skew between 140 and 235 ps, and without the macro insertion delay it
grew to 319 ps. Global routing then inserted 7 more hold buffers and estimates
432.8 ps of setup and 31.3 ps of hold slack with 47,524 instances. Its
detailed routing has not been run, because it could not share the machine's
memory with that of ``pd_rsp``, so ``pd_wds`` has no finished layout. The run
reached global routing from the settings of this tree, with the buffer count
given on the command line through a file of the same effect as
``syn/hold_repair.tcl``.

``pd_dec_rev`` takes the decoder settings of every host, 1,365 ports on a
unit of 4,457 cells, so its die is sized for its pins at 20% utilization
(``PD_CORE_UTILIZATION_pd_dec_rev``), 44.5 um on a side. It was laid out from
the RTL of this tree on one core. The steps after synthesis took 38 minutes,
and detailed routing peaked at 2.6 GB.

``pd_bg`` was laid out from the RTL of this tree on five shared cores in 63
minutes. Detailed routing took 42 minutes at a peak of 14.2 GB, with 8,092
violations after the first pass, 651 after the second and none after the
fifth.

``pd_csr`` has little setup margin at WC. Its worst path runs from the
registered APB request through the cap-sum check of ``pd_csr_qos`` to
``apb_pslverr``, which carries the 375 ps input and output delays, so a
change to the QoS refusal logic needs a new layout.

``pd_map`` has eight macros, the four forward maps and two for each copy of
the reverse table, which the macro placer sets in one row along the bottom of
a 263.7 um die. They are placed with a 4 um halo
(``PD_MACRO_PLACE_HALO_pd_map``), and the platform cuts the rows 2 um around
every macro, so the channels between them hold placement sites for the clock
buffers that clock tree synthesis puts there. The configuration also sets
``PD_MACRO_BLOCKAGE_HALO_pd_map``, which the flow reads but does not apply.
The write-data pins of the reverse table copies
are reached from ``rcfg_rev_wdata`` (40 ps minimum input delay) through an
input buffer alone, and their hold slack after routing comes out up to about
35 ps below the estimate that repair works to, so the unit is repaired with a
hold margin of 50 ps (``PD_HOLD_SLACK_MARGIN_pd_map``). It was laid out from
the RTL of this tree on four cores in 28 minutes. Detailed routing took 20
minutes at a peak of 11.8 GB, with 807 violations after the first pass and
none after the sixth, because the core is sized from the area of the macros
at 40% utilization and the router's time and memory follow the area of the
die more than its cells. ``pd_rcfg`` needed seven passes and peaked at 13.0 GB.

``pd_haz`` was laid out at release size from the RTL of this tree on four
cores shared with other builds, in 229 minutes. Two earlier runs had been
stopped in the first detailed-routing pass. Detailed routing took 199 minutes
at a peak of 14.0 GB, with 14,754 violations after the first pass, 4,029
after the second, 3,382 after the third, 255 after the fourth and none after
the eighth. The steps before it took about 30 minutes and less than 1.4 GB.

``pd_qos`` and ``pd_wds`` are listed misses. A unit run takes one
to six hours on two to four shared cores here, and detailed routing of a unit
of 35,000 cells or more, or of a unit with many macros, needs 10 to 22 GB, so
only one such unit routes at a time on this machine. The logs of the finished
runs show where the time goes: the router re-routes every net in its first
three passes whatever the number of violations (79 of the 84 routing minutes
of ``pd_csr``), and pin access runs twice (17% of the ``pd_csr`` run). The
macro halo of 2 um leaves channels of 4 to 6 um between facing pin edges of
the RAM macros of ``pd_haz``, which the platform's 2 um row cut leaves with
few or no rows.

Reduced builds in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench takes every table size from the include, so it
builds at release size and with ``PD_REDUCED``. ``make test-reduced`` builds
it with ``+define+PD_REDUCED`` in its own folder and runs
``dv/tests/reduced_tests.txt``. At the reduced size the reference model
folds a block number onto the 512 entries a table holds, the sketch model
uses the first two rows and the low bits of each hash constant, and a map
command that names a block of 512 or more fails the test, so no test aliases
a block without saying so. The release tests that the reduced list leaves
out are named in it with their reason. They need more than 64 requests in
flight per port (the throughput and share targets, which reach 0.8655 and a
window deviation of about 0.97 at the reduced size, and the tests that fill
a port), 8-entry error logs, block 512, the 2,048-cycle initialization sweep
or independent hash bits, or aim an eviction at a request in a way that the
256-set filter does not reproduce.

.. list-table:: Simulation at reduced sizes
   :header-rows: 1

   * - Run
     - Size
     - Tree
     - Result
   * - ``make test-reduced``
     - ``PD_REDUCED``
     - present
     - 90 of 90 tests pass on the seeds of the release list. Idle latency 22
       and 24 cycles, p99 ratio 1.0211, guarantee share 0.2521, release and
       dirty add 0.2104 and 0.2107 of their bound
   * - ``make unit-pd_sf_reduced`` (in the test command)
     - ``PD_REDUCED``
     - present
     - passes, seeds 1 and 11
   * - ``make unit-pd_mem_ids`` (in the test command)
     - ``PD_REDUCED_IDS``
     - present
     - passes, seeds 1 to 3, with exactly 64 reads and 64 writes in flight
   * - the ``pd_qos`` bench built with ``+define+PD_REDUCED`` by hand
     - ``PD_REDUCED``
     - present
     - passes, seed 1
   * - the ``pd_bg`` and ``pd_bg_log`` benches built with
       ``+define+PD_REDUCED`` by hand
     - ``PD_REDUCED``
     - earlier, with the present RTL of the two units
     - pass, seed 1
   * - top-level ``smoke`` 1, ``all_hosts`` 2, ``random_bp`` 3,
       ``port_reset`` 9 and ``write_flood`` 11
     - ``PD_REDUCED_TRK`` only
     - earlier, before the other units had reduced sizes
     - pass, with the bound checkers left out, several of which count 256
       trackers
   * - top-level ``smoke`` 1, ``all_hosts`` 2 and 24, ``random_bp`` 3 and
       ``write_flood`` 11 and 101, in a build made with ``make top-sim
       BUILD=<dir> VERILATOR="verilator +define+PD_REDUCED_IDS"``
     - ``PD_REDUCED_IDS`` only
     - earlier, before the table address widths
     - pass (3,470, 195,083, 189,480, 142,329, 53,356 and 53,356 checks)

The ``pd_tel`` and ``pd_csr`` testbenches model the release sketch and the
2,048-block tables and run at release size only.

Gate-level checks
-----------------

Method
~~~~~~

``make gate`` runs two checks on ``pd_top`` synthesized with the tracker
reduction alone (``PD_REDUCED_TRK``, 64 trackers per port) by ``make
gate-netlist``. ``make gate-netlist`` always synthesizes again. The checks
reuse the netlist in ``build/gate/flow`` and synthesize only where it is
missing or older than the RTL. A netlist built elsewhere is named with
``GATE_NETLIST`` and used as it is.

Neither simulator copes with the cell instances of a netlist this size.
Verilator spends most of its time inlining them, and that time grows faster
than the cell count (5.5 minutes for 148,000 cells against 12 s for 18,500).
Icarus needs about 250 MB to elaborate 18,500 cells with the platform's
models, about 11 GB for the whole netlist. Before either check,
``dv/gate/inline_cells.py`` therefore writes a copy of the netlist
(``build/gate/netlist/pd_top.v``) in which every standard cell is replaced by
its logic. A combinational cell becomes a continuous assignment built from the
primitive gates of its platform model. Flops become always blocks with their
Liberty functions, in which an unknown set or reset gives an unknown state.
An edge to or from x on the clock counts as a clean edge, which does not
matter here because both checks drive a known clock. Flops that share a
clock, set and reset share one block, which Icarus runs about ten times
faster than one block per flop. RAM macros and the netlist's own modules stay
as instances, and a cell of any other kind stops the script.

``make gate-cells`` compares the inlined logic of each of the 169
combinational cells with its platform model on every combination of 0, 1 and
x at its inputs, and both checks depend on it. The flop model was compared by
hand with the platform's flop tables.

``make gate-sim`` builds the top-level testbench in Verilator around the
inlined netlist, with the same scoreboard, reference model and AXI memory as
the RTL tests, and runs one test. The RAM macros use the testbench models.
Verilator stops before the C++ compile, which it would otherwise hold about
7 GB through. The C++ is compiled without optimization, which halves the
compile time, and file by file, because the default grouping into two files
of about 100 MB each takes the compiler past 2 GB apiece. The bound checkers
are left out because the modules they bind to are gone from the netlist. The
testbench backdoor that frees the pool after initialization writes the state
field in the model of the first macro tile of the reverse table
(``PD_GATE``).

``make gate-reset`` runs the inlined netlist in Icarus with plain Verilog
views of the RAM macros (``dv/gate/gate_macros.v``), whose output is unknown
after a cycle without a read. Every flop starts at X. The harness
(``dv/gate/tb_gate_reset.v``) holds every input idle and known, asserts
``rst_n`` and ``host_rst_n`` for 16 cycles, releases the ports 8 cycles after
``rst_n``, and for ``GATE_CYCLES`` cycles after ``rst_n`` rises checks on
every falling edge that each of the following is 0 or 1: ``host_ready``,
``pd_cdt_req``, ``pd_cdt_wd``, ``pd_cdt_snp_rsp``, ``host_ndc_vld``,
``host_dc_vld``, ``host_snp_vld``, ``axi_awvalid``, ``axi_wvalid``,
``axi_bready``, ``axi_arvalid``, ``axi_rready``, ``apb_pready``, ``irq_host``
and ``irq_fm``. It also fails if ``host_ready`` has not risen on every port
by the end, which takes about 2,050 cycles for the initialization sweep.

Results
~~~~~~~

The netlist was synthesized by ``make gate-netlist`` from the RTL of this
tree. Yosys took 46 minutes and peaked at 2.5 GB on a machine shared with
other builds, and each check was run after it, one at a time.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Target
     - Design
     - Result
   * - ``make gate-netlist``
     - ``pd_top`` with ``PD_REDUCED_TRK``
     - 900,923 cells including 296 RAM macros, 228,277 um2, of which
       ``dv/gate/inline_cells.py`` inlined 760,649 combinational cells and
       139,978 flops
   * - ``make gate-cells``
     - the 169 combinational cells of the platform
     - passes, no difference on any of the 19,683 input combinations
   * - ``make gate-sim``
     - the netlist in Verilator
     - passes ``smoke`` with seed 1, 3,107 checks and none failed over 8,858
       cycles. About 15 minutes in all
   * - ``make gate-reset``
     - the netlist in Icarus
     - passes, 56 control outputs known in each of 3,000 cycles after reset,
       ``host_ready`` on every port from cycle 2,051. About 6 minutes in all

No other test or seed has run at gate level on this netlist, and the
release-size netlist of ``make synth`` has not been checked.

The checks were shown to fail by hand. The reset harness run on the RTL with
the reset left out found the AXI valids, ``apb_pready`` and the interrupts
unknown in all 100 cycles checked and reported a failure. The inlining was
compared on the flow netlist of ``pd_csr`` (18,546 cells): in Icarus the
inlined copy and the netlist with the platform's cell models, started from X
side by side, gave the same 0, 1 or x on every output in each of 3,000 cycles
of random inputs with a reset pulse every 97 cycles. The ``pd_csr`` unit
testbench passes on that inlined netlist in Verilator with seeds 1, 2 and 3,
and with one gate feeding ``apb_prdata[3]`` changed from AND to OR, 1,639 of
its checks fail.
