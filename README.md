# Bushbuck-INA

Bushbuck-INA is an in-network reduction engine that sits beside an Ethernet
switch pipeline. Workers of a training job send their contributions for a chunk
of a tensor as UDP frames. The engine sums (or takes the minimum or maximum of)
the contributions of every member of the job's group in one of 1,024 slots, and
sends one result frame to the group's multicast group. It has one 575 MHz
clock, four 1,024-bit AXI4-Stream ingress and egress ports (1.6 Tb/s), an
AXI4-Lite control port and one interrupt. At full size it meets 575 MHz at
the slow corner before placement, with 15.4 ps of slack (`make synth`, see
Synthesis).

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

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
eqy, ccache, and Python 3 with softfloatpy, ml-dtypes, NumPy and Scapy, plus
tshark.

The test command is:

```
make ci
```

It runs `make lint`, `make test`, `make elab`, `make formal`, `make mutants`
and `make coverage` side by side, each into its own log under `build/ci`. When
all have ended, every log is printed with a closing line that says whether its
target passed, and the last line names every target that failed. `make ci`
fails if any target fails. Formal and mutants run at a lower priority, because
the top-level builds and tests set the length of a run. Mutants start when
both top-level builds have ended, so that their memory peaks and those of the
mutant builds do not meet, and `make coverage` starts when `make test` has
ended.

`make test` builds two top-level simulators beside the unit tests and then runs
the top-level tests in parallel, `JOBS` at a time:

- `make top-build` reads `rtl/bbk_sim.f`, in which every RAM is the
  behavioural model `rtl/ram/bbk_ram_1r1w.v`. Every test of
  `dv/top/tests.list` runs on it as `make top-<test>`.
- `make top-syn-build` reads `rtl/bbk_syn.f`, the list that is synthesized.
  Its RAM wrapper `rtl/ram/syn/bbk_ram_1r1w.v` keeps arrays of up to 4,096
  bits in flops and maps larger ones onto the register-file macros, which are
  simulated from the models in `rtl/ram/models`. The tests of
  `dv/top/syn.list` run on it as `make top-syn-<test>`, with their seeds and
  plusargs from `dv/top/tests.list`. Together they write and read every RAM
  instance of the block (see Measured results). The error injection tests
  are not among them, because their backdoor flips bits in the behavioural
  model's array.

The unit tests build from their own file lists with the behavioural model. A
failed build of either top-level simulator fails `make test`, as does a failed
test unless `dv/known_failing.txt` lists it (a test of the synthesis build as
`top-syn-<test>`). Every simulator counts the lines and branches of the RTL and
the cover points of the top-level testbench, so the tests and `make coverage`
share the builds.
The testbench's own lines are not counted (`dv/coverage/coverage.vlt`).
`BBK_COVERAGE=0` builds the simulators without counts. The generated C++ is
compiled at -O1 with long functions split (`--output-split-cfuncs`), because
g++ at Verilator's default of -Os spent most of a top-level build on a few
functions of about 20,000 lines.

`make coverage` merges the counts with `verilator_coverage` and fails when the
RTL of `rtl/bbk_sim.f` and `rtl/bbk_syn.f` has less than 90 % of its lines or
of its branches covered over the unit and top-level tests together, when a
cover point of the top-level testbench was never hit, or when a test that ran
left no counts. Both RAM wrappers are counted. The macro models are not,
because they stand in for the platform's macros. Verilator counts only the
generate branches that the full-size design elaborates, so the wrapper's flop
form with registered inputs, which no RAM of the block uses, has no points. Exclusions, each with its
reason, go in `dv/coverage/exclusions.txt`, which holds none at present, and
the lines and branches that no test reaches are listed in
`build/coverage/holes.txt`. The cover points are covergroups and a cover
property in `dv/top/tb_top.sv`, sampled at the ports and the register bus:

- every element type by every operation, on a root and on an inner node;
- IPv4 and IPv6, each with and without 802.1Q, at ingress and at egress;
- every drop reason on every ingress port, from the drop counters;
- replays, resend-ups and the three NACK reasons;
- create, membership change, quota grow, quota shrink and teardown, each
  committed while frames are moving;
- single-bit and double-bit errors read from a summing line and from a held line;
- backpressure on every egress port, and a reset with frames in flight.

`make formal` runs every task of every proof under `dv/formal` as a make rule
of its own, three at a time (`FORMAL_JOBS`), and fails on any result but a
pass, including a time-out (`FORMAL_TIMEOUT`, 3,600 s a task).

`make mutants` first runs every test named in `dv/mutants/mutants.tsv` on an
unchanged copy of the sources, and fails if one of them fails there. It then
applies each row to a copy of its own under `build/mutants/<id>` and runs the
row's test, `JOBS` at a time. The builds go through ccache with its cache in
`build/ccache`, so a mutant recompiles only the files that its one-line change
touches.

### Mutant table

`dv/mutants/draw.py` drew the first 30 rows, and later draws added M031 to
M040 and M048 to M051. The last draw was restricted to the rebuilt egress
scheduler's files with `--files` (`bbk_egress_sched.v`, `bbk_egress_enq.v`,
`bbk_egress_drr.v`, `bbk_egress_offer.v` and `bbk_egress_purge.v`), and
`bbk_egress_sched.v` holds no candidate line because it only instantiates the
others and the RAMs. No row has been redrawn, and no row's old or new text has
been rewritten. When the RTL moved, a row kept its fault and only its file,
line, test and status followed.

Fourteen rows left the table when rewrites of the RTL removed their lines. M008,
M010, M011, M013, M018, M020, M021, M024 and M029 left together, after the
accumulator scheduler was pipelined, the counters moved into RAM banks, the
result path was pipelined and the ingress checksums became carry-save sums.
M004 left after the egress scheduler was changed to offer one descriptor a
cycle. Each was listed as killed by its test when it left. M021 should have
stayed, because its line had only moved to `bbk_result_lines.v`. M012, M036
and M041 left when the egress scheduler was rebuilt as deficit round robin over
class lists:

- M012 (waived, start of the round robin pointer): `bbk_egress_turn.v` is gone,
  and the active FIFO that replaces the pointer has no first job.
- M036 (`&` to `|` in the valid of the length returned to the scheduler): the
  result port no longer returns a length, so the line is gone.
- M041 (`&&` to `||` in the capture of a link written into the offered head):
  the heads are now registers in the serve sets, and the old capture register
  is gone.

M048 (`&` to `|` in the offer valid of `bbk_egress_offer.v`) left when the
offer valid was split into a listed valid and a bypass valid, so that the idle
bypass no longer waits for the purge and hold compares.

Where a line of today's RTL does the job of a dropped row with the same operator
or constant, the row's fault is applied there again as a new row:

