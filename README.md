# Paide-PMC 1.0

This is release 1.0 of Paide-PMC, a four-host pooled-memory controller. Four host ports, each carrying one 64-byte line a cycle, reach a 256 GB pool of 128 MB blocks behind two 512-bit AXI4 manager ports. Requests are decoded through per-host interleave decoders, checked against per-host block maps, shared among the hosts by weighted arbitration with per-host regulators, ordered per line, kept coherent for shared blocks by a back-invalidate snoop filter, and issued to memory. Blocks are sanitized before reuse, a patrol scrub writes back corrected lines, error logs report memory errors to the hosts that hold the block, and per-host counters and a count-min hot-page tracker report the traffic. An APB4 subordinate carries all management. The RTL is Verilog-2005, and the testbench is class-based SystemVerilog on Verilator 5.052.

```
 host port h (x4)                                  lane c (x2, one per AXI port)
 pd_hin -> pd_dec -> pd_map -> pd_qos buffer (h) -> grant -> pd_haz -> pd_sf -> pd_mem -> AXI c
   |  write data -> pd_wds (shared store) -----------------------------------^      |
   |  snoops, snoop responses <----------------------------------- pd_sf            v
 port <----------------------------- pd_rsp (completions, credits) <----------- R / B
 pd_bg (sanitize, patrol scrub, error logs) is requester 4 of pd_qos; pd_tel (telemetry) watches the path
 pd_csr (APB4 registers) and pd_rcfg (commit, sharing, release, initialization, epochs) sit beside the path
```

The documents are in `doc/`: Paide-PMC interface specification (ports, registers and every rule the testbench checks), Paide-PMC microarchitecture, Address decode, Back-invalidate protocol models, Design review, Paide-PMC test plan, Paide-PMC formal proofs, Mutation testing, Paide-PMC coverage and Physical implementation. The C register header is `sw/pd_regs.h`.

## Features

Every feature below is checked by the test command on the present tree. Its unit benches run as `make unit-<name>`, its top-level tests in `make test-top` on the seeds of `dv/tests/top_tests.txt`, and its proofs in `make formal`. The test plan says what each test checks.

