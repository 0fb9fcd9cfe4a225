Paide-PMC interface specification
=================================

Paide-PMC connects four hosts to a 256 GB memory pool. Each host port carries
line requests in the host's own physical address space. The block decodes each
request through the host's decoders, maps the resulting device physical address
(DPA) to a pool block through the host's block map, orders it against other
requests to the same line, and issues it on one of two AXI4 manager ports. A
completion returns to the host on the same port. An APB4 subordinate carries all
management. This document specifies everything that is visible at the ports and
registers, and is the reference from which the testbench is written.

All traffic is whole 64-byte lines. Sizes in this document are the release
values.

Clocking and resets
-------------------

The block has one clock, ``clk``. Every port is synchronous to it.

``rst_n`` is the global active-low asynchronous reset. It clears all control
state. Its deassertion is synchronized inside the block. After it, the block
runs an initialization sweep of its tables that takes 2,048 cycles. Until the
sweep finishes, no host port is ready, no credit is returned, and map commands
and commit are refused as busy (``STATUS.INIT_DONE`` is 0). The first cycle in
which ``STATUS.INIT_DONE`` reads 1, register commands are accepted.

While ``rst_n`` is low, and for three cycles after it rises, ``apb_pready`` is
low and no APB transfer completes. A transfer started then completes once that
time is over.

``host_rst_n[h]`` is the active-low reset of host port ``h``. It is synchronized
inside the block (asynchronous assertion, synchronous deassertion). It is
described under Port reset.

``instance_id[1:0]`` is a strap. It is read back in the ``INSTANCE`` register
and has no other effect.

Top-level ports
---------------

Per-port and per-channel signals are flattened vectors. The field of host ``h``
(or channel ``c``) of a vector of element width ``W`` is ``[h*W +: W]``.

.. list-table:: Clock, reset, strap and interrupts
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - global reset, active low, asynchronous
   * - ``host_rst_n``
     - in
     - 4
     - per-port reset, active low
   * - ``instance_id``
     - in
     - 2
     - strap
   * - ``irq_host``
     - out
     - 4
     - per-host interrupt, active high, level
   * - ``irq_fm``
     - out
     - 1
     - fabric-manager interrupt, active high, level

.. list-table:: Host port, inbound (per port, x4)
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``host_req_vld``
     - 1
     - request valid
   * - ``host_req_op``
     - 2
     - opcode (see Opcodes)
   * - ``host_req_tag``
     - 16
     - host tag, returned in the completion
   * - ``host_req_addr``
     - 52
     - host physical address; bits [5:0] are ignored
   * - ``host_req_data``
     - 512
     - write data, byte ``i`` in bits ``[8*i +: 8]``
   * - ``host_req_mask``
     - 64
     - byte mask of a partial write; ignored for other opcodes
   * - ``host_snp_rsp_vld``
     - 1
     - snoop response valid
   * - ``host_snp_rsp_id``
     - 6
     - back-invalidate ID of the snoop answered
   * - ``host_cdt_ndc``
     - 2
     - no-data completion credits returned to the block this cycle (0 to 3)
   * - ``host_cdt_dc``
     - 2
     - data completion credits returned this cycle (0 to 3)
   * - ``host_cdt_snp``
     - 2
     - snoop credits returned this cycle (0 to 3)

.. list-table:: Host port, outbound (per port, x4)
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``host_ready``
     - 1
     - the port is out of reset and the credit exchange may start
   * - ``pd_cdt_req``
     - 2
     - request-header credits returned to the host this cycle (0 to 3)
   * - ``pd_cdt_wd``
     - 2
     - write-data credits returned this cycle (0 to 3)
   * - ``pd_cdt_snp_rsp``
     - 2
     - snoop-response credits returned this cycle (0 to 3)
   * - ``host_ndc_vld``
     - 1
     - no-data completion valid
   * - ``host_ndc_tag``
     - 16
     - tag of the completed request
   * - ``host_ndc_status``
     - 2
     - completion status (see Completion status)
   * - ``host_dc_vld``
     - 1
     - data completion valid
   * - ``host_dc_tag``
     - 16
     - tag of the completed read
   * - ``host_dc_data``
     - 512
     - read data
   * - ``host_dc_poison``
     - 1
     - the data is poisoned
   * - ``host_dc_load``
     - 2
     - load indicator (see Load indicator)
   * - ``host_snp_vld``
     - 1
     - back-invalidate snoop valid
   * - ``host_snp_id``
     - 6
     - back-invalidate ID
   * - ``host_snp_addr``
     - 46
     - line address (host address bits [51:6]) in the host's address space

