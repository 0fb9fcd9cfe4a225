Paide-PMC microarchitecture
===========================

This document describes the block as built: its units, the signals between
them and the pipeline of each. The behaviour at the ports is specified in the
interface specification, which takes precedence.

Units and data flow
-------------------

::

   host port h (x4)                                       lane c (x2, one per AXI port)
   pd_hin --> pd_dec --> pd_map --> pd_qos buffer (h) -> grant -> pd_haz -> pd_sf -> pd_mem -> AXI c
     |  write data --> pd_wds (shared store) ------------------------------------^      |
     |  snoops, responses <---------------------------------------- pd_sf              v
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
     - 3
     - reverse path from DPA to host line address, one for each snoop
       translation pipe and one for the error logs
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
   * - ``pd_sf``
     - 1
     - snoop filter, two lane halves, invalidation tracker, snoop path
   * - ``pd_mem``
     - 2
     - AXI ID allocation, write-data prefetch, scrub write-back data from
       ``pd_bg``, AR, AW and W issue, R and B receive
   * - ``pd_rsp``
     - 1
     - read-return buffers, no-data pending sets, credit-limited completion
       send, release of scrub read IDs
   * - ``pd_bg``
     - 1
     - sanitize, patrol scrub and their requests (requester 4), error logs,
       background registers
   * - ``pd_tel``
     - 1
     - per-host counters with snapshot, read-latency timestamps, count-min
       sketches and hot-page lists of both channels, telemetry registers
   * - ``pd_rcfg``
     - 1
     - initialization sweep, map command queue, commit with decoder and move
       checks, epoch counters, and the work left by a commit (drain, filter
       sweep, sanitize, deferred table writes)
   * - ``pd_csr``
     - 1
     - APB4 register file, interrupts, protocol error log

Conventions
-----------

Signals carry the prefix of the unit that drives them (``hin_``, ``wds_``,
``dec_``, ``map_``, ``qos_``, ``haz_``, ``sf_``, ``mem_``, ``rsp_``, ``rcfg_``, ``csr_``).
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
host the index is its tag-tracker entry, so a host request ID is unique while
the request is in flight. Background request IDs are not unique: index bit 7
tells a sanitize write (0) from scrub traffic (1), and many sanitize writes
share index 0, because ``pd_bg`` only counts their responses. Only the ID
travels downstream; the host tag is read back from the tracker when the
completion is sent.

.. list-table:: Lane descriptor (``PD_LD_W`` = 70 bits)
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
   * - [69:68]
     - owner of the block (meaningful when shared)

Unit boundaries
---------------

pd_hin (one per host, parameter ``HOST``)
   From the top: the host's inbound port slice, its synchronized port reset
   ``port_rst_n`` and ``rcfg_init_done``. To the top: ``host_ready``, the three
   block credit counts. ``host_ready`` also goes to ``pd_rsp`` and ``pd_sf``,
   which gate the port's completion and snoop valids with it.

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
        - a snoop response that arrived with a snoop-response credit
      * - ``sf_srsp_bad``, ``sf_srsp_bad_id``
        - in
        - 1, 6
        - that response answered no snoop sent; a kind-4 protocol error with
          the ID in the tag field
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
   It reads ``rcfg_dcfg`` of all hosts. Each snoop translation pipe has an
   instance of its own (``g_dec_rev[p].u_dec_rev``), and ``u_dec_rev_bg``
   takes the error log's ``bg_xlt_*`` and answers on ``dec_bg_xlt_*``, so
   snoops never wait for the log.

pd_map
   Per host, the ``dec_*`` group in. Two cycles later, per host, either a
   request for ``pd_qos`` (``map_req_vld``, ``map_req_chan``,
   ``map_req_desc``) or an error (``map_err_vld``, ``map_err_idx``,
   ``map_err_status``, and ``map_slot_free_vld`` with ``map_slot_free`` for a
   write holding a slot). ``map_drop`` equals ``map_err_vld``. ``map_busy``
   per host is set while a stage holds a request. Table ports for ``pd_rcfg``:
   ``rcfg_fwd_en[h]``, ``rcfg_fwd_we``, ``rcfg_fwd_addr[h]``,
   ``rcfg_fwd_wdata[h]`` and ``map_fwd_rdata[h]`` two cycles later, used only
   while that host is held and empty. ``rcfg_chan_gran`` selects the channel
   bit, ``rcfg_epoch`` is stamped, and the forward entry's owner is copied
   into the descriptor.

   The reverse table has one port with three users. ``pd_rcfg`` always has
   it. Snoop pipe 0 and ``pd_bg`` share the cycles that ``pd_rcfg`` leaves
   free, one grant a cycle. ``pd_bg`` is granted in a cycle that follows one
   in which it asked and was not granted, and the filter is granted
   otherwise, so neither waits more than one free cycle behind the other. A
   grant is given in the cycle of the request, and the entry appears on
   ``map_rev_rdata`` two cycles later. The read data bus is shared, so a
   requester takes it only two cycles after its own grant.

   A copy of the table (``u_rev_copy``) is written with every write of
   ``pd_rcfg``, so the two copies always hold the same entries. Its port
   serves snoop pipe 1 in every cycle in which ``pd_rcfg`` does not write,
   and its data leaves on ``map_rev_copy_rdata``.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``rcfg_rev_en``, ``rcfg_rev_we``, ``rcfg_rev_addr``,
          ``rcfg_rev_wdata``
        - in
        - 1, 1, 11, 53
        - access by ``pd_rcfg``, never refused
      * - ``sf_rev_req``, ``sf_rev_addr``
        - in
        - 2, 2 x 11
        - read requests of the two snoop pipes, each held until granted
      * - ``map_rev_gnt``
        - out
        - 2
        - combinational grant of each ``sf_rev_req``
      * - ``bg_rev_req``, ``bg_rev_addr``
        - in
        - 1, 11
        - read request of the error log or scrub in ``pd_bg``
      * - ``map_rev_bg_gnt``
        - out
        - 1
        - combinational grant of ``bg_rev_req``
      * - ``map_rev_rdata``
        - out
        - 53
        - entry read in the granted cycle, two cycles later
      * - ``map_rev_copy_rdata``
        - out
        - 53
        - entry of the copy read for pipe 1, two cycles after its grant

pd_qos
   Per host ``map_req_*`` in with no stall. Per channel, ``qos_gnt_vld[c]`` and
   ``qos_gnt_desc[c]`` out to ``pd_haz``, stopped by ``haz_stop[c]``.
   ``sf_pass_vld[c]`` and ``sf_pass_src[c]`` release a park reservation. A
   scrub write-back holds none, so ``pd_sf`` sends no ``sf_pass_vld`` for it,
   and ``pd_top`` hides its ``mem_b_vld`` from ``pd_qos``, because it holds no
   cap count either.
   ``mem_b_vld[c]`` with the source of ``mem_b_rid[c]`` releases a write's cap
   count; ``rsp_rd_retire_vld[c]`` and ``rsp_rd_retire_src[c]`` release a read's.
   ``qos_buf_pop`` (2 bits per host) to ``pd_hin``; ``qos_load`` (2 bits per
   host) to ``pd_rsp``; ``hin_port_rst`` in, whose falling edge resets that
   host's regulators and deficit. ``qos_reg_held`` (2 bits per host) to
   ``pd_tel``: bit 0 of host ``h`` is set for a cycle in which the host has a
   request at the head of one of its lane lists that is held only because its
   peak regulator does not conform, and bit 1 the same for the sustained
   regulator. A request held by both sets both. The head counts only when the
   host's cap and park quota on that lane would allow a grant and
   ``haz_stop`` of that lane is low. The output is registered and describes
   the cycle before. The background requester's inputs
   (``bg_req_vld``, ``bg_req_chan``, ``bg_req_desc``) come from ``pd_bg``,
   and ``qos_bg_pop`` goes back to it. Configuration arrives from
   ``pd_csr`` as flat vectors (``csr_qos_*``).

pd_haz (one per channel)
   ``qos_gnt_*`` in, ``haz_stop`` out. ``haz_iss_vld``, ``haz_iss_desc`` and
   ``haz_iss_hidx`` (10-bit hazard entry) out to ``pd_sf``, stopped by
   ``sf_stop``. ``haz_nxt_vld``, ``haz_nxt_shared`` and ``haz_nxt_line`` are
   combinational and name the request that the issue registers load at the
   next edge: a re-injected request, else a scrub write-back being taken, else
   the request in the check stage. Whenever ``haz_iss_vld`` is high,
   ``haz_nxt_vld`` was high in the cycle before with the same line and shared
   bit. A candidate may also be parked and never issued from that cycle.
   Retirement: ``mem_r_vld`` or ``mem_b_vld`` with their ``hidx``. ``pd_top``
   clears ``mem_r_vld`` for a scrub read that returns corrected and not
   poisoned, so its entry stays busy until the write-back's B.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``bg_wb_vld``
        - in
        - 1
        - a scrub write-back is offered, held until taken
      * - ``bg_wb_desc``
        - in
        - ``PD_LD_W``
        - its descriptor, lane opcode ``PD_LOP_SCRUB_WB``
      * - ``bg_wb_hidx``
        - in
        - ``PD_HAZ_W``
        - the hazard entry held by its scrub read
      * - ``haz_wb_take``
        - out
        - 1
        - combinational, the issue registers load the write-back at the next
          edge; high exactly when ``bg_wb_vld`` is 1, ``sf_stop`` is 0 and no
          re-injected request is issuing

