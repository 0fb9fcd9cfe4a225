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
runs an initialization sweep of its tables that takes 2,048 cycles, so
``STATUS.INIT_DONE`` reads 1 from the 2,050th rising edge of ``clk`` after
``rst_n`` rises. Until the sweep finishes, no host port is ready, no credit
is returned, and map commands and commit are refused with code 1
(``STATUS.INIT_DONE`` is 0). In the first cycle in which ``STATUS.INIT_DONE``
reads 1, register commands are accepted and the ``INIT_DONE`` fabric-manager
interrupt source is raised, so software that wants this interrupt enables it
before the sweep ends. For a port whose ``host_rst_n`` was already high when
``rst_n`` rose, ``host_ready`` rises in the cycle after the first cycle in
which ``STATUS.INIT_DONE`` reads 1.

While ``rst_n`` is low, and for three cycles after it rises, ``apb_pready`` is
low and no APB transfer completes. The register file samples a setup phase
only from the third rising edge of ``clk`` after ``rst_n`` rises. A transfer
whose setup phase was sampled by an earlier edge, or that was open when
``rst_n`` fell, completes with ``PSLVERR`` in the first cycle in which
``apb_pready`` can rise. It has no effect and a read returns zero.

``rst_n`` is also the reset of both AXI ports. The memory must be reset with
it and drop every transaction still outstanding, because the block forgets its
AXI IDs and would take a late response for a new request. While ``rst_n`` is
low, every AXI valid output and ``axi_rready`` and ``axi_bready`` are low. The
two ready outputs rise with the third rising edge of ``clk`` after ``rst_n``
rises, the edge from which the register file samples a setup phase, and stay
high until the next reset.

``host_rst_n[h]`` is the active-low reset of host port ``h``. Unlike ``rst_n``
it is synchronous to ``clk`` and meets the same input delays as the other
inputs. Its fall takes effect in the cycle in which it is low, and its rise is
synchronized inside the block. It is described under Port reset.

``instance_id[1:0]`` is a strap. It is read back in the ``INSTANCE`` register
and has no other effect.

While ``rst_n`` is low, ``host_ready``, the credit outputs, the valid outputs
of the host ports, ``irq_host`` and ``irq_fm`` are low. Every interrupt status
and enable bit resets to zero, so both interrupt outputs stay low after the
reset until software enables a source and its event occurs.

Top-level ports
---------------

Per-port and per-channel signals are flattened vectors. The field of host ``h``
(or channel ``c``) of a vector of element width ``W`` is ``[h*W +: W]``. The
data, tag, ID, address and status outputs that go with a valid output carry
no meaning in a cycle in which that valid is low.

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
     - per-port reset, active low, synchronous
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
     - Dir
     - Width
     - Value or meaning
   * - ``axi_awvalid``, ``axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``axi_awid``
     - out
     - 8
     - write ID, 256 outstanding
   * - ``axi_awaddr``
     - out
     - 40
     - line address, bits [5:0] zero
   * - ``axi_awlen``, ``axi_awsize``, ``axi_awburst``
     - out
     - 8, 3, 2
     - 0, 6 (64 bytes), INCR
   * - ``axi_awcache``, ``axi_awprot``
     - out
     - 4, 3
     - 0011, 000
   * - ``axi_wvalid``, ``axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``
     - out
     - 512, 64, 1
     - data, byte strobes, always 1
   * - ``axi_bvalid``, ``axi_bready``
     - in, out
     - 1
     - write response handshake; ``axi_bready`` is high outside reset
   * - ``axi_bid``, ``axi_bresp``
     - in
     - 8, 2
     - response ID and status
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``axi_arid``
     - out
     - 8
     - read ID, 256 outstanding
   * - ``axi_araddr``
     - out
     - 40
     - line address, bits [5:0] zero
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``
     - out
     - 8, 3, 2
     - 0, 6, INCR
   * - ``axi_arcache``, ``axi_arprot``
     - out
     - 4, 3
     - 0011, 000
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1
     - read data handshake; ``axi_rready`` is high outside reset
   * - ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``
     - in
     - 8, 512, 2, 1
     - read response
   * - ``axi_ruser``
     - in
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

Every AXI burst is a single beat. Outside reset the block holds
``axi_rready`` and ``axi_bready`` high, so the memory may return responses at
any rate.
``axi_awvalid`` and ``axi_wvalid`` of one write are raised in the same cycle,
and the two handshakes may complete in either order. The next write on the
channel is raised only after both handshakes of the previous one, so W beats
follow the order of their AW. AXI requests leave in an order that is free
except as stated under Ordering. The ports have no lock, QoS, region or user
signals other than ``axi_ruser``. Where the memory has such inputs, they are
tied to zero.

The memory may return responses in any order. Every read outstanding on a
channel has its own ``axi_arid`` and every write its own ``axi_awid``, and an
ID is used again only after the response of its previous transaction has been
accepted. A request to a line is issued only after the response to the
previous request to that line has been accepted, so the memory needs no
ordering of its own.

A response that the block did not ask for is accepted and dropped. This is an
R beat whose ``axi_rid`` is not outstanding on that channel, an R beat with
``axi_rlast`` low, or a B beat whose ``axi_bid`` is not outstanding on that
channel. A read ID is outstanding from the cycle after its AR handshake until
its R beat with ``axi_rlast`` high is accepted, and a write ID from the cycle
after its AW handshake until its B beat is accepted. A dropped beat frees no
ID, completes no request, sends nothing to a host, is not counted by
telemetry and changes no other state of the block, except that it is
reported as a ``MEM_PROTO`` event (see Error logs). An R beat with
``axi_rlast`` low and an outstanding ID leaves that read outstanding, and the
read completes with the later beat of that ID that has ``axi_rlast`` high.
The memory must follow AXI4 in sending a B beat only after the W handshake
of its write. The block does not check that order, so a B beat with an
outstanding ID is taken as that write's response. The W beat still follows
with the write's data and strobes, but the completion to the host and the
release of the line's ordering are taken from the B beat, so the order of
later requests to that line then rests on the memory.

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

A full write replaces the line and is sent on AXI with every ``axi_wstrb`` bit
set. A partial write replaces the bytes whose mask bit is set and leaves the
others as they were. It is sent with ``axi_wstrb`` equal to its mask, so a
partial write whose mask is all zero leaves the line unchanged and still
completes. The data bytes of a partial write are sent on AXI as the host gave
them, including bytes whose mask bit is clear.

The block does not interpret tags. A host may use one tag on several requests
in flight, and each of them gets its own completion carrying that tag.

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
       also has room. The tracker counts a request from its acceptance, so a
       port holds at most 256 accepted requests, those in the ingress queue
       included
   * - write data (``pd_cdt_wd``)
     - 128
     - the write's store slot is freed, after its AXI write beat or its error
   * - snoop response (``pd_cdt_snp_rsp``)
     - 64
     - the cycle after the response is received

A read or a reserved opcode consumes one request-header credit. A full or partial
write consumes one request-header credit and one write-data credit. The block
counts a credit as held by the host from the cycle in which it is returned, so
the host may use it in that cycle.

Outbound, the host gives the block credits for no-data completions
(``host_cdt_ndc``), data completions (``host_cdt_dc``) and snoops
(``host_cdt_snp``). The block sends one transfer per credit. It holds at most
255 credits of each kind. The host chooses how many to give and may withhold
them. Withheld credits delay that host's own completions and snoops. Withheld
data-completion credits can also hold the host's caps full and so delay the
drain of a commit (see Completion bounds under Reconfiguration), and withheld
snoop credits delay the writes of other hosts to lines the host may hold, up
to the snoop time-out (see Back-invalidate and the host rule).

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

Every protocol error pushes an entry into the fabric-manager protocol error log
(``PERR_LOG``), sets the port's bit in ``PORT_ERR`` and raises the
``PROTO_ERR`` fabric-manager interrupt source, except that an entry can be
dropped as described below. Anything sent while ``host_ready`` is low is
ignored and is not a protocol error.

Each port holds one pending event per source (request, snoop response, credit
count) and passes one of them to the log each cycle, taking the three sources in
turn. Among the sources that hold an event, the port passes the first in the
order request, snoop response, credit count that follows the source it passed
last, so a held event waits at most two cycles. After ``rst_n`` the request
source goes first, and a port reset leaves the turn as it is. In each cycle the
log takes the events passed by all four ports, in port order from port 0, while
it has room. A ``PERR_LOG`` read that pops the head in the same cycle frees that
place for them, as a pop does in the error logs. An event is dropped and sets
``PERR_LOG.LOST`` when its source still holds an event that is not passed on in
the same cycle, or when it finds the log full. A snoop response without a credit
and an ID error found by the filter in the same cycle of one port keep the
filter's event and drop the other. An error that the port sees in cycle ``T``,
other than a snoop ID error, which the filter finds later, is in ``PERR_LOG``
and sets ``PORT_ERR`` and ``PROTO_ERR`` from cycle ``T + 2`` when no other event
of its port waits ahead of it.

An event passed in cycle ``X`` sets ``PORT_ERR`` and ``PROTO_ERR`` at the end
of ``X`` whether the log takes it or finds it full. An event dropped at its
port gets no entry. It sets ``LOST``, ``PORT_ERR`` and ``PROTO_ERR`` at the
end of cycle ``T + 1``, where ``T`` is the cycle in which the port saw it,
and the event that its source holds sets ``PORT_ERR`` and ``PROTO_ERR`` again
when it is passed. ``LOST`` is also set at the end of cycle ``X`` by an event
that finds the log full in ``X``.

A ``PERR_LOG`` read that completes with ``PREADY`` high in cycle ``D`` returns
the head entry and ``LOST`` as they are in cycle ``D``. At the end of ``D`` it
pops that entry and clears ``LOST``. An event taken in cycle ``D`` is therefore
returned by a later read, even when the log was empty in ``D``, and a ``LOST``
set at the end of ``D`` is kept for the next read. A read of an empty log
returns ``VALID`` 0 and ``LOST``, pops nothing and clears ``LOST``.

