Paide-PMC microarchitecture
===========================

This document describes the block as built: its units, the signals between
them and the pipeline of each. The behaviour at the ports is specified in the
interface specification, which takes precedence.

Units and data flow
-------------------

::

   host port h (x4)                                       lane c (x2, one per AXI port)
   pd_hin --> pd_dec --> pd_map --> pd_qos buffer (h) ---> grant --> pd_haz --> pd_mem --> AXI c
     |  write data --> pd_wds (shared store) -------------------------------------^    |
     |                                                                                 v
   port <--------------------------- pd_rsp (completions, credits) <------------- R / B
   pd_csr and pd_rcfg sit beside the path and own configuration and the tables' writes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``pd_hin``
     - 4
     - port register, credit accounting, tag tracker, ingress queue, write slot
       free list, port-reset drain
   * - ``pd_wds``
     - 1
     - write-data store, four banks of 128 slots, bank ``p`` written only by port
       ``p``, two read ports with bank-conflict arbitration
   * - ``pd_dec``
     - 4
     - forward decode, fixed latency of five cycles
   * - ``pd_dec_rev``
     - 1
     - reverse path from DPA to host line address for snoops
   * - ``pd_map``
     - 1
     - forward maps, reverse ownership table, access check, channel select
   * - ``pd_qos``
     - 1
     - request buffers, regulators, guarantees, caps, park reservations,
       deficit-weighted grant, load indicator
   * - ``pd_haz``
     - 2
     - same-line serialization, park buffer, re-injection
   * - ``pd_mem``
     - 2
     - AXI ID allocation, write-data prefetch, AR, AW and W issue, R and B receive
   * - ``pd_rsp``
     - 1
     - read-return buffers, no-data pending sets, credit-limited completion send
   * - ``pd_rcfg``
     - 1
     - initialization sweep, map command queue, commit, epoch counters
   * - ``pd_csr``
     - 1
     - APB4 register file, interrupts, protocol error log

Conventions
-----------

Signals carry the prefix of the unit that drives them (``hin_``, ``wds_``,
``dec_``, ``map_``, ``qos_``, ``haz_``, ``mem_``, ``rsp_``, ``rcfg_``, ``csr_``).
Inside a unit, a signal that belongs to a pipeline stage ends in ``_s<N>``, where
``s1`` is the output of the unit's first register. Signals between units have
no stage suffix. Vectors of per-host or per-channel fields are flattened, host
``h`` of element width ``W`` at ``[h*W +: W]``.

Inside the path there are no ready signals on the forward flow. Where a consumer
can fill, it drives a registered ``stop`` signal and accepts every transfer that
arrives up to ``PD_STOP_SLACK`` (4) cycles after ``stop`` rises. A producer
stops sending within that many cycles.

Shared definitions are in two include files, read inside module bodies:
``pd_params.vh`` (sizes) and ``pd_defs.vh`` (encodings, descriptor fields).

Request ID and lane descriptor
------------------------------

Every accepted request is named by an 11-bit request ID: a 3-bit source (hosts
0 to 3, background 4) in bits [10:8] and an 8-bit index in bits [7:0]. For a
host the index is its tag-tracker entry. Only the ID travels downstream; the
host tag is read back from the tracker when the completion is sent.