.. list-table:: AXI4 manager (per channel, x2)
   :header-rows: 1

   * - Signal
     - Width
     - Value or meaning
   * - ``axi_awvalid``, ``axi_awready``
     - 1
     - write address handshake
   * - ``axi_awid``
     - 8
     - write ID, 256 outstanding
   * - ``axi_awaddr``
     - 40
     - line address, bits [5:0] zero
   * - ``axi_awlen``, ``axi_awsize``, ``axi_awburst``
     - 8, 3, 2
     - 0, 6 (64 bytes), INCR
   * - ``axi_awcache``, ``axi_awprot``
     - 4, 3
     - 0011, 000
   * - ``axi_wvalid``, ``axi_wready``
     - 1
     - write data handshake
   * - ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``
     - 512, 64, 1
     - data, byte strobes, always 1
   * - ``axi_bvalid``, ``axi_bready``
     - 1
     - write response handshake; ``axi_bready`` is held high
   * - ``axi_bid``, ``axi_bresp``
     - 8, 2
     - response ID and status
   * - ``axi_arvalid``, ``axi_arready``
     - 1
     - read address handshake
   * - ``axi_arid``
     - 8
     - read ID, 256 outstanding
   * - ``axi_araddr``
     - 40
     - line address, bits [5:0] zero
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``
     - 8, 3, 2
     - 0, 6, INCR
   * - ``axi_arcache``, ``axi_arprot``
     - 4, 3
     - 0011, 000
   * - ``axi_rvalid``, ``axi_rready``
     - 1
     - read data handshake; ``axi_rready`` is held high
   * - ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``
     - 8, 512, 2, 1
     - read response
   * - ``axi_ruser``
     - 1
     - bit 0 set: the memory corrected an error in this line

.. list-table:: APB4 subordinate
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
   * - ``apb_paddr``
     - in
     - 16
   * - ``apb_pwdata``
     - in
     - 32
   * - ``apb_pstrb``
     - in
     - 4
   * - ``apb_pprot``
     - in
     - 3
   * - ``apb_prdata``
     - out
     - 32
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1

Every AXI burst is a single beat. The block holds ``axi_rready`` and
``axi_bready`` high, so the memory may return responses at any rate.
``axi_awvalid`` and ``axi_wvalid`` of one write are raised in the same cycle,
and the two handshakes may complete in either order. AXI requests leave in an
order that is free except as stated under Ordering.

Opcodes
-------

.. list-table::
   :header-rows: 1

   * - ``host_req_op``
     - Name
     - Credits used
     - Completion
   * - 0
     - read
     - request header
     - data completion, or a no-data completion with an error status
   * - 1
     - full write
     - request header and write data
     - no-data completion
   * - 2
     - partial write
     - request header and write data
     - no-data completion
   * - 3
     - reserved
     - request header
     - no-data completion with status protocol error

A full write replaces the line. A partial write replaces the bytes whose mask bit
is set and leaves the others as they were. A partial write whose mask is all
zero leaves the line unchanged and still completes. The data bytes of a
partial write are sent on AXI as the host gave them, including bytes whose mask
bit is clear.

Completion status
-----------------

.. list-table::
   :header-rows: 1

   * - ``host_ndc_status``
     - Name
     - Meaning
   * - 0
     - ok
     - the write reached memory
   * - 1
     - access error
     - decode miss, wrong interleave position, unmapped or revoked block, or a
       write whose AXI response was not OKAY
   * - 2
     - protocol error
     - reserved opcode, or a write sent without a write-data credit
   * - 3
     - never sent
     -

A read that succeeds always ends in a data completion, with ``host_dc_poison``
set when the memory returned ``axi_rresp`` other than OKAY. A read that fails
decode or map ends in a no-data completion with status access error and never
reaches AXI.

Credits
-------

Every channel is credit-based. A credit promises acceptance, so no channel has a
ready signal. Credits are returned as counts of 0 to 3 per cycle.

Inbound, the block gives the host credits:

.. list-table::
   :header-rows: 1

   * - Credit
     - Total the host can hold
     - Returned when
   * - request header (``pd_cdt_req``)
     - 32
     - the request leaves the ingress queue, while the tag tracker (256 entries)
       also has room
   * - write data (``pd_cdt_wd``)
     - 128
     - the write's store slot is freed, after its AXI write beat or its error
   * - snoop response (``pd_cdt_snp_rsp``)
     - 64
     - the cycle after the response is received

A read or a reserved opcode consumes one request-header credit. A full or partial
write consumes one request-header credit and one write-data credit.

Outbound, the host gives the block credits for no-data completions
(``host_cdt_ndc``), data completions (``host_cdt_dc``) and snoops
(``host_cdt_snp``). The block sends one transfer per credit. It holds at most
255 credits of each kind. The host chooses how many to give and may withhold
them; doing so delays only that host's own completions and snoops.