pd_mem (one per channel)
   ``sf_iss_*`` in, ``mem_stop`` out, AXI out. Read return: ``mem_r_vld``,
   ``mem_r_rdid``, ``mem_r_rid``, ``mem_r_hidx``, ``mem_r_epoch``,
   ``mem_r_line``, ``mem_r_data``, ``mem_r_poison``, ``mem_r_corr``. Write
   return: ``mem_b_vld``, ``mem_b_rid``, ``mem_b_hidx``, ``mem_b_epoch``,
   ``mem_b_line``, ``mem_b_err``. Slot release ``mem_slot_free_vld`` and
   ``mem_slot_free`` (9 bits) after the W handshake. Read IDs return by
   ``rsp_rdid_free_vld[c]`` and ``rsp_rdid_free[c]``.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``mem_r_line``, ``mem_b_line``
        - out
        - 31, 31
        - channel line of the request's descriptor, stored in the ID table at
          issue, valid with ``mem_r_vld`` and ``mem_b_vld``
      * - ``mem_wb_rd_vld``, ``mem_wb_rd_slot``
        - out
        - 1, 3
        - read of the write-back line that ``pd_bg`` holds in scrub slot
          ``mem_wb_rd_slot`` (request index [2:0]); always granted
      * - ``mem_r_drop``, ``mem_r_drop_id``, ``mem_r_drop_last``
        - out
        - 1, 1, 1
        - an R beat that was not asked for, three cycles after its handshake,
          in place of ``mem_r_vld``. The flags give its ID not outstanding and
          ``axi_rlast`` low, and are valid with ``mem_r_drop``.
      * - ``mem_b_drop``
        - out
        - 1
        - a B beat whose ID was not outstanding, two cycles after its
          handshake, in place of ``mem_b_vld``
      * - ``bg_wb_rd_data``
        - in
        - 512
        - that line, exactly two cycles after ``mem_wb_rd_vld``

pd_rsp
   ``mem_r_*`` and ``mem_b_*`` of both channels, ``map_err_*`` of every host and
   ``hin_*`` credit and tag signals and ``host_ready`` in. Drives the host
   completion ports,
   ``rsp_dc_idx``, ``rsp_ndc_idx``, ``rsp_dc_free``, ``rsp_ndc_free``,
   ``rsp_dc_take``, ``rsp_ndc_take`` per host, ``rsp_rdid_free`` and
   ``rsp_rd_retire`` per channel. A read of source 4 (scrub) never enters the
   return buffer and sends nothing to a host. Its read ID is freed on
   ``rsp_rdid_free[c]`` and its cap count retired on ``rsp_rd_retire_vld[c]``
   with ``rsp_rd_retire_src[c]`` = 4, both exactly three cycles after its
   ``mem_r_vld[c]``.

pd_bg
   ``pd_bg`` holds the sanitize engine ``pd_bg_san``, the patrol scrub engine
   ``pd_bg_scrub`` and the error logs ``pd_bg_log``, and decodes the background
   register region. It counts the entries of the background buffer in
   ``pd_qos`` for both engines and shares the reverse-table port between the
   scrub walk and the logs. It runs on ``clk`` and the core reset.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``csr_chan_gran``
        - in
        - 3
        - channel granularity, ``CTRL.CHAN_GRAN``
      * - ``rcfg_san_vld``, ``rcfg_san_block``
        - in
        - 1, 11
        - one-cycle pulse that starts a sanitize of that pool block; ignored
          while ``bg_san_busy`` is 1
      * - ``rcfg_epoch``
        - in
        - 1
        - stamped into each zero write and scrub read, which the epoch
          counters do not count
      * - ``bg_san_busy``
        - out
        - 1
        - registered, from the cycle after the start pulse until the done pulse
      * - ``bg_san_done``
        - out
        - 1
        - registered one-cycle pulse, three cycles after the ``mem_b_vld`` of
          the last zero write; ``bg_san_busy`` is 0 in that cycle
      * - ``bg_req_vld``, ``bg_req_chan``, ``bg_req_desc``
        - out
        - 1, 1, ``PD_LD_W``
        - registered zero write or scrub read into the background buffer of
          ``pd_qos``, at most one a cycle, only while fewer than 32 entries are
          counted there
      * - ``qos_bg_pop``
        - in
        - 1
        - one entry left the background buffer
      * - ``mem_r_vld``, ``mem_r_rid``, ``mem_r_hidx``, ``mem_r_line``,
          ``mem_r_data``, ``mem_r_poison``, ``mem_r_corr``
        - in
        - 2, 2 x 11, 2 x 10, 2 x 31, 2 x 512, 2, 2
        - read returns of both channels; scrub takes source 4 with index bit 7
          set, the logs take every return
      * - ``mem_b_vld``, ``mem_b_rid``, ``mem_b_err``, ``mem_b_line``
        - in
        - 2, 2 x 11, 2, 2 x 31
        - write responses of both channels; sanitize counts source 4 with index
          bit 7 clear, scrub frees the slot of source 4 with bit 7 set, the
          logs take every error
      * - ``mem_r_drop``, ``mem_r_drop_id``, ``mem_r_drop_last``,
          ``mem_b_drop``
        - in
        - 2 each
        - beats dropped by ``pd_mem``, taken by the logs only
      * - ``bg_wb_vld``, ``bg_wb_desc``, ``bg_wb_hidx``
        - out
        - 2, 2 x ``PD_LD_W``, 2 x 10
        - registered scrub write-back per channel, held until ``haz_wb_take``;
          the hazard index is that of the scrub read
      * - ``haz_wb_take``
        - in
        - 2
        - the lane's issue register loads the write-back in this cycle
      * - ``mem_wb_rd_vld``, ``mem_wb_rd_slot``
        - in
        - 2, 2 x 3
        - read of a write-back's data by ``pd_mem``, by scrub slot
      * - ``bg_wb_rd_data``
        - out
        - 2 x 512
        - the data of that slot, two cycles after ``mem_wb_rd_vld``; never
          refused
      * - ``bg_rev_req``, ``bg_rev_addr``
        - out
        - 1, 11
        - reverse-table read of a pool block, held until granted
      * - ``map_rev_bg_gnt``
        - in
        - 1
        - grant in the cycle of the request
      * - ``map_rev_rdata``
        - in
        - 53
        - reverse entry, two cycles after a granted cycle; shared with the
          other readers of the table
      * - ``bg_xlt_vld``, ``bg_xlt_host``, ``bg_xlt_dpa_line``
        - out
        - 1, 2, 32
        - host address translation of an error log entry, one a cycle
      * - ``dec_bg_xlt_vld``, ``dec_bg_xlt_hit``, ``dec_bg_xlt_line``
        - in
        - 1, 1, 46
        - its result, three cycles later
      * - ``sf_to_vld``, ``sf_to_hosts``
        - in
        - 1, 4
        - snoop time-out and the hosts that did not answer
      * - ``bg_err_event``, ``bg_fm_event``
        - out
        - 4, 1
        - registered one-cycle pulse per report to a host log or the fabric
          manager's log, kept or dropped
      * - ``csr_bg_req``, ``csr_bg_we``, ``csr_bg_addr``, ``csr_bg_wdata``,
          ``csr_bg_strb``
        - in
        - 1, 1, 8, 32, 4
        - register access in 0x0300 to 0x03FF, ``csr_bg_req`` a one-cycle
          pulse, address a byte offset in the region; one access at a time
      * - ``bg_csr_done``, ``bg_csr_rdata``, ``bg_csr_err``
        - out
        - 1, 32, 1
        - registered answer, in the cycle after ``csr_bg_req`` for the
          sanitize and scrub registers and in the cycle after the log's answer
          for offsets 0x40 to 0x8F; ``bg_csr_err`` gives ``PSLVERR``

   A zero write carries source 4, index 0, lane opcode ``PD_LOP_SAN_WR``, its
   channel line and the epoch. A scrub read carries source 4, index
   ``{1, 0000, slot}``, lane opcode ``PD_LOP_SCRUB_RD``, its channel line and
   the epoch, and its write-back the same fields with ``PD_LOP_SCRUB_WB``.
   Every other descriptor field is zero.

   Inside ``pd_bg`` the logs reach the reverse port through
   ``log_rev_req``, ``log_rev_addr`` and ``log_rev_gnt``, and their registers
   through ``log_reg_req``, ``log_reg_we``, ``log_reg_addr``,
   ``log_reg_wdata``, ``log_reg_strb``, ``log_reg_done``, ``log_reg_rdata`` and
   ``log_reg_err``. ``log_reg_req`` is ``csr_bg_req`` of an offset from 0x40 to
   0x8F, and the other request fields are those of ``csr_bg_*``.

