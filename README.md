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
               egress (schedulers, result builders, egress buffers) -> m_axis[0..3]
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

Not measured yet.

## Known issues

See the list below.