Address decode
--------------

Each host has four decoders. A decoder has an enable, a base ``B`` (256 MB
aligned, ``DEC_BASE`` holds address bits [51:28]), a device size ``S`` in units
of 256 MB, a ways setting ``W`` from 1, 2, 4, 8, 3, 6 and 12, a granularity
``G`` from 256 B to 16 KB, this device's position ``P``, and a DPA base ``D``
(256 MB aligned). The decoder covers host addresses from ``B`` up to, but not
including, ``B + S * W * 256 MB``.

``DEC_CTRL`` holds the ways and the granularity as codes.

.. list-table:: Decoder codes
   :header-rows: 1

   * - Code
     - ``WAYS`` (``W``)
     - ``GRAN`` (``G``)
   * - 0
     - 1
     - 256 B
   * - 1
     - 2
     - 512 B
   * - 2
     - 4
     - 1 KB
   * - 3
     - 8
     - 2 KB
   * - 4
     - 3
     - 4 KB
   * - 5
     - 6
     - 8 KB
   * - 6
     - 12
     - 16 KB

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

Requests of the background requester (sanitize writes and scrub reads) take
part in this order like the requests of a host. A scrub write-back takes effect
after its scrub read and before every request to the line granted after that
read (see Patrol scrub).

Requests to different lines are not ordered against each other.

Back-invalidate and the host rule
---------------------------------

The block keeps a snoop filter of 16,384 lines (8,192 per channel, eight ways
per set) for blocks in the shared state. A line whose 31-bit channel line
address (channel address bits [36:6]) is ``L`` goes in set
``L[9:0] ^ L[19:10] ^ L[29:20] ^ {9'b0, L[30]}`` of its channel. Each filter
line records which hosts may hold a copy. Requests to blocks that are not
shared do not use the filter. In a lane, such a request can wait only behind
shared requests that reached the lane before it and are still in its
eight-entry input queue.

A read from host ``h`` of a shared line records ``h`` as a holder. When the
block's forward entries carry owner-may-hold and the line is not yet in the
filter, the owner is recorded too. A line that enters a full set evicts another
line of that set, and every host recorded for the evicted line is snooped.
Which line of the set is evicted is free. The read that caused the eviction
does not wait for those acknowledgments.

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
   not sent. Snoops to one host leave in any order. The block translates up
   to two snoops a cycle for both channels together and sends at most one
   snoop a cycle on each port, while the port has snoop credits.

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
   ``SNP_TIMEOUT`` fabric-manager interrupt source is raised. The count and the
   interrupt source take the time-out as an event of the same cycle. A snoop
   to a port in reset is answered by the block and is never timed out. A host
   whose port is in reset in the cycle of a tick, the first cycle of the reset
   included, is not counted in ``SF_TO_CNT`` for that tick and is not named in
   its ``SNP_TIMEOUT`` event, and a tick at which every missing acknowledgment
   was owed by ports in reset raises no ``SNP_TIMEOUT`` source and logs no
   event. A write waiting for that invalidation then goes to memory and completes with status
   ok. A host that missed the time-out may still hold a copy that is no longer
   current, so the fabric manager must treat it as failed. A late response to a
   timed-out snoop is a protocol error (kind 4), unless a new snoop with the
   same ID has been sent to that port and is unanswered, in which case it
   answers the new snoop.

Port reset
   While a port is in reset, every snoop to it is acknowledged by the block and
   never sent, and acknowledgments it still owed count as received, so writes
   of other hosts finish. When the port enters reset the block clears that
   host's records from the filter, which takes at least 3,072 cycles and stops
   when the port leaves reset. A write by another host to a line that only the
   reset host is recorded for completes without waiting. A read of the reset
   host that was still in flight can record the host again, so after reset the
   host can receive a snoop for a line it does not hold, and it must
   acknowledge it like any other.
   A request of another host can reach a line before the clear has passed it,
   and then finds the reset host still recorded. A read adds its own host to
   that record, and a write removes the reset host as it removes every other
   host. Whether the request or the clear comes first is free, so the line
   that a later allocation in the set evicts can depend on how far the clear
   has run.

Sweeps
   A block release and the removal of a sharer remove the block's records from
   the filter before the block or the sharer's mapping changes (see Release
   and Remove sharer). Every host recorded for a line of the block (for a
   removal, the removed host only) receives one snoop for that line. The snoop
   is the same message as any other back-invalidate snoop: it carries the
   host's own line address, made from the mapping that is still in place,
   uses one snoop credit, and counts toward ``SF_TO_CNT`` when the host does
   not answer within the time-out. A host answers it by the host rule. The
   command's completion interrupt is raised only after every snoop of the
   sweep has been acknowledged, timed out, or answered by a port reset.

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
   * - sweep snoop of the line outstanding
     - any request to the line
     - the request waits until every acknowledgment is in
   * - write waiting for acknowledgments
     - sweep of its block
     - the sweep passes the line after the write's acknowledgments are in;
       each host is snooped once for the line
   * - port reset of ``h``
     - write by ``k`` to a line recorded for ``h``
     - the write does not wait for ``h``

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

In the first cycle of the reset and in every later cycle of it, the port
outputs below are held at zero, and a request, snoop response or credit that
the host presents is ignored.

.. list-table:: Port outputs while the port is in reset
   :header-rows: 1

   * - Signal
     - Value
   * - ``host_ready``
     - 0
   * - ``host_ndc_vld``, ``host_dc_vld``, ``host_snp_vld``
     - 0
   * - ``pd_cdt_req``, ``pd_cdt_wd``, ``pd_cdt_snp_rsp``
     - 0

A completion or snoop that the block would have presented in one of these
cycles is never presented, not even after the reset. The completion is dropped
like the other completions of the port. Its request retires inside the block
and leaves the host's outstanding counts in the same cycle as a sent completion
would, and the completion counters do not count it. The snoop counts as
acknowledged, like every snoop to a port in reset, so a write that waits for it
goes on.

The port leaves reset when ``host_rst_n[h]`` is high and its last request has
retired. ``host_ready[h]`` then rises, ``STATUS.PORT_READY[h]`` reads 1 and the
``PORT_READY`` fabric-manager interrupt source is raised. Both sides start the
credit exchange from zero.

``STATUS.PORT_READY[h]`` follows ``host_ready[h]``. ``STATUS.PORT_IN_RESET[h]``
reads 1 from the cycle after ``host_rst_n[h]`` falls, and during and after
``rst_n``, until the port leaves reset. In the first cycle of a port reset
both bits read 0.

The table gives the timing of a port reset, with cycle T the first cycle in
which ``host_rst_n[h]`` is low. The other ports see no change, except that the
drain of port ``h`` shares the read-return buffers with their data completions
as described below.

.. list-table:: Port reset timing of port ``h``
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Port ``h``
   * - T
     - ``host_ready[h]`` and every output of the port read 0, and what the host
       presents is ignored. ``STATUS.PORT_READY[h]`` and
       ``STATUS.PORT_IN_RESET[h]`` read 0.
   * - T + 1
     - ``STATUS.PORT_IN_RESET[h]`` reads 1. The block holds no outbound credit
       of the port, and no completion of the port leaves its queue.
   * - T + 2 and later
     - Completions of the port that wait for a credit are dropped without one,
       in the order and at the rate at which credited completions would be
       sent. Completions that become ready during the reset are dropped the
       same way.
   * - D + 1 or D + 2
     - A data completion dropped in cycle D retires its request in D + 2, and
       a no-data completion in D + 1. The request leaves the host's
       outstanding counts, and a read frees its AXI read ID, in that cycle.
   * - exit
     - ``host_ready[h]`` rises with the later of two rising edges of ``clk``:
       the third after ``host_rst_n[h]`` rises, and the second after the cycle
       in which the last request of the port retires. A write retires when its
       no-data completion does and its write-data slot has been freed.

A dropped data completion uses a cycle of its read-return buffer as a sent one
would, and the buffers serve the hosts in turn, so the drain is shared with the
other ports as their own completions are. For example, a data completion that
waits only for its credit on an idle block, with ``host_rst_n[h]`` low in cycle
T alone, is dropped in T + 2 and retires in T + 4, and ``host_ready[h]`` is 1
from cycle T + 6. A no-data completion in the same case is dropped in T + 2 and
retires in T + 3, and ``host_ready[h]`` is 1 from cycle T + 5.

A global reset (``rst_n``) resets every port; each port leaves reset once the
initialization sweep has finished and its ``host_rst_n`` is high.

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
     - the pool block is free or dirty (5); the host's entry at the host block
       index is invalid (6); no earlier queued command names the same pool
       block or the same host and host block index (7)
     - a free block: reverse entry state owned, owner ``HOST``, that host's
       valid bit and host block index; forward entry of ``HOST`` at
       ``HOST_BLOCK`` valid, pool block, shared and owner-may-hold clear. A
       dirty block: the same reverse entry with state sanitizing, and the
       forward entry stays invalid until the block has been sanitized (below)
   * - 2
     - add sharer
     - the pool block is owned or shared (15); ``HOST`` is not its owner and
       its reverse valid bit is clear (15); the host's entry at the host block
       index is invalid (6); no earlier queued command names the same host and
       host block index, or the same pool block and host, and none is a
       remove sharer or release of the block (7)
     - at commit: reverse entry state shared, that host's valid bit and host
       block index; the owner's forward entry gets shared set, and
       owner-may-hold set if the block was owned. After the drain: the
       forward entry of ``HOST`` at ``HOST_BLOCK`` becomes valid with the pool
       block, shared set, the owner and the block's owner-may-hold
   * - 3
     - remove sharer
     - the pool block is shared and ``HOST`` is one of its sharers, not its
       owner (15); no earlier queued command names the same pool block (7)
     - at commit: the forward entry of ``HOST`` for the block becomes invalid.
       After the drain and the sweep (below): ``HOST``'s valid bit and host
       block index are cleared in the reverse entry. When no sharer is left,
       the state becomes owned and the owner's forward entry loses shared and
       owner-may-hold
   * - 4
     - clear owner-may-hold
     - the pool block is shared and its owner's forward entry has
       owner-may-hold set (15); no earlier queued command is a remove sharer
       or release of the block (7)
     - at commit: owner-may-hold is cleared in the forward entries of the owner
       and of every sharer
   * - 5
     - release
     - the pool block is owned or shared (15); no earlier queued command names
       the same pool block (7)
     - at commit: every valid forward entry of the block (owner and sharers)
       becomes invalid and the state becomes releasing. After the drain, the
       sweep and the sanitize (below): the reverse entry is cleared to state
       free