| feature | checked by | measured (make target) |
|---|---|---|
| Four credit-based host ports, 256-entry tag tracker and 32-entry ingress queue per port, protocol errors in `PERR_LOG` | `unit-pd_hin`, `smoke`, `all_hosts`, `random_bp`, `proto_err`, `perr_full`, `pd_hin_free_list` proof | 0.9981 of two lines a cycle (`perf_throughput`, `make test-top`) |
| Shared write-data store, one bank of 128 slots per port | `write_flood`, `unit-pd_hin`, `unit-pd_ram`, `unit-pd_ram_macro`, `pd_wds` proof | none |
| Four decoders per host, 1, 2, 4, 8, 3, 6 or 12 ways at 256 B to 16 KB, and the reverse path for snoops | `unit-pd_dec`, `unit-pd_dec_rev`, `decode`, `dec_move` | none |
| Block maps and reverse ownership table, with an access error for an unmapped, revoked or wrongly interleaved access, which never reaches AXI | `access_err`, `init_busy`, `csr`, `unit-pd_csr`, the AXI monitor of every test, `pd_map_own` proof | none |
| Atomic commit of shadow decoders and up to eight map commands: add owned (sanitizing a dirty block), add sharer, remove sharer, release, clear owner-may-hold | `unit-pd_csr`, `csr`, `sf_omh`, `release_*`, `unshare_*`, `dirty_reuse`, `rcfg_random`, `port_reset_commit`, `rst_commit` | release and dirty add at reset QoS settings in 0.2109 and 0.2112 of their bound (`bg_reset_*`, `make test-top`) |
| Request buffers, peak and sustained cell-rate regulators, guarantees with at most 15 guarantee grants in a row per channel, deficit-weighted round robin, caps, park quotas, load indicator | `unit-pd_qos`, `qos_reg`, `qos_oversub`, `qos_oversub_san`, `qos_guar_below`, `load_thr`, `load_late`, `load_reset`, `withhold_dc`, `share_shared`, `perf_share`, `pd_qos_arb` and `pd_qos_dwrr` proofs | share, guarantee and p99 figures below (`make test-top`) |
| Per-line ordering across hosts, scrub and sanitize, with park and re-injection | `unit-pd_haz`, `same_line`, `sf_same_line_grants`, `hammer`, `stride`, `scrub_pwr_*`, `pd_haz_tbl` and `pd_haz` proofs | 0.9986 of the other hosts' throughput beside two hammering hosts (`hammer`, `make test-top`) |
| Snoop filter of 16,384 lines, 8 ways, 4-bit presence, 64-entry invalidation tracker, two snoop translations a cycle, snoop credits, time-out, sweeps with priority on the tracker once held up | `unit-pd_sf`, `unit-pd_sf_reduced`, `unit-pd_sf_trk_pick`, the `sf_*` tests, `pd_sf_trk` and `pd_sf_coh` proofs, `make model` (outside CI) | shared-block idle latency 24 cycles (`perf_latency`), and 0.9983 of two lines a cycle on random lines of one shared block (`sf_shared_flood`, `make test-top`) |
| Block sanitize at a programmed share | `unit-pd_bg`, `dirty_reuse`, `san_rst`, `san_share`, `san_err_clear` | 1.0000 of the programmed share (`san_share`, `make test-top`) |
| Patrol scrub with write-back of corrected lines | `unit-pd_bg`, `scrub_*`, `throughput_scrub`, `share_scrub`, `latency_scrub`, `p99_scrub` | the four host targets met with scrub running (`make test-top`) |
| Error logs per host and for the fabric manager, reported to every holder of the block | `unit-pd_bg_log`, `err_*`, `rcfg_random_err`, `mem_proto` | none |
| Per-host counters and count-min hot-page tracker | `unit-pd_tel`, `tel_*` | every query in seven wait states, every clear or halving within 148 cycles (`tel_full_rate`, `make test-top`) |
| Channel interleave at 256 B to 4 KB, 256 read and 256 write AXI IDs per port, poison and write errors, and R and B beats the block did not ask for dropped and logged as `MEM_PROTO` | `unit-pd_mem`, `unit-pd_mem_ids`, `pd_mem_idlist` proof, `all_hosts`, `random_bp`, `write_err`, `rst_global`, `mem_proto` | none |
| Completions with poison and load indicator, sent only against host credits | `unit-pd_rsp`, `withhold_dc`, `load_late`, `sf_poison` | private-block idle latency 22 cycles (`perf_latency`, `make test-top`) |
| Port reset that retires only that host's tags, global reset with initialization sweep | `port_reset*`, `sf_port_reset_write`, `port_rst_status`, `rst_global`, `rst_commit`, `init_busy`, `apb_rst` | none |
| APB4 register file, instance-ID strap, one interrupt per host and one for the fabric manager | `unit-pd_csr`, `csr`, `apb_rst`, `w1c_event`, `perr_pop`, `perr_pop_full`, `perr_pass`, `write_event`, `tel_regs` | `make lint` compares `sw/pd_regs.h` with the register tables of the specification (244 addresses, 149 fields, 123 resets, 12 table-entry fields, 52 codes) |

The scoreboard and host models check the four invariants of the block in every top-level test: one completion per accepted request, no access outside a host's blocks at AXI, no old data of another host after a reassignment, and no valid copy elsewhere after a shared write.

## Measured results

The test, coverage, proof and planted-fault figures are from one `.ci/run` on a clean clone of this tree with an empty `HOME`. Its `make coverage` step runs the list of `make test-top` on the same seeds. The memory model serves one line a cycle per channel with 120 cycles of base latency.

