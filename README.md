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

It runs `make lint`, `make test`, `make elab` and `make mutants`. `make test`
builds the top-level simulator once (`make top-build`) beside the unit tests and
then runs the top-level tests in parallel. `make synth`
synthesizes the full-size design for ASAP7, `make pnr` runs the layout flow at
two ports and 64 slots with a narrower `LANES`, and `make model` runs the
protocol models. These three are not part of `make ci`.

## Synthesis

`make synth` synthesizes `bbk_top` at full size for ASAP7 with the settings of
`syn/config.mk` (slang front end, RAM macros, no resource sharing) and times the
netlist at the slow corner with OpenSTA against `syn/constraint.sdc` at 575 MHz.
It takes hours, so we also synthesize each unit on its own with the same flow,
SDC and timing step:

```
make synth-unit UNIT=bbk_slot_tracker
```

`UNIT` names the unit's top module. The run builds in `build/synth_<unit>` and
writes the ten worst paths, with their start and end points, logic depth and the
modules that they pass, to `build/paths_<unit>.txt`. Like `make synth`, it fails
when a report is missing or cannot be parsed, or when a path misses 575 MHz.

- The unit gets the sizes that `bbk_top` has by default (`PORTS` 4, `JOBS` 64,
  `SLOTS` 1024, `LANES` 64, `BANKS` 4) as top-level parameters. It derives its
  other widths itself, as it does inside `bbk_top`.
- The SDC is the block's with the unit as current design. Every unit has the
  block's `clk` and `rst`, so the clock and the reset exception apply unchanged.
  The port delays apply to the unit's ports, which assumes a register on the
  other side of every port. An input that a neighbour drives from logic rather
  than from a register has less time at the top level than it gets here.
- The flow reads ABC's clock period from the first `-period` in the SDC, which
  in `syn/constraint.sdc` is the variable `$clock_period`. ABC therefore maps
  without a delay target in both `make synth` and `make synth-unit`.
- The netlist is flat, and only registers and the nets that survive mapping
  keep their hierarchical names. The modules listed for a path are those of its
  ends and of the named nets along it.

The units below were run with `make synth-unit` on this release, one or two
at a time on an 8-core machine that was also running two full-size syntheses,
so the run times are only a guide. Cells and area include the RAM macros.
The job table and the reconfiguration controller sit beside `bbk_csr` in
`bbk_top` and were run on their own. The egress was also run by its parts, each
of which `bbk_egress` instantiates with the sizes that `make synth-unit` gives
it (port 0 for the per-port parts).
Slack is taken before placement, with ideal clocks and no wire load.

| Unit | Cells | Area (um2) | Run time | Peak memory | Worst setup slack | Total negative slack |
|---|---|---|---|---|---|---|
| `bbk_slot_tracker` | 77,118 | 19,480 | 19 min | 0.46 GB | +175.6 ps | 0 |
| `bbk_ingress` | 391,942 | 67,967 | 25 min | 1.28 GB | +317.7 ps | 0 |
| `bbk_csr` | 142,261 | 20,727 | 12 min | 0.61 GB | +545.2 ps | 0 |
| `bbk_job_table` | 32,537 | 20,214 | 1.5 min | 0.36 GB | +949.6 ps | 0 |
| `bbk_reconfig` | 40,495 | 5,390 | 3.6 min | 0.37 GB | +487.3 ps | 0 |
| `bbk_egress_sched`, one egress port | 37,830 | 9,972 | 15 min | 0.37 GB | -381.2 ps | -70,946.7 ps (1,402 endpoints) |
| `bbk_egress_buffer`, one egress port | 43,853 | 14,130 | 2 min | 0.38 GB | -138.4 ps | -1,475.4 ps (14 endpoints) |
| `bbk_reply_pool` | 1,087 | 205 | 0.3 min | 0.28 GB | +595.3 ps | 0 |

Every failing endpoint of `bbk_egress_buffer` is a bit of `stage1_tuser_reg`,
and its worst paths start at `commit_frame` or `commit_valid`. `bbk_result_port`
drives these from a register and from one gate after two registers, so the SDC's
input delay overstates them. The failing paths of `bbk_egress_sched` end in its
enqueue bypass, deficit counters, list pointers and link RAM address. They start
at `s_done_data` or pass through the current list head (`head_reg[cur_reg]`).