pd_tel
   Reads taps of the path and serves the telemetry region of the register
   file. It drives nothing else.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``hin_req_vld``, ``hin_req_idx``, ``hin_req_op``
        - in
        - 4, 4 x 8, 4 x 2
        - request launched by each ``pd_hin``, its tracker index and opcode
      * - ``rsp_dc_idx``
        - in
        - 4 x 8
        - tracker index at the data completion select, one cycle before
          ``host_dc_vld``
      * - ``host_dc_vld``, ``host_dc_poison``
        - in
        - 4, 4
        - data completion sent at each port
      * - ``host_ndc_vld``, ``host_ndc_status``
        - in
        - 4, 4 x 2
        - no-data completion sent at each port
      * - ``qos_reg_held``
        - in
        - 4 x 2
        - host held only by its peak (bit 0) or sustained (bit 1) regulator
      * - ``hin_port_rst``
        - in
        - 4
        - the port is in reset; completions of that cycle are not counted
      * - ``sf_iss_vld``, ``sf_iss_desc``
        - in
        - 2, 2 x 70
        - request leaving ``pd_sf`` for ``pd_mem`` on each channel
      * - ``csr_tel_req``, ``csr_tel_we``, ``csr_tel_addr``, ``csr_tel_wdata``,
          ``csr_tel_strb``
        - in
        - 1, 1, 10, 32, 4
        - register access in 0x0400 to 0x07FF, one pulse per access
      * - ``tel_csr_done``, ``tel_csr_rdata``, ``tel_csr_err``
        - out
        - 1, 32, 1
        - end of the access (``PREADY``), read data, ``PSLVERR``

   ``tel_csr_done`` comes two cycles after ``csr_tel_req`` for every access
   except a ``CM_EST`` read, which ends seven cycles after it, five cycles
   after its query enters s1.
   ``pd_csr`` uses ``tel_csr_done`` as ``PREADY`` in the same cycle.
   ``pd_tel`` writes its registers and checks a command in the cycle before
   ``tel_csr_done``, and takes the snapshot or starts the operation at the end
   of the ``tel_csr_done`` cycle.

pd_rcfg and pd_csr
   ``pd_csr`` holds every register and drives ``csr_qos_*``, ``csr_chan_gran``
   and the shadow decoder settings. ``pd_rcfg`` receives the map command and
   commit strobes, runs the initialization sweep, owns the active decoder
   settings (``rcfg_dcfg``, with limits computed at commit), the per-host hold
   (``rcfg_hold``), the epoch and its two counters.

   The queue entries of a commit stay in ``pd_rcfg_cmd`` after the commit, and a
   pending bit per queue position marks the commands with work left. The oldest
   pending command runs through up to five steps in a fixed order, skipping those
   it has none of: filter sweep, reverse write (sanitizing), sanitize, reverse
   write (end state), forward write. The reverse and forward values are the
   command's results from the commit checks, so no table is read again. A
   reverse write takes the table port for one cycle with no hold, because the map
   path reads only the forward maps. A forward write holds only the host whose
   entry changes and waits until its decode and map stages are empty. Sweep and
   sanitize waits leave the main state machine idle, so table reads are served
   during a sanitize.

   ``pd_rcfg_dmov`` keeps a copy of every forward entry's valid bit (2,048 bits
   per host), written on every forward-map write of ``pd_rcfg``. After the
   decoder checks it walks each moved decoder's range in chunks of 64 DPA units
   (128 blocks), one chunk a cycle, with the chunk registered before the range
   mask is applied.

   .. list-table:: New signals of pd_rcfg
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``rcfg_sw_vld``
        - out
        - 1
        - start a filter sweep; high for one cycle, only while ``sf_sw_busy`` is
          low
      * - ``rcfg_sw_block``
        - out
        - 11
        - pool block of the sweep
      * - ``rcfg_sw_host_only``
        - out
        - 1
        - 0 for a block sweep, 1 for a host sweep of ``rcfg_sw_host``
      * - ``rcfg_sw_host``
        - out
        - 2
        - host of a host sweep
      * - ``sf_sw_busy``, ``sf_sw_done``
        - in
        - 1, 1
        - the filter walker holds a sweep of ``pd_rcfg``, and a one-cycle
          pulse ends it
      * - ``rcfg_san_vld``
        - out
        - 1
        - start a sanitize; high for one cycle, only while ``bg_san_busy`` is low
      * - ``rcfg_san_block``
        - out
        - 11
        - pool block to sanitize
      * - ``bg_san_busy``, ``bg_san_done``
        - in
        - 1, 1
        - a sanitize runs, and a one-cycle pulse ends it once every zero write
          has its AXI response
      * - ``rcfg_release_done``, ``rcfg_unshare_done``,
          ``rcfg_dirty_add_done``
        - out
        - 1, 1, 1
        - one-cycle pulses to ``pd_csr`` at the end of a release, of a remove
          sharer and of an add owned of a dirty block

   ``rcfg_sw_vld`` and ``rcfg_san_vld`` are formed in the same cycle from the
   target's busy flag, so a walk that the filter starts on its own (a port-reset
   presence clear) is never overlapped. ``sf_sw_done`` must pulse only for a sweep
   that ``pd_rcfg`` started. ``rcfg_share_busy`` (``STATUS.RCFG_BUSY``) is set
   while any command of the last commit has work left. ``pd_rcfg`` counts only
   host requests in the epoch counters, because ``pd_top`` passes ``mem_r_vld`` and
   ``mem_b_vld`` of host sources only.

   .. list-table:: Forwarding bus of pd_csr, one per target (bg, tel)
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``csr_bg_req``
        - out
        - 1
        - one-cycle pulse in the first cycle of the access phase
      * - ``csr_bg_we``
        - out
        - 1
        - write
      * - ``csr_bg_addr``
        - out
        - 8
        - byte offset in 0x0300 to 0x03FF, bits [1:0] zero
      * - ``csr_bg_wdata``, ``csr_bg_strb``
        - out
        - 32, 4
        - ``PWDATA`` and ``PSTRB`` of the access
      * - ``bg_csr_done``
        - in
        - 1
        - one-cycle pulse ending the access, in the cycle of ``csr_bg_req`` or
          later; ``PREADY`` follows it
      * - ``bg_csr_rdata``, ``bg_csr_err``
        - in
        - 32, 1
        - ``PRDATA`` and ``PSLVERR``, valid with ``bg_csr_done``
      * - ``csr_tel_*``, ``tel_csr_*``
        -
        -
        - the same for 0x0400 to 0x07FF, with a 10-bit ``csr_tel_addr``
      * - ``bg_fm_event``
        - in
        - 1
        - sets ``FM_IRQ_STATUS.ERRLOG`` when enabled

Snoop filter
------------

``pd_sf`` sits in each lane between ``pd_haz`` and ``pd_mem``. It holds two
lane halves (``pd_sf_lane``, one per channel), the invalidation tracker
(``pd_sf_trk``, 64 entries shared by both lanes) and the snoop path
(``pd_sf_snp``). Only requests whose descriptor has the shared bit set use the
filter. Every other request passes through ``pd_sf`` in the same cycle it
leaves ``pd_haz``, so private traffic sees no added latency. The protocol was
model-checked first (see the protocol model document), and the rules below
come from that work.