| Row | Fault of | Line that now does the job |
|---|---|---|
| M042 | M011 | drop reasons 1 to 10 that have a counter (`bbk_csr_counters.v`) |
| M043 | M013 | frame length from header length and payload (`bbk_result_params.v`) |
| M044 | M018 | bank left free for a re-read (`bbk_acc_issue.v`) |
| M045 | M021 | reset of the line write valid (`bbk_result_lines.v`) |
| M046 | M041 | a link forwarded into the head of a strand popped in the same cycle (`bbk_egress_drr.v`) |
| M047 | M036 | the builder's frame length compared with the charged length (`bbk_result_params.v`) |
| M052 | M048 | the valid of a listed descriptor, gated by the purge and hold compares (`bbk_egress_offer.v`) |

M052 is killed by `unit-egress`. M041 itself carried the fault of M004. The other five have no such line, so
their faults cannot be applied without being changed:

- M008 (`start_sel[g] = 1'b0` to `1'b1`): the oldest startable group is now
  picked by masks in `bbk_acc_plan.v`, with no constant in the assignment.
- M010 (`+` to `-` in the sum of four checksum words): the checksum is now a
  carry-save compressor of XOR and majority terms, with no add.
- M020 (start value of the re-read line counter): re-reads now keep a mask of
  the lines still to read, loaded from the line count.
- M024 (`tree_a_valid_next = 1'b1` for a two-member group with port 0): tree A
  now follows `uses_a[g] = mask[0]` in `bbk_acc_fields.v`, with no constant.
- M029 (`!pipe_busy` before the frame commit): a frame now completes when its
  last line reaches the word sum stage, with no test of an empty pipeline.

The rows drawn over the rebuilt scheduler are:

| Row | File and line | Operator | Class | Test | Result |
|---|---|---|---|---|---|
| M048 | `bbk_egress_offer.v` 239 | `&` to `\|` | control | `unit-egress` | killed, then left (see above) |
| M049 | `bbk_egress_drr.v` 528 | index off by one | datapath | `unit-egress_drr` | killed |
| M050 | `bbk_egress_drr.v` 525 | index off by one | datapath | `unit-egress_drr` | killed |
| M051 | `bbk_egress_drr.v` 454 | `&&` to `\|\|` | control | `unit-egress_drr` | killed |

M046 is a control row and M047 a datapath row, so three of the six new rows are
control logic. M038 only moved, to line 275. M038, M046 and M047 are killed by
their tests. M049 survived `unit-egress` and is killed by `unit-egress_drr`,
which finds a result of another job discarded. M051 rewrites the class table
heads of the class that serve set 1 last held in cycles without a write-back.
These heads are used again only when the set is left empty while its class
waits in the FIFO, so it survived both tests at first. A case of
`unit-egress_drr` now tears down a job whose NACKs sit in set 1 while more of
its NACKs arrive and another class waits in the FIFO. The first NACK after the
detach is linked while set 1 is empty, and M051 then sends some NACKs twice and
others never. M050 starts the purge walk of a class held in a serve set at
the strand that the class table or the other set records. A case of
`unit-egress_drr` tears down a job with an odd count in serve set 0 whose next
strand differs from the class table's, and then sends new rounds in the same
slots while the port is held. Under M050 the walk skips a slot and visits a
stale one, and the new round of the skipped slot is lost (3 checks fail).

M041 to M045 were killed by their unit tests when last run. M045 survived the
egress unit test at first, because the buffer line it writes during reset is
written again before it is read. The line stage now has a bound checker of the
microarchitecture's rule that reset clears every valid bit of the result path,
and M045 fails it in the egress unit test. M017's eqy proof was tried again on
the group table alone and did not finish (default partitioning gave about 7,000
partitions, one partition ran past the limit, and a split by table field failed
its base case), so M017 stays waived. An eqy proof gets 900 s
(`PROOF_TIMEOUT`), and M025's proof takes about 260 s alone and more beside
other builds.

The table holds 38 rows: 34 active rows expected to be killed, three proved
equivalent by eqy (M006, M025 and M034) and one waived (M017).

`make synth` synthesizes the full-size design for ASAP7, `make pnr` lays the
block out unit by unit at two ports, 64 slots and eight lanes, and `make model`
runs the protocol models. These are not part of `make ci`.

The whole block at the layout sizes has about 1.1 million cells and 617
register-file macros, which the flow does not route on this machine, so
`make pnr` lays it out one unit at a time from one config and one SDC:

1. `make pnr-netlist` synthesizes the whole block at the sizes of
   `syn/pnr/config.mk` with the flow, keeping every module of 1,000 cells or
   more (about 86 modules). Smaller modules are flattened into their parents.
2. `make pnr-split` cuts that netlist with `syn/pnr/split.tcl` into one
   netlist a module. Every instance of another module is removed from its
   parent and its pins become ports of the parent, so each cell and macro of
   the block is in exactly one unit, with the parameters it has in the block.
   `syn/pnr/prune_ports.py` then drops the ports that reach no cell of the
   unit, which are wires from one cut instance to another.
3. Each unit runs through the flow from `syn/pnr/unit.mk` and
   `syn/constraint.sdc` with the unit as current design (`make pnr-unit
   UNIT=<module>` runs one). `syn/pnr/run_units.py` runs them `PNR_JOBS` (4) at
   a time within an estimate of `PNR_MEMORY_GB` (20), largest first, or
   smallest first with `PNR_ORDER=smallest`. Each unit's log and result are in
   `build/pnr`.

Three floorplan and clock tree hooks of `syn/pnr/unit.mk` fit the flow to units
cut this way:

- A unit with more ports than its die edge holds (about eight a micron) gets a
  larger core (`syn/pnr/die_size.tcl`).
- The RAM macros, which are nearly all of a RAM wrapper unit and which the
  hierarchical macro placer fails to tile, are spread on an even grid with their halos
  clear and fixed (`syn/pnr/macro_grid.tcl`).
- Once a unit's clock tree is built, the port clock takes the tree's mean
  insertion delay, midway between the slow and fast corners, in place of the
  SDC's fixed 106 ps estimate, because the registers on the other side of a
  port hang on the same tree (`syn/pnr/cts_latency.tcl`). The fixed estimate
  fitted only small units, and left every input of the job table about 420 ps
  short of hold. The hold repair that follows may add as many buffers as the
  unit has instances, in place of the default fifth, because nearly every
  input of a RAM wrapper drives a macro pin with a 50 ps hold time.

After each unit, `syn/pnr_report.py` reads the final reports and fails the
unit on an unrouted net, a router DRC violation, negative setup or hold slack
at either corner, or a port without both a minimum and a maximum delay of its
own. `make pnr` prints every unit's result and fails unless every unit passes.
Nets between units are not laid out, since each unit's ports sit on its own
edge, and the port delays of the SDC stand for them.