.. list-table:: Lane descriptor (``PD_LD_W`` = 68 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [10:0]
     - request ID (index [7:0], source [10:8])
   * - [13:11]
     - lane opcode (``PD_LOP_*``)
   * - [44:14]
     - channel line address: pool line address with the channel bit removed
   * - [53:45]
     - write slot: bank (port) in [53:52], slot in bank [51:45]
   * - [54]
     - shared
   * - [55]
     - owner-may-hold
   * - [66:56]
     - host block index
   * - [67]
     - epoch

Unit boundaries
---------------

pd_hin (one per host, parameter ``HOST``)
   From the top: the host's inbound port slice, its synchronized port reset
   ``port_rst_n`` and ``rcfg_init_done``. To the top: ``host_ready``, the three
   block credit counts.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``hin_req_vld``
        - out
        - 1
        - request launched to ``pd_dec``
      * - ``hin_req_idx``
        - out
        - 8
        - tracker index
      * - ``hin_req_op``
        - out
        - 2
        - host opcode
      * - ``hin_req_line``
        - out
        - 46
        - host line address
      * - ``hin_req_slot``
        - out
        - 7
        - write slot in bank ``HOST``
      * - ``hin_req_perr``
        - out
        - 1
        - request ends with status protocol error
      * - ``rcfg_hold``
        - in
        - 1
        - launch nothing while set
      * - ``qos_buf_pop``
        - in
        - 2
        - entries of this host that left the ``pd_qos`` buffer this cycle
      * - ``map_drop``
        - in
        - 1
        - a request of this host left the path as an error at ``pd_map``
      * - ``hin_wd_vld``, ``hin_wd_slot``, ``hin_wd_data``, ``hin_wd_mask``
        - out
        - 1, 7, 512, 64
        - write into bank ``HOST`` of ``pd_wds``
      * - ``slot_free_vld``, ``slot_free``
        - in
        - 3, 3 x 7
        - slots of bank ``HOST`` released this cycle (two memory channels and
          the map error path)
      * - ``rsp_dc_idx``, ``rsp_ndc_idx``
        - in
        - 8, 8
        - tracker index of the data and no-data completion being sent
      * - ``hin_dc_tag``, ``hin_ndc_tag``
        - out
        - 16, 16
        - host tag at those indexes, same cycle
      * - ``rsp_dc_free``, ``rsp_ndc_free``
        - in
        - 1, 1
        - free the tracker entry at that index (sent or dropped)
      * - ``hin_dc_cdt_ok``, ``hin_ndc_cdt_ok``, ``hin_snp_cdt_ok``
        - out
        - 1 each
        - the host has given at least one credit of that kind
      * - ``rsp_dc_take``, ``rsp_ndc_take``, ``snp_take``
        - in
        - 1 each
        - one credit of that kind used this cycle
      * - ``hin_port_rst``
        - out
        - 1
        - the port is in reset (including its drain)
      * - ``hin_srsp_vld``, ``hin_srsp_id``
        - out
        - 1, 6
        - snoop response received, for the snoop filter
      * - ``hin_perr_vld``, ``hin_perr_kind``, ``hin_perr_tag``
        - out
        - 1, 3, 16
        - protocol error event for the log

   The launch is gated by a count of this host's entries reserved in the
   ``pd_qos`` buffer (at most 128): it rises at each launch and falls by
   ``qos_buf_pop`` and ``map_drop``. Because room is reserved at launch, the
   decode and map pipelines never stall.

pd_wds
   Four write ports (``hin_wd_*`` of each host) and two read ports, one per
   channel: ``mem_wd_rd_vld[c]`` and ``mem_wd_rd_slot[c]`` (9 bits) request a
   read; ``wds_wd_rd_gnt[c]`` in the same cycle says it was taken (on a bank
   conflict channel 0 and channel 1 alternate priority); two cycles after the
   grant ``wds_wd_rd_dvld[c]``, ``wds_wd_rd_data[c]`` and ``wds_wd_rd_mask[c]``
   return it.

pd_dec (one per host)
   Input is the ``hin_req_*`` group and ``rcfg_dcfg`` (four ``PD_DCFG_W``
   settings). Output five cycles later: ``dec_vld``, ``dec_idx``, ``dec_op``,
   ``dec_slot``, ``dec_perr``, ``dec_err`` (decode error) and ``dec_dpa_line``
   (32 bits, DPA [37:6]); ``dec_busy`` is set while any stage holds a request.

pd_dec_rev
   ``sf_xlt_vld``, ``sf_xlt_host``, ``sf_xlt_dpa_line`` in; three cycles later
   ``dec_xlt_vld``, ``dec_xlt_hit`` and ``dec_xlt_line`` (46-bit host line).
   It reads ``rcfg_dcfg`` of all hosts.

pd_map
   Per host, the ``dec_*`` group in. Two cycles later, per host, either a
   request for ``pd_qos`` (``map_req_vld``, ``map_req_chan``,
   ``map_req_desc``) or an error (``map_err_vld``, ``map_err_idx``,
   ``map_err_status``, and ``map_slot_free_vld`` with ``map_slot_free`` for a
   write holding a slot). ``map_drop`` equals ``map_err_vld``. ``map_busy``
   per host is set while a stage holds a request. Table ports for ``pd_rcfg``:
   ``rcfg_fwd_en[h]``, ``rcfg_fwd_we``, ``rcfg_fwd_addr``, ``rcfg_fwd_wdata``
   and ``map_fwd_rdata[h]`` two cycles later, used only while that host is held
   and empty; ``rcfg_rev_en``, ``rcfg_rev_we``, ``rcfg_rev_addr``,
   ``rcfg_rev_wdata`` and ``map_rev_rdata``. ``rcfg_chan_gran`` selects the
   channel bit and ``rcfg_epoch`` is stamped.

pd_qos
   Per host ``map_req_*`` in with no stall. Per channel, ``qos_gnt_vld[c]`` and
   ``qos_gnt_desc[c]`` out to ``pd_haz``, stopped by ``haz_stop[c]``.
   ``haz_pass_vld[c]`` and ``haz_pass_src[c]`` release a park reservation.
   ``mem_b_vld[c]`` with the source of ``mem_b_rid[c]`` releases a write's cap
   count; ``rsp_rd_retire_vld[c]`` and ``rsp_rd_retire_src[c]`` release a read's.
   ``qos_buf_pop`` (2 bits per host) to ``pd_hin``; ``qos_load`` (2 bits per
   host) to ``pd_rsp``; ``hin_port_rst`` in, whose falling edge resets that
   host's regulators and deficit. The background requester's inputs
   (``bg_req_vld``, ``bg_req_chan``, ``bg_req_desc``) and ``qos_bg_pop`` are
   present and tied off until ``pd_bg`` exists. Configuration arrives from
   ``pd_csr`` as flat vectors (``csr_qos_*``).

pd_haz (one per channel)
   ``qos_gnt_*`` in, ``haz_stop`` out. ``haz_iss_vld``, ``haz_iss_desc`` and
   ``haz_iss_hidx`` (10-bit hazard entry) out to ``pd_mem``, stopped by
   ``mem_stop``. ``haz_pass_vld`` and ``haz_pass_src`` follow each issue by one cycle.
   Retirement: ``mem_r_vld`` or ``mem_b_vld`` with their ``hidx``.

pd_mem (one per channel)
   ``haz_iss_*`` in, ``mem_stop`` out, AXI out. Read return: ``mem_r_vld``,
   ``mem_r_rdid``, ``mem_r_rid``, ``mem_r_hidx``, ``mem_r_epoch``,
   ``mem_r_data``, ``mem_r_poison``, ``mem_r_corr``. Write return: ``mem_b_vld``,
   ``mem_b_rid``, ``mem_b_hidx``, ``mem_b_epoch``, ``mem_b_err``. Slot release
   ``mem_slot_free_vld`` and ``mem_slot_free`` (9 bits) after the W handshake.
   Read IDs return by ``rsp_rdid_free_vld[c]`` and ``rsp_rdid_free[c]``.

pd_rsp
   ``mem_r_*`` and ``mem_b_*`` of both channels, ``map_err_*`` of every host and
   ``hin_*`` credit and tag signals in. Drives the host completion ports,
   ``rsp_dc_idx``, ``rsp_ndc_idx``, ``rsp_dc_free``, ``rsp_ndc_free``,
   ``rsp_dc_take``, ``rsp_ndc_take`` per host, ``rsp_rdid_free`` and
   ``rsp_rd_retire`` per channel.

pd_rcfg and pd_csr
   ``pd_csr`` holds every register and drives ``csr_qos_*``, ``csr_chan_gran``
   and the shadow decoder settings. ``pd_rcfg`` receives the map command and
   commit strobes, runs the initialization sweep, owns the active decoder
   settings (``rcfg_dcfg``, with limits computed at commit), the per-host hold
   (``rcfg_hold``), the epoch and its two counters.

Snoop filter lookup rules
-------------------------

The snoop filter is not built in this release. Its protocol was model-checked
first (see the protocol model document), and these rules come from that work.

The filter row and the hazard tags are read in the first lookup stage and used
in the second, which writes the row at the end of the cycle. The second stage
uses the row written in the previous cycle in place of the one it read, and the
hazard compare uses the previous cycle's insert. The tracker is held in flops
and is checked in the second stage by every request, new or re-injected. A
re-injected request skips the hazard compare and runs the whole filter step.

A write that needs a tracker entry and finds none parks on a full tracker, as
an allocating read does, and so does a read whose set has every way under a
pending invalidation. Every release of a tracker entry re-injects all requests
parked on a full tracker. A write whose acknowledgments are all in is
re-injected and runs the filter step again. A park on a hazard or tracker entry
in the cycle that its holder retires, or that its last acknowledgment arrives,
must be seen by that retirement. A park reservation is taken at grant and
released with ``haz_pass``, and the quota compares reservations. Requests woken
together are re-injected in host and slot order, ahead of any new grant.

Units as built
--------------

pd_hin
   The tracker and the slot list of bank ``HOST`` are linked free lists with
   next pointers in flops. Indexes never used since reset come from a counter,
   so no fill is needed after reset. The tracker takes two releases a cycle and
   the slot list three. Each error source of a port (request, snoop response,
   credit count) holds one pending log event; an event that finds its source
   pending is dropped and reported on ``hin_perr_lost``. The snoop-response
   check counts snoops sent (``snp_take``) minus responses received.

pd_dec
   Stage 1 compares the address with each decoder's base and stored limit
   (a limit of zero stands for ``2^24``). Stage 2 forms the chunk number,
   stages 3 and 4 divide it by three with nine and eight radix-4 steps, and
   stage 5 checks the position and adds the DPA base. The reverse path forms
   ``c * W + P`` as one three-input sum of shifted terms. The decoder document
   gives the arithmetic.

pd_qos
   Each host buffer frees an entry bitmap by lowest index and keeps the links
   in flops; the descriptors sit in two one-read-one-write RAM copies, one per
   lane. Each lane list keeps four prefetched entries in flops, and an arrival
   to an empty list goes straight into a prefetch slot, so it can be granted two
   cycles after it arrives. The background requester has its own 32-entry
   buffer (``PD_QBUF_BG_DEPTH``) and at most one grant a cycle.
   Each regulator is kept as slack, with conformance after zero, one and two
   grants computed one cycle ahead. The per-lane arbiter serves requesters
   behind their guarantee first, then requesters holding deficit credit, then
   any eligible requester, so a lane never idles with eligible work. A new
   deficit round starts only when no eligible requester holds credit; an
   ineligible requester's unspent credit is dropped at the round start, and
   debt is floored at minus four lines. A requester that may take only one more
   grant and waits on both lanes is offered to one lane at a time, alternating.

pd_haz
   The table has 256 sets of four ways. The set index is the exclusive OR of
   channel line bits [7:0] and [15:8], and the tag is bits [30:8]. Tags sit in
   four one-read-one-write RAMs written only on insert; the 1,024 busy flags
   are flops, and the hazard index is the set and way. Each check compares with
   the inserts of the two previous cycles. The park buffer has 64 slots whose
   state, hazard index and next pointer are flops and whose descriptors are in
   a RAM. A request that finds its set full waits in a three-register retry loop
   with ``haz_stop`` raised, while the requests behind it circulate in arrival
   order and new grants wait in an eight-entry input queue. The issue outputs
   are registered, so the lane stage takes three cycles from grant to issue,
   and a retirement re-injects the next waiter four cycles later. pd_haz
   accepts four grants after raising ``haz_stop`` and issues at most three after
   ``mem_stop`` rises.

pd_mem
   The read and write ID tables (256 entries each) sit in one-read-one-write
   RAMs, written at issue and read when R or B returns. The R beat is
   registered before it addresses the table, so ``mem_r_*`` leaves three
   cycles after the R handshake and ``mem_b_*`` two cycles after the B
   handshake; a write ID returns to its free list in the first B stage. Writes
   from the lane pass one register before write-ID allocation, and the
   write-queue stop counts the write held there. AW and W of a write leave from
   one four-entry buffer with both valids raised together, so the next write's
   AW waits for the current write's W handshake. ``mem_stop`` is the OR of two
   registered conditions, the AR queue and the write queue. An ID freed by
   ``rsp_rdid_free`` can be allocated from the next cycle.

pd_rsp
   The return buffer holds 512 data bits and the poison flag. A credit is taken
   in the select cycle; the tracker free and the tag lookup follow two cycles
   later for a data completion and one cycle later for a no-data completion.
   A completion is dropped when its port is in reset at the select or at the
   output register. A data completion leaves four cycles after ``mem_r_vld``
   and a no-data completion three cycles after ``mem_b_vld``.

pd_rcfg and pd_csr
   A commit holds every host from the start of its checks, reads the forward
   maps and the reverse table for each queued command, and applies one command
   a cycle after the decode and map stages have emptied. The error log takes up
   to four events a cycle.

Latency
-------

The idle read path, from ``host_req_vld`` to ``host_dc_vld``, excluding the AXI
round trip, is planned at 19 cycles. The hazard stage takes one cycle more than
planned because its issue port is registered, and the read return two more
because the read-ID table is a RAM read from a registered R beat. The figure
measured by ``make test-top`` is in the README.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - port register
     - 1
   * - tracker and ingress queue
     - 1
   * - decoder select against the stored limit
     - 1
   * - offset and chunk
     - 1
   * - divide by three
     - 2
   * - DPA
     - 1
   * - map read and check
     - 2
   * - request buffer and grant
     - 2
   * - hazard lookup and issue register
     - 3
   * - ID allocation and AR register
     - 1
   * - R input register
     - 1
   * - return buffer write
     - 1
   * - select and buffer read
     - 2
   * - output register
     - 1

Wrappers
--------

No unit instantiates a memory array or a synchronizer itself. It uses these
wrappers, which hold a behavioural model for simulation and, under
``PD_ASAP7_MACROS``, tile the ASAP7 fakeram7 and fakeregfile macros for arrays
over 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
     - Behaviour
   * - ``pd_ram_1p``
     - ``DEPTH``, ``WIDTH``
     - ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - one access a cycle; read data from ``rdata`` two cycles after ``en``
       (the macro's read and an output register)
   * - ``pd_ram_1r1w``
     - ``DEPTH``, ``WIDTH``
     - ``clk``, ``we``, ``waddr``, ``wdata``, ``re``, ``raddr``, ``rdata``
     - one write and one read a cycle; read data two cycles after ``re``; a read
       of the address written in the same cycle returns the old data
   * - ``pd_rst_sync``
     - none
     - ``clk``, ``rst_in_n``, ``rst_out_n``
     - asynchronous assertion, deassertion after two ``clk`` edges
   * - ``pd_fifo``
     - ``DEPTH``, ``WIDTH``
     - ``clk``, ``rst_n``, ``push``, ``push_data``, ``pop``, ``pop_data``,
       ``empty``, ``full``, ``count``
     - flop storage, show-ahead head on ``pop_data``; push to a full FIFO or pop
       of an empty one is an assertion failure