Filter organization
   Each lane half has 1,024 sets of eight ways in one ``pd_ram_1r1w`` of
   ``PD_SF_ROW_W`` (207) bits. A way holds a 21-bit tag and a 4-bit presence
   vector, and a way whose presence is zero is free. The row ends with seven
   tree pseudo-LRU bits. For channel line address ``L`` (31 bits) the set is
   ``L[9:0] ^ L[19:10] ^ L[29:20] ^ {9'b0, L[30]}`` and the tag is
   ``L[30:10]``, so the line of a way is rebuilt from its tag and set for an
   eviction snoop. Way ``w`` of the row is bits
   ``[w*25 +: 25]``, tag in the low 21 bits and presence (host ``h`` at bit
   ``21+h``) above, and the pseudo-LRU bits are ``[206:200]``.

   The pseudo-LRU tree has node 0 at the root, and node ``n`` has children
   ``2n+1`` (ways of the lower half) and ``2n+2`` (upper half); nodes 3 to 6
   each choose between two ways. Node ``n`` is bit ``200+n``, and a 1 points
   to the upper half. A hit or install at way ``w`` sets every node on the
   path to ``w`` to point away from it. The pseudo-LRU way is found by
   following the bits from the root.

Lane pipeline
   The filter RAM is read in the cycle before a shared request reaches
   ``pd_sf``, from ``haz_nxt_line``, so its row is ready one cycle after the
   request arrives. Stage ``f1`` holds the request and compares its line with
   every tracker entry. Stage ``f2`` gets the row, replaces it with the newer
   of the rows written in the two previous cycles when their set matches
   (a read in cycle ``t`` misses the writes of ``t`` and ``t+1``), takes the
   tracker result, decides, writes the row and registers a passing request
   into the output register ``out``. A shared read therefore leaves ``pd_sf``
   two cycles after a private one. A request that arrives while the RAM read
   of its cycle went to another request (a re-injection or a queued request)
   goes into an eight-entry input queue and later makes its own read, two
   cycles before its ``f2``. At most one request is at ``f2`` in a cycle.
   After ``rst_n`` each lane half clears its filter RAM, one set a cycle, and
   holds ``sf_stop`` high until it has. ``sf_stop`` rises when the input queue
   holds five requests.

Read port order
   Each cycle the filter RAM read serves, in this order, a re-injected waiter
   of the lane's park buffer, the head of the input queue if it is shared, and
   the ``pd_haz`` candidate (``haz_nxt_*``).

Issue order
   ``sf_iss`` to ``pd_mem`` is driven combinationally, when ``mem_stop`` is
   low, from the first of: ``out``; a decided request re-injected from the
   park buffer; a private request at the input queue head; a private request
   arriving from ``pd_haz`` with the queue empty. A request that cannot issue
   is queued (new arrivals) or keeps its place (queue head). A request that
   passes ``f2`` while ``out`` is occupied and not leaving is parked as
   decided and issued later without a second filter step.

Decision at f2
   In this order:

   #. A request whose line matches a tracker entry (an eviction of that line
      in progress, or the entry allocated by this lane in the previous cycle)
      parks on that entry.
   #. A read that hits way ``w`` sets its host's presence bit and passes. A
      read that misses installs its line with its host's bit, and the owner's
      bit too when the descriptor's owner-may-hold bit is set, in the first
      free way, else in the pseudo-LRU way if that way has no pending write
      invalidation, else in the lowest way with none. A victim with presence
      takes a tracker entry (kind eviction, snoop mask its presence) and is
      replaced at once, and the read passes without waiting. A read with no
      usable way, or needing an entry when none is free, parks on a full
      tracker.
   #. A write or partial write from host ``h`` that hits computes
      ``others = presence & ~h``. With ``others`` zero it passes. Otherwise it
      takes a tracker entry (kind write, snoop mask ``others``, with its set
      and way), the way keeps only ``h``'s bit, and the write parks on its own
      entry. With no free entry it parks on a full tracker and changes nothing.
   #. A write that misses passes and allocates nothing, except that a write by
      a host other than the owner with owner-may-hold set takes a tracker entry
      with snoop mask ``{owner}`` and parks on it.
   #. A write woken by its own entry runs the decision again, with the
      owner-may-hold snoop of step 4 switched off (``acked`` flag), so it parks
      again only behind an eviction of its line started meanwhile. The flag is
      kept only while the write waits on its own entry.
   #. Requests of the background requester pass and change nothing.

   A read hit, an install, and a write hit that passes or takes an entry
   update the pseudo-LRU bits of the way. A request that parks changes
   nothing.

Parking and re-injection
   Each lane half has a 64-slot park buffer. A slot waits on one tracker entry,
   on a full tracker, or is ready. Park reservations (``pd_qos``) are held until
   ``pd_sf`` issues the request to memory, so the requests parked in
   ``pd_haz`` and ``pd_sf`` of a lane together never exceed the quota sum of 64,
   and neither buffer can overflow. The tracker releases at most one entry per
   lane per cycle (``trk_rel_*``). A release wakes every slot waiting on that
   entry and every slot waiting on a full tracker, including a request parking
   on it in the same cycle. A release of either lane wakes the full-tracker
   slots of both, because a lane can wait on a full tracker while the other
   lane holds every entry. The end of a sweep hold (``sweep_hold_end``) wakes
   them as well. Ready slots are re-injected lowest slot first.

Tracker
   Each entry holds its lane, line, kind, set and way (write kind), and for
   each host a state: idle, waiting for translation, queued to send, sent. An
   entry is active while any host state is not idle or its translation is in
   progress, and released when all are idle. The snoop ID of an entry's
   snoops is its index. Lane 0 allocates the lowest free entry and lane 1 the
   highest. Lane 1 may allocate only when at least two entries are free at the
   start of the cycle, so the two lanes can take the last two in one cycle.
   Hosts in port reset are dropped from the mask at allocation. A global
   counter raises a tick every ``SF_CTRL.TICK`` cycles. Each entry counts the
   ticks since its allocation, and on the tick after ``PD_SF_TO_TICKS`` of
   them the block completes every host state that is not idle and reports
   those hosts on ``sf_to_hosts``, except a host whose response is accepted
   in that cycle. The tracker's own mask uses ``hin_port_rst``, which rises a
   cycle after ``host_ready`` falls, and its report leaves a cycle after the
   tick, in the cycle the registers count it. ``pd_sf`` removes from the
   report every host whose ``host_ready`` is low in that cycle, and a report
   left with no host is not sent. An entry whose states are all idle, with no
   translation in
   flight, is released at the earliest three cycles later. The release pick
   of each lane rotates from the entry it released last, so an idle entry
   waits for at most 63 other releases of its lane.

Snoop path
   An entry that needs translation is picked (rotating priority), the
   reverse table is read at its pool block, and for each host in its mask the
   DPA line ``{host block index, pool line[20:0]}`` is translated by
   ``pd_dec_rev``. A hit stores the host line address and marks the host
   queued. A miss, or a host whose reverse valid bit is clear, is acknowledged
   by the block. Each host sends its queued snoops one per credit, by rotating
   priority over entries. A response from host ``h`` with ID ``e`` is accepted
   when ``e``'s state for ``h`` is sent; otherwise it is reported on
   ``sf_srsp_bad``. While ``hin_port_rst[h]`` is high every non-idle state of
   host ``h`` becomes idle (acknowledged by the block) and nothing is sent to
   it. The pool line of an entry is its channel line with the channel bit
   inserted at position ``2 + csr_chan_gran``. Two translation pipes
   (``PD_SF_XLT_PIPES``) each take one host of one entry a cycle, so up to two
   snoops are translated a cycle for both lanes together. Pipe 0 picks entries
   by rotating priority upward and takes the lowest host of its entry that
   needs translation. Pipe 1 picks downward from the highest entry, with its
   own rotation, and takes the highest host, and it stands back in a cycle in
   which pipe 0 takes the same pair. Each pipe reads the tracker line on its
   own port, the reverse table on its own copy and the host address through
   its own ``pd_dec_rev``, so the two pipes never wait for each other. Pipe 0
   uses the reverse table port that ``pd_rcfg`` and ``pd_bg`` share, and
   pipe 1 the copy in ``pd_map`` that ``pd_rcfg`` writes with every write of
   the table. A pair's in-progress flag is set in the pick cycle and cleared
   when the answer returns, so the two pipes never hold one pair. Each host stages two snoops (picked, then with its line read) and
   sends the second when ``hin_snp_cdt_ok`` is 1. A staged snoop that is no
   longer queued is dropped.