``HOST_BLOCK`` is ignored by remove sharer, and ``HOST`` and ``HOST_BLOCK`` by
release, because the reverse entry gives both. A remove sharer or release is
the only command of its commit on its pool block, so a later command naming the
same pool block is refused with code 7 after its own checks.

A commit that holds at least one add sharer, remove sharer or release flips the
epoch when it applies its commands. Add sharer, remove sharer, release and add
owned of a dirty block leave work after the commit. That work runs one command
at a time in queue order. When the commit flipped the epoch, the work of each
of its commands, an add owned of a dirty block included, starts only once
``EPOCH_CNT`` of the old epoch reads zero, so no request mapped before the
commit is still in flight when an add sharer, remove sharer or release does
its work. While any of this work is left,
``STATUS.RCFG_BUSY`` reads 1 and ``MAP_CMD`` and ``COMMIT`` are refused with
code 2. Table reads are served throughout. A commit without these commands
leaves the epoch unchanged and leaves ``RCFG_BUSY`` clear.

A ``TBL_DATA0`` read of a host's forward map holds that host at the decoder
input for a few cycles, as a commit does, because the read takes the table
port of that host's requests.

Release
   The commit invalidates the block's forward entries, so a request to the
   block that reaches the map from then on gets an access error. After the
   drain, every line of the block is swept out of the snoop filter, and every
   host recorded for a line is snooped at its own address, formed through the
   reverse entry, which still holds each host's host block index. The state
   then becomes sanitizing and every line of the block is written with zeros at
   the background requester's share. When the last zero write has its AXI
   response, the reverse entry is cleared to state free and the
   ``RELEASE_DONE`` fabric-manager interrupt source is raised. Every write
   accepted before the commit takes effect before the zero writes, so the next
   owner reads zeros. The block is swept even when it is owned, because a block
   that was shared and made private again can keep filter lines recorded for
   its owner.

Remove sharer
   The commit invalidates the sharer's forward entry, so its requests to the
   block get an access error from then on. After the drain, that host's
   records of the block's lines are cleared and the host is snooped for each
   line it was recorded on, through the reverse entry as it was before the
   command. Only then are the host's valid bit and host block index cleared,
   and the ``UNSHARE_DONE`` source is raised. Other sharers and the owner keep
   their records.

Last sharer
   When the removed host is the block's only sharer, the whole block is swept
   instead (every recorded host is snooped, the owner included) and the state
   becomes owned. The owner's forward entry is then rewritten with shared and
   owner-may-hold clear, holding the owner at the decoder input for a few
   cycles, and ``UNSHARE_DONE`` is raised. The owner's requests are not held
   during the sweep. Until its entry changes they still pass the filter, so a
   line the owner reads after the sweep has first read its set is recorded
   with the owner as a holder, and a later sharer's write to it snoops the owner.
   Such a line can also be evicted from the filter later, so the owner of a
   block that is private again can still receive eviction snoops for its
   lines, which it answers by the host rule.
   The whole block is swept because a host sweep would leave lines recorded
   for nobody, and a sharer added later would then write such a line without
   snooping an owner that read it while the block was private.

Dirty add
   An add owned of a dirty block sets the state to sanitizing at commit with
   the new owner in the reverse entry. The block is sanitized as for a
   release, then the state becomes owned and the owner's forward entry becomes
   valid (holding the owner for a few cycles). Until then the owner's requests
   to the block get an access error. The ``DIRTY_ADD_DONE`` fabric-manager
   interrupt source is raised when the forward entry has been written, once per
   add of a dirty block. An add of a free block raises only ``COMMIT_DONE``.
   An add sharer of the block in the same commit is refused with code 15,
   because the block is not yet owned.

A global reset during any of this work ends it. Because the memory keeps its
contents across ``rst_n``, the initialization sweep writes every reverse entry
as state dirty with every other field zero, that of a block being sanitized or
released included, and every forward entry as zero.

.. list-table:: Reverse entry state during the work of a command
   :header-rows: 1

   * - Command
     - At commit
     - During the work
     - At the end
   * - release
     - releasing
     - releasing while draining and sweeping, sanitizing while the zeros are
       written
     - free, owner and host fields zero
   * - remove sharer
     - unchanged (shared)
     - unchanged
     - shared without the host, or owned when no sharer is left
   * - add owned of a dirty block
     - sanitizing, with the owner
     - sanitizing
     - owned

Decoder changes
   A commit that moves or disables a decoder whose active DPA range holds a
   block mapped by its host is refused with code 4, with the decoder number in
   ``LAST_ERR_INDEX``. A decoder moves when it is enabled in the active
   settings and any of its shadow fields (``EN``, ``WAYS``, ``GRAN``, ``POS``,
   ``DEC_BASE``, ``DEC_SIZE``, ``DEC_DPA_BASE``) differs from the active
   setting. A block is in the range when its host block index ``b`` satisfies
   ``2 * DPA_BASE <= b < 2 * (DPA_BASE + SIZE)`` with the active values, and
   mapped when the host's forward entry at ``b`` is valid. The forward maps are
   taken as they were before the commit, so a release or remove sharer in the
   same commit does not make the move possible. Enabling a decoder that was
   disabled, and changing a decoder whose range holds no mapped block of its
   host, are not refused. To move a range with mapped blocks, the fabric
   manager releases or removes them first and commits the move after
   ``RCFG_BUSY`` falls.

An add sharer then writes the new sharers' forward entries, one host at a
time, holding that host at the decoder input for a few cycles, and the
``SHARE_DONE`` fabric-manager interrupt source is raised when the last entry is
written. A sharer's requests before then get an access error.

The fabric manager clears owner-may-hold once the owner has written back and
dropped every copy it took while the block was owned. Until then, reads of the
block record the owner as a holder and a sharer's write of a line that is not
in the filter snoops the owner.

Each request is stamped at map time with the current epoch bit
(``STATUS.EPOCH``), and two counters (``EPOCH_CNT0``, ``EPOCH_CNT1``) count the
requests of each epoch that have been mapped and have not yet received their AXI
response.

