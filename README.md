# Silverton-PMC

Silverton-PMC is an eight-host pooled-memory controller for a CXL-class
memory appliance, written in SystemVerilog. Eight hosts reach it through the
link block of a CXL switch, four AXI4 memory ports connect it to DDR5
subchannel controllers, and the fabric manager assigns capacity to hosts in
256 MB blocks over APB.

```
 host 0..7                                                        memory 0..3
 ----------+                                                      +-----------
 REQ  RWD  | slv_hport --> slv_qos --> pipe 0: slv_decode --> slv_trk <--> slv_sf --+--> slv_mport --> AXI4
 BIRSP     |   (x8)       (grant)      pipe 1: slv_decode --> slv_trk <--> slv_sf --+     (x4)
 NDR  DRS  | <-- responses                                                         |
 BISNP     | <------------------ slv_dbuf (256 slots, 8 banks) <-------------------+
 ----------+       slv_dcm (block table)   slv_ras (scrub, sanitize)   slv_csr (APB, irq)
```

## Features

- Eight host ports with six credited channels each (REQ, RWD, NDR, DRS,
  BISNP, BIRSP), 7-bit tags, tag checking and port reset with tags
  outstanding.
- Two request pipelines, each with its own half of a 256-entry tracker and of
  a 256-slot data buffer, with same-line ordering by a hashed compare.
- Per-host decoder ranges, a 2048-entry block table in SRAM, and channel
  interleave of 1, 2 or 4 ways at 256 B to 4 KB.
- Dynamic capacity: ADD, RELEASE, MOVE and SET_INTERLEAVE under traffic, with
  a generation quiesce and sanitizing before reassignment.
- Weighted round-robin grants, per-host token buckets, per-host minimum
  entries and slots, and a load class in every response.
- Poison from memory to the reader and from host writes to memory, patrol
  scrub, an error record queue, and saturating protocol error counters per
  host port.
- An inclusive snoop filter of 16K lines (8 ways, one half per pipeline) over
  shared-coherent blocks, with a back-invalidate table, filter evictions,
  write-backs that cross a back-invalidate, and walkers for port reset, block
  flush and the clear after reset.
- Four AXI4 memory ports with 256-bit data.

## Documents

The documents in `doc/` are reStructuredText. Start with `doc/index.rst`.

| Document | Contents |
|---|---|
| Interface specification (`doc/interface.rst`) | Ports, messages, ordering, commands, resets and error cases |
| Register reference (`doc/registers.rst`) | The APB register map, matched by `include/slv_regs.h` |
| Design description (`doc/design.rst`) | How the RTL works |
| Coherence models (`doc/coherence_model.rst`) | The Murphi models and the rules they settled |
| Verification (`doc/verification.rst`) | Testbench, reference model and test plan |
| Formal proofs (`doc/formal.rst`) | The SymbiYosys proofs and their depths |
| Build flow (`doc/flow.rst`) | The make targets |
| Design review (`doc/design_review.rst`) | Faults found in the plan and the tests that cover them |
| Known issues (`doc/known_issues.rst`) | Everything that is missing or failing |

## Building and testing

The test command is `make ci`. It runs lint, elaboration, the unit and
top-level tests and the mutant runs, and `.ci/run` calls it. It needs
Verilator 5, slang, Yosys with read_slang and Python 3.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | Unit and top-level tests from `dv/tests.list` |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv` |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make model` | rumur on the Murphi models in `model/` |
| `make synth` | Full-size synthesis on ASAP7 with a flip-flop count and timing report |
| `make pnr` | Layout of the reduced build |

## Results