Walks
   A walk visits every set of both lane halves once, in set order, and changes
   the presence of the ways it selects. There are three kinds:

   .. list-table::
      :header-rows: 1

      * - Kind
        - Started by
        - Ways selected
        - Change
        - Snoops
      * - block sweep
        - ``rcfg_sw_vld`` with ``rcfg_sw_host_only`` 0
        - valid ways whose tag bits ``[20:10]`` (channel line bits ``[30:20]``)
          equal ``rcfg_sw_block``
        - presence cleared, the way becomes free
        - every host present
      * - host sweep
        - ``rcfg_sw_vld`` with ``rcfg_sw_host_only`` 1
        - ways of the block with host ``rcfg_sw_host`` present
        - that host's bit cleared, the other bits kept
        - that host
      * - presence clear
        - rising edge of ``hin_port_rst[h]``
        - ways of any block with a pending host present
        - the pending hosts' bits cleared
        - none

   ``pd_sf_walk`` holds the pending work and starts one walk at a time. A
   sweep waits while another walk runs, and a pending sweep goes before a
   pending presence clear. Port resets that begin while a walk runs are
   merged into one later clear walk for all those hosts. A clear step clears
   only the hosts whose port is still in reset (``hin_port_rst``), because a
   host that has left reset may already have read the line again. If the
   port leaves reset before the walk reaches a set, the host's bits in that
   set stay and only cause snoops that the host acknowledges.

   Each lane half walks its 1,024 sets on its own. A walk step reads the
   set's row on the filter RAM read port, passes ``f1`` and ``f2`` like a
   request and decides at ``f2``, so it sees the newest row through the same
   forwarding as requests (R1), and the requests after it see its row write
   and its tracker allocation the same way. One step per lane is in flight,
   so a lane takes at least three cycles per set and a walk takes at least
   3,072 cycles.

   The step uses the read port only in a cycle in which no re-injection, no
   shared queue head and no shared ``pd_haz`` candidate needs it. After 15
   cycles of waiting (``WALK_WAIT``) it takes the port ahead of the queue
   head and the candidate, and it holds the park buffer's pick so that the
   re-injections already picked drain within two cycles. A step therefore
   reads at most 18 cycles after it asks. A ``pd_haz`` candidate that loses
   the port to a step goes into the input queue, as after a re-injection.

Sweep step
   At ``f2`` a sweep step takes the lowest selected way that has no pending
   write invalidation (``trk_way_pend``, including this lane's allocation of
   the previous cycle). If a tracker entry is free for the lane, the step
   allocates it with the way's line (rebuilt from tag and set), the way, and
   the snoop mask of the table above, and writes the row. A block-sweep entry
   is of kind eviction. A host-sweep entry whose way keeps other hosts is of
   kind write, so the way counts as pending while the entry lives, no
   eviction can take it, and no second entry is made for the line. A request
   that meets the line at ``f1`` or ``f2`` parks behind the entry (R2), as
   behind an eviction. The set is read again until no selected way is left.
   A selected way with a pending write invalidation, or a step that finds no
   free tracker entry, makes the step read the same set again later. The
   pseudo-LRU bits are not changed. A step selects only the ways that it
   found at its first read of the set (``walk_todo_q`` of the lane), so a
   line installed after that read cannot keep the walk on the set.

   A sweep step that has selected ways but neither allocates nor leaves its
   set reports ``walk_held``. From the next cycle ``pd_sf_walk`` raises
   ``sweep_hold``, which stays high until the walk has read every set of
   both lane halves. While it is high a host request of either lane sees no
   free tracker entry and parks on a full tracker, so releases go to the
   sweep. ``sweep_hold_end`` pulses in the cycle the hold falls and wakes
   every slot waiting on a full tracker (design review, row V10).

   A presence clear makes no tracker entry and sends no snoop. It clears the
   bits of all ways of the set in one step, pending writes or not, so every
   set takes exactly one step.

Sweep completion
   Tracker entries made by a sweep carry a sweep mark. ``sf_sw_busy`` is 1
   from the cycle after ``rcfg_sw_vld`` and falls in the cycle of
   ``sf_sw_done``. A presence clear does not raise it. ``sf_sw_done``
   is a one-cycle pulse once both lane halves have walked every set and no
   marked entry is held, so every snoop of the sweep has been acknowledged,
   answered by port reset or completed by the time-out. Snoop addresses come
   from the reverse table and the host's decoders when each snoop is
   translated, so ``pd_rcfg`` changes the reverse entry and the decoders only
   after ``sf_sw_done``.

Port reset in the filter
   Besides the presence clear, a write that hits a way where a host in port
   reset is present does not count that host in ``others``, so it neither
   waits for it nor takes a tracker entry for it alone. A read of the reset
   host that reaches ``f2`` after the clear walk has passed its set sets the
   host's bit again, because its data is still returned inside the block.
   This costs one snoop after the port leaves reset, which the host
   acknowledges.

Unit boundaries of pd_sf
   Lane signals are per channel ``c`` and host signals per host ``h``,
   flattened as elsewhere.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir
        - Width
        - Meaning
      * - ``haz_nxt_vld``, ``haz_nxt_shared``, ``haz_nxt_line``
        - in
        - 1, 1, 31
        - combinational candidate of the ``pd_haz`` issue registers; if
          ``haz_iss_vld`` is 1 in cycle ``t+1``, ``haz_nxt_vld`` was 1 in
          cycle ``t`` with the same line
      * - ``haz_iss_vld``, ``haz_iss_desc``, ``haz_iss_hidx``
        - in
        - 1, ``PD_LD_W``, 10
        - request from ``pd_haz``; always accepted
      * - ``sf_stop``
        - out
        - 1
        - registered; ``pd_haz`` issues at most three requests after it rises
      * - ``sf_iss_vld``, ``sf_iss_desc``, ``sf_iss_hidx``
        - out
        - 1, ``PD_LD_W``, 10
        - request to ``pd_mem``; never valid while ``mem_stop`` is high
      * - ``mem_stop``
        - in
        - 1
        - registered stop of ``pd_mem``
      * - ``sf_pass_vld``, ``sf_pass_src``
        - out
        - 1, 3
        - one cycle after each ``sf_iss``, releases the park reservation of
          that source in ``pd_qos``
      * - ``sf_snp_vld``, ``sf_snp_id``, ``sf_snp_line``
        - out
        - 1, 6, 46
        - per host, registered and ANDed with ``host_ready``, driven straight
          to ``host_snp_*``
      * - ``sf_snp_take``
        - out
        - 1
        - per host, combinational: the snoop register loads this cycle, one
          snoop credit is used (``snp_take`` of ``pd_hin``); only while
          ``hin_snp_cdt_ok`` is 1 and ``hin_port_rst`` is 0; a snoop taken in
          the cycle before ``hin_port_rst`` rises is not presented, and its
          sent state becomes idle when ``hin_port_rst`` rises
      * - ``host_ready``
        - in
        - 1
        - per host, from ``pd_hin``, gates ``sf_snp_vld`` only
      * - ``hin_snp_cdt_ok``
        - in
        - 1
        - per host, the host has given at least one snoop credit
      * - ``hin_port_rst``
        - in
        - 1
        - per host, the port is in reset; a rising edge also starts a
          presence clear of the host
      * - ``rcfg_sw_vld``
        - in
        - 1
        - one-cycle pulse from ``pd_rcfg``, start a sweep; never while
          ``sf_sw_busy`` is 1
      * - ``rcfg_sw_block``
        - in
        - 11
        - pool block of the sweep, valid with ``rcfg_sw_vld``
      * - ``rcfg_sw_host_only``, ``rcfg_sw_host``
        - in
        - 1, 2
        - 0 for a block sweep, 1 for a host sweep of host ``rcfg_sw_host``
      * - ``sf_sw_busy``
        - out
        - 1
        - registered; a sweep is pending, walking or waiting for its snoops
      * - ``sf_sw_done``
        - out
        - 1
        - registered one-cycle pulse, the sweep has ended
      * - ``hin_srsp_vld``, ``hin_srsp_id``
        - in
        - 1, 6
        - per host, a credited snoop response
      * - ``sf_srsp_bad``, ``sf_srsp_bad_id``
        - out
        - 1, 6
        - per host, registered: that response matched no snoop sent and
          unanswered (protocol error kind 4)
      * - ``sf_rev_req``, ``sf_rev_addr``
        - out
        - 1, 11
        - per translation pipe, reverse table read at a pool block
      * - ``map_rev_gnt``
        - in
        - 1
        - per pipe, same cycle: the read was taken (``pd_rcfg`` has priority)
      * - ``map_rev_rdata``
        - in
        - 53
        - per pipe, reverse entry of its copy, two cycles after a granted read
      * - ``sf_xlt_vld``, ``sf_xlt_host``, ``sf_xlt_dpa_line``
        - out
        - 1, 2, 32
        - per pipe, translation request to its ``pd_dec_rev``
      * - ``dec_xlt_vld``, ``dec_xlt_hit``, ``dec_xlt_line``
        - in
        - 1, 1, 46
        - per pipe, the answer, three cycles later
      * - ``csr_chan_gran``, ``csr_sf_tick``
        - in
        - 3, 16
        - channel granularity code, timeout tick in cycles (0: no timeout)
      * - ``sf_to_vld``, ``sf_to_hosts``
        - out
        - 1, 4
        - registered pulse: entries completed by timeout this cycle, and the
          hosts whose acknowledgments they were missing
      * - ``sf_trk_count``
        - out
        - 7
        - tracker entries active

   Between the lane halves and the tracker, per lane ``c``:

   .. list-table::
      :header-rows: 1

      * - Signal
        - Dir (of the lane)
        - Width
        - Meaning
      * - ``lane_q_vld``, ``lane_q_line``, ``lane_q_set``
        - out
        - 1, 31, 10
        - the request in ``f1``
      * - ``trk_hit``, ``trk_hit_id``
        - in
        - 1, 6
        - in ``f2``, registered compare of that line with the active entries
          of lane ``c``, computed in ``f1`` without an entry released in that
          cycle
      * - ``trk_way_pend``
        - in
        - 8
        - in ``f2``, ways of the ``f1`` set with an active write entry
      * - ``trk_free_ok``, ``trk_free_id``
        - in
        - 1, 6
        - combinational from the free flops: the entry lane ``c`` may
          allocate this cycle
      * - ``lane_alloc_vld``, ``lane_alloc_line``, ``lane_alloc_set``,
          ``lane_alloc_way``, ``lane_alloc_wr``, ``lane_alloc_mask``
        - out
        - 1, 31, 10, 3, 1, 4
        - allocate entry ``trk_free_id`` in ``f2``; ``lane_alloc_wr`` is 1 for
          a write that hits (the entry keeps its set and way), 0 for an
          eviction and for the owner snoop of a write that misses
      * - ``trk_rel_vld``, ``trk_rel_id``
        - in
        - 1, 6
        - entry released this cycle; at most one per lane

   The lane keeps its own allocation of the previous cycle and compares it
   in ``f2`` for both the line and the set and way, because the tracker
   compare in ``f1`` did not see it.

