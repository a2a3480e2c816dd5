# Bushbuck-INA

Bushbuck-INA is an in-network reduction engine that sits beside an Ethernet
switch pipeline. Workers of a training job send their contributions for a chunk
of a tensor as UDP frames. The engine sums (or takes the minimum or maximum of)
the contributions of every member of the job's group in one of 1,024 slots, and
sends one result frame to the group's multicast group. It runs at 575 MHz with
four 1,024-bit AXI4-Stream ingress and egress ports (1.6 Tb/s), an AXI4-Lite
control port and one interrupt.

```
 s_axis[0..3] -> ingress (parse, check, realign, payload buffers, merge)
                    |
                    v
               slot tracker  <---- job table <---- reconfiguration <---- CSR <-> s_axil, irq
                    |     \
                    v      `--> replies (replay, resend-up, NACK)
               accumulator (groups, convert, pre-add tree, 4 SECDED banks)
                    |                              |
                    v                              v
               egress (schedulers, result pipelines, egress buffers) -> m_axis[0..3]
```

## Features

- FP32, BF16, FP16 and INT32 contributions, reduced by sum, minimum or maximum
  with FP32 accumulation, round to nearest even, subnormals and canonical NaNs.
- An exact fixed-point sum mode with a per-job scale, 26-bit saturation and a
  sticky saturation flag, so the sum does not depend on arrival order.
- 64 jobs of up to 64 members, 1,024 slots of 512 elements with two result
  copies each, replays to late retransmitters, NACKs for stale epochs, and
  timeouts.
- Root and inner-node roles for multi-level trees.
- Live reconfiguration: a job is created, modified or torn down while the other
  jobs run.

The interface is specified in `doc/interface.rst`, the units and their
interfaces in `doc/microarchitecture.rst`, and the design review in
`doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, file lists `bbk_rtl.f`, `bbk_sim.f` and `bbk_syn.f`, shared definitions `bbk_defs.vh` |
| `dv/` | unit testbenches, top-level testbench, reference model, bound checkers, proofs, protocol models, mutants |
| `doc/` | specification, microarchitecture, design review, protocol models |
| `syn/` | ASAP7 synthesis and layout configuration |
| `sw/` | register header `bbk_regs.h` |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, and
Python 3 with softfloatpy, ml-dtypes, NumPy and Scapy, plus tshark.

The test command is:

```
make ci
```

It runs `make lint`, `make test`, `make elab` and `make mutants`. `make synth`
synthesizes the full-size design for ASAP7, `make pnr` runs the layout flow at
two ports and 64 slots with a narrower `LANES`, and `make model` runs the
protocol models. These three are not part of `make ci`.

## Measured results

Each figure names the make target that measured it. Figures were taken on an
8-core machine with every unit at its full size unless the test says otherwise.

| Figure | Result | Target |
|---|---|---|
| Unit tests | lanes 795,000 checks, ingress 6,925, tracker 509,349, accumulator 53,542, control 418,179, egress 741, none failed | `make test` |
| Top-level tests | 13 of 17 pass; the other 4 are bit-exact but miss the latency target (see Known issues) | `make test` |
| Throughput, four ports of 512-element BF16 to 16-member groups | 400.1 Gb/s a port, no drops, ingress buffer peak 27 beats (3,456 bytes, target under 4 KB), no ingress stall cycle | `make top-throughput_bf16` |
| Latency, four rounds completing together on four ports | 61 cycles worst, 59.5 mean (target 64) | `make top-latency_four_ports` |
| Latency, one FP32 job on one port | 55 cycles worst (target 64) | `make top-fp32_single_port` |
| Live reconfiguration, 200 commits beside eight running jobs | eight jobs bit-exact (325 rounds), no ingress stall cycle with or without the commits, every teardown finished within 35 cycles (target 4,096) | `make top-reconfig_live` |
| One lane ALU, ASAP7 slow corner, 575 MHz | 2,437 cells, +553 ps worst setup slack after clock tree synthesis | the flow on `syn/lane_alu/config.mk`, which `make synth-lane-alu` runs (the target itself has not been run) |
| Protocol models | message model 100,105, 820,039 and 1,328,539 states in its three topologies, pipeline model 72,431 states, no error | `make model` |
| Proofs, each run on its own from its `.sby` file | job table commit atomicity (unbounded), tracker no double count, completion once and no slot leak (bounded, depth 16), bank forwarding equals sequential read-modify-write (bounded, depth 20), bank drain (unbounded); `make formal` as a whole has not been run since the last RTL changes | `make formal` runs the same files |

`make synth` (the full-size design) and `make pnr` have not been run yet.

## Known issues

- Result latency misses 64 cycles when more than two rounds complete close
  together on one result port: 77 to 98 cycles with the pipelined result path
  (121 to 406 with two build contexts a port). The top-level checker counts
  every cycle from the trigger, including cycles in which the port sends other
  frames, which the specification leaves out. In `top-sequence_wrap` one worker
  chunk also never got a result or NACK. These four tests are in
  `dv/known_failing.txt`; their causes have not been analysed yet.
  The ingress verdict (8 cycles against 3 budgeted) and the tracker (10 against
  8) also run over their share of the latency budget.
- Admission of two-beat frames that all hit one accumulator line from four
  ports reached about 0.33 frames a cycle against one a cycle in an early run of
  the live reconfiguration test. No test in the suite checks the admission rate
  yet.
- The egress scheduler waits for each taken result's frame length before its
  next offer, so it offers a result or replay every five cycles and a NACK
  every two. A burst of frames shorter than five beats, or of NACKs, leaves the
  port idle while older frames wait, against the back-to-back rule of the
  specification. No test checks this yet.
- A teardown's purge reaches only the egress scheduler's lists. A frame of the
  job already taken into the result pipeline is still sent, possibly after
  `TEARDOWN_DONE` when backpressure holds it. No test checks this yet.
- Six mutants survive their unit tests with no killing test or equivalence
  proof yet (status `open` in `dv/mutants/mutants.tsv`), and one is waived. Of
  the 30, 22 are killed and one is proved equivalent with eqy (`make mutants`).
- A parent's result frame overwrites an inner node's copy without its `ERROR`
  and `SAT` flags, because the work item does not carry frame flags.
- The accumulator's issue scheduler decides over its 24-entry group table in one
  cycle and has not been timed. It is unlikely to meet 575 MHz as written. No
  unit other than the lane ALU has been synthesized.
- Lint at `PORTS = 2` gives width warnings in the accumulator, so the reduced
  layout build does not lint yet.
- `make synth`, `make pnr` and the gate-level run from unknown values have not
  been run.
- `make ci` does not yet run `make formal` or a coverage target. The tracker and
  accumulator forwarding proofs take several minutes each, and no coverage
  measurement exists yet.
- The message model leaves out slot ranges above one, quota changes, teardown,
  sequence wrap and several jobs on one slot.