Both sides start from zero credits when ``host_ready`` rises. The block returns
its credits in the same cycle or later. The host must return no credit and send
nothing while ``host_ready`` is low.

Protocol errors
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Log kind
   * - request with no request-header credit
     - dropped, no completion
     - 1
   * - full or partial write with a header credit and no write-data credit
     - no-data completion, protocol error; the header credit is consumed
     - 2
   * - reserved opcode
     - no-data completion, protocol error
     - 3
   * - snoop response with no credit, or with an ID that has no snoop pending
       to this port
     - dropped
     - 4
   * - an outbound credit count pushed above 255
     - the count saturates at 255
     - 5

The ``PERR_LOG`` tag field holds the request tag for kinds 1 to 3, the snoop
ID for kind 4 and zero for kind 5. Overflows of several credit counts of one
port in one cycle give one kind-5 event. A request dropped for lack of a header
credit uses no write-data credit. A snoop response that arrives with a credit
uses it even when it is a protocol error, and the credit is returned.

Each port holds one pending event per source (request, snoop response, credit
count) and the log takes the ports' events in turn. An event that finds its
source still pending, or finds the log full, is dropped and sets
``PERR_LOG.LOST``.

Every protocol error pushes an entry into the fabric-manager protocol error log
(``PERR_LOG``), sets the port's bit in ``PORT_ERR`` and raises the
``PROTO_ERR`` fabric-manager interrupt source. Anything sent while
``host_ready`` is low is ignored and is not a protocol error.

Address decode
--------------

Each host has four decoders. A decoder has an enable, a base ``B`` (256 MB
aligned, ``DEC_BASE`` holds address bits [51:28]), a device size ``S`` in units
of 256 MB, a ways setting ``W`` from 1, 2, 4, 8, 3, 6 and 12, a granularity
``G`` from 256 B to 16 KB, this device's position ``P``, and a DPA base ``D``
(256 MB aligned). The decoder covers host addresses from ``B`` up to, but not
including, ``B + S * W * 256 MB``.

For a request at host address ``A`` covered by an enabled decoder:

* the chunk number is ``n = (A - B) / G``;
* the request belongs to this device when ``n mod W = P``;
* the device physical address is ``DPA = D + (n div W) * G + (A mod G)``.

The result lies in ``D`` up to ``D + S * 256 MB``. A request that no enabled
decoder covers, or whose position does not match, is a decode error and gets a
no-data completion with status access error.

All decoders of a host take effect together at commit (see Reconfiguration). A
commit is refused when any enabled decoder has ``S = 0``, a ways code above 6, a
granularity code above 6, ``P >= W``, ``B + S * W * 256 MB`` beyond
``2^52``, or ``D + S * 256 MB`` beyond the pool (256 GB), and when two enabled
decoders of one host overlap in host address or in DPA. Decoders of different
hosts may overlap in DPA; the block maps decide what each host reaches.

Example, 3-way at 256 B: ``B = 0``, ``W = 3``, ``G = 256``, ``P = 1``,
``D = 0``. Address 0x100 is chunk 1, position 1, and maps to DPA 0x000.
Address 0x1FF maps to DPA 0x0FF and address 0x200 is chunk 2, a decode error.
Address 0x400 is chunk 4 (position 1) and maps to DPA 0x100.

Block maps and ownership
------------------------

The pool holds 2,048 blocks of 128 MB. DPA bits [37:27] are the host block
index and select the host's forward map entry. An entry holds a valid bit, the
pool block, a shared flag and an owner-may-hold flag. The pool address is the
pool block number followed by DPA bits [26:0].

The reverse ownership table holds, per pool block, its state, its owner and, per
host, a valid bit and the host block index that maps the pool block. The sharer
set of a block is the set of hosts whose valid bit is set other than the owner.

.. list-table:: Block states
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - free
     - sanitized and unowned
   * - 1
     - owned
     - mapped by its owner only
   * - 2
     - shared
     - mapped by its owner and at least one sharer
   * - 3
     - releasing
     - forward entries invalidated, draining
   * - 4
     - sanitizing
     - being overwritten with zeros
   * - 5
     - dirty
     - unowned, contents not yet sanitized

A request whose forward entry is invalid gets a no-data completion with status
access error and never reaches AXI. The access check uses the forward entry
alone.

The memory channel is pool address bit ``6 + 2 + CTRL.CHAN_GRAN`` (bit 8 for
256 B up to bit 12 for 4 KB). That bit is removed from the pool address to form
the 37-bit channel address, which is zero-extended to form ``axi_araddr`` or
``axi_awaddr`` on that channel.

Ordering
--------

The block orders requests to one line as follows.

