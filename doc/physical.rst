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
``pd_csr``, ``pd_rcfg``, ``pd_bg`` and ``pd_tel``, each as its own design (``DESIGN_NAME``) in
``build/pnr/<unit>``. ``PNR_UNITS`` selects a subset and ``FLOW_CORES`` the
number of cores. After the final report the flow records the worst slack of
each path group at both corners in ``6_corners.rpt``. ``syn/pnr_summary.sh``
then prints one line per unit and fails if a unit has no final report, a
router DRC violation, or a negative slack at either corner.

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

Results
-------

Synthesis
~~~~~~~~~

The figures below are from ``make synth`` on the whole design, with patrol
scrub and the error logs. Two later changes are not in this run: the hold of
the park buffer's pick while a scrub write-back waits (one flop and one gate
per lane) and the removal of a redundant read-data mask in ``pd_bg_log``.
Yosys took 46 minutes (about 41 minutes of processor time, ABC most of it) on
a machine shared with other builds and peaked at 2.6 GB. Timing is met at WC
with 152.9 ps to spare.

.. list-table:: Synthesis of ``pd_top`` (``make synth``)
   :header-rows: 1

   * - Result
     - Value
   * - cells, including RAM macros
     - 994,545
   * - RAM macros
     - 262
   * - area
     - 227,907 um2, of which about 90,100 um2 macros and 58,400 um2 flops
   * - worst setup slack (WC)
     - 152.9 ps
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
     - 136,314
     - 38,354
     - 181.5
     - lane 1 input-queue pointer to the read address of a filter RAM macro
   * - ``pd_rsp``
     - 1
     - 90,823
     - 22,484
     - 210.9
     - ``u_hin/hin_port_rst`` (host 2) to ``g_buf[1].u_rbuf/head_q[0]``
   * - ``pd_haz``
     - 2
     - 63,255
     - 13,961
     - 314.3
     - ``set_s2[6]`` to ``u_park/slot_next_q[0]`` (lane 0)
   * - ``pd_qos``
     - 1
     - 111,356
     - 19,601
     - 374.9
     - ``g_req[0].u_buf/rd_q[1]`` to ``g_req[1].u_guar/behind``
   * - ``pd_tel``
     - 1
     - 31,296
     - 24,490
     - 475.4
     - ``g_chan[0].u_cm/phase_q`` to ``wr1_word_q[50]``
   * - ``pd_csr``
     - 1
     - 18,632
     - 2,411
     - 509.3
     - ``req_q[0]`` to ``last_err_q[2]``
   * - ``pd_hin``
     - 4
     - 268,309
     - 35,069
     - 559.7
     - ``hin_port_rst`` to ``hin_perr_lost`` (host 0)
   * - ``pd_rcfg``
     - 1
     - 73,866
     - 10,094
     - 561.2
     - ``job_pend_q[4]`` to ``u_dmov/mapped_q[7992]``
   * - ``pd_map``
     - 1
     - 545
     - 20,519
     - 734.3
     - ``u_rcfg/job_pend_q[4]`` to the address of a forward-map macro
   * - ``pd_dec``
     - 4
     - 9,496
     - 1,376
     - 755.1
     - ``u_hin/u_iq/rd_ptr_q[2]`` (host 0) to ``off_hi_s1[0]``
   * - ``pd_bg``
     - 1
     - 67,579
     - 10,317
     - 781.2
     - ``u_scrub/pace_q[0]`` to ``u_scrub/scrub_passes[5]``
   * - ``pd_mem``
     - 2
     - 100,408
     - 16,325
     - 796.2
     - ``u_sf`` input-queue pointer (lane 1) to the read-ID free list
   * - ``pd_wds``
     - 1
     - 15,341
     - 12,100
     - 864.7
     - ``u_mem/u_wpath/u_wq.rd_ptr_q[0]`` (lane 0) to ``g_bank[3].u_bank.array_rvld``
   * - ``pd_dec_rev``
     - 2
     - 6,640
     - 745
     - 1,023.4
     - ``gran_s1[0]`` to ``way_quot_s2[30]``
   * - ports and reset synchronizers
     - 1
     - 685
     - 62
     - 152.9
     - ``u_csr/req_q[0]`` to ``apb_pslverr``

The ``pd_bg`` count is mostly the two scrub data buffers (8 x 512 bits per
channel, at the 4,096-bit limit, so they are flops) and the five error logs.
The ``pd_rcfg`` count is mostly the valid-bit copy of the reverse table kept
for the decoder-move check (8,192 flops). The four sketch rows per channel of
``pd_tel`` (1,024 x 17 bits each) are tiled onto ``fakeregfile_128x64``
macros.

Four earlier runs led here. The first, on the design before the snoop filter, missed
by 358.9 ps over 919 endpoints, every one from the APB address through the
register decode of ``pd_csr`` into the QoS setting registers and the
read-data mux. The address is now decoded in the setup phase and writes are
applied a cycle later. The second, with the snoop filter, missed by 12.2 ps on
eight endpoints, the tracker-index register of the channel-1 read-return
buffer. That path ran from a port's registered reset flag through the
data-credit check of the host select, the two round-robin picks of the
buffers, the head of the chosen host's ready list and the 256-way read of the
tracker-index table. The index is now read a cycle later, from the registered
read ID. The third run, before the background and telemetry units, met with
172.3 ps to spare (834,146 cells), and the fourth, with every unit but scrub
and the error logs, with 146.3 ps (920,163 cells).

The worst hold slack at BC, -10.0 ps with an ideal clock, is on ``axi_bid``,
which reaches the read address of the ``pd_mem`` write-ID table macros
(fakeregfile_128x64) with no register between. Hold repair in layout adds the
delay.

Layout
~~~~~~

.. list-table:: Unit layout (``make pnr-<unit>``), slack in ps
   :header-rows: 1

   * - Unit
     - Cores
     - Cells
     - Macros
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``pd_dec``
     - 2
     - 3,002
     - 0
     - 0
     - 655.4
     - 31.6
     - 1,113.4
     - 28.0
   * - ``pd_map``
     - 3
     - 10,186
     - 6
     - 0
     - 971.0
     - 14.8
     - 1,084.8
     - 1.4

``pd_dec`` passes with the present SDC, 94 hold buffers and parasitics
extracted by OpenRCX. It took 37 minutes on two cores of a machine shared with
other builds.

``pd_map`` (six fakeram7_2048x39 tiles), as it was before the snoop filter was
added, passes with the present SDC, but with only 1.4 ps of hold slack at BC. Repair left every endpoint at least 30 ps
above zero on the global-route estimate (950 hold buffers after clock tree
synthesis and 156 after global routing), and the extracted wires took almost
all of that margin. Its detailed router needed 10.2 GB and 72 minutes on three
cores of a shared machine. No other unit has been laid out with the present
SDC.