Completion bounds
   The figures below bound the time from the cycle ``P`` in which ``PREADY``
   of a passing ``COMMIT`` write is high to the end of the cycle in which a
   command's done source is raised. ``RCFG_BUSY`` ensures that no work of an
   earlier commit is left at ``P``. With ``n`` commands queued,
   ``COMMIT_DONE`` is raised by the end of cycle ``P + n + 1``, and an add
   owned of a free block and a clear owner-may-hold are then done.

   The work of the other commands runs one command at a time in queue
   order, so the work of a command starts when the work of every command
   queued before it has ended, and its done source is raised when its own
   work ends. The work of the first command starts by cycle ``P + n + 2``
   when the commit does not flip the epoch. When it does, the work starts
   after the drain, which ends no later than 16 cycles after the later of
   cycle ``P + n + 1`` and the last AXI response (an R beat with
   ``axi_rlast`` high or a B beat) to a request that a host port accepted
   before ``P`` and that was issued to AXI.

   .. list-table:: Work of a command
      :header-rows: 1

      * - Command
        - Work
        - Cycles at most
      * - add sharer
        - the new sharer's forward entry
        - 128
      * - remove sharer
        - a sweep of the removed host's lines of the block, or of the whole
          block for the last sharer, then the reverse entry and, for the last
          sharer, the owner's forward entry
        - ``S + 128``
      * - release
        - a sweep of the whole block, a sanitize, then the reverse entry
        - ``S + Z + 128``
      * - add owned of a dirty block
        - a sanitize, then the reverse entry and the owner's forward entry
        - ``Z + 128``

   ``SHARE_DONE`` is raised when the work of the last add sharer of the
   commit ends. The 128 cycles of each command cover its table writes, the
   hold of a host at the decoder input for a forward entry, and one
   ``TBL_DATA0`` read served between any two of its steps. The sanitize of a
   release starts within ``S + 128`` cycles of the start of its work, and
   from then until it ends ``SAN_STATUS`` reads ``BUSY`` 1 and ``BLOCK``
   the released pool block.

   A sweep takes ``S = K + 21 * (F + m) + (ceil(m / 63) + 2) * (E + 42)``
   cycles at most, whatever the hosts send, where ``F`` is the number of sets
   in a filter half (1,024), ``m`` the number of snoops that the sweep sends
   (one for each filter line of the block recorded for any host, or for the
   removed host only, when the sweep first reads its set, in both halves
   together, at most 16,384), and ``E`` the time for which a tracker entry
   can be held. ``K`` is ``21 * F`` when the filter is clearing the records
   of a port in reset at the start of the sweep, because that walk finishes
   first, and 0 otherwise. With the time-out on, ``E`` is
   ``4 * SF_CTRL.TICK + 96``, whatever the hosts do. With the time-out off,
   ``E`` is set by the hosts, because an entry is held until every snooped
   host has answered or its port is reset. A host that never answers, or
   never returns snoop credits, then holds the sweep until its port is
   reset.

   Host requests that take a tracker entry (a write to a shared line
   recorded for another host, or a read that evicts a filter line) compete
   with the sweep for the 64 entries, and a sweep step waits for the
   invalidation of a write in flight to its line. The sweep therefore takes
   priority once it is held up. From the cycle after the first sweep step
   that finds a line to snoop but cannot snoop it, because no tracker entry
   is free for it or the line waits for a write's invalidation, until the
   sweep has read every set, no host request takes a tracker entry. In the
   cycle of that step the other lane may still take one, and it counts among
   the entries held when the priority starts. Such a request waits as it
   would for a full tracker and goes on when the sweep has read every set,
   so it waits at most ``S``. The entries held when the priority starts are
   released within ``E``, and from then on only the sweep takes entries,
   which gives the last term. A line read into the filter after the sweep
   first read its set is not snooped by the sweep, so reads beside a sweep
   do not lengthen it.

   A sanitize takes ``Z = N * I + L + 16`` cycles at most, where ``N`` is the
   number of lines in a block (2,097,152), ``L`` the longest time from the
   grant of a zero write to its AXI write response, and ``I`` the interval in
   cycles that the background requester can count on between its grants.
   ``I`` is the largest of these terms, from the QoS registers of the
   background requester (``bg``) and the weights of all five requesters:

   * The sum of ``QOS_WEIGHT`` over the four hosts and ``bg``, divided by
     ``QOS_WEIGHT`` of ``bg``. Every deficit round adds the weight of ``bg``
     to its deficit, which only its own grants take off while it is eligible
     (see Shares), and a round lasts at most as many cycles as the sum of the
     weights, because it makes at least one grant a cycle. When ``bg``
     has a nonzero ``QOS_GUAR_INT``, the smaller of this term and
     ``QOS_GUAR_INT / 256`` is taken, because ``bg`` goes first while it is
     behind its guarantee. When a host has a nonzero ``QOS_GUAR_INT``, the
     term given below is taken instead.
   * ``QOS_PEAK_INT / 256`` and ``QOS_SUST_INT / 256`` of ``bg``.
   * ``L`` divided by the smaller of the two ``QOS_CAP`` fields of ``bg``,
     because a zero write holds its place in the cap until its write
     response.

   ``I`` is doubled while ``SCRUB_CTRL.EN`` is 1, because scrub reads and
   zero writes take turns in the background request buffer. The figure
   holds while both ``QOS_CAP`` fields and both ``QOS_PARK`` fields of ``bg``
   are at least 1. A cap or quota of zero stops the sanitize until it is
   raised.
   With every QoS register at its reset value ``I`` is 5 for ``L`` up to 320
   cycles, so ``Z`` is at most 10,486,096 cycles. The bound that the Sanitize
   section gives for a release at reset values then leaves 513,776 cycles for
   the drain and the sweep. At the reset tick of 4,096 a sweep of up to 1,500
   lines takes at most 504,080 of them, even while a port-reset clear walk
   runs.

   The grants of a host behind its guarantee come before the deficit rounds
   and stretch them. Let ``g`` be the sum of ``256 / QOS_GUAR_INT`` over the
   hosts with a nonzero ``QOS_GUAR_INT`` (the grants a cycle that their
   guarantees ask for), and ``B`` the sum over the same hosts of
   ``QOS_GUAR_LIM / QOS_GUAR_INT + 2`` (the grants by which such a host can
   exceed its guaranteed rate in any stretch of cycles). Let ``W`` be the sum
   of ``QOS_WEIGHT`` over the four hosts and ``bg``, and ``Wbg`` the
   ``QOS_WEIGHT`` of ``bg``. For ``g`` below 1 the first term of ``I`` is the
   smaller of ``(W + B) / ((1 - g) * Wbg)`` and ``16 * W / Wbg``. For ``g`` of
   1 or more it is ``16 * W / Wbg``, because a channel makes at most 15
   guarantee grants in a row while ``bg`` is eligible on it and not behind
   its own guarantee (see Arbitration and quality of service), so at least
   one grant in 16 goes by the deficit rounds. ``QOS_GUAR_INT`` of ``bg``
   does not shorten the term, because ``bg`` then takes turns with the hosts
   that are behind their guarantees.

   The drain depends on the traffic in flight at ``P``. The requests of the
   old epoch are those that ``EPOCH_CNT0`` or ``EPOCH_CNT1`` of that epoch
   counts at ``P``. They are granted under their hosts' QoS registers, and
   each ends with its AXI response, which a host cannot delay. A read still
   counts against its host's cap until its data completion is sent, so a
   host that returns no data credits keeps its cap full, and its buffered
   requests of the old epoch are not granted until it returns credits or its
   port is reset. A port reset drops its completions and lets those requests
   run to completion.

Sanitize
--------

A sanitize overwrites every line of one pool block with zeros. It runs when a
dirty block is added and during a release (see Reconfiguration), one block at a
time. The block writes each of the 2,097,152 lines of the pool block exactly
once, as a full-line write of zeros with every ``axi_wstrb`` bit set, on the
channel and at the channel address that the line's pool address maps to under
``CTRL.CHAN_GRAN``. The order of the writes is free, and the sanitize ends
when every write has its AXI write response. No host request can reach a block
while it is sanitized, because the block has no valid forward entry.

The zero writes are the requests of the background requester (requester 4).
They share its 32-entry request buffer with scrub reads, and when both have a
request ready they take turns.
They are arbitrated with host traffic under the background requester's QoS
registers at 0x1480 to 0x14A0, so its weight, regulators and guarantee set the
share of memory bandwidth that a sanitize takes. A zero write counts against
the background requester's cap on its channel from its grant until its AXI
write response. The background requester gets at most one grant a cycle over
both channels, so a sanitize takes at least 2,097,152 cycles (about 3.9 ms at
533 MHz). Half of the writes go to each channel.

At reset every requester has weight 1, so each channel grants the background
requester once in a deficit round of five grants while it has a zero write
for that channel. Because it takes at most one grant a cycle, a round on one
channel can pass it over while the other channel grants it, so the share it
can count on is one grant in every five cycles over both channels, whatever
the hosts send. Its reset cap of 64 per channel carries that rate for write
latencies up to 320 cycles, and its park quota of 8 leaves the hosts 14 each.
A sanitize therefore needs no programming. With every QoS register at its
reset value and the memory accepting a request on each channel in every cycle,
a sanitize ends within 11,000,000 cycles of its start. The same bound holds
for a release and for an add of a dirty block, from the ``PREADY`` of the
``COMMIT`` write to the ``RELEASE_DONE`` or ``DIRTY_ADD_DONE`` event, provided
no work of an earlier command is left. The bound is five cycles for each of
the 2,097,152 zero writes plus about 5% for the drain, the filter sweep and the
last write responses, so it holds when the drain and the filter sweep fit
in that allowance (see Completion bounds under Reconfiguration). When
software lowers the background weight or cap, or gives the hosts guarantees
or more weight, the bound no longer holds and a sanitize runs at the share
programmed.

A zero write answered with ``axi_bresp`` other than OKAY still counts as done
for its line. It adds one to ``SAN_ERR.COUNT`` and records its pool block in
``SAN_ERR.BLOCK``, and the sanitize goes on. Such a block may hold old data
after the sanitize, so the fabric manager should read ``SAN_ERR`` after a
sanitize and not hand the block out again if it counted.

``SAN_STATUS.BUSY`` is set while a sanitize runs. ``SAN_SENT`` and
``SAN_ACKED`` count the writes of the current sanitize, or of the last one when
none runs, and both start from zero when a sanitize starts. At every read
``SAN_ACKED`` is at most ``SAN_SENT``, which is at most 2,097,152, and both
only rise during a sanitize. ``SAN_ACKED`` reads 2,097,152 once the sanitize
has ended. A ``rst_n`` during a sanitize stops it and clears these registers,
and the initialization sweep leaves the block dirty.

Patrol scrub
------------

Patrol scrub reads every line of the owned and shared blocks of the pool in
turn, and writes back a line whose read returned with a corrected error, so the
error is removed from memory before a second one joins it. It runs while
``SCRUB_CTRL.EN`` is 1.

The walk goes through the pool in pool-line order, block by block, from block
0 to block 2047 and then again from block 0. It starts at the pool line in
``SCRUB_POS``. When it enters a block (at line offset 0, or at the first line
after ``EN`` is set or ``SCRUB_POS`` is written) it reads the block's state in
the reverse table. A block in state owned or shared is scrubbed from that line
to its last line. Any other block is skipped without a read and the walk moves
to line 0 of the next block. The state is not read again inside the block, so
a block that is released or unshared after the walk entered it is scrubbed to
its end, and a block that becomes owned after the walk passed its first line
waits for the next pass. Each move from block 2047 to block 0 counts one pass
in ``SCRUB_STATUS.PASSES``.

A scrub read of pool line ``L`` goes to the channel given by bit
``2 + CHAN_GRAN`` of ``L``, at the channel line formed by removing that bit.
Scrub reads are requests of the background requester (requester 4) and share
its 32-entry request buffer with the zero writes of a sanitize. When both have
a request ready they take turns. They are arbitrated with host traffic under
the background requester's QoS registers at 0x1480 to 0x14A0, and a scrub read
counts against the background cap of its channel from its grant until shortly
after its data has returned. A write-back does not count.

At most 8 scrub reads per channel are in flight, 16 in all. A scrub read is
sent at most once every ``INTERVAL`` cycles, counted from one scrub read to the
next, and at most once every two cycles whatever ``INTERVAL`` is (an
``INTERVAL`` of 0, 1 or 2 gives that rate). The background requester's
regulators, weight and cap apply on top. At the reset value of 64 the walk
sends one read every 64 cycles while nothing else holds it back. The pacing and
the background requester's share count scrub reads only. A write-back takes
no grant, so each line returned corrected adds one write that no regulator
counts. Corrected errors are rare, and the memory traffic of scrub is at most
twice its programmed share even if every line returned corrected.

