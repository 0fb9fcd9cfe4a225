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

Every feature below was checked on the present tree by the `.ci/run` of the
Running section. Its `make coverage` step ran every unit testbench
(`make unit-<name>`) and every top-level test of `dv/tests/top_tests.txt` on
its seed (the list of `make test-top`), and every run passed. The proofs ran
under `make formal` in the same run. The rumur models run outside CI
(`make model`). Where a feature has no figure, the tests check it and measure
nothing. Every figure is also listed under Measured results.

| feature | checked by | measured |
|---|---|---|
| Four host ports with credit-based request, write-data and snoop-response channels, credit returns of 0 to 3 a cycle, a 256-entry tag tracker and a 32-entry ingress queue per port, `host_ready` after reset, and protocol errors logged in `PERR_LOG` | `make unit-pd_hin`, top-level `smoke`, `all_hosts`, `random_bp`, `proto_err` and `perr_full`, the `pd_hin_free_list` proof | 0.9980 of two lines a cycle with every host backlogged (`perf_throughput`, `make test-top`) |
| The shared write-data store, one bank of 128 slots per port | `write_flood` (every AXI write beat against the model), `make unit-pd_hin` (four-port flood), `make unit-pd_ram` and `make unit-pd_ram_macro`, the `pd_wds` proof | none |
| Four decoders per host with 1, 2, 4, 8, 3, 6 and 12 ways at 256 B to 16 KB, a fixed five-cycle decode, and the reverse path from DPA to host address | `make unit-pd_dec` and `make unit-pd_dec_rev` against their own models, `decode` (every ways setting, both sides of chunk and decoder edges, the 3-way example of the specification), `dec_move` | none (a 3-way decode of the first and last line of a granule is a cover point of `make coverage`) |
| Forward block maps and the reverse ownership table, the access check (an unmapped, revoked or wrongly interleaved access ends in an access error and never reaches AXI), and the initialization sweep, which leaves every block dirty | `access_err`, `init_busy`, `csr`, `make unit-pd_csr`, the AXI monitor of every top-level test, the `pd_map_own` proof (bounded, depth 34) | none |
| Atomic commit of the shadow decoders and up to eight queued map commands, with every refusal of the specification. The commands are add owned block (a dirty block is sanitized first and raises `DIRTY_ADD_DONE`), add sharer with its epoch drain, remove sharer, release (drain, sweep, sanitize, free) and clear owner-may-hold. A commit that moves a decoder range holding mapped blocks is refused. | `make unit-pd_csr`, `csr`, `sf_omh`, `release_inflight`, `release_snoop`, `release_port_reset`, `unshare_regulated`, `unshare_last`, `dec_move`, `dirty_reuse`, `rcfg_random` (three seeds), `port_reset_commit`, `rst_commit` | a release and a dirty add with every QoS register at reset, under a four-host flood, end in 0.2109 and 0.2112 of the 11,000,000-cycle bound (`bg_reset_release`, `bg_reset_dirty_add`, `make test-top`) |
| Per-host request buffers of 128 entries with a list per channel, peak and sustained cell-rate regulators, minimum guarantees, deficit-weighted round robin, per-channel caps, park reservations and the load indicator | `make unit-pd_qos` (regulators against its own cell-rate model, shares, guarantees, caps, quotas, restart after a port reset), `qos_reg`, `load_thr`, `load_late`, `withhold_dc`, the `pd_qos_arb` proof | worst share deviation 0.0193 at weights 4:2:1:1 (`perf_share`), guarantee share 0.2504 (`perf_guarantee`), p99 latency ratio 1.0634 (`perf_p99`), all `make test-top`, and every 20,000-cycle window of 1,000,000 cycles in `make share-long` (earlier tree) |
| Per-line ordering in each lane across hosts, scrub and sanitize, with a park buffer, re-injection, a hazard set index that folds every line bit, and full-set requests queued per set | `make unit-pd_haz`, `same_line`, `sf_same_line_grants`, `hammer`, `stride`, `scrub_pwr_first`, `scrub_pwr_second`, the `pd_haz_tbl` proof and the `pd_haz` order proof (bounded, depth 11) | the other hosts keep 0.9986 of their throughput while two hosts hammer one line each (`hammer`) and 0.9948 beside a 4 MB stride (`stride`), `make test-top` |
| The snoop filter: 16,384 lines in two halves of 1,024 sets of eight ways with a 4-bit presence vector, a 64-entry invalidation tracker, back-invalidate snoops in each host's own address space, snoop credits, response checks by ID, a programmable time-out, answers by the block for a port in reset, and sweeps of a block or of one host's records | `make unit-pd_sf` against its own filter model, `make unit-pd_sf_reduced`, `make unit-pd_sf_trk_pick`, the top-level `sf_` tests with `sf_random` on four seeds, the `pd_sf_trk` proof, the `pd_sf_coh` proof (bounded, depth 10), the rumur models (`make model`, `make model-negative`) | shared-block idle read latency 24 cycles (`perf_latency`), 0.9982 of two lines a cycle with half of the traffic on shared blocks (`perf_shared_mix`), a write held 224 cycles by a silent host at a tick of 64 (`sf_timeout`), all `make test-top` |
| Block sanitize by the background requester at its programmed share, which at reset settings can count on one grant in every five cycles | `make unit-pd_bg` (every line written once at every channel granularity), `dirty_reuse`, `san_rst`, `san_share`, `san_err_clear` | zero writes at 1.0000 of the programmed share under a four-host flood (`san_share`, `make test-top`) |
| Patrol scrub of every owned and shared block with at most 8 reads per channel in flight, and write-back of a corrected line on the scrub read's hazard entry with no grant | `make unit-pd_bg`, `scrub_basic`, `scrub_pwr_first`, `scrub_pwr_second`, `scrub_hammer`, `scrub_share` | scrub reads at 1.0000 of the programmed interval (`scrub_share`), the four host targets met with scrub running (`throughput_scrub`, `share_scrub`, `latency_scrub`, `p99_scrub`), 0.9965 of the other hosts' throughput while every host hammers a line that scrub corrects (`scrub_hammer`), all `make test-top` |
| Error logs, one per host and one for the fabric manager, 8 entries each with an overflow count. Memory and write errors go to every host that owns or shares the block, in its own address space, and to the fabric manager, and snoop time-outs to the fabric manager. Each report raises its interrupt. | `make unit-pd_bg_log`, `err_route`, `err_write`, `err_overflow`, `err_timeout`, `err_release`, `err_unshare`, `err_share`, `rcfg_random_err` | none |
| Telemetry: per-host counters with a snapshot, and per channel a count-min sketch of 4 KB pages with queries, a hot-page list, clear and periodic halving | `make unit-pd_tel` against its own model, `tel_regs`, `tel_random`, `tel_snapshot`, `tel_hammer`, `tel_saturate`, `tel_full_rate`, `tel_decay_clear`, `tel_hot`, `tel_port_reset` | every query answered with seven wait states and every clear or halving done within 148 cycles, at up to a counted request a cycle on both channels (`make unit-pd_tel` and `tel_full_rate` in `make test-top`) |
| The memory side: channel interleave at 256 B to 4 KB, 256 read and 256 write AXI IDs per port with the lane held when the last is taken, single-beat reads and writes, poison from `RRESP`, write error responses, and `axi_rready` and `axi_bready` low in reset | `make unit-pd_mem` (exactly 256 of each in flight), `make unit-pd_mem_ids` (64 of each), the `pd_mem_idlist` proof, `all_hosts` (channel granularity 1 KB and 4 KB at its two seeds), `random_bp`, `write_err`, `rst_global` | the pool throughput of `perf_throughput` |
| Read-return buffers, data completions with poison and the load indicator, and completions sent only against the host's credits | `make unit-pd_rsp`, `withhold_dc`, `load_late`, `sf_poison`, `random_bp` | private-block idle read latency 22 cycles (`perf_latency`), and the other hosts' throughput at 1.3329 and their latency at 0.8257 of a run without a host that withholds data credits (`withhold_dc`), `make test-top` |
| Port reset, which drains and retires only that host's tags, and global reset with the initialization sweep. No port presents or takes a transfer while the logic behind it is in reset. | `port_reset`, `port_reset_inflight`, `port_reset_cpl_offset`, `port_reset_snp_offset`, `port_reset_commit`, `sf_port_reset_write`, `port_rst_status`, `rst_global`, `rst_commit`, `init_busy`, `apb_rst`, the reset offsets of `make unit-pd_rsp` and `make unit-pd_sf` | none (`port_reset_cpl_offset` requires the other hosts to keep 0.97 of their throughput through each reset) |
| The APB4 register file with indirect table access, the instance-ID strap, one interrupt per host and one for the fabric manager | `make unit-pd_csr`, `csr`, `apb_rst`, `w1c_event`, `perr_full`, `perr_pop`, `perr_pass`, `write_event`, `san_err_clear`, `port_rst_status`, `tel_regs`, `scrub_basic` | none. The register header `sw/pd_regs.h` is compiled by `make lint`, which checks its syntax only. |

