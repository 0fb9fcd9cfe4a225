Back-invalidate protocol models
===============================

The back-invalidate protocol of the snoop filter is checked in rumur with two
Murphi models. The message model (``model/bi_message.m``) covers hosts, their
caches and the block as a set of message exchanges over unordered channels. The
lane model (``model/bi_lane.m``) covers one lane cycle by cycle, with the grant,
the hazard table, the filter, the invalidation tracker, the park buffer and
re-injection. Both are written at the smallest size at which requests collide.

``make model`` runs the passing configurations and fails if any of them finds an
error, misses a cover point or runs past five minutes. ``make model-negative``
runs design variants that must fail, and fails if any of them does not produce a
counterexample. Neither target is part of CI.

Running
-------

Each run copies the model into ``build/model/`` with its constants set, and
generates and compiles the verifier there (rumur from the Debian package, C
compiled with ``-O2 -mcx16``). The verifier runs on one thread with a limit of
300 seconds, with deadlock detection for states that have no enabled rule. Every
run also checks the liveness property "every request completes": from every
reachable state, a state in which no request is outstanding can be reached.
Fields that carry no meaning in a state (an idle request, a free way or entry)
are undefined, and a read of an undefined field is an error.

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Run
     - Model and settings
     - States
     - Time (s)
   * - ``message``
     - message model, no port reset, snoop responses in flight
     - 831,015
     - 51
   * - ``message_reset``
     - message model, one port reset, snoop responses delivered at once
     - 869,488
     - 73
   * - ``lane``
     - lane model
     - 1,268,633
     - 65

The figures are from a run of ``make model`` on the present models with
rumur 2025.02.02 from Debian, on a build machine shared with a layout run at a
load average near 8. Times are for exploration and the liveness check on one
core and exclude the C compile. All three runs end with no error, and every
cover point listed in the models is reached. ``make model-negative`` was run
after it, and every variant failed on the check that its counterexample
below breaks (the traces were not compared step by step).

Message model
-------------

Three hosts share two lines. The filter has one way, so the two lines compete
for it and every allocation of one line evicts the other. The tracker has one
entry, so an eviction and a write that both need an entry meet a full tracker.

The block keeps one queue per line in arrival order, and only the request at the
head of a queue is active, which stands for same-line serialization. The active
request passes the filter stage, or waits there, by these rules:

* A request whose line has a tracker entry waits until the entry is released.
* A read that hits sets its presence bit. A read that misses takes an invalid
  way, or else evicts a way whose line has no pending invalidation. An eviction
  of a way with presence bits takes a tracker entry and snoops every present
  host. A read that finds no victim, or needs an entry and finds none, waits.
* A write that hits with other hosts present takes a tracker entry, snoops them,
  clears their bits and keeps its own. It waits for the last acknowledgment and
  then passes the filter stage again. A write with no other host present, or a
  miss, goes to memory and does not allocate.

Each host has at most one outstanding request. The snoop to each host for each
tracker entry, its response, and each completion are separate messages that are
delivered in any order. A host obeys the host rule of the interface
specification: on a snoop it drops its copy and acknowledges at once, marks an
outstanding read or write of that line as snooped, keeps nothing from a snooped
read, and keeps nothing after a snooped write. It may drop a clean copy at any
time, and it keeps the line after its own write only if it held a valid copy
when it sent the write (see Decisions).

A port reset drops the host's copies and every message on its link. Its accepted
request runs to completion and its completion is dropped. Its pending bits count
as received, and snoops to it are answered by the block and never sent until the
port has left reset, which it does once its last request has retired.

Data is modelled as currency rather than as values. When a write takes effect,
every other copy of the line, every read return in flight and every earlier
write completion of that line becomes out of date. A check against this flag
cannot be fooled by two writes of equal data.

.. list-table:: Checks of the message model
   :header-rows: 1

   * - Check
     - Kind
   * - no host holds a copy that is out of date
     - invariant
   * - every valid copy has its presence bit set or a snoop in flight to it
     - invariant
   * - no other host holds a valid copy when a write takes effect
     - assertion
   * - a read that was not snooped returns the last write that took effect
     - assertion
   * - a completion, snoop or snoop response that the receiver does not expect
     - error
   * - every pending bit has a snoop or response in flight
     - invariant
   * - every request completes
     - liveness