* Requests of one host to one line take effect in the order the host sent them.
* Requests of different hosts to one line take effect in the order they are
  granted inside the block. Which of two such requests in flight together goes
  first is free.
* A read returns the line as left by every write to it that took effect before
  the read, with partial writes merged byte by byte.
* A write's no-data completion is sent after its AXI write response. A request
  from any host that is sent after the host has received that completion takes
  effect after the write.
* Completions of different requests may be returned in any order, and a data
  completion and a no-data completion may be sent to one host in the same cycle.

Requests to different lines are not ordered against each other.

Back-invalidate and the host rule
---------------------------------

The block keeps a snoop filter of 16,384 lines (8,192 per channel, eight ways
per set) for blocks in the shared state. Each filter line records which hosts
may hold a copy. Requests to blocks that are not shared do not use the filter.
In a lane, such a request can wait only behind shared requests that reached the
lane before it and are still in its eight-entry input queue.

A read from host ``h`` of a shared line records ``h`` as a holder. When the
block's forward entries carry owner-may-hold and the line is not yet in the
filter, the owner is recorded too. A line that enters a full set evicts another
line of that set, and every host recorded for the evicted line is snooped. The
read that caused the eviction does not wait for those acknowledgments.

A write or partial write from host ``h`` to a shared line that another host may
hold goes to memory only after each of those hosts has acknowledged a
back-invalidate snoop for the line. Its no-data completion follows the AXI
write response as for any write. After the write, ``h`` stays recorded if it
was and every other host is removed. A write to a line that is not in the
filter does not enter it. With owner-may-hold set, such a write from a host
other than the owner first snoops the owner.

A request to a line whose eviction snoops are still unanswered waits until
they are all in. A write that must snoop, or a read that needs a filter way,
waits while no tracker entry is free or every way of its set has a pending
invalidation. It is never refused, and the wait ends when a tracker entry is
released.

Snoops
   Each snoop is sent on ``host_snp_*`` with a 6-bit ID and the line address
   in that host's address space, one per snoop credit. The host answers with
   ``host_snp_rsp_vld`` and the same ID. The ID names one of 64 invalidations
   in progress, and at most one snoop per ID is outstanding to a port. An ID
   is used again once every host has answered it. The address is formed from
   the pool line through the block's reverse table (the host block index that
   maps the pool block) and the host's active decoders. A snoop whose line
   the host no longer maps, through either, is acknowledged by the block and
   not sent. Snoops to one host leave in any order.

Host rule
   A host that receives a snoop for a line acknowledges it at once and drops
   its copy of the line, even while its own read or write of that line is
   outstanding. The data that an outstanding read returns is then used once
   and not kept, and after an outstanding write completes the host keeps no
   copy of the line. With this rule the channels need no ordering among
   themselves. A host keeps a line after its own write completes only if it
   held a valid copy of the line when it sent the write and received no snoop
   for the line before the completion. A host can receive a snoop for a line
   it no longer holds, because dropping a clean copy does not clear its
   record, and it acknowledges that snoop at once.

Time-out
   ``SF_CTRL.TICK`` sets a tick in cycles (0 turns the time-out off). An
   invalidation whose acknowledgments are not all in between three and four
   ticks after it started is completed by the block. Each host whose
   acknowledgment was missing adds one to its ``SF_TO_CNT`` for each tick at
   which any of its snoops were completed by the time-out, and the
   ``SNP_TIMEOUT`` fabric-manager interrupt source is raised. A write waiting
   for that invalidation then goes to memory and completes with status ok. A
   host that missed the time-out may still hold a copy that is no longer
   current, so the fabric manager must treat it as failed. A late response to
   a timed-out snoop is a protocol error (kind 4), unless a new snoop with the
   same ID has been sent to that port and is unanswered, in which case it
   answers the new snoop.

Port reset
   While a port is in reset, every snoop to it is acknowledged by the block and
   never sent, and acknowledgments it still owed count as received, so writes
   of other hosts finish. Its records in the filter are left in place, because
   they only cause snoops that the host, after reset, acknowledges at once.

Credits
   A host that withholds snoop credits delays the writes of other hosts to
   lines it may hold, up to the time-out. Its own requests are not delayed by
   its snoops.