`make gate` runs the synthesized netlist of the whole block at the layout
sizes, which `make pnr-netlist` writes under `build/pnr_block`.
Icarus starts the netlist with every flop and macro word at X, holds reset for
eight cycles with the inputs idle, and fails if a ready, valid or interrupt
output is unknown in any of the 400 cycles after reset. Verilator then runs the
top-level test `fp32_single_port` on the same netlist, with the testbench and
the model at the layout build's sizes and the test's ports and slot range folded
into them. That build counts no coverage, has two hours (`GATE_BUILD_TIMEOUT`)
and fails when a process passes `GATE_MEMORY_KB` (11 GB).

## Synthesis

`make synth` synthesizes `bbk_top` at full size for ASAP7 with the settings of
`syn/config.mk` (slang front end, RAM macros, hierarchy kept above 1,000 gate
equivalents) and times the netlist at the slow corner with OpenSTA against
`syn/constraint.sdc` at 575 MHz. It builds in `build/synth` and fails when a
report is missing or cannot be parsed, or when a path misses 575 MHz.

Because the hierarchy is kept (`SYNTH_HIERARCHICAL`), the flow runs Yosys's
`synth` script in three parts. The first, `synth -run :fine`, gets no
`SYNTH_ARGS` and runs the coarse passes with resource sharing (`share`). The
flow then marks the modules to keep and runs `synth -flatten -run coarse:fine`,
which repeats the coarse passes, and `synth -run fine:`. These two get
`SYNTH_ARGS`, so `-noshare` keeps only the second coarse pass from sharing
again, and every synthesis run reported here (`make synth-unit` included) was
made with sharing. `-noabc` leaves the mapping to the flow's own `abc` step.

The slang front end gives every instance a module of its own (for example
`bbk_lane_alu$bbk_top.u_accumulator...`), so Yosys and ABC would otherwise
work on each of the 448 lane ALUs separately. The flow's canonicalize step
therefore runs `syn/merge_modules.tcl`. It writes the elaborated design out,
and `syn/merge_modules.py` merges modules whose bodies are identical once
Yosys's private `$` names are numbered in order of appearance. Every cell that
instantiated a merged copy is pointed at the one module kept, and the grouping
repeats until nothing changes, so a parent merges once its children have. The
design is then read back. A kept module takes the name of its source module,
with a number where the design holds more than one parameter set of it (the
four egress schedulers differ in their `PORT` parameter and become
`bbk_egress_sched_1` to `bbk_egress_sched_4`). An error in the script fails the
synthesis.

At full size the 2,117 instance modules merge into 120. The largest groups are:

| Module | Instances |
|---|---|
| `bbk_fp32_add`, `bbk_lane_alu` | 448 each |
| `bbk_acc_secded_enc`, `bbk_cvt_in`, `bbk_cvt_out` | 256 each |
| `bbk_acc_secded_fix` | 128 |
| `bbk_lane_alu_vec` | 7 |
| `bbk_acc_bank`, the ingress port and parser parts, the result port parts, `bbk_egress_buffer`, `bbk_cvt_in_line`, `bbk_cvt_out_line` | 4 each |

The canonicalize log (`build/synth/logs/asap7/bbk_top/base/1_1_yosys_canonicalize.log`)
lists every kept module with the number of instances that share it.
`1_1_yosys_instances.txt` in the results folder maps each instance path to its
module, and the timing summary uses it to name the module at each end of the
ten worst paths.

