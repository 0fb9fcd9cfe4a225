# Paide-PMC

Paide-PMC is a four-host pooled-memory controller. Four host ports, each
carrying one 64-byte line a cycle, reach a 256 GB pool of 128 MB blocks behind
two 512-bit AXI4 manager ports. Requests are decoded through per-host
interleave decoders, checked against per-host block maps, shared among the
hosts by weighted arbitration with per-host regulators, ordered per line, kept
coherent for shared blocks by a back-invalidate snoop filter, and issued to
memory. Blocks are sanitized before reuse, a patrol scrub writes back
corrected lines, error logs report memory errors to the hosts that hold the
block and to the fabric manager, and per-host counters and a count-min
hot-page tracker report the traffic. An APB4 subordinate carries all
management. The RTL is
Verilog-2005; the testbench is class-based SystemVerilog on Verilator 5.052.

```
 host port h (x4)                                  lane c (x2, one per AXI port)
 pd_hin -> pd_dec -> pd_map -> pd_qos buffer (h) -> grant -> pd_haz -> pd_sf -> pd_mem -> AXI c
   |  write data -> pd_wds (shared store) -----------------------------------^      |
   |  snoops, snoop responses <----------------------------------- pd_sf            v
 port <----------------------------- pd_rsp (completions, credits) <----------- R / B
 pd_bg (sanitize, patrol scrub, error logs) is requester 4 of pd_qos; pd_tel (telemetry) watches the path
 pd_csr (APB4 registers) and pd_rcfg (commit, sharing, release, initialization, epochs) sit beside the path
```

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, credits, opcodes, errors, decode, maps, ordering, resets and registers: the specification |
| `doc/microarchitecture.rst` | units, the signals between them, conventions and latency plan |
| `doc/decode.rst` | decoder arithmetic as built |
| `doc/protocol_model.rst` | the back-invalidate protocol models and what they found |
| `doc/design_review.rst` | review findings with their fixes and covering tests |
| `doc/test_plan.rst` | testbench, tests, seeds and measurements |
| `doc/mutants.rst` | the planted-fault table and its results |
| `doc/formal.rst` | the formal proofs and their simulation twins |
| `doc/coverage.rst` | how coverage is measured, its figures and exclusions |
| `doc/physical.rst` | synthesis and layout flow and figures |
| `sw/pd_regs.h` | C register header |

## Features that work

* Four host ports with credit-based request, write-data and snoop-response
  channels, a 256-entry tag tracker per port, a 32-entry ingress queue and a
  `host_ready` handshake after reset.
* The shared write-data store, one bank per port.
* Four decoders per host with 1, 2, 4, 8, 3, 6 and 12 ways at 256 B to 16 KB,
  a fixed five-cycle decode, and the reverse path from DPA to host address.
* Forward block maps and the reverse ownership table, add owned block, atomic
  commit of shadow decoders and queued map commands with every refusal of the
  specification, and the initialization sweep.
* Per-host request buffers, dual cell-rate regulators, minimum guarantees,
  deficit-weighted round robin, caps, park reservations and the load indicator.
* Per-line ordering in each lane with a park buffer and re-injection, and a
  hazard set index that folds every line bit, with full-set requests queued
  per set.
* The snoop filter: 16,384 lines in two halves of 1,024 sets of eight ways
  with a 4-bit presence vector, a 64-entry invalidation tracker, back-invalidate
  snoops in each host's own address space through the reverse translation,
  snoop credits, snoop-response checking by ID, a programmable time-out, and
  answers by the block for a port in reset. Requests to private blocks pass
  it in the same cycle. Filter sweeps remove a block's lines or one host's
  records, and a port entering reset has its presence bits cleared.
* Map commands add sharer (with the epoch drain), remove sharer, release
  (drain, sweep, sanitize, free) and clear owner-may-hold. A dirty block is
  sanitized before it is added, which raises `DIRTY_ADD_DONE` when it ends,
  and a commit that moves a decoder range holding mapped blocks is refused.
* Block sanitize by the background requester: zero writes to every line of a
  block at the background requester's programmed share, with progress
  registers. At reset the background requester can count on one grant in
  every five cycles however the hosts load the channels, so a release or an
  add of a dirty block ends without any QoS programming.