.. list-table:: Requests that meet on one shared line
   :header-rows: 1

   * - First
     - Second
     - Outcome
   * - read by ``h``
     - read by ``k``
     - both served in grant order; both recorded
   * - read by ``k`` (``k`` recorded)
     - write by ``h``
     - ``k`` is snooped; the write reaches memory after the acknowledgment;
       ``k``'s read, if still outstanding, returns the older data and is not
       kept
   * - write by ``h``
     - write by ``k``
     - grant order; each snoops the hosts recorded when it reaches the filter;
       neither host keeps the line if it was snooped before its completion
   * - write by ``h`` in flight
     - snoop to ``h`` for the same line
     - ``h`` acknowledges at once and keeps no copy after its write completes
   * - read by ``h`` in flight
     - snoop to ``h`` for the same line
     - ``h`` acknowledges at once and uses the returned data once
   * - eviction of the line (snoops outstanding)
     - any request to the line
     - the request waits until every acknowledgment is in
   * - eviction of the line
     - write by a holder ``h`` already past the filter
     - ``h`` is snooped with the others; it keeps no copy after its write
   * - write waiting for acknowledgments
     - time-out
     - the write goes to memory and completes with status ok; ``SF_TO_CNT``
       of each silent host counts
   * - write waiting for acknowledgments
     - port reset of a snooped host
     - that host's acknowledgment counts as received; the write goes on
   * - partial write
     - any of the above
     - as a write
   * - read returned poisoned
     - later write by another host
     - the reader is recorded and snooped as for any read; poison does not
       change the filter

Port reset
----------

While ``host_rst_n[h]`` is low, and afterwards until every request that port had
accepted has retired inside the block, the port is in reset: ``host_ready[h]``
is low, the port accepts nothing, returns no credit and sends no completion or
snoop. Requests already accepted from that host run to completion inside the
block (writes reach memory) and their completions are dropped. Snoop
acknowledgments still owed by that host count as received, and every new snoop
to it is acknowledged by the block and never sent. The host's outstanding counts
stay exact, and its regulators and deficit restart from their reset values when
the port leaves reset.

The port leaves reset when ``host_rst_n[h]`` is high and its last request has
retired. ``host_ready[h]`` then rises, ``STATUS.PORT_READY[h]`` reads 1 and the
``PORT_READY`` fabric-manager interrupt source is raised. Both sides start the
credit exchange from zero. Other ports are not affected at any time.

A global reset (``rst_n``) resets every port; each port leaves reset once the
initialization sweep has finished and its ``host_rst_n`` is high.

The initialization sweep marks every block dirty, because the memory keeps its
contents across ``rst_n``. Adding a dirty block as owned sanitizes it before its
forward entry becomes valid.

Reconfiguration
---------------

The fabric manager writes the shadow decoder registers and queues up to eight
map commands in ``MAP_CMD``, then writes ``COMMIT``. A commit first checks the
shadow decoders and every queued command in queue order, in the order given
under Registers, so a command can build on an earlier one of the same
commit. If any check fails, nothing is
applied, the queue is kept, ``COMMIT`` answers with ``PSLVERR`` and
``RCFG_STATUS`` gives the reason and the failing index. Otherwise the block
holds new requests of every host at the decoder input, waits until the decode
and map stages are empty, writes the tables and active decoders, empties the
queue and lets requests go, so no request sees half of a change. The
``COMMIT_DONE`` interrupt source is then raised. Requests held during a commit
are delayed, never refused.

.. list-table:: Map commands
   :header-rows: 1

   * - OP
     - Command
     - Checks (refused otherwise)
     - Effect
   * - 1
     - add owned block
     - the pool block is free or dirty; the host's entry at the host block index
       is invalid; no earlier queued command names the same pool block or the
       same host and host block index
     - reverse entry: state owned, owner ``HOST``, that host's valid bit and host
       block index; forward entry of ``HOST`` at ``HOST_BLOCK``: valid, pool
       block, shared and owner-may-hold clear
   * - 2
     - add sharer
     - the pool block is owned or shared (15); ``HOST`` is not its owner and
       its reverse valid bit is clear (15); the host's entry at the host block
       index is invalid (6); no earlier queued command names the same host and
       host block index, or the same pool block and host (7)
     - at commit: reverse entry state shared, that host's valid bit and host
       block index; the owner's forward entry gets shared set, and
       owner-may-hold set if the block was owned. After the drain below: the
       forward entry of ``HOST`` at ``HOST_BLOCK`` becomes valid with the pool
       block, shared set, the owner and the block's owner-may-hold
   * - 3
     - remove sharer
     - not supported in this release; refused at ``MAP_CMD``
     -
   * - 4
     - clear owner-may-hold
     - the pool block is shared and its owner's forward entry has
       owner-may-hold set (15)
     - at commit: owner-may-hold is cleared in the forward entries of the owner
       and of every sharer
   * - 5
     - release
     - not supported in this release; refused at ``MAP_CMD``
     -

A commit that holds at least one add sharer flips the epoch when it applies
its commands and then waits until ``EPOCH_CNT`` of the
old epoch reads zero, so that no request mapped before the commit (which could
have passed by the filter) is still in flight. It then writes the new sharers'
forward entries, one host at a time, holding that host at the decoder input
for a few cycles. While it waits, ``STATUS.RCFG_BUSY`` reads 1 and
``MAP_CMD`` and ``COMMIT`` are refused with code 2. The ``SHARE_DONE``
fabric-manager interrupt source is raised when the last entry is written. A
sharer's requests before then get an access error. A commit without add sharer
leaves the epoch unchanged.