| figure | measured by | measured | target |
|---|---|---|---|
| throughput, all hosts backlogged, 2:1 reads to writes, random lines of private blocks | `perf_throughput` | 0.9981 of two lines a cycle | at least 0.92 |
| the same on random lines of one shared block, with nearly every read evicting a filter line | `sf_shared_flood` | 0.9983 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1 with the caps and park quotas that Arbitration and quality of service gives, on random lines of one shared block, every 20,000-cycle window of 80,000 cycles, consecutive and offset | `share_shared` | 0.0047 and 0.0027 | at most 0.03 |
| the same on random lines of private blocks with caps of 128, 64, 32 and 32, four 20,000-cycle windows | `perf_share` | 0.0006 | at most 0.03 |
| share of a host guaranteed 25% while three flood | `perf_guarantee` | 0.2505 | at least 0.25 |
| idle device-added read latency, worst of 200, private and shared block | `perf_latency` | 22 and 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, over alone | `perf_p99` | 1.0634 | at most 1.5 |
| the same four targets with scrub running | `throughput_scrub`, `share_scrub`, `latency_scrub`, `p99_scrub` | 0.9904, 0.0008, 22 and 24 cycles, 1.0704 | as above |
| other hosts' throughput and mean read latency while one withholds data credits | `withhold_dc` | 1.3307 and 0.8270 | at least 0.97, at most 1.10 |
| other hosts' throughput while two hammer one line each | `hammer` | 0.9986 | at least 0.97 |
| the same while all hosts hammer a line that scrub corrects | `scrub_hammer` | 0.9969 | at least 0.97 |
| other hosts' throughput beside a 4 MB channel stride, over the same host on random lines | `stride` | 0.9989 | at least 0.97 |
| the same, over a run without that host | `stride` | 0.9440 | none (at most 0.9457 is possible) |
| pool throughput with half the traffic on shared blocks | `perf_shared_mix` | 0.9983 | none |
| sanitize and scrub rates under a four-host flood, over their programmed rates | `san_share`, `scrub_share` | 0.9998 and 1.0000 | 0.97 to 1.03 |
| release and dirty add with every QoS register at reset, over the 11,000,000-cycle bound | `bg_reset_release`, `bg_reset_dirty_add` | 0.2104 and 0.2106 | at most 1 |
| lines on channel 0 of the two hosts without a guarantee while two hosts guaranteed a grant a cycle flood it, worst 4,000-cycle window | `qos_oversub` | 249 | at least 220 |
| dirty add beside guarantees of one grant a cycle, and release beside guarantees of 0.75 grants a cycle, over their bounds | `qos_oversub_san`, `qos_guar_below` | 0.0350 and 0.0607 | at most 1 |
| lines of hosts 0, 1 and 2 in 4,000 cycles beside guarantees of 0.75 grants a cycle, against floors computed from the QoS registers | `qos_guar_below` | 2,000, 1,001 and 998 against 1,976, 978 and 972 | at least the floors |
| releases with snoops open, beside a port reset and after random reconfiguration, run on to `RELEASE_DONE`, over their bounds (outside CI) | `make test-release-done` | 0.1990, 0.2063, and 0.1970, 0.2088 and 0.1859 (`rcfg_random` seeds 57 to 59) | at most 1 |
| worst share deviation on one shared block (`share_shared`) and on private blocks (`perf_share`), and guarantee share, in every 20,000-cycle window of 1,000,000 cycles, consecutive and offset (outside CI) | `make share-long` | 0.0098 and 0.0128, 0.0013 and 0.0014, 0.2503 and 0.2503 | 0.03, 0.03, 0.25 |
| top-level tests at the reduced layout sizes (outside CI) | `make test-reduced` | 88 tests pass, and the two known entries (`rcfg_random` seeds 57 and 58) fail | every listed test passes |
| line and branch coverage after exclusions, and every cover point of the test plan | `make coverage` | 881 of 882 lines, 1,288 of 1,291 branches, every point hit | 90%, every point |
| proofs and their covers | `make formal` | eleven proofs pass, eight unbounded and three bounded (depths 11, 10 and 40), and every cover task reaches all its covers | all pass, every cover reached |
| deeper proofs (outside CI) | `make formal-deep` | Four of the seven tasks were run again on this tree, one at a time with the target's 3,600 s limit. The coherence proof closes by k-induction (depth 2), the ownership proof passes to depth 61, and the coherence covers reach a shared write leaving for memory after its snoops (cycle 24). The ownership cover reached its covers at cycles 32, 39 and 48 and was then stopped at 1,718 s by a signal from outside the task while layout runs held the machine's memory, so its two cycle-60 covers are not confirmed on this tree. The order proof and the eviction cover were not run again. On the previous tree the order proof passed to depth 16 and the eviction cover was not reached within 3,600 s in two runs. | all pass, every cover reached |
| planted faults | `make mutants-ci` | 98 of 100 rows killed or proved equivalent (M27 and M92 by eqy in 82 s and 243 s of processor time), M01 and M33 surviving under waivers | every row killed or equivalent, at most two waived |
| protocol models (outside CI) | `make model`, `make model-negative` | three runs with no error, every negative variant fails | as stated |
| synthesis of the whole block at release size, timed at WC without placement | `make synth` | 1,054,873 cells with 296 RAM macros, 85.0 ps of worst setup slack, no failing endpoint | no negative slack |
| layout of each unit at 1,875 ps, both corners | `make pnr-<unit>` | twelve of fourteen units pass with every net routed, no router DRC violation and no negative slack (worst 30.5 ps of setup and 8.5 ps of hold), five of them at the reduced sizes of `PD_REDUCED`, and ten of them judged by the earlier summary (Physical implementation). `pd_rsp` passes with 60.9 ps of setup and 16.0 ps of hold slack. `pd_wds` and the whole of `pd_qos` reach global routing with positive estimated slack, and their detailed routing was not run to the end. Of the parts of `pd_qos`, `pd_qos_grant`, `pd_qos_bg_buf` and `pd_qos_buf` pass, and `pd_qos_regulators` has no layout | every unit passes |
| gate level, netlist with 64 tag trackers per port | `make gate-reset`, `make gate-sim` | every control output known in each of 3,000 cycles after reset, and `smoke` seed 1 passes (3,107 checks) | every output known, the test passes |