Telemetry
---------

``pd_tel`` holds the per-host counters (``pd_tel_host``, one per host), the
sketch of each channel (``pd_tel_cm``, one per channel), which contains its
four rows (``pd_tel_row``) and its hot-page list (``pd_tel_hot``), and the
register access logic.

Per-host counters
   Every tap is registered, and the request and completion events travel
   through a four-stage pipeline so that every counter takes in the events of
   a cycle at the same edge. A read launch writes the 24-bit cycle count into
   a 256-entry ``pd_ram_1r1w`` at its tracker index. A data completion reads
   that entry with the index that ``pd_rsp`` gave one cycle earlier, and the
   difference is added to ``LAT_SUM`` and compared with ``LAT_MAX``.
   ``LAT_SUM`` is kept as a 32-bit low part whose carry is registered and
   added to the 16-bit high part one cycle later. A snapshot adds the pending
   carry while it copies, so the two adds never share a stage. A tracker entry
   freed by a completion is launched again at the earliest so that its
   timestamp write comes one cycle after the completion's timestamp read, so
   the two never meet on one address.

Sketch pipeline
   Each row of a channel's sketch (``pd_tel_row``) keeps its 1,024 counters
   as 128 words of eight counters, with a phase bit and a mark bit, in four
   ``pd_ram_1r1w`` of 128 x 130 bits. Requests write the update RAM and the
   walk writes the walk RAM, so both can write every cycle. Each of the two
   has a copy that takes the same writes. The update RAM and the walk RAM
   are read only by requests, and the copies only by queries and the walk. A
   request enters the request pipeline in the cycle after it leaves
   ``pd_sf``, a query enters the copy pipeline in the cycle after its
   ``CM_EST`` read is decoded, and the walk takes the copy pipeline in each
   cycle without a query. Neither pipeline ever waits.

   .. list-table::
      :header-rows: 1

      * - Stage
        - Work
      * - s1
        - registered ``sf_iss`` page, or the query page; hash of the four row
          indexes (an XOR tree over the constants), or the walk address in
          every row; RAM reads
      * - s2
        - word address compares with the writes of both RAMs in s3 and in
          the cycle before; written bits
      * - s3
        - RAM data, or the newer of the two writes it missed, for both RAMs;
          the word that holds the counters; pending operation applied to a
          stale word; increment with saturation; RAM writes
      * - s4
        - minimum of the four new counters, threshold compare; minimum of the
          four counters of a query
      * - s5
        - hot-page list update; query result

   The RAM read of s1 misses the writes of the two cycles before s3, so s2
   compares the word address with theirs and s3 takes the newest matching
   write instead of the RAM data, row by row and RAM by RAM. The walk reads
   each word once and never needs its own writes forwarded.

   A word is held by the update RAM when that RAM's mark equals the walk
   RAM's, and by the walk RAM otherwise. A request writes the walk RAM's mark
   with its word, and the walk writes the inverse of the update RAM's mark.
   When a request and the walk write one word in the same cycle, the walk
   writes the request's mark, so the request's word holds it. Two bits per
   word in flops (``upd_written_q`` and ``walk_written_q``) record whether
   each RAM has been written since ``rst_n``. A word that neither has
   reads as zero, and a RAM that has not been written takes no part in the
   mark compare, because the two copies of a RAM come out of reset with
   different contents. That is the whole clear after ``rst_n``.

Clear and halving
   A global phase bit toggles when a clear or halving starts, and the
   operation is recorded. A word whose phase bit differs from the global bit
   is stale. A request applies the recorded operation to every counter of the
   word it writes, and a query applies it to the value it returns. The walk
   reads every word of the four rows, one word of each in every cycle without
   a query of its channel, and writes each back into the walk RAM in the
   current phase. It takes 128 cycles and one more for each query.
   ``CM_BUSY`` falls in the fourth cycle after both channels' walks have read
   their last word. Because the next operation is refused or deferred until
   then, a word is never more than one operation behind. The list applies the
   operation two cycles after the sketch, the delay from s3 to s5, so the
   list entries of requests counted before the start are halved or removed
   with the rest.

Units as built
--------------

pd_hin
   The tracker and the slot list of bank ``HOST`` are linked free lists with
   next pointers in flops. Indexes never used since reset come from a counter,
   so no fill is needed after reset. The tracker takes two releases a cycle and
   the slot list three. Each error source of a port (request, snoop response,
   credit count) holds one pending log event; an event that finds its source
   pending is dropped and reported on ``hin_perr_lost``. Every snoop response
   received with a credit is passed on ``hin_srsp_*``. A response without a
   credit and a bad-ID report of ``pd_sf`` (``sf_srsp_bad``) share the
   snoop-response error source, and when both come in one cycle the report of
   ``pd_sf`` is kept and the other is lost.

   ``host_ready`` is ``port_rst_n`` and not ``port_rst_q``, both flops. The
   synchronizer output falls together with ``host_rst_n``, so ``host_ready``
   falls in the first cycle of a port reset, one cycle before ``port_rst_q``
   and ``hin_port_rst`` rise. Requests, snoop responses and credits from the
   host are taken only while ``host_ready`` is high, and the credit outputs
   are ANDed with it, so nothing is taken or returned in that cycle. Every other
   unit keys its port-reset handling on ``hin_port_rst``, so its first cycle of
   reset handling is the second cycle of the reset. The three outbound valids
   are gated with ``host_ready`` at the output, after their registers, so a
   completion or snoop loaded before ``hin_port_rst`` rises cannot reach the
   port in the first cycle. The gate is one AND of three flop outputs.

pd_dec
   Stage 1 compares the address with each decoder's base and stored limit
   (a limit of zero stands for ``2^24``). Stage 2 forms the chunk number,
   stages 3 and 4 divide it by three with nine and eight radix-4 steps, and
   stage 5 checks the position and adds the DPA base. The reverse path forms
   ``c * W + P`` as one three-input sum of shifted terms. The decoder document
   gives the arithmetic.

pd_qos
   The unit is built from three parts, each a module of its own: the four host
   buffers (``pd_qos_buf``), the regulator bank (``pd_qos_regulators``, the
   peak and sustained regulators and the guarantee meter of every requester)
   and the grant logic (``pd_qos_grant``, caps, park counts, eligibility, the
   two lane arbiters, the deficit counters, the grant outputs and the load
   indicator). The background buffer (``pd_qos_bg_buf``) and the port-reset
   register sit beside them.

   Each host buffer frees an entry bitmap by lowest index and keeps the links
   in flops; the descriptors sit in two one-read-one-write RAM copies, one per
   lane. Each lane list keeps four prefetched entries in flops, and an arrival
   to an empty list goes straight into a prefetch slot, so it can be granted two
   cycles after it arrives. The background requester has its own 32-entry
   buffer (``PD_QBUF_BG_DEPTH``) and at most one grant a cycle. Its
   descriptors and links are flops, below the RAM limit at every size, and
   each lane list reads its head descriptor directly, so it needs neither a
   second copy nor prefetch slots. An entry is freed at its grant, so the
   buffer holds exactly ``PD_QBUF_BG_DEPTH`` requests, the number that
   ``pd_bg`` counts. Its head and backlog outputs follow the same cycles as
   those of a host buffer.
   Each regulator is kept as slack, with conformance after zero, one and two
   grants computed one cycle ahead. The per-lane arbiter serves requesters
   behind their guarantee first, then requesters holding deficit credit, then
   any eligible requester, so a lane never idles with eligible work. Each
   arbiter counts its guarantee grants in a row in four bits that saturate at
   the limit of 15. At the limit, while an eligible requester is not behind,
   the turn goes to the requesters that are not behind in the order of the
   share class, and any grant outside the guarantee class clears the count.
   The deficit counters give each arbiter three class vectors, the credit
   holders and the two tests on the renewed deficit. All three come from the
   counters and registered weight terms alone, so the arbiters never wait for
   the round start, which depends on the eligibility of both lanes. The
   weight, the weight less one and twice the weight less one are registered
   from the register file, because the weight reaches ``pd_qos`` through the
   register write path, so each test is one adder and a sign bit behind the
   counter. The next deficit of each requester is chosen from six
   precomputed values by the round start and the grant count. A requester that may take only one more
   grant and waits on both lanes is offered to one lane at a time, alternating.