The run of commit d978f0e, whose RTL is this release's, took 75 minutes to
the netlist (front end and merge 9 minutes, Yosys and ABC 63, the database 3)
beside up to four simulator builds and runs, with a peak of 12.3 GB, and 8
minutes of timing. It gives 4,933,131 cells and 2,190,763 um2, 12.8 % of it
sequential, with 5,268 `fakeregfile_128x64`, 352 `fakeregfile_32x46` and 69
`fakeregfile_64x64` macros. It meets 575 MHz with a worst setup slack of
15.4 ps and no failing endpoint, with the port loads of `syn/constraint.sdc`
(every input driven by the platform's smallest flop, `DFFHQNx1_ASAP7_75t_R`,
and every output loaded with 4 fF, a flop's data pin and 20 um of wire). The
ten worst paths are inside the egress scheduler of one port:

| From | To | Worst slack |
|---|---|---|
| reply queue head (`bbk_egress_reply_queue`) | E2 frame length fields and link word (`bbk_egress_enq`) | +15.4 ps |
| reply queue head (`bbk_egress_reply_queue`) | E2 old tail and the class tails (`bbk_egress_enq`) | +24.6 ps |

The parked jobs and the purge drop add about 130,000 cells over the four
ports: commit 7023f15, which still swept the parked record RAM, gave 4,803,153
cells, 2,170,016 um2 and +40.5 ps on the same paths.

Slack taken before placement has varied by up to about 90 ps between runs on
unchanged RTL, and the timing summary prints the failing endpoints of every
pair of units when there are any (`syn/timing_summary.py`).

### Units alone

`make synth-unit` synthesizes one unit, or one part of the accumulator or the
egress, on its own with the same flow, merge, SDC and timing step. It is a
designer's aid for working on one unit's timing. The block's figures are those
of `make synth`, and the sum of the unit rows below is not one of them.

```
make synth-unit UNIT=bbk_slot_tracker
```

`UNIT` names the unit's top module. The run builds in `build/synth_<unit>` and
writes the ten worst paths, with their start and end points, logic depth and the
modules that they pass, to `build/paths_<unit>.txt`.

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
- Slack is taken before placement, with ideal clocks and no wire load. Cells
  and area include the RAM macros.

Rows marked "merged" were measured with identical modules merged, the others
with one module for every instance. Rows marked "earlier release" were
measured before the last changes to `bbk_fifo`, the admission merge and the
egress scheduler, and before ABC was given the clock period as its delay
target. The runs shared the machine with other builds, so their
run times are only a guide.

| Unit or part | In the design | Cells | Area (um2) | Run time | Peak memory | Worst setup slack | Total negative slack |
|---|---|---|---|---|---|---|---|
| `bbk_ingress` | 1 | 327,209 | 63,664 | 38 min | 1.15 GB | +353.3 ps | 0 |
| `bbk_slot_tracker` (merged, with the held round's format) | 1 | 87,152 | 22,875 | 3.0 min | 0.49 GB | +132.0 ps | 0 |
| `bbk_acc_sched` (merged) | 1 | 97,374 | 12,522 | | | +58.5 ps | 0 |
| `bbk_cvt_in_line` (earlier release) | 4 | 77,557 | 9,585 | 9.7 min | 0.58 GB | +326.7 ps | 0 |
| `bbk_acc_tree` (merged) | 1 | 686,407 | 120,253 | 3.8 min | 2.23 GB | +899.3 ps | 0 |
| `bbk_acc_bank` | 4 | 280,757 | 356,288 | 32.3 min | 1.23 GB | +631.7 ps | 0 |
| `bbk_acc_done` (merged) | 1 | 194,962 | 24,626 | | | +288.3 ps | 0 |
| `bbk_acc_plan` (merged, part of `bbk_acc_sched`) | 1 | 53,294 | 6,352 | | | +118.3 ps | 0 |
| `bbk_ingress_port` (merged, part of `bbk_ingress`) | 4 | 37,080 | | | | +207.0 ps | 0 |
| `bbk_acc_free` (earlier release) | 1 | 5,796 | 850 | 0.6 min | 0.29 GB | +925.7 ps | 0 |
| `bbk_egress_sched` (with the purge drop of parked records) | 4 | 184,359 | 58,727 | | | +52.1 ps | 0 |
| `bbk_result_port` (merged, building each round in its own format) | 4 | 242,157 | 34,160 | | | +160.4 ps | 0 |
| `bbk_egress_buffer` | 4 | 46,247 | 16,216 | 0.9 min | 0.39 GB | +132.0 ps | 0 |
| `bbk_reply_pool` (earlier release) | 1 | 1,087 | 205 | 0.3 min | 0.28 GB | +595.3 ps | 0 |
| `bbk_csr` | 1 | 141,957 | 21,124 | 19 min | 0.62 GB | +564.4 ps | 0 |
| `bbk_job_table` (current format only) | 1 | 58,753 | 23,537 | | | +344.6 ps | 0 |
| `bbk_reconfig` | 1 | 41,893 | 5,551 | 4.0 min | 0.37 GB | +637.1 ps | 0 |
| `bbk_timebase` | 1 | 270 | 41 | 0.7 min | 0.28 GB | +1,283.7 ps | 0 |
| Sum over the units | | 4,967,168 | 2,195,152 | | | +52.1 ps | |

The rows of `bbk_acc_sched`, `bbk_acc_done`, `bbk_acc_plan`, `bbk_result_port`,
`bbk_egress_sched`, `bbk_egress_buffer` and `bbk_job_table` were run on this
release's RTL beside simulator builds; the run times and memory of some were
not kept. The result port, the job table and the slot tracker were run again
after each round's format was kept with the round, and the scheduler after
its purge began to drop the parked records of its job at once. The sum multiplies each row by its instances. It leaves out the two parts
(`bbk_acc_plan` and `bbk_ingress_port`), which are inside units of the table,
and the glue of `bbk_accumulator`, `bbk_egress` and `bbk_top`.

- `bbk_acc_tree` keeps its operand selects and delay lines in sixteen
  identical four-lane slices, each mapped once. The tree as it was before
  the slices also finished once modules were merged (5 min 37 s, +631.7 ps);
  the earlier "not finished" was a run without the merge.
- `bbk_acc_done` keeps its per-copy round flags in sixteen identical slices of
  128 copies, and picks the record to emit a cycle early, so the flag read
  starts from a register. Its ABC step took 305 s.
- `bbk_acc_plan`, the group plan, spends 25.6 of its 27.3 minutes in ABC's
  speed script. Its worst path runs from the completion records' slot copies
  (`sc`) to the second candidate.
- `bbk_ingress_port` keeps its 32 x 352 descriptor queue in eight register
  file macros (82,836 cells and 16,036 um2 with the queue in flops).

Every unit meets 575 MHz alone. The egress scheduler was rebuilt as a classic
deficit round robin over class lists, with two serve sets and an active FIFO,
and meets 575 MHz with +104.0 ps in 114,665 cells. Its worst path runs from the
reply queue's head through the purge compare of the enqueue stage into the
discard queue, and the decision is not among its ten worst paths. Every link
RAM address comes from a flop. It is larger than the scheduler it replaces,
which missed by -617.9 ps in 95,814 cells: 69,109 of its cells are in
`bbk_egress_drr`, whose class table of 65 entries, two serve sets and
decision are held in flops.

The other three units that missed before now meet 575 MHz:

- `bbk_acc_bank`: no register drives more than one macro row (36 macro pins).
  The RAM wrapper registers the read and write address and enable once for
  each of the 32 rows, and each write-data bit once, and the copies carry
  `keep` so that Yosys does not merge them. The forwarding compares have their
  own address copies. The worst path runs from the ALU mode register into the
  first adder stage.
- `bbk_result_port`: the converter's selected line is registered, the header's
  source address sums are formed from the configuration a cycle ahead, and each
  frame's purge compare is registered. It meets 575 MHz with +138.9 ps with a
  build context for every buffer frame (measured with the job entry read
  registered, before that register was taken back).
- `bbk_acc_sched`: the plan stage picks its start candidates from the
  registered group table, and the work item's window test and its own group
  join only at the final selects. With the re-read path and 32 completion
  records it missed by 5.4 ps, from the re-read line (`rr_line`) through the
  bank arbitration to the freed payload token, which a priority chain over the
  24 groups picked. The token is now an OR over the retiring groups, because
  at most one retiring group holds each port (the issue checker's
  `p_disjoint_retires`), and the worst path (+91.1 ps, 30 cells) ends in the
  groups' per-bank line counts.

## Measured results

Each figure names the make target that measured it. Figures were taken on an
8-core machine with every unit at its full size unless the test says otherwise.
A whole `make ci` from a fresh clone with an empty home directory, through
`.ci/run`, took 17 minutes on that machine (18 minutes 13 seconds with the
installs).

| Figure | Result | Target |
|---|---|---|
| Unit tests | lanes 807,000 checks, ingress 9,609, tracker 496,076, accumulator 104,279, control 494,239, egress 1,474, egress burst 4 (no idle cycle between beats, with the neighbour models answering at once), deficit round robin 3,897, slot reuse 1,231, direct result share 2, result port 82, queue 1,227,848, none failed; the same-line pace test fails and is listed in `dv/known_failing.txt` (counts of the last `.ci/run`) | `make test` |
| Top-level tests, every unit checker bound | 125 tests; the 12 in `dv/known_failing.txt` fail with their reasons (see Known issues), the rest pass; each compares every result with the reference model bit for bit (count of the last `.ci/run`) | `make test` |
| Ingress verdict and tracker | verdict 3 cycles after `tlast`, tracker 8 cycles from descriptor to work item | `make unit-ingress`, `make unit-tracker` |
| Throughput, four ports of 512-element BF16 to 16-member groups | no drops, ingress buffer peak 24 beats (3,072 bytes, target under 4 KB) on every port, worst latency 55 cycles | `make top-throughput_bf16` |
| Latency, four rounds completing together on four ports | 55 cycles worst (target 64) | `make top-latency_four_ports` |
| Latency, one FP32 job on one port | 49 cycles worst (target 64) | `make top-fp32_single_port` |
| Latency, four results of four element types completing in one cycle on four ports | 55 cycles worst over 8 batches (target 64) | `make top-result_four_types` |
| Re-read paths, queued results beside direct ones | `exact_saturation` 48 cycles worst, `sequence_wrap` 47, `inner_parent_lost` 50, each with no idle egress cycle while a frame waited (target 64) | `make top-exact_saturation`, `make top-sequence_wrap`, `make top-inner_parent_lost` |
| Line and branch coverage, unit and top-level tests merged | 2,371 of 2,385 line points (99.4 %) and 1,371 of 1,378 branch points (99.5 %) of Verilator's coverage over the RTL of `rtl/bbk_sim.f` and `rtl/bbk_syn.f`, with no exclusion; the behavioural RAM model 7 of 7 lines and 4 of 4 branches, the macro wrapper 16 of 16 lines and 6 of 6 branches; all 141 cover points of the test plan hit | `make coverage` |
| Top-level tests on the synthesis file list, 5,369 RAM macros | the 12 tests of `dv/top/syn.list` pass, bit-exact with the model; together they write and read all 82 RAM instances of the block (69 mapped onto macros, 13 in flops), every macro row of the four accumulator banks included, counted for one run of the 12 by write and read counters added to copies of the macro models and of the flop form; build 3.1 min with four compile jobs and the shared compiler cache, 1.7 GB for its largest process and 1.9 GB in all, against 4.3 min and 1.5 GB for the largest process of the behavioural build | `make top-syn-build`, `make top-syn-<test>` |
| Egress burst, four bursts of 12 or more rounds with partials, replays, resend-ups and NACKs on one port | 51 cycles worst, not counting other frames' beats (target 64), 0 idle cycles while a frame waited (target 0) | `make top-egress_burst` |
| Egress unit burst, 24 one-beat results held on one port, then 24 NACKs one a cycle, with the tracker and accumulator answering at their shortest latency | 0 idle cycles between beats, 16 frames in flight at the peak, no cycle without an offer | `make unit-egress_burst` |
| Admission, two-beat frames from four ports to one line | 1.00 frame a cycle decided (target 1), 0 idle egress cycles; result latency 94 cycles worst (target 64), which fails (see Known issues) | `make top-frames_admission_rate` |
| Replays requested one a cycle on one port, 24 one-beat replays of eight held rounds | 42 cycles from the first start to the last, one start every two cycles after the first few, the check channel's limit; every replay bit-exact | `make top-result_replay_rate` |
| A BF16 round of eight lines completing one and two cycles after two one-line rounds of its port | 50 cycles from its last contribution's `tlast` to its first beat (target 64), bit-exact | `make top-result_queued_round` |
| Throughput tests with each ingress port offered 400 Gb/s or more | 6 of 14 top-level tests pass; `rate_beat_four_ports`, `rate_line_four_ports`, `rate_line_pace`, `stress_enable_edge` and `stress_udp_port_edge` miss the latency target, `rate_group_order`, `stress_line_pace` and `stress_group_order` miss the latency and idle-cycle targets, and `unit-acc_pace` misses its pace bound (see Port rate) | `make top-rate_line_pace` and the other tests of Port rate |
| Live reconfiguration, 200 commits beside eight running jobs | eight jobs bit-exact, 325 rounds, no ingress stall cycle with or without the commits, teardowns finished within 35 cycles (target 4,096) | `make top-reconfig_live` |
| Teardown at a held port that receives a round in every cycle | 940 waiting results of the torn-down job: `TEARDOWN_DONE` 971 cycles after the command; about 940 parked records of another job on the port: 33 cycles (target 4,096 for both); `DISCARDS` exact, the other jobs bit-exact | `make top-teardown_busy_port`, `make top-teardown_busy_parked` |
| TEARDOWN commands written back to back, each timed from its own command to the first `JOB_DOWN` read showing it clear (target 4,096) | ten idle jobs beside 1,012 parked records: worst 170 cycles; eight jobs that each have parked and waiting records: 317; the other 61 jobs of the table beside parked records: 1,040 (an upper bound, as `JOB_DOWN` is not read while the commands are written); 63 jobs with 5,292 waiting results on two held ports: 3,361; 62 jobs with 30 waiting replies: 2,065; six jobs over slots with three owners' frames: 170; `DISCARDS` exact | `make top-teardown_queue_parked`, `top-teardown_queue_owners`, `top-teardown_queue_table`, `top-teardown_many_jobs`, `top-teardown_many_replies`, `top-teardown_many_owners` |
| Mutants | 38 deliberate one-line bugs, every row's test passing first on an unchanged copy: 34 killed, M006, M025 and M034 proved equivalent with eqy, M017 waived with its reason | `make mutants` |
| Proofs, fourteen tasks three at a time | all pass: bank forwarding equals sequential read-modify-write (bounded, 30 steps), bank cover of every forwarding distance and a re-read through the bypass (24 steps), bank drain within 10 cycles (unbounded), job table commit atomicity (unbounded), the counter bank's bulk add within its wait bounds and with exact counts (unbounded, two tasks), tracker proofs of double counting, single completion, slot ownership, clears and overwrites (bounded, 14 steps), tracker covers (14 steps), the queue's RAM form equal to its flop form at depths 1 to 5 and 8 (unbounded, six tasks); 1 s to 935 s a task at low priority beside the tests | `make formal` |
| Units and parts alone at full size, ASAP7 slow corner, 575 MHz, before placement, a designer's aid and not the block's figures | every unit meets 575 MHz, the closest the egress scheduler at +52.1 ps (see Units alone) | `make synth-unit` |
| Whole block at full size, ASAP7 slow corner, 575 MHz, before placement, with port loads | 4,933,131 cells, 2,190,763 um2, worst setup slack +15.4 ps, no failing endpoint, 75 min to the netlist (commit d978f0e) | `make synth` |
| Block laid out unit by unit at two ports, 64 slots and eight lanes | 86 units; of the 49 run on an earlier form of the split (see Layout results), 32 pass with every net routed, no DRC violation and positive setup and hold slack at both corners, 11 fail and 6 were stopped; 37 not run | `make pnr` |
| Gate level, synthesized netlist of the layout config | Icarus from X: every control output known in the 400 cycles after reset, 4,070 checks; Verilator `fp32_single_port`: not built (see Known issues) | `make gate` |
| One lane ALU, ASAP7 slow corner, 575 MHz | 2,437 cells, +553 ps worst setup slack after clock tree synthesis (measured on an earlier release) | the flow on `syn/lane_alu/config.mk`, which `make synth-lane-alu` runs |
| Protocol models | message model 100,105, 820,039 and 1,328,539 states in its three topologies, pipeline model 72,431 states, no error (measured on an earlier release) | `make model` |

`make synth` at full size gives 4,933,131 cells, 2,190,763 um2 and a worst
setup slack of +15.4 ps at 575 MHz on commit d978f0e (see Synthesis).

### Layout results

`make pnr` has not been run to its end on the released flow. One run of the
units, smallest first with two RAM-heavy and two large units beside them, was
stopped after about two and a half hours. It ran on unit netlists from an
earlier form of `syn/pnr/prune_ports.py`, which left 24 of the 86 unit
netlists with undeclared ports and two with an undriven port
(`bbk_ingress_parser`, `bbk_egress_buffer`), and before the RAM macros were
placed on a grid. Its figures are therefore a guide only.

- 32 units passed: `bbk_top`, both egress schedulers, the slot tracker's
  parts (`bbk_slot_admit`, `bbk_slot_clear`, `bbk_slot_compare`,
  `bbk_slot_decide`, `bbk_slot_flags`, `bbk_slot_out`, `bbk_slot_store`),
  the lanes' parts (`bbk_fp32_add`, `bbk_lane_alu`, `bbk_cvt_in`,
  `bbk_cvt_out`), `bbk_acc_fields`, `bbk_acc_free`, `bbk_acc_secded_fix`,
  `bbk_csum_tree_1`, four counter banks and `bbk_csr_counters`,
  `bbk_egress_reply_queue`, `bbk_reply_pool`, `bbk_reconfig_release`,
  `bbk_result_header`, `bbk_result_lines`, three queues and two RAM wrappers.
  The worst setup slack among them is +174.7 ps (`bbk_slot_decide`, slow
  corner).
- 10 RAM wrappers failed with their macros in packed rows: global route
  congestion (4), a router path not found (3), a buffer that detailed
  placement could not place, the hold repair's buffer cap (before it was
  raised), and a grid that did not fit the core (before the die was sized for
  it). A RAM wrapper alone on the grid (`bbk_ram_1r1w_10`) then failed in
  detailed route.