The four invariants of the block (one completion per accepted request, no
access outside a host's blocks at AXI, no old data of another host after a
reassignment, and no valid copy elsewhere after a shared write) are checked
by the scoreboard and host models in every top-level test (`doc/test_plan.rst`).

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
time: the C++ of the instrumented top-level build (`make cov-top`) took
1,434 s on two build jobs before and 634 s after (505 s of processor time),
while the `pd_sf` bench (`make unit-pd_sf`) runs about 9% longer (182 s and
199 s of processor time, side by side) because the constructors of testbench
classes are among the unoptimized code.

| run | cores | test command | whole run | closing line |
|---|---|---|---|---|
| clean clone, `taskset` to two cores, empty `HOME`, the other cores busy with other builds | 2 | 3,483 s | 4,860 s (81 min) | 110 passed, 0 failed |
| clean clone, every core this machine gives, empty `HOME`, a layout run sharing the cores for the first 26 minutes and stopped for the rest | 6 | 2,230 s | 2,449 s (41 min) | 110 passed, 0 failed |
| clean clone of an earlier tree, `taskset` to the four cores this machine gave, empty `HOME`, a layout run sharing them for the first 25 minutes and a synthesis run throughout | 4 | 3,225 s | 3,757 s (63 min) | 117 passed, 0 failed |
| clean clone of the present tree, `taskset` to the four cores this machine gave, empty `HOME`, a detailed-routing run (two threads) sharing them for the first 83 minutes and another layout flow for the last 72 | 4 | 5,401 s | 5,935 s (99 min), failed in the planted faults | 120 passed, 0 failed |