* Patrol scrub of every owned and shared block, paced by its own interval and
  the background requester's share, at most 8 reads per channel in flight. A
  line returned corrected is written back with the corrected data on the
  scrub read's hazard entry, with no grant and no park slot, so requests
  queued behind the line cannot hold it up.
* Error logs: one per host and one for the fabric manager, 8 entries each
  with an overflow count. Scrub corrected and uncorrected errors, poisoned
  host reads and write errors go to every host that owns or shares the block,
  with the address in that host's own space, and to the fabric manager with
  the pool address. Snoop time-outs go to the fabric manager. Each report
  raises the host's or the fabric manager's interrupt.
* Telemetry: per-host counters (requests by opcode, error and poisoned
  completions, lines returned, regulator-held cycles, read-latency sum and
  maximum) with a snapshot, and per channel a count-min sketch of 4 KB pages
  with queries, a hot-page list, clear and periodic halving. A query answers
  with seven wait states and a clear or halving ends within 148 cycles,
  whatever the traffic (`make unit-pd_tel` checks both bounds on every query
  and walk, at up to a request a cycle on both channels).
* AXI ID allocation, single-beat reads and writes, poison from `RRESP`,
  read-return buffers and credit-limited completions.
* Port reset with drain, and global reset with the initialization sweep. A
  port presents no completion, snoop or credit return from the first cycle
  of its reset, and what was about to leave retires as the drain retires the
  port's other tags.

## Running

The test command:

```
make lint coverage elab formal
```

The `coverage` target is the test step. It builds every unit testbench and
the top-level testbench once with coverage, runs every unit testbench and every
test of `dv/tests/top_tests.txt` on its seed once, with all their checks and
figures, and merges the coverage of exactly those runs into
`build/cov/report.txt`. It fails on a failed test or a missed figure, on a
run that left no database or one that cannot be read, below 90% of line or
branch points after the exclusions, and on a cover point of the test plan that
no run hit. `make test` runs the same benches and tests without coverage, which
is quicker while developing, and is not part of the test command.

CI (`.ci/run`) runs the test command and, beside it, `make mutants-ci`, the
planted faults of every unit whose own test passes. The planted faults run at a
lower priority (`nice`), so they take the cores that the test step leaves idle,
and each row starts as soon as the coverage step has passed its unit bench.
The coverage unit builds use the flags of the planted faults and one compiler
cache in `build/ccache`, so a faulted copy compiles only its own module and no
unit bench is built twice. CI fails when either part fails, prints the time of
each, and ends with one line that counts the unit benches and top-level tests
that passed and failed. A faulted copy's build (about 250 MB, most of it
precompiled headers) is removed once its verdict is written. The whole run
then needs about 5 GB of free disk: 2.2 GB of coverage builds, 0.8 GB of the
top-level build and compiler cache, and up to 1.5 GB of faulted copies at
four at a time.

The generated code that runs once (constructors, coverage tables, the settle
at time zero) is compiled without optimization and the evaluation code at
`-O1` (`VFLAGS_OPT`). That saves far more build time than it costs in run
time: the C++ of the instrumented top-level build took 1,434 s on two build
jobs before and 634 s after (505 s of processor time), while the `pd_sf`
bench runs about 9% longer
(182 s and 199 s of processor time, side by side) because the constructors of
testbench classes are among the unoptimized code.

| run | cores | test command | whole run | closing line |
|---|---|---|---|---|
| clean clone, `taskset` to two cores, empty `HOME`, the other cores busy with other builds | 2 | 3,483 s | 4,860 s (81 min) | 110 passed, 0 failed |
| clean clone, every core this machine gives, empty `HOME`, a layout run sharing the cores for the first 26 minutes and stopped for the rest | 6 | 2,230 s | 2,449 s (41 min) | 110 passed, 0 failed |
| clean clone of the present tree, `taskset` to the four cores this machine gave, empty `HOME`, a layout run sharing them for the first 25 minutes and a synthesis run throughout | 4 | 3,225 s | 3,757 s (63 min) | 117 passed, 0 failed |

