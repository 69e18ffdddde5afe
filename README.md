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
  a 256-slot data buffer. A request takes its data slot at grant, and the host
  port copies write data into it from a four-line buffer. Requests to one line
  are ordered by a hashed compare at allocation and a successor pointer per
  entry.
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

The test command is `make ci`, which `.ci/run` calls after installing what
it needs. It runs three lanes side by side: the unit and top-level tests,
built once with coverage, and the coverage report; the proofs in their CI
form, then lint; and the Murphi models, elaboration and the mutant table in
turn.
It needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with its
solvers, rumur, ccache and Python 3.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | Unit and top-level tests from `dv/tests.list` |
| `make test-long` | Tests from `dv/tests_long.list` that are too long for CI: further seeds of random tests, two snoop filter unit builds, the full 256 MB block sanitize and the reduced build's private delivery beside coherent hits. Every release runs it beside `make test` |
| `make formal` | SymbiYosys proofs in `formal/`, every task |
| `make formal-ci` | The proofs as CI runs them: the grant-stage proofs and the walker's port-reset proof at 8 sets by k-induction in place of their `abc pdr` tasks, every other task as in `make formal`, each within its time limit |
| `make model` | rumur on the Murphi models in `model/` |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv`, with the equivalence proof of each row that survives its test |
| `make equiv` | The equivalence proofs of `formal/equiv/` alone |
| `make coverage` | The tests of `dv/tests.list` built with coverage, then line and branch coverage of each unit and the cover points, which fail under 90% or on a missed bin |
| `make area` | Unit table of both builds from a light Yosys synthesis, and the flip-flop limit |
| `make synth` | Full-size synthesis on ASAP7 with a flip-flop count and setup timing at the slow corner, failing on negative setup slack or over the flip-flop limit |
| `make pnr` | Synthesis of the whole reduced build and `make gate` on its netlist, then the layout and sign-off of each unit, one instance each |
| `make pnr-unit` | The layout and sign-off of one unit of the reduced build (`UNIT=slv_trk`) |

## Results

Every figure below was measured by the make target named beside it. The
targets of the specification are kept as written, and a figure that misses
its target is listed in Known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Flip-flops at full size | at most 100,000 | 71,088, in both, each mapping every module on its own | `make area` and `make synth` |
| Standard cells at full size, ASAP7, every module mapped on its own | at most 650,000 | missed: 773,064 cells (93,369.8 µm²), beside 80 macros (45,060.0 µm²) | `make area` |
| Tracker, both halves, full size | at most 200,000 cells | missed after two attempts: 227,073 after the second (from 403,115), and 229,321 on this RTL, whose response stage spends 1,860 cells on a status select of its own to meet setup; reduced build 63,012 (from 77,838) | `make area` |
| Data buffer, full size | at most 130,000 cells | missed after two attempts: 137,977 after the second (from 266,219), and 137,816 on this RTL; reduced build 16,779 (from 23,150) | `make area` |
| Worst setup slack at 450 MHz, slow corner, full size, before placement | 0 ps or more | met: 146.8 ps with an ideal clock and no wires, in the host ports, from one port's reset-active register through the grant stage into another port's ingress mover register, and 207.2 ps in the tracker, from an eviction record's entry through the WrBack lookup pick and the payload RAM arbitration into an entry's release flag | `make synth` |
| Reduced build, flattened, area-oriented mapping | none | 176,325 cells (23,003.8 µm²), 24,260 flip-flops and 24 macros (14,326.5 µm²) | `make pnr` (synthesis step) |
| Every unit of the reduced build laid out: every net routed, no router DRC violation, no negative setup or hold slack at 450 MHz at the slow and fast corners | all ten units | met: every unit passes sign-off (figures of each unit below) | `make pnr` |
| Idle added latency (REQ to AR plus last R beat to first DRS beat) | at most 14 cycles | 13 cycles | `make test` (`private_accept`) |
| Aggregate delivery, eight hosts, 2:1 read/write, 80-cycle memory with one data beat a cycle per port, random backpressure (memory AR and AW ready in 75% of cycles and W in 90% of the cycles in which it may take the data bus, host NDR and DRS ready in 85%, and the rest in the verification plan's row for `private_accept`) | at least 1.8 lines a cycle | 1.864 lines a cycle | `make test` (`private_accept`) |
| DRS, NDR and RWD channels of one host port in steady state, unit level | one transfer a cycle | 1.000, 1.000 and 1.000 | `make test` (`hport_rate_drs`, `hport_rate_ndr`, `hport_rate_rwd`) |
| DRS, RWD and NDR channels of one host port at the top level, full build | one transfer a cycle | 1.000, 1.000 and 1.000 | `make test` (`port_rate_drs`, `port_rate_rwd`, `port_rate_ndr`) |
| Weighted share of eight saturating hosts, every 8,192-cycle window, full build | at least 90% | worst host 99.3% of its share of one pipeline, seeds 1 to 8 | `make test` (`qos_weighted_share`) and `make test-long` (`qos_weighted_share_s2` to `_s8`) |
| Coherent RdS hits accepted per pipeline, full build, shared block on every memory port | one per two cycles | 0.500 a cycle in each pipeline (5,000 in 10,000 cycles, counted as the filter takes each lookup) | `make test` (`coherent_hit_rate_4way`) |
| Private delivery in one pipeline beside RdS hits in the other, full build | none (the test asks 97% of the rate alone) | 100.27% | `make test` (`coherent_private_split`) |
| Full 256 MB block sanitized, every line checked at the memory ports | runs to its last line | 4,194,304 lines, 4-way and 1-way, at the RAS unit's ports, and at the top level | `make test` (`ras_sanitize_full_block`, `ras_sanitize_full_block_1way`) and `make test-long` (`sanitize_full_block`) |
| Back-invalidate protocol model, 3 hosts and 2 lines | no error | no error, 945,480 states in 291 s on two threads in the last clean-checkout CI run | `make model` |
| Snoop filter pipeline model with successor pointers, 2 hosts and 2 lines | no error | no error, 214,756 states in 328 s on two threads in the same run | `make model` |
| Proofs: tag responses, same-line order, entry and slot accounting, write-back progress, arbiter credits, token bucket, round-robin bound, index-only pick equivalence, filter inclusion, flush walker revisits, port-reset pass, owner sets | all pass, each task within its limit | 40 of 40 tasks pass in the last clean-checkout CI run, two at a time, in 2,503 s of wall clock and 3,855 s of CPU time. The reserve, credit and write-back progress properties are proved by k-induction here, with host minimums within the QOS_MIN limits, and by `abc pdr` in `make formal`, where the progress task keeps every minimum at 0. The port-reset pass is proved by k-induction here at 8 and 16 sets, and by `abc pdr` at 8 sets in `make formal`. The tracker, host port, filter inclusion and owner-set proofs are bounded (depths 12, 16, 20 and 31, the filter's narrow task 24 and the owner-set move task 60), and the rest are unbounded | `make formal-ci` (in `make ci`) |
| Mutant table, 130 deliberate test bugs (121 distinct faults) | each killed or proved equivalent, at most two waived | 119 killed by their tests and 11 proved equivalent in the last clean-checkout run (1,682 s of wall clock before the equivalence proofs and 1,851 s with them, beside the other jobs of that run), none waived | `make mutants` (in `make ci`) |
| Line and branch coverage of each unit, and cover point bins, over the 386 tests of `make test` | at least 90% of lines and of branches in every unit, every bin hit | every unit at 90% or more (lowest: data buffer branches, 48 of 52, 92.3%), 222 of 222 bins hit, 44 bins that cannot occur left out with their rules | `make coverage` (in `make ci`) |
| `make ci` on a clean checkout, eight cores, as CI runs it | at most 30 minutes, and about 200 CPU-minutes or less | missed: 2,712 s of wall clock and 12,984 s of CPU time (216 CPU-minutes) in the last clean-checkout run, beside other simulation, proof and layout jobs; the proofs took 2,503 s of it, 2,173 s of them in the tracker's order proof | `.ci/run` (`make ci`) |
| Reduced netlist from unknown values in Icarus: every control output known after reset, link credits granted in the first cycle allowed, one port test | passes | passes (5,541 checks in 3,577 cycles, every control output 0 or 1 from reset cycle 2), on the netlist of the synthesis step of `make pnr` for this RTL | `make gate` |
| Lint of the full and reduced builds | clean | clean | `make lint` |
| Elaboration of the full and reduced builds | no latch, loop, undriven or multiply driven net | clean | `make elab` |

The test figures are printed in each test's log under `build/test/logs/`.
`make area` maps every module on its own, so its cell counts run higher
than those of a flattened synthesis. Its unit table on this RTL is below.
The flattened synthesis of the whole reduced build in `make pnr` counts
24,260 flip-flops and 176,325 cells on this RTL, against 25,401 and 221,069
from `make area`.

| Unit | Full: flip-flops | Full: std cells | Reduced: flip-flops | Reduced: std cells |
|---|---|---|---|---|
| `slv_csr` | 4,854 | 45,890 | 1,938 | 16,634 |
| `slv_dbuf` | 5,184 | 137,816 | 1,284 | 16,779 |
| `slv_dcm` | 203 | 1,573 | 124 | 932 |
| `slv_decode` | 330 | 15,852 | 330 | 7,347 |
| `slv_hport` | 18,352 | 122,016 | 4,588 | 30,271 |
| `slv_mport` | 11,088 | 64,016 | 5,544 | 32,024 |
| `slv_qos` | 1,226 | 27,474 | 431 | 6,522 |
| `slv_ras` | 1,309 | 21,068 | 1,128 | 13,203 |
| `slv_sf` | 9,704 | 107,988 | 3,724 | 34,325 |
| `slv_trk` | 18,836 | 229,321 | 6,308 | 63,012 |
| slv_reset_sync and top | 2 | 50 | 2 | 20 |
| Total | 71,088 | 773,064 | 25,401 | 221,069 |

`make pnr` lays out each unit of the reduced build once, as the top, with
the parameters of its first instance, from `syn/reduced/config.mk` and
`syn/constraint.sdc`. The whole build maps to nearly three times the roughly
60,000 cells that one layout fits in the build machine's memory, and the
requirements let a block past 40,000 cells be laid out unit by unit.
`make pnr-unit UNIT=<unit>` lays out one unit. The top's own reset
synchronizer and joining gates are not laid out. Neither are the other
instances of `slv_hport`, `slv_trk` and `slv_sf`, which differ from the
first only in `HOST_ID` or `PIPE`, nor those of `slv_decode` and
`slv_mport`, which have the same logic as the first. The full-size design
is not laid out. Each slack below is the worst of its corner after routing,
and the instances count the hold buffers and tap cells but not the fill.

| Unit | Parameters of | Instances | Flip-flops | Macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Router DRC | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| `slv_trk` | `g_pipe[0].u_trk` | 37,286 | 3,145 | 2 | 203.8 | 66.1 | 974.6 | 28.1 | 0 | `make pnr` |
| `slv_sf` | `g_pipe[0].u_sf` | 24,295 | 1,818 | 1 | 977.3 | 59.9 | 1,203.2 | 14.5 | 0 | `make pnr` |
| `slv_hport` | `g_hport[0].u_hport` | 26,452 | 2,294 | 4 | 327.2 | 60.7 | 1,053.3 | 19.0 | 0 | `make pnr` |
| `slv_mport` | `g_mport[0].u_mport` | 26,535 | 2,772 | 0 | 514.7 | 61.2 | 915.0 | 27.6 | 0 | `make pnr` |
| `slv_csr` | `u_csr` | 23,678 | 1,938 | 0 | 366.4 | 62.4 | 1,050.6 | 28.1 | 0 | `make pnr` |
| `slv_dbuf` | `u_dbuf` | 29,016 | 1,284 | 8 | 112.2 | 65.1 | 774.1 | 26.5 | 0 | `make pnr` |
| `slv_ras` | `u_ras` | 14,284 | 1,126 | 0 | 279.7 | 72.8 | 1,023.8 | 27.7 | 0 | `make pnr` |
| `slv_qos` | `u_qos` | 8,850 | 397 | 0 | 238.5 | 53.5 | 768.1 | 27.4 | 0 | `make pnr` |
| `slv_decode` | `g_pipe[0].u_decode` | 5,480 | 165 | 0 | 238.8 | 66.8 | 754.0 | 29.8 | 0 | `make pnr` |
| `slv_dcm` | `u_dcm` | 4,964 | 124 | 2 | 1,189.8 | 59.7 | 1,460.5 | 9.4 | 0 | `make pnr` |

## Known issues

The full list, with reasons, is in `doc/known_issues.rst`. In short:

- `make pnr` lays out one instance of each unit of the reduced build, and
  not the build as a whole. A path from one unit into another is timed whole
  only in `make synth`, at full size, for setup and before placement. After
  layout each unit times only its own part of it, against the port delays
  of the constraints. The top's reset synchronizer and joining gates and the other
  instances of the host port, decoder, tracker, filter and memory port are
  not laid out.
- The area budgets are missed. After two attempts the tracker's two halves
  map to 229,321 cells against 200,000, and the data buffer to 137,816
  against 130,000. The whole design maps to 773,064 cells against 650,000.
- Each tracker wake lane registers its pick, so a completion that finds its
  lane free wins it one cycle later than the architecture asks.
- The full-size design meets setup at 450 MHz before placement in
  `make synth`, but it is never laid out, so its hold and its timing with
  wires are not checked.
- The tracker, host port, filter inclusion and owner-set proofs are bounded.
  The owner-set cover reaches a read by the gaining host after a MOVE at
  step 72, beyond the proof's depth of 31.
- Mutant M071 survived one run and left the table before its fault was
  recorded, so it could not be brought back. Eleven mutants survive their tests
  and are proved equivalent in every run.
- The grant-stage `progress` and `reserve` proofs on `abc pdr` run in
  `make formal` only, because their run time follows the machine's load
  (`progress` from 512 s to 3,515 s in four runs, against its limit of
  3,600 s). CI proves the same properties by k-induction in seconds.
- Some tests are listed as known issues (`xfail:` in the test lists): three
  port-rate tests and the coherent hit rates of the reduced build, the
  regulated rate at full size, a grant-stage case with a long credit loop, a
  tracker case that the proof-size tracker cannot hold, a load-class seed
  whose rounds carry too few transactions at a 250-cycle latency, private
  delivery beside coherent hits in both pipelines, and a random port-reset
  seed on which the reference model pairs a memory write with a WrBack that
  the reset dropped.
- `make ci` took 2,712 s on eight cores in its last clean-checkout run,
  beside other simulation, proof and layout jobs, past the half hour aimed
  at. Earlier runs took from 1,188 s to 2,166 s, and 2,690 s beside other
  jobs. The proofs lane sets the time, and its length follows the machine's
  load.
- The 41 tests of `dv/tests_long.list` run in `make test-long`, not in CI:
  further seeds of random tests, two filter unit builds, the top-level
  full-block sanitize and a reduced-build rate test. Every feature, target
  and directed case keeps a test in `dv/tests.list`, as the test plan lists.
