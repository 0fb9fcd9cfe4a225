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
     - WC (SS libraries) for synthesis and repair, WC and BC (FF) reported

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
(the five worst paths in full). It fails when a step fails or a section of
the summary is missing. The flow refuses any inferred memory of more than
4,096 bits that is not a macro.

Layout
------

``make pnr`` runs the flow to the end for each of ``pd_dec``, ``pd_qos``,
``pd_haz``, ``pd_hin``, ``pd_rsp``, ``pd_mem``, ``pd_map``, ``pd_csr`` and
``pd_rcfg``, each as its own design (``DESIGN_NAME``) in
``build/pnr/<unit>``. ``PNR_UNITS`` selects a subset and ``FLOW_CORES`` the
number of cores. After the final report the flow records the worst slack of
each path group at both corners in ``6_corners.rpt``. ``syn/pnr_summary.sh``
then prints one line per unit and fails if a unit has no final report, a
router DRC violation, or a negative slack at either corner.

The core utilization is 40% with a placement density of 0.55 and a macro halo
of 2 um.

Results
-------

Only the runs below were made. No other unit has been laid out yet.

.. list-table:: Unit layout (``make pnr-<unit>``, 2 cores), slack in ps
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``pd_dec``
     - 3,334
     - 0
     - 0
     - 661.3
     - 10.5
     - 1,119.0
     - 17.5
   * - ``pd_map``
     - 7,742
     - 6
     - 0
     - 1,095.9
     - 0.0
     - 1,125.0
     - -26.4

``pd_dec`` was routed with no router DRC violation and no negative slack at
either corner, with parasitics extracted by OpenRCX. That run used port delays
referenced to the ideal clock, before the reference pin was added to the SDC,
and has not been repeated since.

``pd_map`` (six fakeram7_2048x39 tiles) was routed with the present SDC and
no router DRC violation, but misses hold at the BC corner by 26.4 ps, so it
does not pass yet. Hold is repaired at the WC corner only. With port delays
referenced to the ideal clock it had stopped at clock tree synthesis, where
hold repair on its inputs (worst -444 ps) ran out of buffers. Its detailed
router needed about 10 GB on a core of 51,000 um2, most of it macro area.

The run below was made while ``pd_mem`` still kept its read and write ID
tables (2 x 2 instances of 256 x 22 bits) in plain arrays, which the flow's
memory check refuses, so the limit was raised to 8,192 bits for that
measurement and the four tables were flops in it. The tables have since moved
behind ``pd_ram_1r1w``; ``make synth`` has not been run again since. A
flat run was stopped after its ABC mapping (about 456,000 generic gates) had
not finished in 100 minutes on a loaded machine, and synthesis now keeps the
hierarchy (``SYNTH_HIERARCHICAL``), which finished in about 55 minutes.

.. list-table:: Synthesis of ``pd_top`` (``make synth``, memory limit raised)
   :header-rows: 1

   * - Result
     - Value
   * - cells, including RAM macros
     - 790,595
   * - RAM macros
     - 114
   * - area
     - 156,311 um2, of which 46,152 um2 sequential
   * - worst setup slack (WC)
     - -69,153.9 ps
   * - total negative setup slack
     - -821,280.2 ps over 3,062 endpoints
   * - worst hold slack (BC, ideal clock)
     - -1.9 ps

.. list-table:: Failing path groups (WC, unplaced and unbuffered)
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Worst slack (ps)
   * - synchronized core reset ``u_core_rst_sync.sync_q[1]``
     - ``u_rcfg`` command failure registers (data pins)
     - 6
     - -69,153.9
   * - ``apb_paddr``
     - ``u_csr/u_qos`` setting registers
     - 928
     - -386.9
   * - ``apb_paddr``
     - APB outputs
     - 8
     - -365.8
   * - ``u_haz/req_desc_s2``
     - ``u_qos`` park counter (``below``)
     - 8
     - -160.8
   * - ``u_haz/req_desc_s2``
     - ``u_haz/u_park/slot_head_q``
     - 64
     - -85.8
   * - ``u_haz/req_desc_s2``
     - ``u_mem/u_wr_ids`` free-list storage
     - 2,850
     - -56.8

The first group was the synchronized reset used as data in ``pd_rcfg``: two
command-failure registers in an always block with an asynchronous reset had no
reset value, so synthesis fed the reset into their data path. They now have
reset values; synthesis has not been run again since that change. The
other groups are logic depth or fanout in the RTL and must be fixed there.