The two-core and six-core runs were made on earlier trees, before the AXI ID
stop of `pd_mem`, the full-tracker wake-up of `pd_sf`, two unit benches
(`pd_sf_reduced`, `pd_mem_ids`) and five top-level tests were added. In all
three runs the planted faults ended with 99 passed and 2 failed (M01 and M33,
both waived). The two-core run is within the 120 minutes allowed for a
two-core machine. The 30-minute target on 8 cores has not been measured
since these changes; on 6 shared cores the run took 41 minutes (see Known
issues). Before these changes CI passed in 2,378 s on an 8-core CI machine,
and the test command alone took 3,758 s on two cores.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `pd_top`; every waiver carries its reason in the source |
| `test` | every unit testbench under `dv/unit`, then every top-level test of `dv/tests/top_tests.txt` on its seed, without coverage (not in the test command) |
| `elab` | Yosys reads the whole design and fails on a latch, logic loop, undriven or multiply driven net |
| `formal` | SymbiYosys proofs of small configurations: free lists, FIFO order, bank and arbiter rules, hazard table lookup and the invalidation tracker unbounded, same-line order through the hazard stage, coherence at the filter and exclusive block ownership as bounded checks of stated depth (`doc/formal.rst`); each property also runs as a bound checker in simulation |
| `coverage` | the unit benches and the top-level list built with coverage and run once, with line, branch and cover-point coverage of the RTL against 90% |
| `model` | the rumur protocol models (outside CI; needs the Debian package `rumur`) |
| `share-long` | the share and guarantee tests over 1,000,000 cycles, every 20,000-cycle window checked (outside CI) |
| `mutants` | planted one-line faults against their tests (`mutants-ci`: only units whose test passes) |
| `synth` | the full design through the flow's synthesis and timing on ASAP7 (about an hour) |
| `pnr` | layout unit by unit (`pd_dec`, `pd_qos`, `pd_haz`, `pd_sf`, `pd_hin`, `pd_rsp`, `pd_mem`, `pd_map`, `pd_csr`, `pd_rcfg`, `pd_bg`, `pd_tel`) from one configuration and one SDC, because the whole block is past the size the flow routes in a few hours; `pd_hin`, `pd_rsp`, `pd_qos`, `pd_bg`, `pd_sf`, `pd_tel` and `pd_rcfg` are laid out with the smaller tables of `PD_REDUCED` (`doc/physical.rst`) |
| `gate` | the gate-level checks on `pd_top` synthesized with 64 tag trackers per port (`PD_REDUCED_TRK`), its cells replaced by the logic of the platform models (`gate-cells` checks that replacement): one top-level test in Verilator (`gate-sim`) and the Icarus check from X that every control output is known after reset (`gate-reset`; `gate-reset-rtl` runs it on the RTL) |

`make test-top-known` runs the tests listed as known issues
(`dv/tests/known_tests.txt`) and does not fail the build. `make
test-units-known` runs the unit benches listed in `dv/tests/known_units.txt`
(none at present). `make test-sweep` runs the random tests on 24 further seeds
each (outside CI).

## Measured results

Figures from the top-level tests (`make test-top`), with the memory model at one
line a cycle per channel and 120 cycles of base latency.