The fabric manager clears owner-may-hold once the owner has written back and
dropped every copy it took while the block was owned. Until then, reads of the
block record the owner as a holder and a sharer's write of a line that is not
in the filter snoops the owner.

Removing a sharer and changing a decoder must not leave old requests or cached
copies behind. Both block new requests of the affected host, drain the old
epoch, and sweep that host's filter entries through the old reverse translation
before the reverse entry or the decoders change. Remove sharer and release,
which follow these rules, are not built in this release and are refused with
code 4.

Each request is stamped at map time with the current epoch bit
(``STATUS.EPOCH``), and two counters (``EPOCH_CNT0``, ``EPOCH_CNT1``) count the
requests of each epoch that have been mapped and have not yet received their AXI
response.

Arbitration and quality of service
----------------------------------

Each channel grants at most one request per cycle among the four hosts and the
background requester. A requester is eligible on a channel when it has a
request for that channel, both of its regulators conform, its outstanding count
on that channel is below its cap, and its count of requests reserved in that
lane is below its park quota. Eligible requesters behind their minimum guarantee
go first, in round robin. The rest share by deficit-weighted round robin with
one line as the cost of a grant.

Regulators
   Each requester has a peak regulator (interval ``QOS_PEAK_INT``, tolerance
   ``QOS_PEAK_TOL``) and a sustained regulator (interval ``QOS_SUST_INT``, burst
   tolerance ``QOS_SUST_TOL``), each the generic cell rate algorithm in
   virtual-scheduling form. With theoretical arrival time ``TAT``, a requester
   conforms at cycle ``t`` when ``t >= TAT - L``, and a grant sets
   ``TAT = max(t, TAT) + I``. Intervals and tolerances are in cycles with eight
   fraction bits. An interval of zero turns the regulator off. A requester whose
   regulator is turned off conforms to it from the third cycle after ``pd_qos``
   receives the new setting, whatever its ``TAT`` was, and the ``TAT`` is
   dropped. Both channels may
   grant one requester in the same cycle, and each grant advances its TATs.

Guarantee
   A requester with a nonzero ``QOS_GUAR_INT`` is behind its guarantee while its
   guarantee meter is at or below zero. The meter's slack ``D`` counts down one
   per cycle, is raised by the interval at each grant, and while the requester
   is backlogged may fall below zero down to ``-QOS_GUAR_LIM``, so lateness is
   made up by later grants. When the requester is not backlogged, ``D`` is held
   at or above zero.

Caps
   A read counts against its requester's cap on its channel from grant until its
   data completion is sent (or dropped). A write counts from grant until its AXI
   write response. A write to ``QOS_CAP`` that would make the sum of the caps of
   the five requesters on a channel exceed 256 is refused with ``PSLVERR``.

Park quotas
   A request holds a reservation in its lane from grant until it is issued to
   memory. A write to ``QOS_PARK`` that would make the sum of quotas on a lane
   exceed 64 is refused with ``PSLVERR``.

Load indicator
   ``host_dc_load`` gives the number of thresholds ``QOS_LOAD_THR.T1`` to
   ``T3`` that the host's outstanding count (both channels) reaches, and at
   least 2 while the host has a request held back by a regulator. The value on a
   completion reflects the outstanding count three cycles before the
   completion leaves the port. A read leaves the count in the cycle its data
   completion is sent, and a write in the third cycle after the cycle in
   which its AXI write response is accepted.

Registers
---------

The register file is 32 bits wide at 16-bit byte addresses. Reads of unmapped
addresses and writes to unmapped or read-only addresses complete with
``PSLVERR`` and have no effect. ``PSTRB`` selects the bytes written in
read-write registers. Writes to ``MAP_CMD`` and ``COMMIT`` need all four strobes
set and are refused with ``PSLVERR`` otherwise. ``PPROT`` is ignored. Plain
registers answer with no wait state. ``MAP_CMD``, ``COMMIT`` and ``TBL_DATA0``
may insert wait states. A refused write sets ``RCFG_STATUS.LAST_ERR``.