Scrub reads and write-backs take part in the same-line ordering of the Ordering
section as requests of their own. A scrub read takes effect in grant order with
host requests to its line. When its data returns with ``axi_ruser[0]`` set
(corrected) and ``axi_rresp`` OKAY, the same 64 bytes are written back with
every ``axi_wstrb`` bit set, and every request to the line that was granted
after the scrub read takes effect after the write-back. A partial write
therefore keeps its bytes whether it is granted before or after the scrub read.
The write-back needs no grant, no cap and no park quota, so requests queued
behind the line cannot hold it up. A read returned with ``axi_rresp`` other
than OKAY (poisoned) is not written back, and neither is a clean read. Scrub
sends no completion to any host.

A write-back answered with ``axi_bresp`` other than OKAY is logged in the error
logs (write error) and not retried. The corrected and poisoned returns of scrub
are logged as described in Error logs.

Clearing ``EN`` stops the walk before its next read. Reads and write-backs
already sent run to completion, and ``SCRUB_STATUS.ACTIVE`` stays 1 until the
last has ended. ``SCRUB_POS`` then names the line where the walk continues.
Setting ``EN`` again resumes there and reads that block's state again. ``SCRUB_POS``
can be written only while ``EN`` is 0. A ``rst_n`` stops scrub, drops every
scrub read and write-back in flight, and returns every scrub register to its
reset value.

Error logs
----------

The block keeps five error logs, one for each host and one for the fabric
manager. Each holds up to 8 entries in arrival order. An error found on the
memory side or in the snoop filter is reported to the fabric manager's log and
to the log of every host that owns or shares the affected block at the time
the report is routed. A host entry gives the address in that host's own
address space, and the fabric manager's entry gives the pool address.

.. list-table:: Error kinds
   :header-rows: 1

   * - KIND
     - Name
     - Event
     - INFO
   * - 1
     - ``SCRUB_CORR``
     - a scrub read returned with ``axi_ruser[0]`` set and ``axi_rresp`` OKAY
       (the line is written back)
     - 4
   * - 2
     - ``SCRUB_UNCORR``
     - a scrub read returned with ``axi_rresp`` other than OKAY
     - 4
   * - 3
     - ``READ_POISON``
     - a host read returned with ``axi_rresp`` other than OKAY
     - the reading host
   * - 4
     - ``WRITE_ERR``
     - a write answered with ``axi_bresp`` other than OKAY: a host write or
       partial write, a sanitize zero write or a scrub write-back
     - the requester, 0 to 3 for a host and 4 for the background requester
   * - 5
     - ``SNP_TIMEOUT``
     - a tick at which the snoop time-out completed invalidations
     - the hosts whose acknowledgments were missing, one bit per host
   * - 6
     - ``MEM_PROTO``
     - an R or B beat that the block did not ask for (see Top-level
       ports), accepted and dropped
     - [0] the channel, [1] set for a B beat, [2] set when the ID was not
       outstanding, [3] set for an R beat with ``axi_rlast`` low

A host read that returned with ``axi_ruser[0]`` set and ``axi_rresp`` OKAY is
not logged. The address of kinds 1 to 4 is the line of the request, and the
pool block of that line is the affected block. A time-out and a ``MEM_PROTO``
event have no address. A ``MEM_PROTO`` event of an R beat is an event of the
read returns of its channel, and one of a B beat an event of the write
responses of its channel.

Capture
   Each event source takes at most one event a cycle and holds up to 4 events
   that wait for routing: the read returns of channel 0, those of channel 1,
   the write responses of channel 0, those of channel 1, and the time-outs. An
   event that finds its source's 4 places taken is lost and adds one to the
   fabric manager's ``OVERFLOW``. A place that routing takes from the source
   in the same cycle counts as free, so an event arriving at a full source in
   the cycle one of its events is picked is kept. A lost event makes no report, so it raises
   no ``ERRLOG`` interrupt source. Events of one source are routed in the order
   they occurred. The order among sources is free.

Routing
   Events are routed one at a time. For kinds 1 to 4 the block reads the
   reverse entry of the affected block. If the block is owned or shared, every
   host whose valid bit is set in the entry (bit ``5 + h``) gets a report,
   whose address is the line translated back into that host's address space
   through its decoders, from the DPA line ``{host block index of h, pool line
   [20:0]}``. When no decoder of the host covers that line, the report has
   ``AVALID`` 0 and no address. A block in any other state, and a host whose
   valid bit is clear, get no report. The fabric manager gets a report of
   every event, with the pool byte address for kinds 1 to 4 and ``AVALID`` 0
   for kinds 5 and 6, which go to the fabric manager only.

   Because the reverse entry is read when the event is routed, a block that is
   reassigned between the error and its routing is reported to the hosts that
   hold it at the routing. An event is routed within about 20 cycles when
   nothing waits ahead of it and the reverse table is free, and within about
   350 cycles behind full capture queues. The time at which a command changes
   the reverse entry is not visible at the ports, so for an event on a block
   whose owner or sharers change while the event waits, the report may go to
   the hosts that held the block before the change or to those that hold it
   after, and never to a host that held it at neither time.

Logs
   A report goes to the tail of its log. A report that finds its log full is
   dropped and adds one to that log's ``OVERFLOW``, which saturates at 0xFFFF.
   A write of ``ERRLOG_CTRL`` with ``POP`` set removes the head, and one with
   ``CLEAR_OVF`` set clears ``OVERFLOW``. A pop and a report in the same cycle
   on a full log remove the head and keep the report. Reports dropped and
   events lost within two cycles of a ``CLEAR_OVF`` write may count before
   or after the clear.

Interrupts
   Every report, kept or dropped, sets ``HOST_IRQ_STATUS.ERRLOG`` of its host
   or ``FM_IRQ_STATUS.ERRLOG`` when the bit is enabled. The bit marks reports,
   not a non-empty log, so software must clear it before it reads the log:
   clear the status bit, then read and pop the head until ``VALID`` is 0. A
   report that arrives after the clear sets the bit again, so no report is
   left in the log with the interrupt low. Clearing after the drain instead
   can lose the interrupt of a report that lands between the last read and
   the clear.

A ``rst_n`` empties every log and the capture places and clears every
``OVERFLOW``.

Arbitration and quality of service
----------------------------------

Each channel grants at most one request per cycle among the four hosts and the
background requester. A requester is eligible on a channel when it has a
request for that channel, both of its regulators conform, its outstanding count
on that channel is below its cap, and its count of requests reserved in that
lane is below its park quota. No requester is eligible on a channel while that
lane's ordering stage holds back grants because its input queue is nearly full.
A requester whose regulators conform to one more grant in a cycle but not to
two, and which could be eligible on both channels, is offered to one channel at
a time, alternating by cycle. Eligible requesters behind their minimum guarantee
go first, in round robin. The rest share by deficit-weighted round robin with
one line as the cost of a grant. The weights set the shares only while no
requester is held by its cap or its park quota. With host weights 4:2:1:1, host
caps of 96, 48, 24 and 24 and host park quotas of 28, 14, 7 and 7 on both
channels, and the background park quota at 8, the hosts get their weighted
shares, on shared blocks as well.

A channel makes at most 15 guarantee grants in a row while an eligible
requester is not behind its guarantee. The next grant then goes to one of the
eligible requesters that are not behind, chosen as in a cycle in which no
requester is behind (credit holders first, in the deficit round-robin order).
Any grant made other than by guarantee starts the count again, and a cycle
without a grant leaves it unchanged. The limit keeps the background requester
and hosts without a guarantee moving while the guarantees together ask for a
grant a cycle or more.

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

Shares
   Every requester has a deficit, in lines, shared by both channels, and
   holds credit while its deficit is above zero. Every grant takes one line
   off its requester's deficit, whatever its class. A deficit round starts in
   a cycle in which a requester is eligible on a channel and no eligible
   requester holds credit. At the round start every deficit above zero is
   dropped to zero and every deficit then gets its requester's
   ``QOS_WEIGHT``, and the grants of that cycle are charged to the new
   deficits. The renewed deficit of a requester is what its deficit would be
   after a round start in the present cycle: its deficit if below zero, or
   zero, plus its weight. Among the eligible requesters that are not behind
   their guarantee, a channel grants in this order, each class in round robin
   after the requester that the channel last granted outside the guarantee
   class:

   #. requesters holding credit
   #. requesters whose renewed deficit is above zero
   #. requesters whose renewed deficit plus their weight is above zero
   #. any other

   In a round-start cycle no eligible requester holds credit, so the second
   class holds the credit holders of the new round and the third those that
   can borrow from the round after it. In any other cycle the second class
   holds the requesters that can borrow from the next round. A deficit never
   falls below ``-(QOS_WEIGHT + 1)``, so a grant of the first two classes, or
   of the third in a round-start cycle, is always charged in full. Only a
   grant of the guarantee class, of the third class in any other cycle, or of
   the last class can be dropped at that floor. A port reset sets its host's
   deficit to zero. A ``QOS_WEIGHT`` write reaches the deficits one cycle
   after the other QoS settings.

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
   the five requesters on a channel exceed 256 is refused with ``PSLVERR``. A
   cap of zero is accepted and stops the requester's grants on that channel.
   A cap lowered below the requester's count stops its grants until the count
   has fallen below the cap.

Park quotas
   A request holds a reservation in its lane from grant until it is issued to
   memory. A request to a shared block holds it longer, because it can wait
   in the snoop filter. A write to ``QOS_PARK`` that would make the sum of
   quotas on a lane exceed 64 is refused with ``PSLVERR``. A quota of zero, or
   one below the requester's count of reservations, stops its grants on that
   lane in the same way as a cap.

Load indicator
   ``host_dc_load`` gives the number of thresholds ``QOS_LOAD_THR.T1`` to
   ``T3`` that the host's outstanding count (both channels) reaches, and at
   least 2 while the host has a request held back by a regulator. The value on a
   completion reflects the outstanding count three cycles before the
   completion leaves the port. It counts a request as held back when, in that
   cycle, one of the host's requests was ready at the head of its buffer for a
   channel and the host's two regulators did not both conform to a grant. A
   read leaves the count in the cycle its data completion is sent, and a write
   in the third cycle after the cycle in which its AXI write response is
   accepted. The reset thresholds of 24, 48 and 72 are a quarter, a half and
   three quarters of the 96 requests that the reset caps allow a host on both
   channels, so load alone can show every level from 0 to 3 at reset
   settings.