The message model leaves out more than one request per host, more than one
request per line from a host, the owner-may-hold flag, filter sweeps and
reconfiguration, snoop credits and the time-out, partial writes, poison, scrub
and sanitize. The ``message_reset`` run allows one port reset and delivers each
snoop response in the same step as the host receives the snoop, because the two
together exceed five minutes. The ``message`` run keeps responses in flight and
has no port reset.

Lane model
----------

The lane model follows one lane through these stages in each cycle:

#. Entry. A request waiting for re-injection takes the entry slot, and a new
   grant is possible only when none waits. A requester is granted when its
   buffer is not empty and its park reservations are below its quota. Idle
   cycles are allowed at any time.
#. Stage 1. The hazard tags and the filter row are read from RAM before the
   writes of the same cycle land.
#. Stage 2. A new request compares its line with the tags read in stage 1,
   replaced by the insert of the previous cycle where one was made, against the
   busy flops. A match parks it behind the line. A miss inserts the line.
   Re-injected requests skip the hazard compare. Every request that reaches the
   filter step checks the tracker flops, parks behind a matching entry, and
   otherwise decides on the filter row as in the message model, using the row
   written in the previous cycle in place of the one read in stage 1 when there
   was a write. The row write lands at the end of the cycle.
#. Memory. A request that passes is issued, releases its park reservation and
   takes effect. Its response retires it, re-injects the oldest waiter on its
   hazard entry and sends its completion.

A park reservation is taken at grant and held through every park and
re-injection until the request is issued. The last acknowledgment of a tracker
entry re-injects the requests parked on it, and every release of an entry
re-injects the requests parked on a full tracker. Re-injection is in the order
of wake-up.

.. list-table:: Lane model sizes
   :header-rows: 1

   * - Item
     - Size
   * - hosts
     - 2 (host 0 with up to two requests, host 1 with one)
   * - lines
     - 2, in one filter set
   * - filter ways
     - 1
   * - hazard entries
     - 2, one set
   * - tracker entries
     - 1
   * - park quota per host, park buffer
     - 1, 2

The lane model checks the invariants of the message model, and also that no
two hazard entries hold one line, that no two ways hold one line, that no two
requests of one line are at memory together, that requests of one line take
effect in grant order, that no requester holds more reservations than its quota
and that the park buffer never overflows. Liveness is checked as in the message
model.

The lane model leaves out the second lane and its share of the tracker, the
full-set stall of the hazard table (two entries never fill with two lines), port
reset, silent drops, caps, regulators and stop signals (all stand in the choice
of grant and idle cycle), AXI IDs, scrub and sanitize. Completions reach the host
when the memory responds and a snoop is received and answered in one step, so
the host races are left to the message model.

Negative configurations
-----------------------

Each run of ``make model-negative`` switches off one rule of the design. All of
them end in a counterexample within a second.

.. list-table::
   :header-rows: 1

   * - Run
     - Variant
     - Counterexample
   * - ``message_held_ack``
     - a host holds its acknowledgment until its own outstanding write completes
     - Hosts 0 and 1 hold the line. Host 0 writes and snoops host 1, whose
       write is queued behind it. Neither write can finish (deadlock).
   * - ``message_kept_write``
     - a host keeps the line it wrote although a snoop met the write
     - Host 1 writes a line it holds and the write goes to memory. A read of
       the other line evicts it and snoops host 1, which then keeps the line
       from its completion. The copy is no longer tracked, so the next write by
       another host leaves it stale.
   * - ``message_write_miss``
     - a host keeps the line after a write sent without a valid copy
     - The write misses the filter and does not allocate, so the copy kept is
       not tracked.
   * - ``lane_no_filter_bypass``
     - stage 2 uses the row read in stage 1 only
     - Two reads of one line granted on consecutive cycles, the first retiring
       before the second reaches stage 2. The second decides on the row read
       before the first allocated and replaces the way, losing the first
       reader's presence bit.
   * - ``lane_no_haz_forward``
     - the hazard compare ignores the insert of the previous cycle
     - Two reads of one line granted on consecutive cycles both insert the line
       and are at memory together.
   * - ``lane_no_reinject_check``
     - re-injected requests skip the tracker check
     - Host 1 writes a line parked behind host 0's read. Host 0's read of the
       other line evicts it and snoops host 0. The write is re-injected, misses
       the filter and takes effect while host 0 still holds the line.
   * - ``lane_parked_quota``
     - the quota compares parked requests instead of reservations
     - Grants in consecutive cycles pass the quota before either request has
       parked, and a re-injected write parks again, so a third request parks in
       a buffer of two.