- `bbk_acc_tree_slice` failed with negative hold slack at the fast corner.
- `bbk_acc_plan`, `bbk_egress_drr`, `bbk_accumulator`, `bbk_slot_tracker`,
  `bbk_egress_offer_1` and `bbk_egress_offer_2` were stopped before the end.
- The other 37 units were not run.

`make gate` on the synthesized netlist of the layout config (1,115,113 cells)
passes its Icarus run from X: every control output is known in each of the 400
cycles after reset, 4,070 checks in 11 minutes at 10.9 GB. Its Verilator run of
`fp32_single_port` has not built (see Known issues).

### Port rate

Each port of the block runs at 400 Gb/s. At 575 MHz its 1,024-bit bus carries
589 Gb/s, and a frame costs its bytes on the bus plus 20 bytes of preamble and
inter-frame gap. The table gives, for every test that drives ports near or
above that rate, the rate offered to each ingress port and the rate at which
the port took frames (from its first to its last `tlast`), both with the 20
bytes counted. Admission takes one frame a cycle over all ports, so four ports
that offer short frames at 400 Gb/s are held off and take less. Results a cycle
count result frames over all egress ports, from the first beat of the first to
that of the last. Latency runs from the cycle in which the last contribution's
`tlast` was accepted to the first result beat, not counting cycles in which the
port sent beats of other frames (target 64), so the time that a contribution
waits for admission is part of it. Idle cycles are egress cycles without a beat
while a frame had waited 64 cycles or more since the admission cycle of its
trigger (target 0). Each row is the run at the test's seed in
`dv/top/tests.list`, and Known issues gives the worst of several seeds for
every test that misses. No test has egress backpressure, and every result in
every run was bit-exact with no frame dropped. The `rate_` tests print every
figure of their rows. The `stress_` tests print their latency and idle cycles,
and all but `stress_line_pace` and `stress_group_order` their offered rate,
which for these two follows from their stimulus as described below. Their taken
rates and results a cycle were counted from the `tlast` and result records of
the run's log (`build/top/<test>/sim.log`).

