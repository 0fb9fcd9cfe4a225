# Paide-PMC

Paide-PMC is a four-host pooled-memory controller. Four host ports, each
carrying one 64-byte line a cycle, reach a 256 GB pool of 128 MB blocks behind
two 512-bit AXI4 manager ports. Requests are decoded through per-host
interleave decoders, checked against per-host block maps, shared among the
hosts by weighted arbitration with per-host regulators, ordered per line, kept
coherent for shared blocks by a back-invalidate snoop filter, and issued to
memory. An APB4 subordinate carries all management. The RTL is
Verilog-2005; the testbench is class-based SystemVerilog on Verilator 5.052.

```
 host port h (x4)                                  lane c (x2, one per AXI port)
 pd_hin -> pd_dec -> pd_map -> pd_qos buffer (h) -> grant -> pd_haz -> pd_sf -> pd_mem -> AXI c
   |  write data -> pd_wds (shared store) -----------------------------------^      |
   |  snoops, snoop responses <----------------------------------- pd_sf            v
 port <----------------------------- pd_rsp (completions, credits) <----------- R / B
 pd_csr (APB4 registers) and pd_rcfg (commit, sharing, initialization, epochs) sit beside the path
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
  it in the same cycle.
* Map commands add sharer (with the epoch drain) and clear owner-may-hold.
* AXI ID allocation, single-beat reads and writes, poison from `RRESP`,
  read-return buffers and credit-limited completions.
* Port reset with drain, and global reset with the initialization sweep.

## Not built yet

Background traffic (`pd_bg`: patrol scrub, sanitize, error logs) and telemetry
(`pd_tel`) are not built, nor are the map commands remove sharer and release.
A dirty block is not sanitized when it is added, the host interrupts have no
source, and remove sharer and release are refused.

## Running

The test command:

```
make lint test elab
```

CI (`.ci/run`) runs it and then `make mutants-ci`, the planted faults of every
unit whose own test passes.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `pd_top`; every waiver carries its reason in the source |
| `test` | every unit testbench under `dv/unit`, then every top-level test of `dv/tests/top_tests.txt` on its seed |
| `elab` | Yosys reads the whole design and fails on a latch, logic loop, undriven or multiply driven net |
| `model` | the rumur protocol models (outside CI; needs the Debian package `rumur`) |
| `mutants` | planted one-line faults against their tests (`mutants-ci`: only units whose test passes) |
| `synth` | the full design through the flow's synthesis and timing on ASAP7 (about an hour) |
| `pnr` | layout unit by unit (`pd_dec`, `pd_qos`, `pd_haz`, `pd_sf`, `pd_hin`, `pd_rsp`, `pd_mem`, `pd_map`, `pd_csr`, `pd_rcfg`) from one configuration and one SDC, because the whole block is past the size the flow routes in a few hours |

`make test-top-known` runs the tests listed as known issues
(`dv/tests/known_tests.txt`) and does not fail the build. `make
test-units-known` runs the unit benches kept out of `make test`
(`dv/tests/known_units.txt`, each with its reason): the snoop-filter bench
`unit-pd_sf` passes but takes 35 to 50 minutes to build, so it runs outside CI. `make test-sweep` runs the random tests on 24 further seeds each
(outside CI). `coverage` and `formal` are not available in this release.

## Measured results

Figures from the top-level tests (`make test-top`), with the memory model at one
line a cycle per channel and 120 cycles of base latency.

| figure | test | measured | target |
|---|---|---|---|
| throughput, all hosts backlogged, 2:1 reads to writes | `perf_throughput` | 0.998 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1, four 20,000-cycle windows | `perf_share` | 0.019 | at most 0.03 |
| share of a host guaranteed 25% while three flood | `perf_guarantee` | 0.2504 | at least 0.25 |
| idle device-added read latency, worst of 200, private block | `perf_latency` | 22 cycles | at most 24 |
| idle device-added read latency, worst of 200, shared block | `perf_latency` | 24 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, over alone | `perf_p99` | 1.06 | at most 1.5 |
| other hosts' throughput while one withholds data credits, over without (R3) | `withhold_dc` | 1.33 | at least 0.97 |
| other hosts' throughput while two hammer one line each, over without (R5) | `hammer` | 1.00 | at least 0.97 |
| pool throughput with half of each host's traffic on shared blocks | `perf_shared_mix` | 0.998 of two lines a cycle | none set |
| other hosts' throughput while one host streams at a 4 MB channel stride, over without it (C1) | `stride` (known issue) | 0.943 | at least 0.97 |
| the same, over a run with that host on random lines at the same rate | `stride` (known issue) | 0.995 | at least 0.97 |

The snoop time-out, measured in `sf_timeout` with a tick of 64 cycles, let the
waiting write reach memory 224 cycles after the silent host's snoop, inside
the specified three to four ticks.

## Known issues

| issue | reason |
|---|---|
| A block written before `rst_n` and then added to another host returns the old data (test `dirty_reuse`, listed in `dv/tests/known_tests.txt`). | Sanitizing a dirty block needs the background unit, which is not built. |
| With one host streaming at a 4 MB channel stride, the other hosts keep 0.943 of their throughput, short of 0.97 (test `stride`, known issue, two attempts). A host at the same rate on random lines costs them as much, so the hazard stall is gone. | The strider takes 0.056 of its channel. The other hosts spread their requests evenly over both channels in order, so in steady state they run at the same rate on both and keep at most 0.946, whatever the request buffers hold. |
| The shared-block idle read latency is 24 cycles, exactly at the limit, and the guarantee share is 0.2504 against 0.25. | Both pass with no margin. |
| Presence bits of a port that was reset are left in the filter, so that host gets snoops for lines it no longer holds, which it answers at once. | Chosen over a sweep of the filter at port reset; the interface specification states it. |
| The snoop-filter unit bench (`unit-pd_sf`, seeds 1 to 3 pass) is not run in CI. | Its Verilator build takes 35 to 50 minutes. |
| Background traffic, telemetry, remove sharer and release are missing. | Not built yet. |
| Planted faults for `pd_sf` are not drawn yet, and three rows of the table (M05, M11, M14) left it when their lines were rewritten, so 27 rows run. | The new draw for `pd_sf` has not been made. |
| The share target is checked in four 20,000-cycle windows, not over a long run. | Run-time budget of CI. |
| `coverage` and `formal` targets are not available. | Planned once every unit runs at the top level. |
| Timing at 1875 ps is not met. The first `make synth` run, on the design before the snoop filter was added, gives a worst setup slack of -359 ps over 919 endpoints, every one starting at the APB address: the register decode of `pd_csr` into the QoS setting registers of `pd_csr_qos` (-312 ps), into `apb_pslverr` and `apb_prdata` (-359 ps and -31 ps) and into `last_err_q` and `last_index_q` (-54 ps). Every other unit meets timing, the tightest being `pd_rsp` at +112 ps. | The APB address is now decoded in the setup phase and writes are applied a cycle later; a second `make synth` on the design with the snoop filter has not finished. |
| Layout: only `pd_dec` and `pd_map` (as it was before the snoop filter was added) have been laid out with the present SDC. Both pass `make pnr` (no DRC, no negative slack at WC and BC), but `pd_map` keeps only 1.4 ps of hold slack at BC. The other units have not been laid out. The gate-level reset check in Icarus and the netlist top-level test have not been run. | Routing takes up to about 30 ps of the 30 ps hold margin in `pd_map`; the other units wait for the timing fixes above. |
| Mutant M01 survives and is waived: it adds one wait state to a register command in the first cycle after the initialization sweep, which the specification allows. | See `doc/mutants.rst`. |