| figure | test | measured | target |
|---|---|---|---|
| throughput, all hosts backlogged, 2:1 reads to writes | `perf_throughput` | 0.998 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1, four 20,000-cycle windows | `perf_share` | 0.019 | at most 0.03 |
| share of a host guaranteed 25% while three flood | `perf_guarantee` | 0.2504 | at least 0.25 |
| worst share deviation at weights 4:2:1:1, every 20,000-cycle window of 1,000,000 cycles, consecutive and offset by 10,000 | `perf_share` in `make share-long` | 0.0193 and 0.0159 | at most 0.03 |
| worst share of a host guaranteed 25%, every 20,000-cycle window of 1,000,000 cycles, consecutive and offset by 10,000 | `perf_guarantee` in `make share-long` | 0.2503 and 0.2503 | at least 0.25 |
| idle device-added read latency, worst of 200, private block | `perf_latency` | 22 cycles | at most 24 |
| idle device-added read latency, worst of 200, shared block | `perf_latency` | 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, over alone | `perf_p99` | 1.06 | at most 1.5 |
| other hosts' throughput while one withholds data credits, over without (R3) | `withhold_dc` | 1.33 | at least 0.97 |
| other hosts' throughput while two hammer one line each, over without (R5) | `hammer` | 1.00 | at least 0.97 |
| pool throughput with half of each host's traffic on shared blocks | `perf_shared_mix` | 0.998 of two lines a cycle | none set |
| release with every QoS register at its reset value, the hosts flooding for the first 200,000 cycles and then at 2%, cycles from the commit to `RELEASE_DONE` over the bound of 11,000,000 | `bg_reset_release` | 0.211 | at most 1 |
| the same for an add of a dirty block, to `DIRTY_ADD_DONE` | `bg_reset_dirty_add` | 0.211 | at most 1 |
| sanitize rate while every host floods, over its programmed background share | `san_share` | 1.000 | none set (the test fails below 0.97) |
| scrub read rate while every host floods, over its programmed interval (32 cycles) | `scrub_share` | 1.000 | none set (the test fails outside 0.97 to 1.03) |
| throughput of host lines with scrub running at its reset interval | `throughput_scrub` | 0.990 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1 with scrub running | `share_scrub` | 0.008 | at most 0.03 |
| idle device-added read latency with scrub running, private and shared block | `latency_scrub` | 22 and 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, with scrub running | `p99_scrub` | 1.06 | at most 1.5 |
| other hosts' throughput while all hosts hammer one line that scrub corrects, over without (R5) | `scrub_hammer` | 0.993 | at least 0.97 |
| other hosts' throughput while one host streams at a 4 MB channel stride, over a run with that host on random lines at the same rate (C1) | `stride` | 0.996 | at least 0.97 |
| the same, over a run without that host, which cannot pass about 0.946 because the other hosts send half their requests to each channel | `stride` | 0.943 | none set |

`make synth` takes the whole design of the present tree through the flow's
synthesis and times it unplaced at WC: 1,061,754 cells including 294 RAM
macros, 245,947 um2, and 177.5 ps of setup slack at the 1875 ps clock, with no
failing endpoint (`doc/physical.rst`).

The snoop time-out, measured in `sf_timeout` with a tick of 64 cycles, let the
waiting write reach memory 224 cycles after the silent host's snoop, inside
the specified three to four ticks.

## Known issues