Every figure below was measured by the make target named beside it. The
targets of the specification are kept as written, and a figure that misses
its target is listed in Known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flip-flops at full size, measured before the host ports' shared header stores | at most 100,000 | 101,580 (over; the landed RTL has not been measured) | `make synth` |
| Standard cells at full size (ASAP7, before placement), same run | none | 1,222,455 | `make synth` |
| Worst setup slack at 450 MHz, slow corner, before placement, same run | 0 ps or more | 23.9 ps (worst hold slack -1.6 ps with an ideal clock) | `make synth` |
| Idle added latency (REQ to AR plus last R beat to first DRS beat) | at most 14 cycles | 13 cycles | `make test` (`private_accept`) |
| Aggregate delivery, eight hosts, 2:1 read/write, 80-cycle memory with one data beat a cycle per port | at least 1.8 lines a cycle | 1.864 lines a cycle | `make test` (`private_accept`) |
| DRS, NDR and RWD channels of one host port in steady state, unit level | one transfer a cycle | 1.000, 1.000 and 1.000 | `make test` (`hport_rate_drs`, `hport_rate_ndr`, `hport_rate_rwd`) |
| DRS, RWD and NDR channels of one host port at the top level, full build | one transfer a cycle | 1.000, 1.000 and 1.000 | `make test` (`port_rate_drs`, `port_rate_rwd`, `port_rate_ndr`) |
| Weighted share of eight saturating hosts, every 8,192-cycle window, full build | at least 90% | worst host 92.3%, 91.1% and 92.9% with seeds 1 to 3, 89.4% with seed 4 (missed) | `make test` (`qos_weighted_share`, `qos_weighted_share_s2`, `_s4`) |
| Coherent RdS hits accepted per pipeline, full build, shared block on every memory port | one per two cycles | 0.500 a cycle in each pipeline | `make test` (`coherent_hit_rate_4way`) |
| Private delivery in one pipeline beside RdS hits in the other, full build | none (the test asks 97% of the rate alone) | 99.95% | `make test` (`coherent_private_split`) |
| Full 256 MB block sanitized, every line checked at the memory ports | runs to its last line | 4,194,304 lines, 4-way and 1-way | `make test` (`ras_sanitize_full_block`, `ras_sanitize_full_block_1way`) |
| Back-invalidate protocol model, 3 hosts and 2 lines | no error | no error, 945,480 states in 127 s | `make model` |
| Snoop filter pipeline model | no error | no error, 214,574 states in 131 s | `make model` |
| Proofs: tag responses, same-line order, entry and slot accounting, write-back progress, filter inclusion, owner sets | all pass | 6 of 6 jobs pass when run one by one, four of them bounded (depths 16, 12, 20 and 31) | `make formal` |
| Reduced netlist from unknown values in Icarus: every control output known after reset, one port test | passes | passes, on a netlist of a revision before the host ports' link credit registers | `make gate` |
| Lint of the full and reduced builds | clean | clean | `make lint` |
| Elaboration of the full and reduced builds | no latch, loop, undriven or multiply driven net | clean | `make elab` |

`make test` prints the delivery and latency figures each time it runs
`private_accept`. The `make synth` figures come from the last finished run,
on the design before the host ports' shared header stores and link credit
registers, and `make synth` prints the worst path of each unit. The reduced
build has 258,719 cells, so `make pnr` takes it unit by unit, and no unit has
finished layout yet (see Known issues).

## Known issues

The full list, with reasons, is in `doc/known_issues.rst`. In short:

- `make synth` has not run on the landed RTL. The last run counted 101,580
  flip-flops, over the limit of 100,000, and met setup at 450 MHz before
  placement with 23.9 ps to spare. The host ports have since been made
  smaller, which a synthesis of the host port alone puts at 722 flip-flops
  less per port.
- `make pnr` has not finished a unit, and `make coverage` has not been run.
- `.ci/run` takes longer than the ten minutes aimed at (best 876 seconds).
- Some tests are listed as known issues (`xfail:` in the test lists): the
  top-level full-block sanitize, which cannot finish in its time limit (unit
  tests sanitize a whole block instead), three port-rate tests of the reduced
  build, weighted-share cases with full pools, minimums set or seed 4, a
  load-class seed whose rounds carry too few transactions at a 250-cycle
  latency, the reduced coherent hit rates, and private delivery beside
  coherent hits in both pipelines.
- The filter inclusion, tracker and owner-set proofs are bounded. The
  owner-set cover reaches a read by the gaining host after a MOVE at step 73,
  beyond the proof's depth of 31.