The first three runs were made on earlier trees, before the table address
widths of the reduced units, the register-header compile and three top-level
tests were added, and the two-core and six-core runs also before the AXI ID
stop of `pd_mem`, the full-tracker wake-up of `pd_sf`, two unit benches
(`pd_sf_reduced`, `pd_mem_ids`) and five top-level tests. In those three runs
the planted faults ended with 99 passed and 2 failed (M01 and M33, both
waived). In the run of the present tree the test command passed, and the
planted faults ended with 98 passed and 3 failed: M01 and M33 as before, and
M27, whose equivalence proof (`dv/mutants/eqy/M27.eqy`, 300 partitions) had
proved 179 partitions when its limit of 1,800 s cut it off, so the run exited
with status 2. The same proof alone took 385 s on one core and passed, at the
present tree and at the tree before the table address change alike, so the
time went to the load on the machine. The two-core run is within the 120
minutes allowed for a two-core machine. The 30-minute target on 8 cores has
not been measured since these changes; on 6 shared cores the run took 41
minutes (see Known issues). Before these changes CI passed in 2,378 s on an
8-core CI machine, and the test command alone took 3,758 s on two cores.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `pd_top`, and the register header `sw/pd_regs.h` compiled as strict C99 with every macro expanded; every waiver carries its reason in the source |
| `test` | every unit testbench under `dv/unit`, then every top-level test of `dv/tests/top_tests.txt` on its seed, without coverage (not in the test command) |
| `unit-<name>` | one unit testbench, `dv/unit/<name>`, on seed `SEED` (1 unless given) |
| `test-top` | every top-level test of `dv/tests/top_tests.txt` on its seed, two at a time, without coverage |
| `elab` | Yosys reads the whole design and fails on a latch, logic loop, undriven or multiply driven net |
| `formal` | SymbiYosys proofs of small configurations: free lists, FIFO order, bank and arbiter rules, hazard table lookup and the invalidation tracker unbounded, same-line order through the hazard stage, coherence at the filter and exclusive block ownership as bounded checks of stated depth (`doc/formal.rst`); each property also runs as a bound checker in simulation |
| `coverage` | the unit benches and the top-level list built with coverage and run once, with line, branch and cover-point coverage of the RTL against 90% |
| `model` | the rumur protocol models (outside CI; needs the Debian package `rumur`), and `model-negative` the variants that must fail |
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