| issue | reason |
|---|---|
| The shared-block idle read latency is 24 cycles, exactly at the limit, and the guarantee share is 0.2504 against 0.25. | Both pass with no margin. |
| Layout is not complete. `pd_dec`, `pd_csr` and `pd_map` pass `make pnr` with the present RTL and SDC (no DRC, no negative slack at WC and BC; `pd_csr` with 33.9 ps of setup slack at WC, `pd_map` with 10.0 ps of hold slack at BC). `pd_haz` has no finished layout after two runs; its best figures are those of global routing, 15.2 ps of setup and 30.8 ps of hold slack at 35,398 cells. `pd_rcfg` reached detailed routing once (142.0 ps of setup slack on the global-route estimate) and was stopped. `pd_qos`, `pd_sf`, `pd_hin`, `pd_rsp`, `pd_mem`, `pd_bg` and `pd_tel` have not been laid out. `pd_qos` comes to 75,679 cells at its reduced size, above the 50,000 past which a unit is to be reduced, and no setting of the include takes it lower. | A unit run takes two to four hours on two cores here, and detailed routing of a unit of 35,000 cells or more needs about 10 GB, so only one such unit routes at a time; see `doc/physical.rst`. |
| `make gate-reset` and `make gate-sim` (the smoke test, seed 1) pass on a 940,874-cell netlist with 64 tag trackers per port, synthesized before the AXI ready outputs were held low in reset, the AXI ID stop of `pd_mem` and the full-tracker wake-up of `pd_sf`. The netlist of the present RTL has not been checked, and no other test or seed has run at gate level. | Synthesis takes about an hour and the two checks 45 minutes with 7 GB; see `doc/physical.rst`. |
| The ordering proof of `pd_haz` and the coherence and ownership proofs are bounded (depths 11, 10 and 34). The coherence proof does not reach a write going to memory after its snoops or an eviction, and the ownership proof does not reach a request passing the map check. Those cases rest on the full-size simulation checkers. | abc pdr did not close them within the time limit, and no strengthening invariants were written. |
| The coherence property "a way is reused only after its eviction snoops are answered" is proved in the form the specification allows: the evicted line is not installed again and no request to it passes until its snoops are answered. | The specification replaces an evicted way at once and keeps the evicted line in the tracker. |
| `tel_full_rate` requires a counted request at AXI in all but 1 in 200 cycles per channel, not in every cycle. | The block leaves about 1 cycle in 500 empty per channel under balanced saturation, as `perf_throughput`'s 0.998 does. |
| A snoop time-out that fires in the first cycle of a port reset is counted in `SF_TO_CNT` for that host. | Register-visible only; the specification says nothing of it. |
| A `pd_top` with every reduction of `PD_REDUCED` has not been simulated, and its testbench keeps release constants (8 log entries, 8 scrub slots, 2,048 blocks). Of the unit benches, `pd_sf` (`make unit-pd_sf_reduced`), `pd_qos`, `pd_bg` and `pd_bg_log` have run at the reduced sizes. | The reduced sizes serve layout only; release sizes pass every bench and test. |
| With `PD_RD_IDS` and `PD_WR_IDS` set to 64 (`+define+PD_REDUCED_IDS`), a host that holds its data-completion credits can delay the other hosts of its channel, because the cap-sum check and the reset caps still allow 256 requests per channel. The wrong-tag completions first seen at that size came from `pd_mem`, which took an ID at every issue without looking at its free list. It now stops the lane when its last ID is taken, which also covers scrub write-backs (they hold a write ID but no cap) at release size. `all_hosts` seed 2 and `write_flood` seed 11 pass at 64 IDs, `make unit-pd_mem_ids` runs the `pd_mem` testbench at that size, and at release size every entry of the top-level list passes with the stop at its listed seed. | The reduction turns the ID tables into flops and was not adopted, so the cap limit in `pd_csr_qos` was left at 256. See `doc/physical.rst`. |
| Some timings of the specification are given only as approximate figures (error-log routing of about 20 and about 350 cycles, the commit hold, a scrub read's cap count), no cycle bound is given from a commit or release to its done interrupt, and the response to a memory that breaks the AXI protocol is not specified. Of the behaviour specified from the RTL in the latest review of the specification, five cases now have top-level tests, which pass: APB transfers at the first edges after `rst_n` (`apb_rst`), several ports' protocol errors meeting a nearly full `PERR_LOG` (`perr_full`), a W1C clear meeting an event (`w1c_event`), a `SAN_ERR` clear meeting error responses (`san_err_clear`) and `STATUS` in the first cycle of a port reset (`port_rst_status`). A `PERR_LOG` read that pops in the cycle in which the log takes events, an event dropped because its port passes another source's, and a write of `SF_TO_CNT` or of an enable register meeting an event have no test of their own. | Found by comparing the specification with the RTL at its ports and registers. |
| The reset load thresholds T2 = 128 and T3 = 192 cannot be reached at the reset caps, since a host can have at most 96 requests out. | The thresholds were left at their values when the host caps were lowered to make room for the background requester. |
| CI is not shown to fit 30 minutes on 8 cores. A clean clone of the present tree took 3,757 s (63 min) on 4 shared cores; earlier trees took 2,449 s (41 min) on 6 shared cores and 4,860 s (81 min) restricted to two cores (see Running). | This machine gave 4 to 6 cores and was shared; the four sanitize tests take about 12 minutes each, 2,782 s of the 3,779 s of processor time of the top-level tests, and start first. |
| Planted faults M01 and M33 survive and are waived: M01 adds one wait state to a register command in the first cycle after the initialization sweep, which the specification allows, and M33 changes the telemetry read data only in cycles where it is not taken. | See `doc/mutants.rst`. |
