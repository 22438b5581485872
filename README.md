# Vagos-MTP

Vagos-MTP is a fixed-latency level-0 muon trigger processor for one half of a
five-station pad detector, written in SystemVerilog for a 400 MHz clock in
ASAP7. Every 25 ns crossing it aligns 56 section links, identifies up to 12
muon candidates among 224 M3 seed sectors, requests their pad maps from the
front end, tracks them in eight engines and sends one 32-bit decision word
exactly L cycles after the crossing was aligned.

```
 section lanes (56)                                   request lanes (8)
 ------------------> [align] --> [ident] --> [dispatch] ----------------->
                        |                      |   |
                        |                      v   |    reply lanes (8)
                        |                   [gather] <--------------------
                        |                      |
                        |                      v
                        |               [track pool x8 + pT table]
                        v                      |
 decision word  <---- [decision ring] <--------+
 APB4 <-----------> [regs] [spy]
```

## Features

- Alignment of 56 lanes in 16-deep FIFOs with the sync-flag check, recovery
  and restart of the specification.
- Identification by 28 evaluators over eight phases, fourfold or threefold
  coincidence, up to 12 candidates per crossing.
- Dispatch with duplicate request removal and M1 window extrapolation,
  gathering with reply pairing and fan-out.
- Eight tracking engines with a shared, double-banked pT table.
- Decision ring of 128 crossings that sends every word exactly at t + L.
- APB4 register file with shadowed run-time modes, spy and pattern injection.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, word formats, registers and algorithm |
| doc/microarchitecture.rst | units and internal interfaces |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/verification.rst | test plan |
| tools/README.rst | tools behind the make targets |

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator -Wall, slang and Verible on the shipped RTL),
`test` (unit and top-level cocotb tests on the simulator), `elab` (structural
checks for latches, loops, undriven and multiply driven nets), `formal`
(SymbiYosys proofs), `mutants` (the deliberate test bugs of `dv/mutants/`,
each applied to a copy of the RTL) and `coverage` (line and branch coverage
with the same testbenches under Verilator). `make synth` synthesizes the whole
design at the slow corner and is not part of CI. The tools behind each target
are listed in tools/README.rst.

## Layout

`make pnr` places and routes the design unit by unit, because the whole design
holds about 480,000 cells (`make synth`) and a block past 40,000 cells must be
laid out at a reduced size or in parts. Each unit top is synthesized alone,
placed and routed from one configuration (syn/config.mk) and one constraint
file (syn/vmt_top.sdc) at 2,500 ps, timed at the slow (WC) and fast (BC)
corners, and its routed netlist is proved equal to its RTL from reset. The
units run one after another, and `make pnr` fails if any of them has negative
slack, an unrouted net, a DRC violation or a failed proof.

The tracking pool is laid out with two of its eight engines (`ENGINES = 2`),
which keeps one pT table copy and the arbitration between engines. The
alignment, identification, dispatch and gathering units are past 40,000 cells
but have no parameter that reduces them, so they are laid out at full size.

The cell count of each unit after its own synthesis, as laid out, is given
below (`make pnr`).

| Unit | Parameters | Cells after synthesis |
|---|---|---|
| vmt_align | full size | 77,694 |
| vmt_ident | full size | 185,988 |
| vmt_dispatch | full size | 69,603 |
| vmt_gather | full size | 58,942 |
| vmt_track_pool | ENGINES = 2 | 27,627 |
| vmt_decision | full size | 25,905 |
| vmt_regs | full size | 4,005 |
| vmt_spy | full size | 11,658 |

Port delays are given against a virtual clock that the router aligns with the
clock tree of the unit, because at the top the registers on the far side of
each port hang on the same tree. The top level itself, which holds the reset
synchronizer, the cycle stamp and the wiring between units, is not laid out.
The reset input of a unit is therefore not timed, since its release comes from
that synchronizer.

## Measured results

Every figure below was measured by the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Spread of the decision latency over 20,000 random crossings, L = 80 | 0 cycles | 0 cycles, 20,000 words | `make test` (test_target1_latency_80) |
| Spread of the decision latency over 20,000 random crossings, L = 200 | 0 cycles | 0 cycles, 20,000 words | `make test` (test_target1_latency_200) |
| Timeouts at L = 200 with 12 worst-case candidates behind a 24-cycle round trip, 20,000 crossings of target-2 traffic | 0 | 0 TIMEOUT and 0 BUSY in 1,519 worst-case crossings | `make test` (test_target2_no_timeout) |
| Flag mismatches reported in their own crossing's word | all | 56 of 56 | `make test` (test_target3_flag_mismatch_and_recovery) |
| Crossings lost per recovery | at most 128 | at most 127, mean 68.9 | `make test` (test_target3_flag_mismatch_and_recovery) |
| Engine load to result, 16 M3 pads hit and every station full | at most 40 cycles | 38 to 39 cycles | `make test` (unit/track test_worst_case) |
| Slack at 2,500 ps, slow corner, layout estimate after repair | not negative | +8 ps | `make synth` |
| Worst slack at 2,500 ps, ideal clock, before repair | | −1,027 ps (pT table write fan-out), align −343 ps, regs −153 ps | `make synth` |
| Cells, registers, area | | 479,334 cells, 99,651 registers, 84,013 um2 | `make synth` |
| Decision ring and abort path at four slots | proved | proved unbounded (k-induction) | `make formal` |
| Line coverage of rtl/ under Verilator, same testbenches | 90 % | 95.9 % (463 of 483), no exclusions | `make coverage` |
| Branch coverage of rtl/ under Verilator, same testbenches | 90 % | 98.1 % (575 of 586), no exclusions | `make coverage` |
| Mutants killed of 30 | 30, at most two waived | 29 killed, 1 waived (M19, proved equivalent) | `make mutants`, `make formal` |

## Known issues

| Issue | Reason |
|---|---|
| A single duplicated word on a lane 15 crossings ahead can cost up to 141 crossings | the lane FIFO is full at that skew, so the extra word overflows it and the next common marker is lost; the bound of 128 holds within 140 cycles of skew |
| Two faults can restart a lane misaligned | a false marker with the restart parity met while hunting is accepted, and the error is seen about 128 crossings later |
| Place and route, equivalence of the netlist and the gate-level test have not been run | `make pnr` is not built yet |
| The routed alignment netlist is not proved equal to its RTL (`make pnr`) | the equivalence checker ends undecided, with and without the reset named (2,833 s budget used); synthesis drops the top bit of the restart wait counter and merges status bits, and no relation between the registers was found |
| Slack before repair is negative | synthesis meets 2,500 ps only by its layout estimate; the pT write fan-out, the alignment pop decision across 56 lanes and the engine's M2-to-M1 stage are the deepest paths and are not yet pipelined further |
| The neighbour configuration banks are flop arrays inside the evaluators rather than behind the RAM wrapper | each bank is 896 bits, read once per cycle and written only while idle |
| Coverage gaps in the register file | ERR clear, IRQ_EN, HALF, LANE_ERR and NOT_READY reads, counter clears and saturation are not exercised at the top level (register file 85.4 % of lines) |
