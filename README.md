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
- The netlist is flat, and only registers and the nets that survive mapping
  keep their hierarchical names. The modules listed for a path are those of its
  ends and of the named nets along it.

The tracker, ingress, CSR, job table, reconfiguration and time base rows were
measured on this release, one run at a time on an 8-core machine busy with
other builds, so their run times are only a guide. The tracker was run before
its slot state store moved into a module of its own, which changes no logic.
The other rows were run one or two at a time beside two full-size syntheses,
before the last changes to `bbk_fifo`, the admission merge and the egress
scheduler in this release, and before ABC was given the clock period as its
delay target. Cells and area include the RAM macros. The job table, the
reconfiguration controller and the time base sit beside `bbk_csr` in `bbk_top`
and were run on their own. The egress was also run by its parts, each
of which `bbk_egress` instantiates with the sizes that `make synth-unit` gives
it (port 0 for the per-port parts).
Slack is taken before placement, with ideal clocks and no wire load.

| Unit | Cells | Area (um2) | Run time | Peak memory | Worst setup slack | Total negative slack |
|---|---|---|---|---|---|---|
| `bbk_slot_tracker` | 72,909 | 19,144 | 25 min | 0.45 GB | +146.6 ps | 0 |
| `bbk_ingress` | 327,209 | 63,664 | 38 min | 1.15 GB | +353.3 ps | 0 |
| `bbk_csr` | 141,957 | 21,124 | 19 min | 0.62 GB | +564.4 ps | 0 |
| `bbk_job_table` | 32,537 | 20,214 | 2.4 min | 0.36 GB | +949.6 ps | 0 |
| `bbk_reconfig` | 41,893 | 5,551 | 4.0 min | 0.37 GB | +637.1 ps | 0 |
| `bbk_timebase` | 270 | 41 | 0.7 min | 0.28 GB | +1,283.7 ps | 0 |
| `bbk_egress_sched`, one egress port | 37,830 | 9,972 | 15 min | 0.37 GB | -381.2 ps | -70,946.7 ps (1,402 endpoints) |
| `bbk_egress_buffer`, one egress port | 43,853 | 14,130 | 2 min | 0.38 GB | -138.4 ps | -1,475.4 ps (14 endpoints) |
| `bbk_reply_pool` | 1,087 | 205 | 0.3 min | 0.28 GB | +595.3 ps | 0 |
| `bbk_acc_free` | 5,796 | 850 | 0.6 min | 0.29 GB | +925.7 ps | 0 |
| `bbk_cvt_in_line`, one port | 77,557 | 9,585 | 9.7 min | 0.58 GB | +326.7 ps | 0 |
| `bbk_acc_sched`, the accumulator's scheduler (1 in the design) | 75,056 | 9,632 | 38.0 min | 0.72 GB | -82.9 ps | -2,407.3 ps (42 endpoints) |
| `bbk_acc_bank`, one bank with its 64 lane ALUs and 1,152 RAM macros (4 in the design) | 254,229 | 352,671 | 40.1 min | 1.46 GB | -10,598.3 ps | -105,086,000 ps (12,171 endpoints) |

Every failing endpoint of `bbk_egress_buffer` is a bit of `stage1_tuser_reg`,
and its worst paths start at `commit_frame` or `commit_valid`. `bbk_result_port`
drives these from a register and from one gate after two registers, so the SDC's
input delay overstates them. The failing paths of `bbk_egress_sched` end in its
enqueue bypass, deficit counters, list pointers and link RAM address. They start
at `s_done_data` or pass through the current list head (`head_reg[cur_reg]`).

The accumulator does not fit `make synth-unit` as a whole, so we also ran it by
its parts. These are parts, not units, and the design holds one scheduler, four
banks and one round-done unit. The top-level sizes give the scheduler what
`bbk_accumulator` passes at full size, and the bank's defaults are its
full-size depth (4,096 lines), address width (12 bits) and sideband width (22
bits). Each part ran while up to four other syntheses shared the machine. The
scheduler was run before the plan-stage change described below, which
`make synth-unit` has not timed yet.

- All 42 failing endpoints of `bbk_acc_sched` are start-candidate registers of
  the plan stage (`cand_first_*`, `cand_second*`). Their paths start at the
  work item (`s_work_data`) and pass the slot compare, the startable test of
  every group and the candidate select, 29 to 30 cells deep. Three route
  registers (`port_addr`, `port_count`) missed by 4 to 15 ps from the re-read
  request. In the top level the work item is the head select of the
  tracker's output FIFO, a few gates after its registers, where the SDC
  assumes 348 ps. The plan stage now selects the candidates' fields from the
  table rows apart from the new group and takes the two-row test from the
  count of startable groups, and the issue stage marks a re-read bank without
  the port priority. No cycle was added.