The figures below are printed by the top-level tests, with the memory model at
one line a cycle per channel and 120 cycles of base latency. They come from the
`make coverage` step of the `.ci/run` of the present tree, which runs the list
of `make test-top` on the same seeds. The two `make share-long` rows were
measured on an earlier tree, before the reset-value, port-reset and AXI
changes of the last review rounds, and have not been repeated on the present
one.

| figure | test | measured | target |
|---|---|---|---|
| throughput, all hosts backlogged, 2:1 reads to writes | `perf_throughput` | 0.9980 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1, four 20,000-cycle windows | `perf_share` | 0.0193 | at most 0.03 |
| share of a host guaranteed 25% while three flood | `perf_guarantee` | 0.2504 | at least 0.25 |
| worst share deviation at weights 4:2:1:1, every 20,000-cycle window of 1,000,000 cycles, consecutive and offset by 10,000 | `perf_share` in `make share-long` | 0.0193 and 0.0159 | at most 0.03 |
| worst share of a host guaranteed 25%, every 20,000-cycle window of 1,000,000 cycles, consecutive and offset by 10,000 | `perf_guarantee` in `make share-long` | 0.2503 and 0.2503 | at least 0.25 |
| idle device-added read latency, worst of 200, private block | `perf_latency` | 22 cycles | at most 24 |
| idle device-added read latency, worst of 200, shared block | `perf_latency` | 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, over alone | `perf_p99` | 1.0634 | at most 1.5 |
| other hosts' throughput while one withholds data credits, over without (R3) | `withhold_dc` | 1.3329 | at least 0.97 |
| other hosts' mean read latency while one withholds data credits, over without (R3) | `withhold_dc` | 0.8257 | at most 1.10 |
| other hosts' throughput while two hammer one line each, over without (R5) | `hammer` | 0.9986 | at least 0.97 |
| pool throughput with half of each host's traffic on shared blocks | `perf_shared_mix` | 0.9982 of two lines a cycle | none set |
| release with every QoS register at its reset value, the hosts flooding for the first 200,000 cycles and then at 2%, cycles from the commit to `RELEASE_DONE` over the bound of 11,000,000 | `bg_reset_release` | 0.2109 | at most 1 |
| the same for an add of a dirty block, to `DIRTY_ADD_DONE` | `bg_reset_dirty_add` | 0.2112 | at most 1 |
| sanitize rate while every host floods, over its programmed background share | `san_share` | 1.0000 | none set (the test fails below 0.97) |
| scrub read rate while every host floods, over its programmed interval (32 cycles) | `scrub_share` | 1.0000 | none set (the test fails outside 0.97 to 1.03) |
| throughput of host lines with scrub running at its reset interval | `throughput_scrub` | 0.9904 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1 with scrub running | `share_scrub` | 0.0083 | at most 0.03 |
| idle device-added read latency with scrub running, private and shared block | `latency_scrub` | 22 and 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, with scrub running | `p99_scrub` | 1.0634 | at most 1.5 |
| other hosts' throughput while all hosts hammer one line that scrub corrects, over without (R5) | `scrub_hammer` | 0.9965 | at least 0.97 |
| other hosts' throughput while one host streams at a 4 MB channel stride, over a run with that host on random lines at the same rate (C1) | `stride` | 0.9948 | at least 0.97 |
| the same, over a run without that host, which cannot pass 0.9457 because the other hosts send half their requests to each channel | `stride` | 0.9427 | none set |

The snoop time-out, measured in `sf_timeout` with a tick of 64 cycles, let the
waiting write reach memory 224 cycles after the silent host's snoop, inside
the specified three to four ticks.