.. list-table:: Global and reconfiguration registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0000
     - ``ID``
     - RO
     - [31:0] 0x5044_0001
   * - 0x0004
     - ``INSTANCE``
     - RO
     - [1:0] ``instance_id``
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] INIT_DONE, [1] COMMIT_BUSY, [2] RCFG_BUSY (a sharing change waits
       for its drain),
       [3] EPOCH, [7:4] PORT_READY, [11:8] PORT_IN_RESET
   * - 0x000C
     - ``CTRL``
     - RW
     - [2:0] CHAN_GRAN (0): channel bit at 256 B shifted left by the value, 0
       to 4; a value above 4, or any write after the first successful commit,
       is refused
   * - 0x0010
     - ``FM_IRQ_STATUS``
     - W1C
     - [0] PROTO_ERR, [1] COMMIT_DONE, [2] INIT_DONE, [3] PORT_READY,
       [4] SNP_TIMEOUT, [5] SHARE_DONE (0 each)
   * - 0x0014
     - ``FM_IRQ_ENABLE``
     - RW
     - same bits (0); an event sets its status bit only when enabled
   * - 0x0018
     - ``FM_IRQ_MASK``
     - RW
     - same bits (0); ``irq_fm`` is the OR of status bits not masked
   * - 0x001C
     - ``PERR_LOG``
     - RO, read pops
     - [0] VALID, [3:1] KIND, [5:4] HOST, [6] LOST (entries dropped on a full
       log since the last read), [31:16] TAG; eight entries deep
   * - 0x0020
     - ``PORT_ERR``
     - W1C
     - [3:0] protocol error seen on port ``h`` (0)
   * - 0x0024
     - ``EPOCH_CNT0``
     - RO
     - [15:0] requests of epoch 0 in flight
   * - 0x0028
     - ``EPOCH_CNT1``
     - RO
     - [15:0] requests of epoch 1 in flight
   * - 0x0100
     - ``MAP_CMD``
     - WO
     - [10:0] POOL_BLOCK, [22:12] HOST_BLOCK, [25:24] HOST, [30:28] OP; pushes
       one command; refused when busy, full or OP is not supported
   * - 0x0104
     - ``COMMIT``
     - WO
     - [0] COMMIT, [1] DISCARD (empties the queue); refused when busy or when a
       check fails
   * - 0x0108
     - ``RCFG_STATUS``
     - RO
     - [3:0] QUEUED, [4] COMMIT_BUSY, [5] INIT_BUSY, [11:8] LAST_ERR,
       [15:12] LAST_ERR_INDEX
   * - 0x0110
     - ``TBL_ADDR``
     - RW
     - [10:0] INDEX, [13:12] HOST, [16] SEL (0 forward map of HOST, 1 reverse
       table) (0)
   * - 0x0114
     - ``TBL_DATA0``
     - RO
     - reading performs the table read: forward entry in [15:0] ([15:14]
       owner, bit 13 valid, 12 shared, 11 owner-may-hold, [10:0] pool block),
       or reverse entry bits [31:0]
   * - 0x0118
     - ``TBL_DATA1``
     - RO
     - reverse entry bits [52:32] of the last table read
   * - 0x0200
     - ``SF_CTRL``
     - RW
     - [15:0] TICK, snoop time-out tick in cycles, 0 for no time-out (0x1000)
   * - 0x0204
     - ``SF_STATUS``
     - RO
     - [6:0] invalidations in progress (tracker entries in use)
   * - 0x0210 + 4 * h
     - ``SF_TO_CNT[h]``
     - RW
     - [15:0] ticks at which snoops to host ``h`` were completed by the
       time-out, saturating at 0xFFFF (0); any write clears it

The reverse entry holds the state in bits [2:0], the owner in [4:3], the
per-host valid bits in [8:5] and the host block index of host ``h`` in
``[9 + 11*h +: 11]``.

Refusals are checked in a fixed order. A ``MAP_CMD`` write checks codes 1, 2,
3 and 4 in that order. A commit checks the decoders first, in the order host
times four plus decoder, each for field range (8), then extent (10), then
overlap (9), an overlap being reported on the higher-numbered decoder. It then
checks the queued commands in queue order. An add owned block is checked
against the tables as they were before the commit (5, then 6). An add sharer is
checked against the state and owner of its pool block as left by the earlier
commands, and against its host's valid bit and forward entry as they were
before the commit (15, then 6). A clear owner-may-hold is checked against its
pool block as left by the earlier commands (15). Code 7 comes last, against the
earlier queued commands. A clear owner-may-hold names only its pool block.
``LAST_ERR_INDEX`` gives the decoder number (host times four plus decoder), the
queue position or the QoS requester of the refusal, and is 0 otherwise. Writes
refused for an unmapped or read-only address, or for missing strobes, do not
change ``LAST_ERR``. Reading ``MAP_CMD`` or ``COMMIT`` completes with
``PSLVERR``, and an address whose bits [1:0] are not zero is unmapped. A
``TBL_DATA0`` read during the initialization sweep is refused with code 1.
A ``COMMIT`` write with both bits set discards the queue; with neither bit set
it does nothing and completes without error.