Decisions
---------

These rules are not stated in the architecture and were chosen for the models.
The snoop filter must follow them.

* A host keeps a line after its own write only if it held a valid copy when it
  sent the write and no snoop of the line arrived before the completion.
  ``message_write_miss`` shows why.
* A write that needs a tracker entry and finds none parks on a full tracker,
  like an allocating read. A read that finds every way of its set under a
  pending invalidation parks the same way.
* Every release of a tracker entry re-injects every request parked on a full
  tracker, and each of them checks again.
* A write whose acknowledgments are all in is re-injected and passes the filter
  step again, so it parks behind an eviction of its line started meanwhile.
* A re-injected request skips the hazard compare and runs the whole filter step.
* A park on a hazard entry or a tracker entry in the cycle that entry's holder
  retires, or its last acknowledgment arrives, must be seen by that retirement,
  to avoid a waiter that nothing wakes. The model takes the stage 2 decision
  first in each cycle.
* The filter bypass covers the one update made between the stage 1 read and the
  stage 2 decision, and the tracker is read from flops at stage 2. A design with
  more stages between the read and the decision needs a bypass over each of
  them.
* Requests woken together are re-injected in host and slot order.

Tests from the counterexamples
------------------------------

Each counterexample became a directed top-level test, named in parentheses
below and described with its present stimulus in the test plan. In release
sizes a set has eight ways, so tests that need an eviction first fill the set
with eight lines read by one host.

.. list-table::
   :header-rows: 1

   * - Test
     - From run
     - Stimulus and check
   * - same-set reads back to back (``sf_same_set_reads``)
     - ``lane_no_filter_bypass``
     - Two hosts read two lines of one set in consecutive grants, then a third
       host writes each line. Both readers are snooped and no two ways hold one
       line.
   * - same-line grants back to back (``sf_same_line_grants``)
     - ``lane_no_haz_forward``
     - Two hosts read one line in consecutive grants. At most one AXI request
       for the line is outstanding at a time.
   * - eviction crossing a parked write (``sf_evict_parked_write``)
     - ``lane_no_reinject_check``
     - Host 0 reads line A. Host 1 writes A and parks behind the read. Host 0
       reads a line of the same set that evicts A. The write reaches AXI only
       after host 0 acknowledges the eviction snoop.
   * - park reservations (``sf_park_quota``)
     - ``lane_parked_quota``
     - Quotas summing to 64. Every host sends bursts of reads and writes to a
       few lines of one set with evictions. The park buffer never overflows and
       no host holds more reservations than its quota.
   * - crossing writes of two sharers (``sf_crossing_writes``)
     - ``message_held_ack``
     - Hosts A and B read line L, then both write it. The testbench host model
       acknowledges at once. Both writes complete and neither host keeps L.
   * - eviction crossing a host's write (``sf_evict_own_write``)
     - ``message_kept_write``
     - Host B reads and then writes L. An eviction of L is started before B's
       completion arrives. B keeps no copy, and a later write by another host
       sends B no snoop.
   * - write without a copy (``sf_write_no_copy``)
     - ``message_write_miss``
     - Host A writes L without holding it, then host B writes L. B's write
       sends no snoop, and the scoreboard shows no copy of L at A.
