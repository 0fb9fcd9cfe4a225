# Paide-PMC

Paide-PMC is a four-host pooled-memory controller. Four host ports, each
carrying one 64-byte line a cycle, reach a 256 GB pool of 128 MB blocks behind
two 512-bit AXI4 manager ports. Requests are decoded through per-host
interleave decoders, checked against per-host block maps, shared among the
hosts by weighted arbitration with per-host regulators, ordered per line and
issued to memory. An APB4 subordinate carries all management. The RTL is
Verilog-2005; the testbench is class-based SystemVerilog on Verilator 5.052.

```
 host port h (x4)                                      lane c (x2, one per AXI port)
 pd_hin --> pd_dec --> pd_map --> pd_qos buffer (h) ---> grant --> pd_haz --> pd_mem --> AXI c
   |  write data --> pd_wds (shared store) -------------------------------------^    |
   |                                                                                 v
 port <----------------------------- pd_rsp (completions, credits) <----------- R / B
 pd_csr (APB4 registers) and pd_rcfg (commit, initialization, epochs) sit beside the path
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
* Per-line ordering in each lane with a park buffer and re-injection.
* AXI ID allocation, single-beat reads and writes, poison from `RRESP`,
  read-return buffers and credit-limited completions.
* Port reset with drain, and global reset with the initialization sweep.

## Not built yet

The snoop filter (`pd_sf`), background traffic (`pd_bg`: patrol scrub,
sanitize, error logs) and telemetry (`pd_tel`) are not built. Their ports stay
idle: no snoop is ever sent, every snoop response is a protocol error, a dirty
block is not sanitized when it is added, and the host interrupts have no
source. The map commands add sharer, remove sharer, clear owner-may-hold and
release are refused.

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
| `pnr` | layout unit by unit (`pd_dec`, `pd_qos`, `pd_haz`, `pd_hin`, `pd_rsp`, `pd_mem`, `pd_map`, `pd_csr`, `pd_rcfg`) from one configuration and one SDC, because the whole block is past the size the flow routes in a few hours |

`make test-top-known` runs the tests listed as known issues; they do not fail
the build. `make test-sweep` runs the random tests on 24 further seeds each
(outside CI). `coverage` and `formal` are not available in this release.

## Measured results

Figures from the top-level tests (`make test-top`), with the memory model at one
line a cycle per channel and 120 cycles of base latency.

| figure | test | measured | target |
|---|---|---|---|
| throughput, all hosts backlogged, 2:1 reads to writes | `perf_throughput` | 0.967 of two lines a cycle | at least 0.92 |
| worst share deviation at weights 4:2:1:1, four 20,000-cycle windows | `perf_share` | 0.020 | at most 0.03 |
| share of a host guaranteed 25% while three flood | `perf_guarantee` | 0.262 | at least 0.25 |
| idle device-added read latency, worst of 200 | `perf_latency` | 22 cycles | at most 24 |
| p99 read latency at 5% of a share while three flood, over alone | `perf_p99` | 1.23 | at most 1.5 |
| other hosts' throughput while one withholds data credits, over without (R3) | `withhold_dc` | 1.32 | at least 0.97 |
| other hosts' throughput while two hammer one line each, over without (R5) | `hammer` | 1.00 | at least 0.97 |

## Known issues

| issue | reason |
|---|---|
| A block written before `rst_n` and then added to another host returns the old data (test `dirty_reuse`, listed in `dv/tests/known_tests.txt`). | Sanitizing a dirty block needs the background unit, which is not built. |
| The snoop filter, background traffic and telemetry are missing, so the fourth invariant (no other host holds a valid copy after a shared write) is not checked. | Not built yet. |
| The share target is checked in four 20,000-cycle windows, not over a long run. | Run-time budget of CI. |
| `coverage` and `formal` targets are not available. | Planned once every unit runs at the top level. |
| Timing at 1875 ps is not met. The one `make synth` run (made with the flow's memory limit raised, because `pd_mem`'s ID tables were then flop arrays) gave a worst setup slack of -387 ps from the APB address decode into the QoS registers, and -161 ps, -86 ps and -57 ps from the hazard stage into the park counters of `pd_qos`, the park-list heads and the write-ID free list of `pd_mem`. | The APB path needs a pipeline stage. The ID tables, the `pd_rcfg` reset-as-data path and the three lane paths have been changed since; synthesis (about an hour) has not been run again. |
| Layout: only `pd_dec` passes `make pnr` (no DRC, no negative slack at WC and BC, measured before the last SDC change). `pd_map` routes with no DRC but misses hold at the BC corner by 26.4 ps. The other units have not been laid out. The gate-level reset check in Icarus and the netlist top-level test have not been run. | The flow repairs hold at the WC corner only; the other units wait for the timing fixes above. |
| Mutant M01 survives and is waived: it adds one wait state to a register command in the first cycle after the initialization sweep, which the specification allows. | See `doc/mutants.rst`. |