| Test | Frames | Offered a port (Gb/s) | Taken a port (Gb/s) | Results a cycle | Latency worst / mean (cycles) | Idle cycles | Result |
|---|---|---|---|---|---|---|---|
| `make top-rate_beat_one_port` | 128 bytes, one port at a time | 400 | 399 | 0.586 | 45 / 20.6 | 0 | pass |
| `make top-rate_beat_two_ports` | 128 bytes, two ports | 400 | 385 | 1.000 | 53 / 42.5 | 0 | pass |
| `make top-rate_beat_four_ports` | 128 bytes, four ports | 400 | 193 | 1.000 | 128 / 118.2 | 0 | fails, listed |
| `make top-rate_line_one_port` | 194 bytes (one line), one port at a time | 400 | 400 | 0.406 | 45 / 10.6 | 0 | pass |
| `make top-rate_line_two_ports` | 194 bytes, two ports | 400 | 400 | 0.812 | 46 / 11.0 | 0 | pass |
| `make top-rate_line_four_ports` | 194 bytes, four ports | 400 | 279 | 1.000 | 86 / 76.3 | 0 | fails, listed |
| `make top-rate_line_pace` | 68 bytes, four ports, one line, four members a round | 400 | 115 | 0.248 | 135 / 125.0 | 0 | fails, listed |
| `make top-rate_group_order` | 98 to 466 bytes, four ports, four jobs of 16 members | 400 | 292 to 298 | 0.058 | 203 / 154.2 | 737 | fails, listed |
| `make top-stress_round_rate` | 70 bytes back to back, one port | 414 | 414 | 1.000 | 45 / 5.1 | 0 | pass |
| `make top-stress_timeouts` | 82 bytes back to back in runs of 40, two ports | 469 | 469 | 1.000 over the 40 aged rounds | 64 / 60.0 | 0 | pass |
| `make top-stress_enable_edge` | 70 bytes back to back, four ports | 414 | 119 | 0.974 | 134 / 121.0 | 0 | fails, listed |
| `make top-stress_udp_port_edge` | 70 bytes back to back, four ports | 414 | 114 | 0.961 | 174 / 138.8 | 0 | fails, listed |
| `make top-stress_line_pace` | 98 bytes back to back, four ports, one line, 16 members a round | 543 | 121 | 0.042 | 371 / 267.1 | 895 | fails, listed |
| `make top-stress_group_order` | 98 to 466 bytes at random gaps, four ports, four jobs of 16 members | about 443, limited by the bus | 244 to 249 | 0.045 | 265 / 187.5 | 2,097 | fails, listed |

The `rate_` tests pace each port from a byte credit at exactly 400 Gb/s.
`rate_line_pace` sends one BF16 element a frame to one job whose four members
sit one on each port, so every round's four contributions meet on one line.
`rate_group_order` sends the jobs and ranks of `stress_group_order` in a
random order within each chunk, and its ranks never wait for a result. Each
of the sixteen ranks of `stress_line_pace` queues a 98-byte frame on its port
in every cycle, so each port offers one frame a cycle. The ranks of
`stress_group_order` offer more than the bus carries, so each port sends back
to back at one beat a cycle less its 10 % beat gaps, until a rank waits for
the result three chunks back.