Telemetry
---------

The block keeps a set of counters for every host and a count-min hot-page
tracker for every channel. Both are read over APB. Apart from the snapshot
and the clear described below, only ``rst_n`` clears them. A port reset leaves
every counter as it is, and the reset host's counters go on counting what its
requests still do inside the block.

Per-host counters
~~~~~~~~~~~~~~~~~

Each host has the live counters below. Software reads only a snapshot of
them. Writing ``TEL_CMD.SNAPSHOT`` copies the live counters of every host into
the snapshot registers in one cycle and clears the live counters in the same
cycle, so the snapshot is one consistent interval of every host.

.. list-table:: Per-host counters
   :header-rows: 1

   * - Counter
     - Counts
   * - ``RD_CNT``
     - reads launched (opcode read)
   * - ``WR_CNT``
     - full writes launched
   * - ``PWR_CNT``
     - partial writes launched
   * - ``ERR_CNT``
     - no-data completions sent with a status other than OK
   * - ``POISON_CNT``
     - data completions sent with poison set
   * - ``RD_LINES``
     - data completions sent (read lines returned)
   * - ``PEAK_HELD``
     - cycles in which the host's oldest request of a buffer was held only
       because its peak regulator did not conform
   * - ``SUST_HELD``
     - the same for the sustained regulator (a request held by both counts in
       both)
   * - ``LAT_SUM``
     - sum of the latencies of the data completions sent, 48 bits
   * - ``LAT_MAX``
     - largest of those latencies, 24 bits

A request is launched when it leaves the port's ingress queue for decode. That
is two cycles after the cycle in which the port accepted it when the ingress
queue is empty, and later when requests wait there or the host is held at the
decoder input (by a commit, a table read or a full arbitration buffer). Every
request that takes a request-header credit is launched, including one that ends
in an error or whose completion is dropped by a port reset. A request with the
reserved opcode is counted in none of the three request counters.

Completions are counted only when they are sent while the port is not in
reset (``host_ready`` high). The latency of a read is the number of cycles from
its launch to the cycle in which its data completion is sent at the port. A read that ends in a no-data
completion, or whose completion is dropped by a port reset, adds no latency.
Latencies are measured modulo 2^24 cycles. ``LAT_SUM`` wraps at 2^48 and the
other counters saturate at 0xFFFF_FFFF.

The cycle of an event is the launch cycle for the three request counters,
the cycle in which the completion is sent for the completion counters and
``LAT_SUM`` and ``LAT_MAX``, and the held cycle for the two held counters. A
``SNAPSHOT`` write that completes with ``PREADY`` high in cycle ``D`` takes
its snapshot at the end of cycle ``D``. The snapshot holds exactly the events
of the cycles up to ``D - 5``, and the events of cycle ``D - 4`` and later are
counted in the next interval. The live counters and the snapshot are
zero after ``rst_n``.

Hot-page tracker
~~~~~~~~~~~~~~~~

Each channel has a count-min sketch of 4 KB pages of the channel address space.
The page of a request is its channel line address bits [30:6], a 25-bit page
number ``p``. Each sketch has four rows of 1,024 counters of 16 bits. Every host
request that leaves the snoop filter for the memory unit of its channel
increments one counter in each row of that channel's sketch, the counter at
index ``h_r(p)`` in row ``r``. A counter saturates at 0xFFFF. Background
requests (scrub and sanitize) are not counted. The estimate of page ``p`` is
the smallest of its four counters. Every request is counted, whatever the rate,
and the tracker never stops the path.

The row index is an H3 hash: ``h_r(p)`` is the XOR of the constants
``Q[r][j]`` over every bit ``j`` of ``p`` that is set, and 0 for ``p = 0``.
Both channels use the same constants.

.. list-table:: Hash constants ``Q[r][j]`` (10 bits, hexadecimal)
   :header-rows: 1

   * - ``j``
     - row 0
     - row 1
     - row 2
     - row 3
   * - 0
     - 2A6
     - 221
     - 250
     - 3C6
   * - 1
     - 3B9
     - 309
     - 031
     - 08A
   * - 2
     - 1EA
     - 165
     - 390
     - 187
   * - 3
     - 3FB
     - 095
     - 156
     - 075
   * - 4
     - 0FF
     - 277
     - 313
     - 34B
   * - 5
     - 0F9
     - 2AE
     - 139
     - 209
   * - 6
     - 21C
     - 3B7
     - 104
     - 139
   * - 7
     - 25B
     - 2D8
     - 1CA
     - 066
   * - 8
     - 27A
     - 0AB
     - 3CD
     - 03B
   * - 9
     - 310
     - 04E
     - 323
     - 3EC
   * - 10
     - 3FA
     - 2F6
     - 091
     - 1D8
   * - 11
     - 12B
     - 08F
     - 26D
     - 2DF
   * - 12
     - 385
     - 11D
     - 19A
     - 243
   * - 13
     - 0CB
     - 118
     - 296
     - 10A
   * - 14
     - 20E
     - 0D2
     - 037
     - 29A
   * - 15
     - 13C
     - 0B5
     - 0ED
     - 2F4
   * - 16
     - 369
     - 233
     - 2F6
     - 2C8
   * - 17
     - 380
     - 1D4
     - 361
     - 1EA
   * - 18
     - 375
     - 2AF
     - 371
     - 2BB
   * - 19
     - 018
     - 116
     - 1CE
     - 32B
   * - 20
     - 146
     - 29D
     - 151
     - 3A1
   * - 21
     - 2C7
     - 069
     - 112
     - 0B8
   * - 22
     - 3EB
     - 081
     - 146
     - 225
   * - 23
     - 0A0
     - 0D8
     - 12A
     - 019
   * - 24
     - 271
     - 1E8
     - 0F5
     - 149

In every row the constants of bits 0 to 9 are linearly independent, so 1,024
consecutive pages aligned to 1,024 fall on 1,024 different counters of each
row.

Hot-page list
~~~~~~~~~~~~~

Each channel keeps a list of four pages. After every counted request, the new
estimate of its page is compared with ``CM_THRESH``. When ``CM_THRESH`` is not
zero and the estimate is at least ``CM_THRESH``, the list is updated in this
order:

#. If the page is in the list, its recorded estimate becomes the new estimate.
#. Otherwise, if an entry is free, the page is written into the free entry
   with the lowest number.
#. Otherwise, the entry with the smallest recorded estimate (the lowest
   numbered one among equals) is replaced when the new estimate is larger than
   that recorded estimate.

A request whose estimate is below the threshold leaves the list unchanged,
even when its page is listed. A change of ``CM_THRESH`` does not remove
entries. A ``CM_THRESH`` write that completes in cycle ``D`` applies to the
requests that left the snoop filter in cycle ``D - 4`` or later. The list is
empty after ``rst_n``.

Clear and halving
~~~~~~~~~~~~~~~~~

``TEL_CMD.CM_CLEAR`` sets every counter of both sketches to zero and empties
both lists. ``TEL_CMD.CM_HALVE`` halves every counter of both sketches and the
recorded estimate of every list entry, rounding down. With ``CM_DECAY_INT``
not zero, the block starts a halving by itself whenever ``CM_DECAY_INT`` cycles
have passed with no clear or halving running. The decay timer restarts from
zero when any clear or halving starts and when ``CM_DECAY_INT`` is written. A
write with both bits set clears. A ``CM_DECAY_INT`` write that completes in
cycle ``D`` restarts the timer at the end of cycle ``D - 1``.

A clear or halving takes effect at once: it applies to exactly the requests
counted before it starts, and a request counted after its start is added to
the cleared or halved value. Queries and the list follow the same rule, so a
query made while a clear or halving runs returns the estimate as if the
operation had already finished. ``TEL_STATUS.CM_BUSY`` is set while the
hardware writes every counter back, and a ``TEL_CMD`` write that sets
``CM_CLEAR`` or ``CM_HALVE`` while ``CM_BUSY`` is set completes with
``PSLVERR`` and has no effect, including its ``SNAPSHOT`` bit. The check is
made on ``CM_BUSY`` of cycle ``D - 1``, where ``D`` is the cycle in which the
write completes. A halving of the decay timer due in cycle ``D - 1`` or ``D``
of an accepted ``TEL_CMD`` operation is not done.

The write-back takes one cycle for every eight counters of a row, all four
rows and both channels at once, so 128 cycles. Requests never delay it. It
gives way only to a query, in the cycle that a ``CM_EST`` read takes (see
Queries). The walk of an operation that starts at the end of cycle ``S`` uses
the cycles from ``S + 1`` on, and ``CM_BUSY`` reads 0 from cycle
``S + 132 + q``, where ``q`` is the larger of the numbers of ``CM_EST`` reads
of each channel that took a cycle in that channel's walk. A ``CM_EST`` read
and its setup phase take at least nine cycles of the bus, so ``q`` is at most
16, and every clear or halving ends with ``CM_BUSY`` reading 0 by cycle
``S + 148``, whatever the traffic.

A ``TEL_CMD`` write that completes with ``PREADY`` high in cycle ``D`` starts
its operation at the end of cycle ``D``. It applies to every request that left
the snoop filter in cycle ``D - 3`` or earlier, so a request that was on AXI by
cycle ``D - 2`` was counted before it, and a request accepted at a host port
after cycle ``D`` is counted after it. A halving of the decay timer
starts at the end of the ``CM_DECAY_INT``-th cycle without a clear or halving
running after the timer restarted, and applies to the requests that left the
snoop filter three or more cycles before that cycle.

``rst_n`` clears both sketches at once, so the clear after reset takes no
cycle. No walk follows it, ``CM_BUSY`` is 0, and from the first cycle after
the reset every request is counted and ``TEL_CMD`` operations are accepted.