pd_haz
   The table has 256 sets of four ways. The set index is the exclusive OR of
   channel line bits [7:0], [15:8], [23:16] and [30:24], and the tag is bits
   [30:8]. The set is folded when a grant arrives and travels with it. Tags sit
   in four one-read-one-write RAMs written only on insert; the 1,024 busy flags
   are flops, and the hazard index is the set and way. Each check compares with
   the inserts of the two previous cycles. The park buffer has 64 slots whose
   state, hazard index and next pointer are flops and whose descriptors are in
   a RAM. The issue outputs are registered, so the lane stage takes three
   cycles from grant to issue, and a retirement re-injects the next waiter four
   cycles later.

   A request that finds its set full is parked on a queue of that set, and so
   is every later request to the set while the queue is not empty, even one
   that hits. Other sets go on. A way freed in the set sends the queue head
   back through the lookup ahead of new grants, where it is checked again and
   then issued or parked like a new request. It keeps its park slot until that
   check, and the set keeps its queue until then, so requests to one set leave
   the queue in arrival order. The next head is sent back at once when the
   check leaves a way free. A head sent back always finds a way, because
   nothing else allocates in a set with a queue. The first request of a queue
   issues seven cycles after the retirement that frees its way. The recheck
   read has priority over re-injection on the descriptor RAM. New grants wait
   in an eight-entry input queue only while a recheck holds the lookup, and
   ``haz_stop`` is raised from that queue's level alone. pd_haz accepts four
   grants after raising ``haz_stop`` and issues at most three after
   ``sf_stop`` rises.

   A scrub read that returns corrected keeps its hazard entry, and its
   write-back enters the issue registers from ``pd_bg`` on that entry with no
   grant, no lookup and no park slot. The issue registers load, in this
   order, a re-injected waiter, a write-back while ``sf_stop`` is low, and the
   request in the check stage. A holder in the check stage that loses to
   either is parked as ready and uses its own park reservation. The
   write-back's B retires the entry like any write, so the requests to the
   line that arrived after the scrub read follow the write-back in grant
   order. A full park buffer cannot hold the write-back up (R5).

   Re-injections alone can occupy the issue port on a saturated lane, because
   every holder displaced from the check stage is re-parked as ready and
   re-injected three cycles later, where it displaces the next holder. A
   write-back that is offered and not taken therefore sets a flag
   (``wb_wait_q``) which, from the next cycle until the write-back is taken,
   stops the park buffer from picking ready slots (``pick_hold``), as
   ``sf_stop`` does. Only the two re-injections already picked can still pass
   it. A write-back is therefore taken after at most three cycles of waiting with ``sf_stop`` low,
   counted from its first offer and over any ``sf_stop`` episodes in between,
   and at most two cycles after ``sf_stop`` falls. Rechecks are not held,
   because they reach the issue port only through the check stage, which the
   write-back outranks. The write-back issues in the cycle after it is taken,
   and the limit of three issues after ``sf_stop`` rises still holds, because
   a write-back is taken only while ``sf_stop`` is low.

pd_mem
   The read and write ID tables (``PD_RD_IDS`` and ``PD_WR_IDS`` entries, 256
   each at release) sit in one-read-one-write RAMs, written at issue and read
   when R or B returns. An entry holds the
   request ID, hazard entry, epoch and channel line (53 bits). The R beat is
   registered before it addresses the table, so ``mem_r_*`` leaves three
   cycles after the R handshake and ``mem_b_*`` two cycles after the B
   handshake; a write ID returns to its free list in the first B stage. Writes
   from the lane pass one register before write-ID allocation, and the
   write-queue stop counts the write held there. AW and W of a write leave from
   one four-entry buffer with both valids raised together, so the next write's
   AW waits for the current write's W handshake. ``mem_stop`` is the OR of three
   registered conditions: the AR queue, the write queue and the ID lists. An
   ID freed by ``rsp_rdid_free`` can be allocated from the next cycle.

   The free lists cannot tell which IDs the memory may answer, because a read
   ID stays allocated until its data completion is sent. Each channel
   therefore keeps one flop per read ID and one per write ID, set by the AR or
   AW handshake and cleared by the R beat with ``axi_rlast`` high or the B beat
   that ends it. The handshakes are registered and applied one cycle late, as
   the responses are from their first stage, so a beat in the first R or B
   stage is checked against the IDs outstanding in its own cycle. The check is
   one 256-to-1 select of a flop vector by the registered ID. An R beat whose
   ID bit is clear or whose ``axi_rlast`` is low, and a B beat whose ID bit is
   clear, do not enter the second stage. Such a beat frees no write ID and
   changes no ID flop, and it leaves on ``mem_r_drop`` or ``mem_b_drop`` in
   the cycle its return would have left, so the error log never sees a drop
   and a return of one channel in the same cycle. ID bits above the list size
   (``PD_REDUCED_IDS``) count as not outstanding. A dropped R beat does not
   read the read table. The write table is read at the B handshake, before the
   check, so a B beat with an unknown ID may read the address written in that
   cycle, and the value read is not used.

   The ID condition rises when the last read or write ID is taken, counting
   the write held before allocation. It has no slack, because every ID must
   remain usable, and it relies on ``pd_sf`` never issuing while ``mem_stop``
   is high. Host requests are kept within the IDs by the caps, whose sum per
   channel is at most 256. A scrub write-back holds a write ID but no cap, so
   without this condition a channel whose caps are full of writes could run
   out of write IDs.

   A scrub write-back (``PD_LOP_SCRUB_WB``) follows the path of a store write,
   but its line is read from ``pd_bg`` instead of the store. The read is made
   when the write-back is at the head of the write queue and the write buffer
   has a place reserved for it, and it needs no grant. Because a write-back
   holds no store slot, its request index [2:0] travels in the slot field of
   the write queue, and ``mem_slot_free_vld`` is never raised for it. Its W
   beat has every strobe set. With an empty write queue, ``mem_wb_rd_vld``
   is raised two cycles after ``sf_iss_vld``, and AW and W three cycles after
   that, as for a store write. The write-buffer fill selects among zeros,
   store data and ``pd_bg`` data, a 512-bit mux of three inputs.

pd_rsp
   The return buffer holds the 512 data bits of each read ID. Each buffer keeps
   one ready list per host in arrival order, whose entries hold the read ID, the
   poison flag and the tracker index (17 bits). The first two entries of a list
   are held in flops (the front), and the select reads only the head of the
   front, a four-to-one mux in front of the buffer's read address. The entry
   travels with the buffer read to the output stage. The rest of the list is
   linked through a link RAM (``pd_ram_1r1w``, 256 x 17), whose word at an
   entry's read ID holds the next entry of its sublist and is written when that
   entry arrives.

   A link read takes two cycles, so a single linked list could refill the front
   only every other cycle. The entries behind the front are therefore split
   into two sublists that take arrivals in turn, and moves into the front take
   them in the same turn, which keeps arrival order. Each sublist keeps its
   first entry, the read ID of its last entry and its length in flops. A move pushes the first
   entry of the next sublist into the front and, when that sublist holds
   another entry, reads its link to learn the new first entry, which is used
   straight from the RAM output two cycles later. A buffer moves at most one
   entry a cycle, into a front with fewer than two entries. Only the host
   popped in the cycle before can need a move, so one move a cycle keeps every
   front non-empty while its list is not, and a buffer can send to one host in
   every cycle. An entry that arrives for a list with nothing behind the front
   and room in it goes straight into the front, so it can be selected in the
   next cycle. A link is read only for an entry whose successor
   was counted in an earlier cycle, so a read never meets the write of the
   same link.

   ``hin_port_rst`` is registered at the input. A credit is taken in the select
   cycle; the tracker free and the tag lookup follow two cycles later for a
   data completion and one cycle later for a no-data completion. A completion
   is dropped when the registered port reset is set at the select or at the
   output register, and the output registers are ANDed with ``host_ready``, so
   a completion loaded in the first cycles of a port reset is not presented
   either. Such a completion was released on the way to the output register
   exactly like a dropped one (tracker index, read ID, buffer entry and cap
   count), and the credit it took is cleared with the port's other credits. In
   the cycle after ``hin_port_rst`` rises the port has no credit and its
   completions wait, and from the next cycle they are dropped. A data
   completion leaves four cycles after ``mem_r_vld`` and a no-data completion
   three cycles after ``mem_b_vld``.

   A scrub read passes beside the buffer through three registers per channel.
   In the cycle it occupies the first of them, that channel's buffer selects
   no host, so two cycles later the buffer has nothing on the free port and
   the scrub read ID takes it. The release time is therefore fixed and never
   depends on host traffic or credits, and no queue is needed. A scrub read
   costs its channel's buffer one select cycle, and at most eight scrub reads
   per channel are in flight.