`make unit-acc_pace` drives the accumulator alone with 64 FP32 contributions
of one line (322-byte frames on the wire) in 19 port mixes. Each port offers
a frame every two cycles while its payload buffer has room (787 Gb/s, above
its bus), and admission takes one a cycle in all, 393 Gb/s a port when four
ports share it. Every round is bit-exact. The line takes an update every five
cycles, and from the last work item to the round done takes 61 cycles with
all four ports at 16 contributions and 145 cycles when one port sends most of
them, against a bound of 46. From the admission of the last contribution to
the first result beat, with the result port's 7 cycles added, that is 79 to
182 cycles. The unit test has no `tlast`, and the latency from the last beat
is at least that (target 64).

## Known issues

This is release 1.0. The block has every feature of the specification and no
known data corruption or hang. It does not pass every sign-off check of the
requirement. The layout (`make pnr`) and the gate-level Verilator run are missed. The latency and idle-cycle targets are missed in the
cases below. Each item gives its best figure and reason.

- `make pnr` fails. The block is laid out unit by unit (see Building and testing), and
  the last run, stopped before its end and made on an earlier form of the
  unit netlists, passed 32 of the 86 units (see Layout results). The RAM
  wrappers, whose macros are nearly all of the unit, have not been laid out
  cleanly: with packed rows they congest, and on the even grid the one tried
  still failed in detailed route. `bbk_acc_tree_slice` misses hold at the fast
  corner. The large units (`bbk_acc_plan` 54,037 cells, `bbk_egress_drr`
  52,544, `bbk_job_table` 36,686, `bbk_reconfig` 30,531) have not finished a
  layout. The whole block in one layout (about 1.1 million cells and 617
  macros) is out of reach here, and its macro placement failed in the first
  accumulator bank.
- `make gate` runs the synthesized netlist of the layout config. Icarus from X passes: every control output is known
  in each of the 400 cycles after reset (4,070 checks, 11 minutes, 10.9 GB).
  The Verilator run of `fp32_single_port` on that netlist has not built in two
  attempts. A flat build stayed in Verilator at 8 GB until its one-hour limit,
  and Verilator needs about 28 KB a netlist cell, so the 1.1 million cells
  need more memory than the machine has. Hierarchical builds of one block a
  netlist module passed 12 GB within three minutes, because the parent process
  holds the whole netlist while the blocks build. The gate build now runs
  under a memory cap (`GATE_MEMORY_KB`, 11 GB), so it fails alone. The
  specification gives no reset length, and the gate testbench holds reset for
  eight cycles, as the top-level testbench does.
- Every buffer frame is a build context, so a completing round is built direct
  whenever its port has a free frame 19 cycles after the round's first issue,
  and single-member jobs offered 400 Gb/s a port by one or two ports get every
  result within 53 cycles of its contribution's last beat (the `rate_` tests).
  With four ports the wait for admission comes first (see below). A port whose
  results arrive faster than its bus carries them still queues rounds, and its
  frames are then re-read from the copies. The re-reads share the bank slots
  with issue, and while contributions issue in most cycles a port's owned
  requests alternate about 12 cycles refused and 12 granted, so its 16 frames
  sit pinned or waiting for a pin and the port idles:
  `make top-drain_two_jobs` 109 idle cycles at its listed seed (62 before the
  result port wrote its per-frame state a cycle after a take) and 84 to 109 at
  others, so that a result waits up to 110 cycles from its last beat (seeds 1
  to 19 by `dv/top/run.py`, against 64), `make top-drain_overload` 140 at its listed seed (154 before that change, 91 on
  one port whose one-line rounds all read bank 0, which it owns one cycle in
  four), and `make top-drr_tiny_quanta` 2 (design review D12). A round that
  starts without its port's direct channel makes no frame request and is
  queued at its round done record, which leaves 3 idle cycles in
  `drain_overload`. A rule that keeps a granted owned request's bank reserved,
  and a design in which a refused round asks again and re-reads each line once
  it is final, were drafted and are not in this release. A run of one-beat
  re-read results needs 20 buffer frames against 16, so the port idles 4
  cycles in 20.
- Admission takes one frame a cycle over all ports, as the specification
  states. Ports that together offer more keep the frames in their buffers
  until `s_axis_tready` falls, and the latency counts that wait. The target
  is missed in the tests below, although in all but `drain_overload`, whose
  results also overload their egress port, every result leaves within 61
  cycles of its admission. The wait reaches 123 to 124 cycles once the
  buffers are full and grows no further, because the full buffers hold the
  ports off. In `frames_admission_rate` a round holds 64 frames and each rank
  waits for the round's result, so the last frame waits 33 cycles. The worst
  latency from the last beat, measured with the make target at the listed
  seed and with `dv/top/run.py` at seeds 1 to 9, is the same or within 2
  cycles at every seed:

  | Test | Offered | Worst latency from the last beat (cycles) | From admission (cycles) |
  |---|---|---|---|
  | `make top-rate_beat_four_ports` | 128-byte frames at 400 Gb/s on four ports, 2.35 frames a cycle | 128 | 45 |
  | `make top-rate_line_four_ports` | 194-byte frames at 400 Gb/s on four ports, 1.62 frames a cycle | 86 | 45 |
  | `make top-rate_line_pace` | 68-byte frames at 400 Gb/s on four ports to one line, 3.95 frames a cycle | 136 | 52 |
  | `make top-stress_enable_edge` | 70-byte frames back to back on four ports, 414 Gb/s a port | 134 | 45 |
  | `make top-stress_udp_port_edge` | 70-byte frames back to back on four ports, 414 Gb/s a port | 174 | 50 |
  | `make top-frames_admission_rate` | 250-byte frames back to back on four ports, 621 Gb/s a port, 64 a round | 94 | 61 |
  | `make top-drain_overload` | one-beat contributions at one frame a cycle over four ports, two-beat results to port 3 | 222 | 98 |

- Two tests pass at their listed seeds and fail at others, found by runs of
  `dv/top/run.py` at seeds 1 to 5, and are not traced. `stress_reconfig_running`
  misses the latency target at seeds 1 to 3: at seed 1 job 3 (BF16 sum of 512
  elements, eight members, port 3) gives 79 cycles from the last beat on every
  round and the testbench counts 3,620 idle cycles, at seed 2 job 3 (FP32
  minimum of 32 elements) gives 77, and at seed 3 the job that changes gives
  79. `reconfig_commit_in_flight` fails its own stimulus check at seeds 3 and
  5, because the model predicts no replays of the epoch 1 chunks, so those
  draws do not make the case that the test is for.
- A request for a frame from a job that is backlogged on its port while
  another class is backlogged there gets no grant, so frames taken outside
  the scheduler keep the share bound (`make unit-egress_share`, design review
  F13). A job that is not backlogged can still take every frame but the last
  while another class waits, which the specification allows.