Queries
~~~~~~~

Software writes a page number and a channel into ``CM_QUERY`` and reads
``CM_EST``, which returns the current estimate of that page in that channel's
sketch. A ``CM_EST`` read always completes in the eighth cycle of its access
phase, with seven wait states, whatever the traffic and whether or not a clear
or halving runs. A ``CM_EST`` read that completes in cycle ``D`` took cycle
``D - 5``. It returns the estimate after every request that left the snoop
filter by cycle ``D - 7`` and after every clear or halving that started by
the end of cycle ``D - 4``.

Registers
---------

The register file is 32 bits wide at 16-bit byte addresses. Reads of unmapped
addresses and writes to unmapped or read-only addresses complete with
``PSLVERR`` and have no effect. Every read answered with ``PSLVERR`` returns
zero. Bits outside the fields listed in the tables read as zero, and writes to
them are ignored. ``PSTRB`` selects the bytes written in read-write registers.
Writes to ``MAP_CMD`` and ``COMMIT`` need all four strobes set and are refused
with ``PSLVERR`` otherwise. ``PPROT`` is ignored. Plain registers answer with no
wait state. ``MAP_CMD``, ``COMMIT`` and ``TBL_DATA0`` may insert wait states. A
refused write, or a refused ``TBL_DATA0`` read, sets ``RCFG_STATUS.LAST_ERR``.

A read of a plain register returns the value that the register holds in the
cycle in which ``PREADY`` is high. A write to a plain register that completes
with ``PREADY`` high in cycle ``D`` takes effect at the end of cycle ``D + 1``,
so the next transfer reads the new value. In a W1C register ``PSTRB`` selects
the bytes whose ones clear. An event of cycle ``E`` sets its status bit, or
counts, at the end of cycle ``E``. A W1C write, and a write of ``SF_TO_CNT``,
therefore clears what the register holds in cycle ``D + 1`` and keeps the
events of cycle ``D + 1`` and later. A write of an enable register applies to
the events from cycle ``D + 2`` on.

.. list-table:: Global and reconfiguration registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0000
     - ``ID``
     - RO
     - [31:0] block identifier (0x5044_0001)
   * - 0x0004
     - ``INSTANCE``
     - RO
     - [1:0] ``instance_id``
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] INIT_DONE (0), [1] COMMIT_BUSY (0), [2] RCFG_BUSY (0, work of the
       last commit is left: drain, sweep, sanitize or a deferred forward
       entry), [3] EPOCH (0), [7:4] PORT_READY (0), [11:8] PORT_IN_RESET (0xF)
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
       [4] SNP_TIMEOUT, [5] SHARE_DONE, [6] RELEASE_DONE, [7] UNSHARE_DONE,
       [8] ERRLOG, [9] DIRTY_ADD_DONE (0 each)
   * - 0x0014
     - ``FM_IRQ_ENABLE``
     - RW
     - same fields as ``FM_IRQ_STATUS`` (0); an event sets its status bit
       only when enabled
   * - 0x0018
     - ``FM_IRQ_MASK``
     - RW
     - same fields as ``FM_IRQ_STATUS`` (0); ``irq_fm`` is the OR of status
       bits not masked
   * - 0x001C
     - ``PERR_LOG``
     - RO, read pops
     - [0] VALID, [3:1] KIND, [5:4] HOST, [6] LOST (an event dropped since
       the last read), [31:16] TAG; eight entries deep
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
     - [3:0] QUEUED (0), [4] COMMIT_BUSY (0), [5] INIT_BUSY (1),
       [11:8] LAST_ERR (0), [15:12] LAST_ERR_INDEX (0)
   * - 0x0110
     - ``TBL_ADDR``
     - RW
     - [10:0] INDEX (0), [13:12] HOST (0), [16] SEL, 0 for the forward map of
       HOST and 1 for the reverse table (0)
   * - 0x0114
     - ``TBL_DATA0``
     - RO
     - [31:0] the forward entry in bits [15:0], or reverse entry bits [31:0]
       (see Table entries); reading performs the table read
   * - 0x0118
     - ``TBL_DATA1``
     - RO
     - [20:0] reverse entry bits [52:32] of the last table read, 0 after a
       forward map read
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
   * - 0x0300 to 0x03FC
     - background unit
     - forwarded
     - sanitize registers at 0x0300 to 0x030C, scrub registers at 0x0320 to
       0x0334, error logs at 0x0340 to 0x038C; the rest of the region answers
       ``PSLVERR``
   * - 0x0400 to 0x07FC
     - telemetry
     - forwarded
     - the telemetry registers

``RELEASE_DONE`` is raised when a release has freed its block, once per
release. ``UNSHARE_DONE`` is raised when a remove sharer has changed the reverse
entry (and, for the last sharer, the owner's entry), once per remove sharer.
``SHARE_DONE`` is raised when the last new sharer entry of a commit is written.
``DIRTY_ADD_DONE`` is raised when an add owned of a dirty block has sanitized
the block and written the owner's forward entry, once per such command.
``ERRLOG`` is raised by every report to the fabric manager's error log (see
Error logs).

Accesses in the two forwarded regions are answered by the unit that owns them
and may insert wait states, as ``MAP_CMD`` does. Their ``PSLVERR`` comes from
that unit and does not change ``LAST_ERR``. An address in either region whose
bits [1:0] are not zero is unmapped and is refused without reaching the unit.

.. list-table:: Table entries
   :header-rows: 1

   * - Entry
     - Bits
     - Field
   * - forward
     - [10:0]
     - ``POOL_BLOCK``, the pool block
   * - forward
     - [11]
     - ``OMH``, owner-may-hold
   * - forward
     - [12]
     - ``SHARED``
   * - forward
     - [13]
     - ``VALID``
   * - forward
     - [15:14]
     - ``OWNER``, the owner of the block
   * - reverse
     - [2:0]
     - ``STATE`` (see Block states)
   * - reverse
     - [4:3]
     - ``OWNER``
   * - reverse
     - [8:5]
     - ``HVALID``, the valid bit of host ``h`` in bit ``5 + h``
   * - reverse
     - [9 + 11 * h +: 11]
     - ``HBLK``, the host block index of host ``h``

Refusals are checked in a fixed order. A ``MAP_CMD`` write checks codes 1, 2, 3 and 4 in that order. A commit
checks the decoders first, in the order host times four plus decoder, each
for field range (8), then extent (10), then overlap (9), an overlap being
reported on the higher-numbered decoder. It then checks every decoder again
in the same order for a move of a range with mapped blocks (4). It then
checks the queued commands in queue order. An add owned block is checked
against the tables as they were before the commit (5, then 6). An add
sharer is checked against the state and owner of its pool block as left by
the earlier commands, and against its host's valid bit and forward entry as
they were before the commit (15, then 6). A remove sharer is checked
against its pool block as left by the earlier commands (15). A release is
checked against the state of its pool block as left by the earlier commands
(15). A clear owner-may-hold is checked against its pool block as left by
the earlier commands (15). Code 7 comes last, against the earlier queued
commands. As left by an add sharer the block is shared with that host among
its sharers, and owner-may-hold is set if the block was owned and unchanged
otherwise. A remove sharer of that host in the same commit is therefore refused
with code 7, and a clear owner-may-hold of a block that was owned passes. As
left by a remove sharer the block is unchanged, as left by a release it is
releasing, and as left by an add owned of a dirty block it is sanitizing. A
clear owner-may-hold names only its pool block.
``LAST_ERR_INDEX`` gives the decoder number (host times four plus decoder), the
queue position or the QoS requester of the refusal, and is 0 otherwise. Writes
refused for an unmapped or read-only address, or for missing strobes, do not
change ``LAST_ERR``. Reading ``MAP_CMD`` or ``COMMIT`` completes with
``PSLVERR``, and an address whose bits [1:0] are not zero is unmapped. A
``TBL_DATA0`` read during the initialization sweep is refused with code 1.
A ``COMMIT`` write with both bits set discards the queue. One with neither bit
set does nothing and completes without error. Both are refused like a commit
during the initialization sweep (code 1) and while ``COMMIT_BUSY`` or
``RCFG_BUSY`` is set (code 2).

A commit holds every host at the decoder input from the start of its checks,
because the checks read the forward maps, and ``PREADY`` rises when the checks
end. The tables are then written while ``STATUS.COMMIT_BUSY`` is set, from the
cycle in which ``PREADY`` of ``COMMIT`` is high, for one cycle per queued
command and at least one. A ``MAP_CMD`` or ``COMMIT`` write and a ``TBL_DATA0``
read are checked in the third cycle of their access phase. A write checked while
``COMMIT_BUSY`` or ``RCFG_BUSY`` is set is refused with code 2, and a read
checked while ``COMMIT_BUSY`` is set waits. A decoder may end exactly at
``2^52``. The move check reads 64 units a cycle, so a commit holds the hosts for
up to about 16 cycles more per moved decoder, and 16 cycles more when no decoder
moves. ``PREADY`` of ``COMMIT`` still rises when the checks end.

.. list-table:: ``RCFG_STATUS.LAST_ERR`` codes
   :header-rows: 1

   * - Code
     - Reason
   * - 0
     - none
   * - 1
     - initialization sweep running
   * - 2
     - commit in progress, or work of an earlier commit left (``RCFG_BUSY``)
   * - 3
     - map command queue full
   * - 4
     - unsupported command (OP 0, 6 or 7) at ``MAP_CMD``, or at ``COMMIT`` a
       decoder move of a range with mapped blocks (``LAST_ERR_INDEX`` gives
       the decoder)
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
     - pool block not owned or shared (add sharer, release) or not shared
       (remove sharer, clear owner-may-hold), host is the owner or already
       maps the block (add sharer), host is not a sharer (remove sharer), or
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
     - [9:0] device address bits [37:28] (0)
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
     - [8:0] CH0 (48), [24:16] CH1 (48); sum check per channel
   * - 0xA0
     - ``QOS_PARK``
     - RW
     - [6:0] CH0 (14), [22:16] CH1 (14); sum check per lane
   * - 0xA4
     - ``QOS_LOAD_THR``
     - RW
     - [8:0] T1 (24), [18:10] T2 (48), [28:20] T3 (72)
   * - 0xC0
     - ``HOST_IRQ_STATUS``
     - W1C
     - [0] ERRLOG, a report to the host's error log (0)
   * - 0xC4
     - ``HOST_IRQ_ENABLE``
     - RW
     - same fields as ``HOST_IRQ_STATUS`` (0)
   * - 0xC8
     - ``HOST_IRQ_MASK``
     - RW
     - same fields as ``HOST_IRQ_STATUS`` (0)