A commit holds every host at the decoder input from the start of its checks,
because the checks read the forward maps, and ``PREADY`` rises when the checks
end. The tables are then written while ``STATUS.COMMIT_BUSY`` is set, for at
most about ten cycles; in that window ``MAP_CMD`` and ``COMMIT`` are refused
with code 2 and a ``TBL_DATA0`` read waits. A decoder may end exactly at
``2^52``.

.. list-table:: ``RCFG_STATUS.LAST_ERR`` codes
   :header-rows: 1

   * - Code
     - Reason
   * - 0
     - none
   * - 1
     - initialization sweep running
   * - 2
     - commit or sharing change in progress
   * - 3
     - map command queue full
   * - 4
     - unsupported command
   * - 5
     - pool block not free or dirty
   * - 6
     - host block index already mapped
   * - 7
     - conflicts with an earlier queued command
   * - 8
     - decoder field out of range (S, ways, granularity, position)
   * - 9
     - decoders overlap
   * - 10
     - decoder beyond the pool or the host address space
   * - 11
     - channel granularity locked or out of range
   * - 12
     - cap sum over 256
   * - 13
     - park quota sum over 64
   * - 14
     - weight of zero
   * - 15
     - pool block not owned or shared, host is its owner or already maps it, or
       owner-may-hold already clear

.. list-table:: Per-host registers, host ``h`` at 0x1000 + 0x100 * h
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x00 + 0x10 * d
     - ``DEC_BASE[d]``
     - RW
     - [23:0] host address bits [51:28] (0)
   * - 0x04 + 0x10 * d
     - ``DEC_SIZE[d]``
     - RW
     - [10:0] device size ``S`` in 256 MB (0)
   * - 0x08 + 0x10 * d
     - ``DEC_CTRL[d]``
     - RW
     - [0] EN (0), [6:4] WAYS code (0), [10:8] GRAN code (0),
       [19:16] POS (0)
   * - 0x0C + 0x10 * d
     - ``DEC_DPA_BASE[d]``
     - RW
     - [9:0] DPA bits [37:28] (0)
   * - 0x80
     - ``QOS_WEIGHT``
     - RW
     - [7:0] weight (1); zero is refused
   * - 0x84
     - ``QOS_PEAK_INT``
     - RW
     - [15:0] interval, 8.8 cycles (0, off)
   * - 0x88
     - ``QOS_PEAK_TOL``
     - RW
     - [23:0] tolerance, 16.8 cycles (0)
   * - 0x8C
     - ``QOS_SUST_INT``
     - RW
     - [15:0] interval, 8.8 cycles (0, off)
   * - 0x90
     - ``QOS_SUST_TOL``
     - RW
     - [23:0] burst tolerance, 16.8 cycles (0)
   * - 0x94
     - ``QOS_GUAR_INT``
     - RW
     - [15:0] guarantee interval, 8.8 cycles (0, no guarantee)
   * - 0x98
     - ``QOS_GUAR_LIM``
     - RW
     - [23:0] lateness the meter may carry, 16.8 cycles (0)
   * - 0x9C
     - ``QOS_CAP``
     - RW
     - [8:0] CH0 (64), [24:16] CH1 (64); sum check per channel
   * - 0xA0
     - ``QOS_PARK``
     - RW
     - [6:0] CH0 (16), [22:16] CH1 (16); sum check per lane
   * - 0xA4
     - ``QOS_LOAD_THR``
     - RW
     - [8:0] T1 (64), [18:10] T2 (128), [28:20] T3 (192)
   * - 0xC0
     - ``HOST_IRQ_STATUS``
     - W1C
     - [0] ERRLOG (0; no source in this release)
   * - 0xC4
     - ``HOST_IRQ_ENABLE``
     - RW
     - [0] (0)
   * - 0xC8
     - ``HOST_IRQ_MASK``
     - RW
     - [0] (0)

The background requester has the QoS registers ``QOS_WEIGHT`` to ``QOS_PARK``
at 0x1480 to 0x14A0, with reset values weight 1, cap 0 on both channels and
park quota 0, so it is never eligible until it is programmed. The decoder
registers are shadows: reads return the value written, and the decoders change
only at commit. QoS registers take effect within three cycles of the write.

``irq_host[h]`` is the OR of ``HOST_IRQ_STATUS`` bits of host ``h`` not masked.

Units not built in this release
-------------------------------

Background traffic (patrol scrub, sanitize, error logs) and telemetry are not
built, nor are the map commands remove sharer and release. Their consequences
at the ports: a dirty block added as owned is not sanitized, ``HOST_IRQ_STATUS``
has no source, and map command codes 3 and 5 are refused with code 4.