pd_rcfg and pd_csr
   A commit holds every host from the start of its checks. It checks one
   queued command every six cycles, reading the forward maps and the reverse
   table, and keeps each command's result (reverse entry, owner-may-hold,
   sharers added) so a later command of the same commit sees it. After the
   decode and map stages have emptied it applies one command a cycle, writing
   the forward entries of several hosts in one cycle where a command needs it.
   A commit with add sharer flips the epoch, waits for the old epoch's count to
   reach zero, then writes each new sharer's forward entry with only that host
   held. ``pd_csr`` decodes the APB address in the setup phase and applies an
   accepted write one cycle after its access phase. The error log takes up
   to four events a cycle, and its room counts the head as free in a cycle in
   which a ``PERR_LOG`` read pops it.

pd_bg
   The background buffer count rises when a request is sent and falls with
   ``qos_bg_pop``, one cycle after the grant, so it never reads below the
   entries held in ``pd_qos``. A request is sent in a cycle in which the count
   is below 32. When both engines want to send, the one that did not send last
   goes, so neither takes the buffer from the other. The chosen descriptor is
   registered onto ``bg_req_*``.

   When the log and the scrub walk both ask for the reverse port, the one that
   was not granted last goes first. The other holds its request. Each takes
   ``map_rev_rdata`` only two cycles after its own grant.

pd_bg_san
   The engine walks a 22-bit count of writes sent. Bit 0 of the count is the
   channel and bits [20:1] are the low 20 bits of the channel line, above which
   sits the pool block. Every channel granularity moves the channel bit inside
   the block, so each channel holds the same 1,048,576 channel lines of a block
   and the walk needs no channel-bit insertion. The engine asks to send while
   lines are left, and ``pd_bg`` decides in the same cycle.

   Write responses are matched in a registered stage and added to a 22-bit
   count of responses in the next. Bit 21 of that count ends the sanitize.
   ``SAN_SENT`` shows every write sent up to the cycle of the register
   request, and ``SAN_ACKED`` the responses on ``mem_b_vld`` up to two cycles
   before it. A clear of ``SAN_ERR`` and an error counted in the same cycle
   leave ``COUNT`` at the new errors.

pd_bg_scrub
   The walk keeps the next pool line to send (``SCRUB_POS``) and a state:
   request the reverse entry, wait, take the entry, scrub. The entry's state is
   taken two cycles after the grant. A block that is not owned or shared moves
   the position to line 0 of the next block and requests again, so skipping a
   block takes at least four cycles. Clearing ``EN`` or writing ``SCRUB_POS``
   returns the walk to the request state and abandons a reverse read in
   flight.

   .. list-table::
      :header-rows: 1

      * - Stage
        - Work
      * - candidate
        - registered channel bit and channel line of the position, a 5-way
          select on ``csr_chan_gran``; stale for one cycle after the position
          moves, so the walk sends at most every second cycle
      * - send
        - lowest free slot of the candidate's channel, pacing count at zero,
          buffer decision in ``pd_bg``; the slot takes the channel line and
          epoch, the position advances, the pacing count loads ``INTERVAL - 1``
      * - return
        - match of source 4 and index bit 7 on ``mem_r_vld``; a corrected,
          unpoisoned return writes its data into the channel's buffer at the
          slot, its hazard index into the slot and the slot into the
          write-back queue; any other return frees the slot
      * - write-back
        - the queue head, its channel line, epoch and hazard index registered
          onto ``bg_wb_*`` when the register is empty or taken
      * - counters
        - return, corrected and poisoned flags registered, then added to the
          32-bit counters

   Each channel has 8 slots. A slot holds its channel line, epoch and hazard
   index in flops, and a busy bit that is set at the send and cleared by a
   return that is not written back or by the B of its write-back (source 4,
   index bit 7 set, slot in index [2:0]). The scrub data buffer of a channel is
   a ``pd_ram_1r1w`` of 8 x 512 bits, written by the return and read by
   ``mem_wb_rd_*``, whose output register gives ``bg_wb_rd_data`` two cycles
   after the request. The write-back queue of a channel is a ``pd_fifo`` of 8
   slot numbers, so it never fills.

   ``SCRUB_POS`` and ``SCRUB_STATUS.PASSES`` show the walk up to the cycle
   before the register request. ``IN_FLIGHT`` counts the busy slots of that
   cycle, and ``SCRUB_READS``, ``SCRUB_CORR`` and ``SCRUB_UNCORR`` count the
   returns on ``mem_r_vld`` up to two cycles before the request.

pd_bg_log
   Each cycle the read returns and write responses of both channels and the
   time-out of ``pd_sf`` are classified into a registered stage, one event
   per source at most, and written in the next cycle into their capture
   queue, a ``pd_fifo`` of 4 entries. A read return is an event when it is
   poisoned, or when it is a scrub read (source 4, index bit 7) returned
   corrected. A capture entry holds the kind, the request source and the
   channel line. A beat dropped by ``pd_mem`` arrives in place of a return of
   its channel and is captured by the same queue as a ``MEM_PROTO`` entry
   with its INFO bits and no line. Events lost on a full queue are registered and added to the
   fabric manager's ``OVERFLOW`` one cycle later, together with that log's own
   drop.

   One event at a time is routed by a state machine that takes a round-robin
   pick of the non-empty queues when it is idle.

   .. list-table::
      :header-rows: 1

      * - State
        - Work
      * - idle
        - pick and pop a queue; the event's kind, INFO, channel and channel
          line are registered
      * - line
        - the channel bit is inserted at pool line bit ``2 + csr_chan_gran``
          and the pool line registered
      * - fabric manager
        - the fabric manager's report is pushed; a time-out or a ``MEM_PROTO``
          event returns to idle with ``AVALID`` 0 and no address
      * - reverse read
        - ``log_rev_req`` with the pool block on ``log_rev_addr``, held until
          ``log_rev_gnt``
      * - reverse wait
        - ``map_rev_rdata`` is registered two cycles after the grant
      * - check
        - the hosts to report are the valid bits of an owned or shared entry
      * - translate
        - one host a cycle, lowest first, on registered ``bg_xlt_*`` with the
          DPA line ``{host block index, pool line [20:0]}``
      * - drain
        - wait until the last translation has returned, then idle

   The reverse read is requested in the third cycle after the event leaves
   its queue. A translation returns on ``dec_bg_xlt_*`` three cycles after
   ``bg_xlt_vld`` and is registered, and the host's report is pushed in the
   next cycle with ``AVALID`` equal to the hit and a zero address on a miss.
   With an immediate grant an event takes 9 cycles from its pop to the next
   pick when no host is reported, and 12 cycles plus one for each reporting
   host otherwise. A time-out or a ``MEM_PROTO`` event takes 3 cycles. The queues and the state
   machine hold at most 21 events, so a backlog clears within about 350
   cycles when the reverse port is free.

   The logs are five ``pd_fifo`` of 8 entries, a host entry holding kind,
   INFO, AVALID and the 46-bit host line and the fabric manager's the 32-bit
   pool line. ``bg_err_event`` and ``bg_fm_event`` are the registered pushes,
   kept or dropped. The register answer is registered one cycle after
   ``log_reg_req`` from the head of the selected log, and a ``POP`` or
   ``CLEAR_OVF`` acts in the request cycle. The unit decodes its own offsets
   and answers ``log_reg_err`` for any offset outside 0x40 to 0x8F or with
   bits [1:0] set.

Latency
-------

The idle read path, from ``host_req_vld`` to ``host_dc_vld``, excluding the AXI
round trip, is planned at 19 cycles. The hazard stage takes one cycle more than
planned because its issue port is registered, and the read return two more
because the read-ID table is a RAM read from a registered R beat. A read of a
shared block spends two more cycles in ``pd_sf`` for the filter row read. The figure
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