The background requester has the QoS registers ``QOS_WEIGHT`` to ``QOS_PARK``
at 0x1480 to 0x14A0. Their reset values differ from the hosts' in two fields,
cap 64 on both channels and park quota 8 on both lanes. With the
host values the caps sum to 256 on each channel and the park quotas to 64 on
each lane, the most the sum checks allow, so a host's cap or quota can be
raised only after another requester's has been lowered. The decoder
registers are shadows: reads return the value written, and the decoders change
only at commit. QoS registers take effect within three cycles of the write.

``irq_host[h]`` is the OR of ``HOST_IRQ_STATUS`` bits of host ``h`` not masked.

.. list-table:: Sanitize registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0300
     - ``SAN_STATUS``
     - RO
     - [0] BUSY (0), [26:16] BLOCK, the pool block of the running or last
       sanitize (0)
   * - 0x0304
     - ``SAN_SENT``
     - RO
     - [21:0] zero writes of that sanitize sent to arbitration (0)
   * - 0x0308
     - ``SAN_ACKED``
     - RO
     - [21:0] zero writes of that sanitize that have their AXI write response
       (0)
   * - 0x030C
     - ``SAN_ERR``
     - RW
     - [15:0] COUNT, zero writes answered with an error since the last clear,
       saturating at 0xFFFF (0), [26:16] BLOCK, the pool block of the latest
       such write (0); any write clears COUNT and leaves BLOCK

Addresses 0x0310 to 0x031C, 0x0338 to 0x033C and 0x0390 to 0x03FF are
unmapped. The sanitize and scrub registers insert one wait state and the error
log registers two. An access that completes with ``PREADY`` high in cycle
``D`` is served in cycle ``D - 1`` at a sanitize or scrub register and in
cycle ``D - 2`` at an error log register: a read returns the value of that
cycle, and a write takes effect at its end.

A ``SAN_ERR`` write that completes in cycle ``D`` clears the count of the error
responses accepted on AXI up to cycle ``D - 5``. An error response accepted in
cycle ``D - 4`` or later counts after the clear.

.. list-table:: Scrub registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0320
     - ``SCRUB_CTRL``
     - RW
     - [0] EN (0), [31:16] INTERVAL, least cycles from one scrub read to the
       next (64)
   * - 0x0324
     - ``SCRUB_POS``
     - RW
     - [20:0] LINE, the line within the block (0), [31:21] BLOCK, the pool
       block (0), together the next pool line to read; a write while ``EN``
       is 1 answers ``PSLVERR`` and changes nothing
   * - 0x0328
     - ``SCRUB_STATUS``
     - RO
     - [0] ACTIVE, ``EN`` or a scrub read or write-back in flight (0),
       [12:8] IN_FLIGHT, scrub reads and write-backs in flight on both
       channels, 0 to 16 (0), [31:16] PASSES, moves from block 2047 to block
       0, saturating at 0xFFFF (0)
   * - 0x032C
     - ``SCRUB_READS``
     - RO
     - [31:0] scrub reads returned, wrapping (0)
   * - 0x0330
     - ``SCRUB_CORR``
     - RO
     - [31:0] scrub reads returned corrected and not poisoned, each written
       back, wrapping (0)
   * - 0x0334
     - ``SCRUB_UNCORR``
     - RO
     - [31:0] scrub reads returned poisoned, wrapping (0)

``PSTRB`` selects the bytes written in ``SCRUB_CTRL`` and ``SCRUB_POS``. Writes
to the read-only scrub registers answer ``PSLVERR`` and have no effect. Under
traffic ``SCRUB_POS``, ``SCRUB_STATUS`` and the counters are live, so two of
them read one after the other may reflect different cycles.

.. list-table:: Error log registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0340 + 0x10 * h
     - ``ERRLOG_HEAD[h]``
     - RO
     - [0] VALID, [3:1] KIND, [7:4] INFO, [8] AVALID, [15:12] COUNT, entries
       held, 0 to 8, [31:16] OVERFLOW, reports dropped since the last clear,
       saturating (0 each); head of host ``h``'s log
   * - 0x0344 + 0x10 * h
     - ``ERRLOG_ADDR_LO[h]``
     - RO
     - [31:0] head's host byte address [31:0], bits [5:0] zero (0)
   * - 0x0348 + 0x10 * h
     - ``ERRLOG_ADDR_HI[h]``
     - RO
     - [19:0] head's host byte address [51:32] (0)
   * - 0x034C + 0x10 * h
     - ``ERRLOG_CTRL[h]``
     - WO
     - [0] POP, remove the head (nothing when empty), [1] CLEAR_OVF, clear
       OVERFLOW
   * - 0x0380
     - ``FM_ERRLOG_HEAD``
     - RO
     - same fields as ``ERRLOG_HEAD`` (0 each); head of the fabric manager's
       log, whose OVERFLOW also counts lost events
   * - 0x0384
     - ``FM_ERRLOG_ADDR_LO``
     - RO
     - [31:0] head's pool byte address [31:0], bits [5:0] zero (0)
   * - 0x0388
     - ``FM_ERRLOG_ADDR_HI``
     - RO
     - [5:0] head's pool byte address [37:32] (0)
   * - 0x038C
     - ``FM_ERRLOG_CTRL``
     - WO
     - same fields as ``ERRLOG_CTRL``

A head register of an empty log reads 0 except ``COUNT`` and ``OVERFLOW``, and
the address registers of an entry with ``AVALID`` 0 read 0. ``POP`` and
``CLEAR_OVF`` act only when ``PSTRB[0]`` is set, and the other bits of the
written value are ignored. Reads of ``ERRLOG_CTRL`` and writes to the other
error log registers answer ``PSLVERR`` and have no effect. Under traffic a log
may take a report between two reads, so the head and address registers should be
read before the head is popped, and ``COUNT`` and ``OVERFLOW`` may differ
between reads.


The telemetry registers lie at 0x0400 to 0x07FF. Reads of unmapped addresses and
of ``TEL_CMD``, and writes to unmapped or read-only addresses, complete with
``PSLVERR`` and have no effect. ``PSTRB`` selects the bytes written in
read-write registers, and ``TEL_CMD`` acts only when ``PSTRB[0]`` is set. Every
access other than a ``CM_EST`` read inserts two wait states and is served in
cycle ``D - 1``, where ``D`` is the cycle in which ``PREADY`` is high. A read
returns the value of that cycle, and a write of ``CM_THRESH``,
``CM_DECAY_INT`` or ``CM_QUERY`` takes effect at its end. A ``TEL_CMD`` write
acts at the end of ``D`` (see Telemetry). Refusals in this region do not
change ``RCFG_STATUS.LAST_ERR``.

.. list-table:: Telemetry registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0400
     - ``TEL_CMD``
     - WO
     - [0] SNAPSHOT, [1] CM_CLEAR, [2] CM_HALVE; writing 1 starts the action,
       refused while ``CM_BUSY`` for bits 1 and 2
   * - 0x0404
     - ``TEL_STATUS``
     - RO
     - [0] CM_BUSY (0)
   * - 0x0408
     - ``CM_THRESH``
     - RW
     - [15:0] hot-page threshold, 0 for no list updates (0)
   * - 0x040C
     - ``CM_DECAY_INT``
     - RW
     - [31:0] cycles between halvings, 0 for no decay (0)
   * - 0x0410
     - ``CM_QUERY``
     - RW
     - [24:0] PAGE (0), [28] CHAN (0)
   * - 0x0414
     - ``CM_EST``
     - RO
     - [15:0] estimate; reading performs the query
   * - 0x0500 + 0x40 * h
     - ``RD_CNT[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0504 + 0x40 * h
     - ``WR_CNT[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0508 + 0x40 * h
     - ``PWR_CNT[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x050C + 0x40 * h
     - ``ERR_CNT[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0510 + 0x40 * h
     - ``POISON_CNT[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0514 + 0x40 * h
     - ``RD_LINES[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0518 + 0x40 * h
     - ``PEAK_HELD[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x051C + 0x40 * h
     - ``SUST_HELD[h]``
     - RO
     - [31:0] snapshot (0)
   * - 0x0520 + 0x40 * h
     - ``LAT_SUM_LO[h]``
     - RO
     - [31:0] snapshot of ``LAT_SUM`` bits [31:0] (0)
   * - 0x0524 + 0x40 * h
     - ``LAT_SUM_HI[h]``
     - RO
     - [15:0] snapshot of ``LAT_SUM`` bits [47:32] (0)
   * - 0x0528 + 0x40 * h
     - ``LAT_MAX[h]``
     - RO
     - [23:0] snapshot (0)
   * - 0x0600 + 0x20 * c + 8 * i
     - ``HOT_PAGE[c][i]``
     - RO
     - [24:0] page, [31] VALID; entry ``i`` of channel ``c``'s list, zero
       while not valid (0)
   * - 0x0604 + 0x20 * c + 8 * i
     - ``HOT_EST[c][i]``
     - RO
     - [15:0] recorded estimate, zero while not valid (0)

The list registers are live, so under traffic ``HOT_PAGE`` and ``HOT_EST`` of
one entry may be read from different updates.
