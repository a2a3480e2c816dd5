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
On this machine (8 cores, 24 GB) it has not finished, so the block's clock is
known only from its units:

- The last run of `make synth` (flat, on this release before the result
  header change below) spent 28.5 minutes and 2.0 GB in the slang front end.
  Yosys was then killed by the kernel for lack of memory 33.8 minutes into
  synthesis, at 7.6 GB resident, in the coarse optimization after memory
  mapping (`opt_reduce`), while four top-level simulator builds held the rest
  of the machine's memory.
- An earlier run of `make synth-unit UNIT=bbk_egress` reached 19.6 GB in
  Yosys's fine optimization passes. The cause was the result header, which
  placed each of 80 bytes at a byte offset computed from the VLAN and IP
  version, and which Yosys built as a 720-bit shifter per byte. The header now
  builds its four layouts from constant slices. After that change a run of
  `bbk_egress` passed every optimization pass at about 5.6 GB and was stopped
  in ABC mapping after 34 minutes without figures.

We therefore synthesize each unit, and the parts of the accumulator and the
egress, on their own with the same flow, SDC and timing step, and the sum of
their rows below stands for the whole block:

```
make synth-unit UNIT=bbk_slot_tracker
```

`UNIT` names the unit's top module. The run builds in `build/synth_<unit>` and
writes the ten worst paths, with their start and end points, logic depth and the
modules that they pass, to `build/paths_<unit>.txt`. Like `make synth`, it fails
when a report is missing or cannot be parsed, or when a path misses 575 MHz.

- The unit gets the sizes that `bbk_top` has by default (`PORTS` 4, `JOBS` 64,
  `SLOTS` 1024, `LANES` 64, `BANKS` 4) as top-level parameters. It derives its
  other widths itself, as it does inside `bbk_top`. A per-port part is run as
  port 0, and the bank's defaults are its full-size depth (4,096 lines),
  address width (12 bits) and sideband width (22 bits).
- The SDC is the block's with the unit as current design. Every unit has the
  block's `clk` and `rst`, so the clock and the reset exception apply unchanged.
  The port delays apply to the unit's ports, which assumes a register on the
  other side of every port. An input that a neighbour drives from logic rather
  than from a register has less time at the top level than it gets here.
- The netlist is flat, and only registers and the nets that survive mapping
  keep their hierarchical names. The modules listed for a path are those of its
  ends and of the named nets along it.
- Slack is taken before placement, with ideal clocks and no wire load. Cells
  and area include the RAM macros.

The runs shared the machine with other builds and syntheses, so their run times
are only a guide. Rows marked "earlier release" were measured before the last
changes to `bbk_fifo`, the admission merge and the egress scheduler, and before
ABC was given the clock period as its delay target. The tracker was run before
its slot state store moved into a module of its own, which changes no logic.