- Every failing endpoint of `bbk_acc_bank` is reached from the write address
  register, which drives the write address pins of all 1,152 macros and the
  three forwarding compares, 1,156 loads on one net with no buffer. That net
  alone takes 9.4 ns before placement. With the timing arcs of that register
  disabled in OpenSTA, the bank has no failing path and its worst slack is
  +40.5 ps, on the read enable of one macro row. Placement buffers such nets,
  so the bank's real margin is not known until `make pnr` runs. The forwarding
  compares do not yet have their own copy of the address, so after placement
  they will sit behind the write address buffer tree.
- The run of `bbk_acc_done` (one in the design) was stopped after 33 minutes,
  31 of them in ABC, at 0.9 GB, so it has no figures. `bbk_acc_tree` (one in the design, three vectors of 64
  lane ALUs) and `bbk_cvt_out_line` (one an egress port) have not been run.

`make synth-unit` did not finish on the egress or the accumulator, nor on one
egress port's result builder (`bbk_result_port`). The first runs spent their
memory on part-selects whose index is a 32-bit product (`x*WIDTH+:WIDTH`),
which Yosys maps as a shifter with a 33-bit shift amount over the whole vector.
The wide ones (the `bbk_fifo` read, the RAM wrapper's row select, the pre-add
tree's operands and the accumulator's crossbar) are now AND-OR selects over
constant slices. After that change `make synth-unit UNIT=bbk_egress` was still
killed for lack of memory, at 19.6 GB after 26 minutes in Yosys's fine
optimization passes, with no select over 1,024 bits left in its elaborated
netlist, so the cause is not yet known. The flow's check of inferred arrays
against its 4,096-bit limit passed for every unit.

## Measured results

Each figure names the make target that measured it. Figures were taken on an
8-core machine with every unit at its full size unless the test says otherwise.

| Figure | Result | Target |
|---|---|---|
| Unit tests | lanes 807,000 checks, ingress 8,555, tracker 568,127, accumulator 54,874, control 428,110, egress 1,419, none failed; `unit-egress_burst` fails (see Known issues) | `make test` |
| Top-level tests, every unit checker bound | 32 of 40 pass; the other 8 are listed in `dv/known_failing.txt` with their reasons (see Known issues) | `make test` |
| Ingress verdict and tracker | verdict 3 cycles after `tlast`, tracker 8 cycles from descriptor to work item | `make unit-ingress`, `make unit-tracker` |
| Throughput, four ports of 512-element BF16 to 16-member groups | no drops, ingress buffer peak 24 beats (3,072 bytes, target under 4 KB) on every port, worst latency 52 cycles | `make top-throughput_bf16` |
| Latency, four rounds completing together on four ports | 52 cycles worst (target 64) | `make top-latency_four_ports` |
| Latency, one FP32 job on one port | 49 cycles worst (target 64) | `make top-fp32_single_port` |
| Egress burst, 14 rounds with replays and NACKs on one port | 108 cycles worst, not counting other frames' beats (target 64), 176 idle cycles while a frame waited | `make top-egress_burst` |
| Admission, two-beat frames from four ports to one line | 1.00 frame a cycle decided (target 1); result latency 84 cycles worst from the admission cycle of the last contribution (target 64) | `make top-frames_admission_rate` |
| Live reconfiguration, 200 commits beside eight running jobs | eight jobs bit-exact, no ingress stall cycle with or without the commits, teardowns finished within 35 cycles (target 4,096) | `make top-reconfig_live` |
| Mutants | 29 deliberate one-line bugs: 23 killed, 2 proved equivalent with eqy (M006, M034), 2 waived with reasons (M017, M025), 2 open (M012, M038) | `make mutants` |
| Units alone at full size, ASAP7 slow corner, 575 MHz, before placement | tracker +147 ps, ingress +353 ps, CSR +564 ps, job table +950 ps, reconfiguration +637 ps, time base +1,284 ps, reply pool +595 ps; egress scheduler -381 ps and egress buffer -138 ps (see Synthesis) | `make synth-unit` |
| One lane ALU, ASAP7 slow corner, 575 MHz | 2,437 cells, +553 ps worst setup slack after clock tree synthesis (measured on an earlier release) | the flow on `syn/lane_alu/config.mk`, which `make synth-lane-alu` runs |
| Protocol models | message model 100,105, 820,039 and 1,328,539 states in its three topologies, pipeline model 72,431 states, no error (measured on an earlier release) | `make model` |
| Proofs, each run on its own from its `.sby` file | bank forwarding equals sequential read-modify-write (bounded, depth 20, passes), tracker proofs (bounded, depth 16, pass, also after the tracker split); job table commit atomicity and bank drain (unbounded, passed on an earlier release); `make formal` as a whole has not been run | `make formal` runs the same files |