The same `.ci/run` gave the verification figures below.

| result | target | measured |
|---|---|---|
| line and branch coverage of the RTL after the exclusions, and the cover points of the test plan | `make coverage` | 848 of 849 lines (99.9%), 1,208 of 1,211 branches (99.8%), every listed cover point hit |
| proofs | `make formal` | all ten pass, seven unbounded and three bounded at depths 11, 10 and 34 |
| planted faults | `make mutants-ci` | 98 of 101 rows killed or proved equivalent, M01 and M33 surviving under their waivers, and M27 counted as a survivor because its proof was cut off at its limit (see Running); the run before the table address change gave 99 of 101 |

The rumur models are run by `make model` and `make model-negative` outside
CI. Their three runs end with no error and every variant of the negative runs
fails as it must (`doc/protocol_model.rst`).

`make synth` takes the whole design of the present tree through the flow's
synthesis and times it unplaced at WC: 1,061,754 cells including 294 RAM
macros, 245,947 um2, and 177.5 ps of setup slack at the 1875 ps clock, with no
failing endpoint (`doc/physical.rst`).

## Known issues

| issue | reason |
|---|---|
| The shared-block idle read latency is 24 cycles, with and without scrub, exactly at the limit, and the guarantee share is 0.2504 against 0.25 (0.2503 in the worst window of `make share-long`). | Both pass with no margin. |
| Layout is not complete. `pd_dec`, `pd_csr`, `pd_map` and `pd_rcfg` (at its reduced size) pass `make pnr` with the present RTL and SDC (no DRC, no negative slack at WC and BC; `pd_csr` with 33.9 ps of setup slack at WC, `pd_map` with 10.0 ps of hold slack at BC). `pd_haz` has no finished layout after two runs; its best figures are those of global routing, 15.2 ps of setup and 30.8 ps of hold slack at 35,398 cells. `pd_bg`, `pd_tel` and `pd_sf` have been taken through global routing only (383.8 ps, 220.5 ps and 3.9 ps of setup slack on its estimate). `pd_qos`, `pd_hin`, `pd_rsp` and `pd_mem` have not been laid out. `pd_qos` comes to 75,679 cells at its reduced size, above the 50,000 past which a unit is to be reduced, and no setting of the include takes it lower. | A unit run takes two to six hours on two shared cores here, and detailed routing of a unit of 35,000 cells or more needs 10 to 13 GB, so only one such unit routes at a time; see `doc/physical.rst`. |
| The gate-level checks ran on `pd_top` with 64 tag trackers per port (`PD_REDUCED_TRK`, 908,461 cells), synthesized just before the table address change of `pd_hin`, `pd_rsp`, `pd_mem` and `pd_sf`, which narrows the tracker table addresses of `pd_hin` and `pd_rsp` at this size and leaves the release logic unchanged. `make gate-reset` passes, and `make gate-sim` passes `smoke` (seed 1), with `csr` (seed 7) and `all_hosts` (seed 2) also passing on the same build. The netlist of the present RTL and the release-size netlist (1,061,754 cells) have not been checked. | The netlist took 106 minutes to synthesize on one core of a loaded machine, and the two checks 50 minutes and up to 7 GB; see `doc/physical.rst`. |
| The ordering proof of `pd_haz` and the coherence and ownership proofs are bounded (depths 11, 10 and 34). The coherence proof does not reach a write going to memory after its snoops or an eviction, and the ownership proof does not reach a request passing the map check. Those cases rest on the full-size simulation checkers. | abc pdr did not close them within the time limit, and no strengthening invariants were written. |
| The coherence property "a way is reused only after its eviction snoops are answered" is proved in the form the specification allows: the evicted line is not installed again and no request to it passes until its snoops are answered. | The specification replaces an evicted way at once and keeps the evicted line in the tracker. |
| `tel_full_rate` requires a counted request at AXI in all but 1 in 200 cycles per channel, not in every cycle. | The block leaves about 1 cycle in 500 empty per channel under balanced saturation, as `perf_throughput`'s 0.998 does. |
| A snoop time-out that fires in the first cycle of a port reset is counted in `SF_TO_CNT` for that host. | Register-visible only; the specification says nothing of it. |
| A `pd_top` with every reduction of `PD_REDUCED` has not been simulated, and its testbench keeps release constants (8 log entries, 8 scrub slots, 2,048 blocks). Of the unit benches, `pd_sf` (`make unit-pd_sf_reduced`), `pd_qos`, `pd_bg` and `pd_bg_log` have run at the reduced sizes. | The reduced sizes serve layout only; release sizes pass every bench and test. |
| With `PD_RD_IDS` and `PD_WR_IDS` set to 64 (`+define+PD_REDUCED_IDS`), a host that holds its data-completion credits can delay the other hosts of its channel, because the cap-sum check and the reset caps still allow 256 requests per channel. The wrong-tag completions first seen at that size came from `pd_mem`, which took an ID at every issue without looking at its free list. It now stops the lane when its last ID is taken, which also covers scrub write-backs (they hold a write ID but no cap) at release size. `all_hosts` seed 2 and `write_flood` seed 11 pass at 64 IDs, `make unit-pd_mem_ids` runs the `pd_mem` testbench at that size, and at release size every entry of the top-level list passes with the stop at its listed seed. | The reduction turns the ID tables into flops and was not adopted, so the cap limit in `pd_csr_qos` was left at 256. See `doc/physical.rst`. |
| Some timings of the specification are given only as approximate figures (error-log routing of about 20 and about 350 cycles, the commit hold, a scrub read's cap count), no cycle bound is given from a commit or release to its done interrupt, and the response to a memory that breaks the AXI protocol is not specified. Of the behaviour specified from the RTL in the latest review of the specification, eight cases now have top-level tests, which pass: APB transfers at the first edges after `rst_n` (`apb_rst`), several ports' protocol errors meeting a nearly full `PERR_LOG` (`perr_full`), a W1C clear meeting an event (`w1c_event`), a `SAN_ERR` clear meeting error responses (`san_err_clear`), `STATUS` in the first cycle of a port reset (`port_rst_status`), a `PERR_LOG` read that pops in the cycle in which the log takes events (`perr_pop`), events that wait or are dropped because their port passes another source's (`perr_pass`), and an `FM_IRQ_ENABLE` or `SF_TO_CNT` write meeting its event (`write_event`). A `HOST_IRQ_ENABLE` write meeting an error-log report has no test, because the specification gives the time of a report only approximately. | Found by comparing the specification with the RTL at its ports and registers. |
| Beside a host streaming at a 4 MB channel stride, the other hosts keep 0.9427 of their throughput in a run without that host (`stride`), short of the 0.97 first asked of this test in review row C1. The test now holds them to 0.97 of a run with that host on random lines at the same rate, and they keep 0.9948. | Their requests are spread evenly over both channels in order, so they run at the same rate on both and can keep at most 0.9457 whatever the design (review row T4). |
| The reset load thresholds T2 = 128 and T3 = 192 cannot be reached at the reset caps, since a host can have at most 96 requests out. | The thresholds were left at their values when the host caps were lowered to make room for the background requester. |
| CI is not shown to fit 30 minutes on 8 cores. A clean clone of the present tree took 5,935 s (99 min) on 4 cores shared with two layout flows; earlier trees took 3,757 s (63 min) on 4 shared cores, 2,449 s (41 min) on 6 shared cores and 4,860 s (81 min) restricted to two cores (see Running). | This machine gave 4 to 6 cores and was shared. The four sanitize tests take about 12 minutes each and start first (2,782 s of the 3,779 s of processor time of the top-level tests in the two-core run). |
| The equivalence proof of planted fault M27 takes 385 s on one idle core, but on four cores shared with two layout flows it reached only 179 of its 300 partitions within the 1,800 s limit of a row, and CI then fails on M27 as a survivor. | The proof runs after the row's unit test, beside the other rows, and its time depends on the load. The limit was left as it is. |
| Planted faults M01 and M33 survive and are waived: M01 adds one wait state to a register command in the first cycle after the initialization sweep, which the specification allows, and M33 changes the telemetry read data only in cycles where it is not taken. | See `doc/mutants.rst`. |