- One accumulator line takes one add every five cycles (the ALU's latency,
  with its output fed straight back), and a group takes at most one frame a
  port. A round of four members, one on each port, keeps pace with four ports
  at 400 Gb/s of 68-byte frames although most of its rounds form four groups
  (`make top-rate_line_pace`, 52 cycles worst from admission). Four ports at
  16 two-beat contributions each, aligned to the windows, also leave every
  result within 61 cycles of admission (`make top-frames_admission_rate`).
  Both miss the latency target only by the wait for admission (see above). A
  round with several contributions a port, or whose ports are out of phase
  with the windows, forms more groups and falls behind, at the port rate as
  well as above it (design review G2 and G3):
  - `make top-rate_group_order`, 400 Gb/s a port of 98-byte to 466-byte frames
    to four jobs of 16 members, ten chunks: at most 223 cycles latency from
    the last beat (191 to 223 a seed, 101 to 202 from admission), 737 idle
    egress cycles at the listed seed (272 to 1,714 a seed), and a job's rounds
    53 to 98 cycles apart. The ports take 292 to 298 Gb/s, so their buffers
    fill and hold them off, and the latency rises over the first five chunks
    to at most 213 cycles and then by a few cycles a chunk.
  - `make top-stress_group_order`, the same jobs at about 443 Gb/s a port (back
    to back with 10 % beat gaps, until ranks wait for results), ten chunks: at
    most 299 cycles latency from the last beat (221 to 299 a seed, 173 to 296
    from admission), 2,097 idle egress cycles at the listed seed (1,510 to
    2,807 a seed), and a job's rounds 43 to 127 cycles apart. Each rank waits
    for the result three chunks back, so at most three rounds of a job are
    open.
  - `make top-stress_line_pace`, 543 Gb/s a port of 98-byte frames back to back
    to one line, 16 members a round, 48 rounds: from round 10 the rounds leave
    16 to 31 cycles apart (26 at the median) instead of 16, the ports take
    `tlast` beats at 0.74 frames a cycle in all once their buffers are full
    (100 Gb/s a port, against 136 Gb/s at one frame a cycle), and the latency
    from the last beat rises about 10 cycles a round to at most 374 cycles
    (370 to 374 a seed, 335 to 341 from admission). It stops rising near round
    28, when the full buffers hold the ranks off, and falls to 324 to 338 in
    the last rounds.
  - `make unit-acc_pace`, 787 Gb/s a port of 322-byte frames, one every two
    cycles while the payload buffer has room, admitted at one a cycle in all
    (393 Gb/s a port with four ports): 61 to 145 cycles from the last work
    item to round done against 46, and 79 to 182 cycles from admission to the
    first result beat, so at least that from the last beat, against 64.

  The top-level figures above are the worst of 30 seeds for the group order
  tests and of 15 for `stress_line_pace`, each run by its make target at the
  listed seed and by `dv/top/run.py` at seeds 1 to 29 or 1 to 14.

  A design with windows of admission cycles, groups of up to five frames from
  any ports and a five-leaf pre-add tree was reviewed (G10 to G14) and is not
  built. It adds 64 lane ALUs and about 282,000 flops at full size, and even
  so a round whose members wait on one port's payload reads misses 64 cycles
  (G13, 65 to 94 cycles), which needs a wider payload read.
- The engine's source addresses and UDP port are read at more than one stage
  of a frame's build, so software must change them only while no frame is
  sent, as the specification says. The block does not enforce it.
- The counter unit keeps 13 of its 14 banks in flops (about 20,000 bits),
  because the RAM wrapper maps only arrays over 4,096 bits to macros.
- The message model leaves out slot ranges above one, quota changes, teardown,
  sequence wrap and several jobs on one slot.
- A round done record that finds both generations of its slot held by jobs
  that have lost the slot is parked until one clears (design review D13). A
  parked record is injected only in a cycle without a round done record of its
  port and never while a purge runs, so a port that receives a record in every
  cycle holds it back, as it holds back a reply. While anything is parked on a
  port its idle bypass is off, so a result there takes the queued path. Found
  by reasoning, not tested.
- A port held while one slot completes several rounds in quick succession,
  then released soon after the last of them is decided, sends an older round
  beside the newest one and counts one discard too few (`make
  top-rewrite_held_slot` and `top-small-rewrite_held_slot`, rounds 2 and 3 of
  four sent). A release 100 cycles or more after the last decision sends only
  the newest round. Not diagnosed in the RTL.
- A spent reply of a torn-down job behind a live reply in the reply queue
  leaves, and returns its pool entry, only after the live reply, which waits
  for a cycle without an arriving record. While a port receives a record in
  every cycle such entries stay in use after the teardown.
- With the unit testbench's models of the tracker's check channel and the
  accumulator's re-reads stalling at random (check not ready one time in four,
  answers two to five cycles late, re-reads refused one time in three), a port
  that sends 24 one-beat results and 24 NACKs back to back loses one beat at
  most seeds, because no frame is complete in that cycle. `make
  unit-egress_burst` therefore runs its back-to-back check with the models
  answering at once, and `make unit-egress` keeps the stalls and checks only
  that an offer is made in every cycle in which the builder can take one.
- The scheduler's discard queue has four entries and is emptied only in cycles
  without a discard from the builder. The discards of arriving records (a
  newer round that takes a waiting frame's place, a record of a job tearing
  down) are pushed without waiting, so a builder that discards in every cycle
  while such records arrive in every cycle would overflow the queue after four
  and lose `DISCARDS` counts. `make unit-egress_purge_random` reaches it
  (three builder discards in a row beside a rewrite in every cycle) with a
  tracker model that moves slots between jobs about every ten rounds, faster
  than a MODIFY and its `TIMEOUT` allow, and the case has not been shown with
  traffic that the top level can receive. Parked record injections wait for
  room (design review D15).
- Teardowns run one at a time, and each purge takes about 1.7 cycles for every
  waiting frame of its job on the port where it has the most. The last of many
  TEARDOWN commands written back to back therefore waits for the purges of all
  the jobs before it. With all four egress ports held, 4,442 frames waiting
  and each of 63 jobs' frames on one port, 18 of the 63 teardowns miss the
  4,096-cycle bound and the worst ends 6,265 cycles after its own command
  (`make top-teardown_ports_full`). With two ports held and 5,292 frames of 63
  jobs the worst is 3,361 cycles (`make top-teardown_many_jobs`). Purging
  several jobs at once would be needed and is not built.
- The E1 discard events of a torn-down job go through the discard queue, which
  drains only in cycles without a builder discard. A purge with nothing to walk
  ends four cycles after it starts, so while the builder discards in every
  cycle such an event could reach `DISCARDS` after `TEARDOWN_DONE`. Found by
  review, not shown.