| Unit or part | In the design | Cells | Area (um2) | Run time | Peak memory | Worst setup slack | Total negative slack |
|---|---|---|---|---|---|---|---|
| `bbk_ingress` | 1 | 327,209 | 63,664 | 38 min | 1.15 GB | +353.3 ps | 0 |
| `bbk_slot_tracker` | 1 | 72,909 | 19,144 | 25 min | 0.45 GB | +146.6 ps | 0 |
| `bbk_acc_sched` | 1 | 73,583 | 9,497 | 29.2 min | 0.71 GB | -86.8 ps | -2,364.1 ps (60 endpoints) |
| `bbk_cvt_in_line` (earlier release) | 4 | 77,557 | 9,585 | 9.7 min | 0.58 GB | +326.7 ps | 0 |
| `bbk_acc_tree` | 1 | not finished | | | | | |
| `bbk_acc_bank` | 4 | 254,229 | 352,671 | 40.1 min | 1.46 GB | -10,598.3 ps | -105,086,000 ps (12,171 endpoints) |
| `bbk_acc_done` | 1 | not finished | | | | | |
| `bbk_acc_free` (earlier release) | 1 | 5,796 | 850 | 0.6 min | 0.29 GB | +925.7 ps | 0 |
| `bbk_egress_sched` (earlier release) | 4 | 37,830 | 9,972 | 15 min | 0.37 GB | -381.2 ps | -70,946.7 ps (1,402 endpoints) |
| `bbk_result_port` | 4 | 214,556 | 30,294 | 24 min | 1.12 GB | -222.3 ps | -124,443.4 ps (1,352 endpoints) |
| `bbk_egress_buffer` | 4 | 45,431 | 15,874 | 2.6 min | 0.39 GB | +50.7 ps | 0 |
| `bbk_reply_pool` (earlier release) | 1 | 1,087 | 205 | 0.3 min | 0.28 GB | +595.3 ps | 0 |
| `bbk_csr` | 1 | 141,957 | 21,124 | 19 min | 0.62 GB | +564.4 ps | 0 |
| `bbk_job_table` | 1 | 32,537 | 20,214 | 2.4 min | 0.36 GB | +949.6 ps | 0 |
| `bbk_reconfig` | 1 | 41,893 | 5,551 | 4.0 min | 0.37 GB | +637.1 ps | 0 |
| `bbk_timebase` | 1 | 270 | 41 | 0.7 min | 0.28 GB | +1,283.7 ps | 0 |
| Sum over the design | | 3,215,653 | 1,813,874 | | | -10,598.3 ps (-381.2 ps without the bank's write address net) | |

The sum multiplies each row by its instances. It leaves out the pre-add tree
(`bbk_acc_tree`, three vectors of 64 lane ALUs) and the round-done unit
(`bbk_acc_done`), whose runs on this release were still in ABC after more than
half an hour and were stopped without figures when the release was cut, and it
leaves out the glue of `bbk_accumulator`, `bbk_egress` and `bbk_top`, which has
not been run on its own. The whole block is therefore larger than the sum.

Failing paths, by unit:

- `bbk_acc_bank`: every failing endpoint is reached from the write address
  register, which drives the write address pins of all 1,152 macros and the
  three forwarding compares, 1,156 loads on one net with no buffer (9.4 ns
  before placement). With that register's timing arcs disabled in OpenSTA the
  bank has no failing path and its worst slack is +40.5 ps, on the read enable
  of one macro row. Placement buffers such nets, so the bank's real margin is
  not known until `make pnr` runs. The forwarding compares do not yet have
  their own copy of the address.
- `bbk_result_port`: 1,293 endpoints in the first stage of the output
  converter (`shift_s1_reg`, `exp_base_s1_reg`), worst -222.3 ps, from
  `dl_valid` through the line input select, 32 to 36 cells deep. The converter
  line alone (`bbk_cvt_out_line`, 93,805 cells, 20.9 min, 0.83 GB) meets
  575 MHz with +194.1 ps from its input, so a register on the selected line
  would close it at the cost of one cycle a frame. Also 54 endpoints at
  `purge_open` (worst -106.6 ps) and five in the header address sums
  (`addr_sum_reg`, -101.8 ps).
- `bbk_egress_sched`: the enqueue bypass, deficit counters, list pointers and
  link RAM address, worst -381.2 ps, from `s_done_data` or through the current
  list head (`head_reg[cur_reg]`). A restructured scheduler that registered the
  round done records and kept the current list's head and tail in flops timed
  worse (-613.8 ps at best, from the rotating encoder through the deficit and
  the read address into the link RAM's nine macros), so it was not kept. The
  fix needs the RAM read addresses from flops, with the next turn's job and
  head worked out a cycle ahead.
- `bbk_acc_sched`: 42 start-candidate registers of the plan stage
  (`cand_first_*`, `cand_second*`), worst -82.9 ps, from the work item
  (`s_work_data`) through the slot compare, every group's startable test and
  the candidate select, 29 to 30 cells deep, and three route registers
  (`port_addr`, `port_count`) 4 to 15 ps short from the re-read request. The
  plan stage now selects the candidates' fields from the table rows apart from
  the new group and takes the two-row test from the count of startable groups,
  and the issue stage marks a re-read bank without the port priority. That
  version, in the table, still misses by -86.8 ps at 60 endpoints of the same
  registers, from `s_work_data` (the run before the change gave -82.9 ps at 42
  endpoints), so the candidate pick needs a stage of its own or a candidate
  worked out a cycle ahead.

## Measured results

Each figure names the make target that measured it. Figures were taken on an
8-core machine with every unit at its full size unless the test says otherwise.

| Figure | Result | Target |
|---|---|---|
| Unit tests | lanes 807,000 checks, ingress 8,555, tracker 568,127, accumulator 55,064, control 428,110, egress 1,420, egress burst 4, none failed | `make test` |
| Top-level tests, every unit checker bound | 32 of 40 pass; the other 8 are listed in `dv/known_failing.txt` with their reasons (see Known issues) | `make test` |
| Ingress verdict and tracker | verdict 3 cycles after `tlast`, tracker 8 cycles from descriptor to work item | `make unit-ingress`, `make unit-tracker` |
| Throughput, four ports of 512-element BF16 to 16-member groups | no drops, ingress buffer peak 24 beats (3,072 bytes, target under 4 KB) on every port, worst latency 52 cycles | `make top-throughput_bf16` |
| Latency, four rounds completing together on four ports | 52 cycles worst (target 64) | `make top-latency_four_ports` |
| Latency, one FP32 job on one port | 49 cycles worst (target 64) | `make top-fp32_single_port` |
| Egress burst, 14 rounds with replays and NACKs on one port | 74 cycles worst, not counting other frames' beats (target 64), 110 idle cycles while a frame waited | `make top-egress_burst` |
| Egress unit burst, 24 one-beat results held on one port, then 24 NACKs one a cycle | 0 idle cycles between beats, 16 frames in flight at the peak, no cycle without an offer | `make unit-egress_burst` |
| Admission, two-beat frames from four ports to one line | 1.00 frame a cycle decided (target 1); result latency 76 cycles worst from the admission cycle of the last contribution (target 64) | `make top-frames_admission_rate` |
| Live reconfiguration, 200 commits beside eight running jobs | eight jobs bit-exact, no ingress stall cycle with or without the commits, teardowns finished within 35 cycles (target 4,096) | `make top-reconfig_live` |
| Mutants | 29 deliberate one-line bugs: 22 killed, 2 proved equivalent with eqy (M006, M034), 2 waived with reasons (M017, M025), 3 open (M012, M036, M038) | `make mutants` |
| Units and parts alone at full size, ASAP7 slow corner, 575 MHz, before placement | 3,215,653 cells and 1.81 mm2 summed over the units that finished; worst slack -381.2 ps in the egress scheduler, -222.3 ps in the result port, -86.8 ps in the accumulator scheduler, and -10,598.3 ps in the bank from one unbuffered write address net; every other unit meets 575 MHz (see Synthesis) | `make synth-unit` |
| One lane ALU, ASAP7 slow corner, 575 MHz | 2,437 cells, +553 ps worst setup slack after clock tree synthesis (measured on an earlier release) | the flow on `syn/lane_alu/config.mk`, which `make synth-lane-alu` runs |
| Protocol models | message model 100,105, 820,039 and 1,328,539 states in its three topologies, pipeline model 72,431 states, no error (measured on an earlier release) | `make model` |
| Proofs, each run on its own from its `.sby` file | bank forwarding equals sequential read-modify-write (bounded, depth 20, passes), tracker proofs (bounded, depth 16, pass, also after the tracker split); job table commit atomicity and bank drain (unbounded, passed on an earlier release); `make formal` as a whole has not been run | `make formal` runs the same files |

`make synth` has not finished on the full-size design, so the block's clock is
known only from its units (see Synthesis). `make pnr` has not been run.

## Known issues

- `make synth` has not finished on the full-size design on this machine, so
  the block's clock is known only from its units and parts (see Synthesis).
  The last run was killed for lack of memory in Yosys's coarse optimization,
  at 7.6 GB, while other builds held the rest of the machine. The pre-add tree,
  the round-done unit and the glue of the accumulator, the egress and the top
  have no figures.
- Paths that miss 575 MHz in `make synth-unit`, each with its best slack:
  the egress scheduler's enqueue bypass, deficit, list pointers and link RAM
  address (-381.2 ps, a restructured scheduler reached only -613.8 ps and was
  not kept), the result port's output converter first stage behind the line
  input select (-222.3 ps), its `purge_open` (-106.6 ps) and header address
  sums (-101.8 ps), the accumulator scheduler's plan-stage candidates
  (-82.9 ps before and -86.8 ps after a rewrite of the candidate selects),
  and the bank's write address net to 1,152 macros (-10,598.3 ps before
  placement, +40.5 ps without it).
- The egress port still idles while old frames wait in six top-level tests
  (`top-egress_burst` 110 idle cycles and 74 cycles of latency,
  `top-sequence_wrap`, `top-inner_parent_lost`, `top-exact_saturation`,
  `top-reset_mid_traffic`, `top-reconfig_commit_in_flight`), with the figures
  in `dv/known_failing.txt`. A port now holds 16 frames and commits the oldest
  complete one first, which removes the idle cycles of the egress unit burst,
  but it re-reads one frame at a time, every frame's line 0 is in bank 0, and
  the accumulator pins one held copy a port, so overlapping re-reads are not
  built. In `top-exact_saturation` the queued result of one round waits about
  eight cycles behind a direct result that reserved its frame earlier, and
  which stage holds it has not been found.
- When 64 two-beat contributions from four ports hit one accumulator line, the
  16 groups of a round add to that line six cycles apart (five adder stages and
  the bank's forwarding register), so the first result beat comes 76 cycles
  after the admission cycle of the last contribution
  (`top-frames_admission_rate`). Feeding the adder's output straight back to
  its input would give five-cycle spacing and has not been built.
- A teardown leaves `DISCARDS` at 0 where eighteen frames of the job wait
  behind a held port that starts at most 16 (`top-stats_reply_pool`). The
  cause has not been found.
- `bbk_result_port` is about 740 lines and `bbk_egress_sched` about 740, past
  the 600-line guide. The counter unit keeps 13 of its 14 banks in flops (about
  20,000 bits), because the RAM wrapper maps only arrays over 4,096 bits to
  macros.
- Mutants M012, M036 and M038 survive the egress unit test with no killing
  test or proof. M036 was killed while a port started at most eight frames,
  and no test yet puts a frame through the scheduler's uncharged bypass ahead
  of a mixed backlog. M012 changes only which job takes the first round robin turn after
  reset, which the specification leaves free. M025 is waived on an argument
  that eqy has not confirmed: its proof (`dv/mutants/eqy/M025.eqy`) does not
  finish within the mutant runner's time limit.
- `make ci` does not run `make formal` or a coverage target, and no coverage
  measurement exists. `make pnr` and the gate-level run from unknown values
  have not been run.
- The ingress checker forgets its last descriptor after 1,024 idle cycles,
  because it compares 12-bit cycle stamps.
- The message model leaves out slot ranges above one, quota changes, teardown,
  sequence wrap and several jobs on one slot.