The layout and gate-level rows are detailed in Physical implementation.

## Known issues

| issue | reason |
|---|---|
| The shared-block idle read latency is 24 cycles, with and without scrub, and the guarantee share is 0.2505 against 0.25. | Both meet their target with no margin. |
| `pd_wds` has no finished layout, so `make pnr` fails. `make pnr-pd_wds` reaches global routing at release size with 47,524 instances, 36 RAM macros and an estimated 432.8 ps of setup and 31.3 ps of hold slack, after 10,871 hold buffers. Its detailed routing has not been run. | It could not share the machine's memory with the detailed routing of `pd_rsp`. All 2,304 write-data pins of its macros are driven from ports, and the macro clock at BC arrives up to about 120 ps after the register clock that the port delays are taken from, so the unit needs a hold-repair buffer count of 60% of its instances (Physical implementation). |
| `pd_qos` has no layout of the whole unit, so `make pnr` fails. `make pnr-pd_qos` at 60% utilization reaches global routing with 79,841 instances and an estimated 4.5 ps of setup and 30.0 ps of hold slack, and its detailed routing with four threads reached 80% of its first pass at 17.8 GB before it was stopped. Of its parts, `pd_qos_grant` (9,573 cells), `pd_qos_bg_buf` (4,725) and `pd_qos_buf` (9,707) pass, and `pd_qos_regulators` (25,595 cells after synthesis) has not been laid out. | Its detailed routing could not share the machine's memory with that of `pd_rsp` and was given up for it, so whether it routes within 24 GB and keeps positive setup slack on the routed wires is not known. The worst path after global routing, from a deficit term of `pd_qos_dwrr` to a sustained regulator, crosses the parts of the unit, and a part laid out alone is timed only against the port delays of the SDC. |
| In CI the order, coherence and ownership proofs are bounded (depths 11, 10 and 40). The coherence proof reaches its write and eviction events, and the order and ownership proofs their recheck and second host, only in `make formal-deep` (outside CI). There the cover of an evicted line installed again after its snoops was not reached within the 3,600 s processor-time limit in two runs of the previous tree and was not run on this one, and the ownership cover was stopped before its cycle-60 covers on this tree. No proof reaches an access refused after a remove sharer: the depth-61 ownership proof does not, and a search to 81 cycles found no trace. | Each further bounded cycle costs about four times the one before, and the ownership and order harnesses have no strengthening invariants for induction. The refusal after a remove sharer rests on the simulation checkers, and the eviction cover is the longest search of the deep proofs. |
| The coherence property "a way is reused only after its eviction snoops are answered" is proved in the form the specification allows: the evicted line is not installed again and no request to it passes until its snoops are answered. | The specification replaces an evicted way at once and keeps the evicted line in the tracker. |
| `tel_full_rate` requires a counted request at AXI in all but 1 in 200 cycles per channel, not in every cycle. | The block leaves about 1 cycle in 500 empty per channel under balanced saturation. |
| At the reduced layout sizes (`make test-reduced`) the throughput and share targets are not met (0.8655 and a window deviation of about 0.97), and the tests that need them are left out of that list. `rcfg_random` seeds 57 and 58 fail there and are listed as known. | A reduced port keeps at most 64 requests in flight, and the reduced sizes serve layout only. At the reduced size those two seeds draw an add sharer that the specification gives no completion bound for, and the test fails on any command it cannot check. |
| With 64 AXI IDs (`PD_REDUCED_IDS`), a host that holds its data-completion credits can delay the other hosts of its channel. | The cap-sum limit stays at 256 per channel. The define is not used for any shipped build. |
| Some timings of the specification are approximate (error-log routing of about 20 and about 350 cycles, the commit hold, a scrub read's cap count). A `HOST_IRQ_ENABLE` write meeting an error-log report has no test. | The report's time is given only approximately, so no test can aim a write at it. |
| A B beat that arrives before the W handshake of its write is taken as that write's response (`unit-pd_mem`, `unit-pd_mem_ids`). The W beat still follows, but the line's ordering is released at the B. | Such a memory breaks AXI4, which the specification requires of the memory. The block does not check the order. |
| Beside a host streaming at a 4 MB channel stride, the other hosts keep 0.9427 of a run without that host, short of the 0.97 of design review row C1. | They send half their requests to each channel in order, so at most 0.9457 is possible whatever the design. The test holds them to 0.97 of a run with that host on random lines. |
| `.ci/run` has not been timed on two cores, or on eight idle cores, on this tree, and its one run took 3,794 s against the 30-minute aim. | A clean clone of the test sources of this tree passed it on eight cores shared with five layout runs (see Running). Its seven longest top-level tests, `sf_omh_owned_lines` among them, took 1,226 to 1,437 s under coverage in the run before, and the coverage run starts them first. |
| While a shared block's owner-may-hold is set, random traffic on the block is bounded near 0.75 of two lines a cycle (worked out from the snoop rate, not measured), and `sf_shared_flood` measures with the flag cleared. | With the flag set every line that enters the filter also records the owner, so nearly every eviction snoops the owner, and its port takes one snoop a cycle. The flag is meant to stand only until the owner has flushed its copies. |
| Some checks are weaker than the rule they serve. `qos_oversub` assumes that the hosts without a guarantee always have a request ready, and the floors of `qos_guar_below` rest on a rate argument with slack and on channel 0 granting every cycle. The guarantee-limit cases of `unit-pd_qos` keep the guaranteed hosts always behind and judge eligibility conservatively. `sweep_starved` runs with the snoop time-out on only. The `pd_sf` bench takes its reset-clear timing, and its `sweep_parked_write` case the hold of the walk, from signals of the design. No top-level test checks when `host_ready` rises after a port reset. `rcfg_random_err` and `err_release` end before `RELEASE_DONE`. The completion-bound checks of reconfiguration wait for the responses of every request accepted before the commit, because such a request can be mapped in the new epoch, so no check ties a response of the old epoch to the cycle of the done source. The `unit-pd_qos` case with a tight lane-0 limit of host 1 holds hosts 0, 2 and 3 to their ratio within 3% and measures up to 1.020 on seeds 1 to 4, about 1% of margin. | Each was found in review of the checks and is left for later work. A sweep snooping a way that was refilled with a new line of the same block is argued unreachable, because a free way is chosen first and the sweep priority blocks evictions, but it is neither proved nor tested. |
| No planted faults have been drawn on the rewritten ready lists of `pd_rsp` or the new `pd_qos` modules, and M90 left the table with its line. | The table only grows by later draws, and none has been made since those changes. |
| Planted faults M01 and M33 survive and are waived. | M01 adds a wait state that the specification allows, and M33 changes telemetry read data only in cycles where it is not taken (Mutation testing). |

## Running

The test command is

```
make lint coverage elab formal
```

`.ci/run` runs it with two compile jobs per build and, beside it at a lower priority, `make mutants-ci`, the planted faults of every unit whose own bench has passed. It fails when either fails, and ends with one line counting the unit benches and top-level tests that passed and failed. `make coverage` is the test step: it builds every unit bench and the top-level testbench once with coverage, runs every bench and every entry of `dv/tests/top_tests.txt` on its seed with all checks and figures, and fails on a failed test, a missed figure, a missing or unreadable database, line or branch coverage below 90%, or a cover point never hit.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `pd_top`, slang on the top-level testbench and every unit bench (`lint-tb`), and `sw/pd_regs.h` compiled as strict C99 and compared with the register tables of the specification (`dv/header`) |
| `elab` | Yosys reads the whole design and fails on a latch, logic loop, undriven or multiply driven net |
| `formal` | the SymbiYosys proofs, each also bound as a checker in simulation |
| `coverage` | the test step above |
| `test` | every unit bench and the top-level list without coverage (not in the test command) |
| `unit-<name>` | one unit bench on seed `SEED` (1 unless given) |
| `test-top`, `test-top-known` | the top-level list, or the known-issue list without failing |
| `test-reduced` | the top-level testbench built with `+define+PD_REDUCED` in its own folder, on `dv/tests/reduced_tests.txt` (outside CI) |
| `test-sweep`, `share-long`, `test-release-done` | the random tests on seeds 101 to 124, the long share runs, and the release tests run on to `RELEASE_DONE` (outside CI) |
| `mutants`, `mutants-ci` | the planted faults, or those of units whose bench passes |
| `model`, `model-negative` | the rumur protocol models, and the variants that must fail (outside CI) |
| `synth` | the whole design through the flow's synthesis and timing on ASAP7 (outside CI, about 70 minutes) |
| `pnr` | layout unit by unit, because the block is past the size the flow routes in a few hours. Every one of the fourteen units that `pd_top` instantiates is its own design from one configuration and one SDC, with `pd_hin`, `pd_rsp`, `pd_qos`, `pd_bg`, `pd_sf`, `pd_tel` and `pd_rcfg` at the reduced sizes of `PD_REDUCED`. It goes on past a unit that fails, prints one line per unit, and fails if any unit failed. The parts of `pd_qos` can also be laid out as designs of their own (`make pnr-pd_qos_buf`, `pd_qos_bg_buf`, `pd_qos_regulators`, `pd_qos_grant`) (outside CI) |
| `gate`, `gate-sim`, `gate-reset` | one top-level test on a synthesized netlist in Verilator, and the Icarus check from X that every control output is known after reset (outside CI) |

The test command needs Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys with yices, bitwuzla and abc, make, a C and C++ compiler and Python 3, and `make mutants-ci` also needs eqy. `.ci/run` installs make, the compilers and ccache from Debian when they are missing, and runs without ccache if it cannot. `make model` needs the Debian package `rumur`, the gate checks Icarus Verilog, and `synth`, `pnr` and `gate` the OpenROAD flow scripts with ASAP7 at `FLOW_HOME` and `jq`. A CI run needs about 5 GB of free disk (2.2 GB of coverage builds, 0.8 GB of top-level build and compiler cache, up to 1.5 GB of faulted copies). A clean clone of this tree's test sources passed `.ci/run` with an empty `HOME` ("135 passed, 0 failed") in 3,794 s on eight cores shared with five layout runs. The commits after it change only the layout configuration and scripts, whose recipes the test command does not run, and the documents. `make pnr` needs up to 24 GB of memory for the detailed routing of its largest units (`pd_rsp` peaked at 24.2 GB), one unit at a time.