`make synth-unit` did not finish on the egress or the accumulator, nor on one
egress port's result builder (`bbk_result_port`). In each, the largest cells
after elaboration are part-selects whose index is a 32-bit product
(`x*WIDTH+:WIDTH`). Yosys maps such a select as a shifter with a 33-bit shift
amount over the whole vector, so its size grows with the vector times 33 rather
than with the number of entries.

| Unit | Largest selects | Outcome |
|---|---|---|
| `bbk_egress` | `bbk_fifo` read of the four reread queues (2,049 bits by 8) | killed for lack of memory in technology mapping after 20 min at 11.2 GB |
| `bbk_result_port` | the same read, one queue | killed for lack of memory in ABC after 18 min at 9.6 GB |
| `bbk_accumulator` | `bbk_ram_1r1w` row select of the four banks (73,728 bits each), `tree_out` select in `bbk_accumulator` and the operand selects of `bbk_acc_tree` | stopped after 11 min of Yosys's fine passes at 3.0 GB, because its selects are over three times the egress's |

The flow's check of inferred arrays against its 4,096-bit limit passed for
every unit above.

## Measured results

Each figure names the make target that measured it. Figures were taken on an
8-core machine with every unit at its full size unless the test says otherwise.

| Figure | Result | Target |
|---|---|---|
| Unit tests | lanes 807,000 checks, ingress 6,934, tracker 567,024, accumulator 57,825, control 427,924, egress 1,407, none failed | `make test` |
| Top-level tests, every unit checker bound | 23 of 37 pass; the other 14 are listed in `dv/known_failing.txt` with their reasons (see Known issues) | `make test` |
| Ingress verdict and tracker | verdict 3 cycles after `tlast`, tracker 8 cycles from descriptor to work item | `make unit-ingress`, `make unit-tracker` |
| Throughput, four ports of 512-element BF16 to 16-member groups | 400.1 Gb/s a port, no drops, ingress buffer peak 24 beats (3,072 bytes, target under 4 KB), no ingress stall cycle | `make top-throughput_bf16` |
| Latency, four rounds completing together on four ports | 55 cycles worst, 53.5 mean (target 64) | `make top-latency_four_ports` |
| Latency, one FP32 job on one port | 49 cycles worst (target 64) | `make top-fp32_single_port` |
| Egress burst, 14 rounds with replays and NACKs on one port | 117 cycles worst, not counting other frames' beats (target 64), 181 idle cycles while a frame waited | `make top-egress_burst` |
| Admission, two-beat frames from four ports to one line | 0.912 frames a cycle decided (target 1), ports take each 64-frame round in at 2.10 frames a cycle | `make top-frames_admission_rate` |
| Live reconfiguration, 200 commits beside eight running jobs | eight jobs bit-exact, no ingress stall cycle with or without the commits, 39 teardowns each finished within 35 cycles (target 4,096) | `make top-reconfig_live` |
| Mutants | 30 deliberate one-line bugs: 23 killed (M032 after the accumulator testbench's builder wait was bounded by its cycle watchdog), 1 proved equivalent with eqy (M006), 2 waived with reasons (M017, M025), 4 open (M012, M034, M036, M038) | `make mutants` |
| One lane ALU, ASAP7 slow corner, 575 MHz | 2,437 cells, +553 ps worst setup slack after clock tree synthesis (measured before this release's changes) | the flow on `syn/lane_alu/config.mk`, which `make synth-lane-alu` runs |
| Protocol models | message model 100,105, 820,039 and 1,328,539 states in its three topologies, pipeline model 72,431 states, no error (measured before this release's changes) | `make model` |
| Proofs, each run on its own from its `.sby` file | job table commit atomicity (unbounded, passes on this release), bank drain (unbounded, passes); bank forwarding equals sequential read-modify-write (bounded, depth 20) and the tracker proofs (bounded, depth 16) reached depths 19 and 14 without a counterexample before they were stopped; `make formal` as a whole has not been run | `make formal` runs the same files |

`make synth` has not finished on the full-size design, so the block's clock is
not known (see Known issues). `make pnr` has not been run.

## Known issues

- Full-size synthesis has not finished, so no timing figure exists for any
  unit but the lane ALU and no failing path has been found or fixed. Both runs
  were of the design before the pipelined scheduler and result path. A flat run
  spent about 25 minutes of CPU in the slang front end and then over 30 minutes
  in Yosys's resource sharing pass before it was stopped, and `syn/config.mk`
  now leaves resource sharing out. A hierarchical run finished its coarse
  passes after 1 hour 54 minutes in Yosys (2.2 GB peak) and then failed the
  flow's memory check, because arrays of over 4,096 bits are inferred outside
  the RAM wrapper: the pre-add tree's delay lines in `bbk_acc_tree` (four
  16 x 2,048 and two 1 x 10,240), `bbk_fifo` instances (the ingress descriptor
  queues, 32 x 352, and four 4 x 1,185) and the old counter array of `bbk_csr`
  (512 x 32, now in RAM banks). These must be written as registers or moved
  behind `bbk_ram_1r1w` before `make synth` can pass. `make synth` times the
  netlist with OpenSTA (`syn/sta.tcl`) once synthesis finishes.
- The result path misses the egress rules of the specification in several
  tests: a port stays idle while a frame whose trigger is 64 or more cycles old
  waits (1,479 such idle cycles in `top-lossy_replay`, where replays wait),
  and results of bursts on one port reach 66 to 117 cycles
  (`top-inner_parent_lost`, `top-sequence_wrap`, `top-egress_burst`,
  `top-frames_admission_rate`). The egress scheduler offers one result or replay
  every five cycles and one NACK every two, which leaves the port idle behind
  short frames. Every failing figure is in `dv/known_failing.txt`.
- `top-lossy_replay` passed the egress idle-cycle rule before the pipelined
  result path and fails it now. The frames that wait there include replays
  that the model marks optional (the held round was freed soon after the
  request), and the idle-cycle check counts optional frames that are sent like
  required ones, so part of the failure may lie in the check rather than in the
  design; this has not been analysed. `top-stats_reply_pool` passed before the
  pipelined result path and fails now, because a port takes more reply
  descriptors out of the pool than the eight frames that the specification
  states.
- A teardown's purge reaches only the scheduler's lists, so a frame already
  taken into the result pipeline is still sent after `TEARDOWN_DONE`, and under
  backpressure it can be counted in `RESULTS` of a job created again with the
  same tag.
- Exact mode sets `SAT` where nothing saturates when a 32-bit line holds fewer
  elements than lanes: the second beat of an FP32 line whose frame ends after
  its first beat is read from outside the frame and converted, and `FIX32` lanes
  past the element count can overflow in the adders. The input converter zeroes
  lanes past a count it is given, but the issue scheduler does not yet pass the
  element count of each issued line (`top-soak_2`, `top-soak_3`,
  `top-arith_exact_scales`, `top-arith_exact_root`). The payloads are bit-exact.
- Timeout events are reported for slots that a job released in a quota shrink
  and another job reused (`top-reconfig_quota`).
- Two-beat frames that all hit one accumulator line from four ports are decided
  at 0.912 frames a cycle against one a cycle.
- The reference model counts a frame in `FRAMES` at its `tlast`, while the block
  counts it a few cycles later at its decision, so a counter read just after a
  frame can differ from the model. The tests read counters after traffic
  settles. The model also resends a partial for a parent's NACK that arrives
  before result-ready, where the specification only stores the parent epoch, and
  it does not model the discard of a waiting partial after an overwrite.
- The ingress checker forgets its last descriptor after 1,024 idle cycles,
  because it compares 12-bit cycle stamps.
- `bbk_result_port` is about 970 lines and `bbk_slot_tracker` about 690, past
  the 600-line guide for modules. The counter unit keeps 13 of its 14 banks in
  flops (about 20,000 bits), because the RAM wrapper maps only arrays over
  4,096 bits to macros.
- Mutants M012, M036 and M038 survive the egress unit test and M034 the
  control unit test, with no killing test or proof yet, and M025 is waived on
  an argument that no eqy proof has checked.
- `make ci` does not yet run `make formal` or a coverage target, and no coverage
  measurement exists. The tracker and bank forwarding proofs were not run to
  their full depth after this release's changes.
- Lint at `PORTS = 2` has not been rerun, so the reduced layout build may still
  give width warnings in the accumulator. `make pnr` and the gate-level run from
  unknown values have not been run.
- The message model leaves out slot ranges above one, quota changes, teardown,
  sequence wrap and several jobs on one slot.