`make synth` has not finished on the full-size design, so the block's clock is
not known (see Known issues). `make pnr` has not been run.

## Known issues

- `make synth` has not finished on the full-size design, so the block's clock
  is not known. Two earlier runs stopped on the flow's 4,096-bit array check
  and on Yosys's resource sharing. In this release the tree's delay lines and
  the flop FIFOs are packed vectors, and every wide select with a multiplied
  index (`bbk_fifo`, the pre-add tree's operands, the accumulator's crossbar,
  the RAM wrapper's row select) is an AND-OR select, because Yosys maps a
  multiplied index as a shifter across the whole vector and ran out of memory
  on it. A flat run of `make synth` on this release was still in Yosys when
  these figures were written. The units that `make synth-unit` could time are
  listed under Synthesis.
- Two egress paths miss 575 MHz in `make synth-unit` (see Synthesis): the
  scheduler's enqueue bypass, deficit and list pointers (worst -381 ps, depth
  31, from the done record through `queued_reg`, the job's list tail and the
  head compare) and the egress buffer's `tuser` bypass (-138 ps, from the
  commit inputs, which the SDC's input delay overstates). Neither is fixed.
- The egress port still idles while old frames wait, because the builder, not
  the scheduler, sets the rate. A port holds at most eight frames from take to
  last beat and commits them in order, so short frames wait behind the slowest
  one ahead. A NACK holds its frame about 10 cycles, a re-read result 17 cycles
  plus its lines and up to 3 cycles of waiting for its bank 0 slot, and a port
  re-reads one frame at a time, so one-line queued results leave at most one
  every four cycles. Uncommitted trial edits of the egress unit testbench, with
  a bank model that behaves like the accumulator, point to 16 frames a port
  with commit in any order as the change that removes the idle cycles of the
  burst case, so the specification's limit of eight started frames a port will
  have to change as well. No make target measures this yet. Six top-level tests fail the idle-cycle or latency rule
  (`top-egress_burst` 184 idle cycles and 110 cycles of latency,
  `top-sequence_wrap`, `top-inner_parent_lost`, `top-exact_saturation`,
  `top-reset_mid_traffic`, `top-reconfig_commit_in_flight`), and so does
  `unit-egress_burst` (30 idle cycles). `top-exact_saturation` sends only six
  frames on its port, fewer than the ring holds, so its cause lies elsewhere
  and is not known. Every figure is in `dv/known_failing.txt`.
- When 64 two-beat contributions from four ports hit one accumulator line,
  rounds are decided at one frame a cycle but the first result beat comes 81 to
  84 cycles after the admission cycle of the last contribution
  (`top-frames_admission_rate`). Where the time goes has not been measured.
- A teardown leaves `DISCARDS` at 0 where nine frames of the job wait behind a
  held port, and `REPLY_DROPS` stays below what a full pool must drop
  (`top-stats_reply_pool`).
- `bbk_result_port` is about 980 lines, `bbk_egress_sched` about 740, and
  `bbk_accumulator`, `bbk_reconfig` and `bbk_acc_route` between 610 and 670,
  past the 600-line guide. The counter unit keeps 13 of its 14 banks in flops
  (about 20,000 bits), because the RAM wrapper maps only arrays over 4,096 bits
  to macros.
- Mutants M012 and M038 survive the egress unit test with no killing test or
  proof. M012 changes only which job takes the first round robin turn after
  reset, which the specification leaves free. M025 is waived on an argument
  that no eqy proof has checked.
- `make ci` does not run `make formal` or a coverage target, and no coverage
  measurement exists.
- Lint at `PORTS = 2` gives 26 width warnings (index widths in the accumulator,
  the register file, the reconfiguration controller and the admission merge).
  `make pnr` and the gate-level run from unknown values have not been run.
- The ingress checker forgets its last descriptor after 1,024 idle cycles,
  because it compares 12-bit cycle stamps.
- The message model leaves out slot ranges above one, quota changes, teardown,
  sequence wrap and several jobs on one slot.
