# Vagos-MTP

Release 1.0. Its sign-off misses are listed under Known issues.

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
- Pipelined for 2,500 ps at the slow corner, with every output port driven
  from a flop.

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
with the same testbenches under Verilator). The release checks run outside CI:
`make synth` synthesizes the whole design at the slow corner and fails on any
negative slack before repair, `make gl-top` and `make gl-reset` simulate the
synthesized netlist, and `make pnr` lays out and proves every unit. The tools
behind each target are listed in tools/README.rst.

## Layout

`make pnr` places and routes the design unit by unit, because the whole design
holds about 510,000 cells (`make synth`) and a block past 40,000 cells must be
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
| Flag faults reported in their own crossing's word, 140 and 150 cycles of lane skew | all | 41 of 41 and 36 of 36 | `make test` (test_target3_flag_mismatch_and_recovery, test_target3_full_skew) |
| Crossings lost per fault over 20,000 random crossings, 140 and 150 cycles of lane skew | at most 128 | at most 127 (mean 69.3) and at most 126 (mean 67.2) | `make test` (same tests) |
| Crossings lost by one duplicated word on a lane holding 16 words at a pop (150 cycles of skew) | at most 128 | up to 142 (known issue) | `make test` (test_dup_lead_lane_steady_jitter) |
| Engine load to result, 16 M3 pads hit and every station full | at most 40 cycles | 39 to 40 cycles | `make test` (unit/track test_worst_case) |
| Worst slack at 2,500 ps, slow corner, ideal clock, before repair, and total negative slack | not negative | +6.7 ps (gatherer slot pick), every unit positive, 0 ps total negative slack over 130,019 endpoints | `make synth` |
| Slack at 2,500 ps, slow corner, layout estimate after repair | not negative | +12 ps | `make synth` |
| Cells, registers, area | | 508,898 cells, 110,836 registers, 88,820 um2 | `make synth` |
| Synthesized netlist against the model, 50 random crossings from unknown state | pass | pass, 64 words, 6,752 cycles | `make gl-top` |
| Control outputs known after reset from unknown state, 2,000 cycles | all known | all known, 6 APB transfers | `make gl-reset` |
| Decision ring and abort path at four slots | proved | proved unbounded (k-induction) | `make formal` |
| Line coverage of rtl/ under Verilator, same testbenches | 90 % | 98.8 % (488 of 494), no exclusions | `make coverage` |
| Branch coverage of rtl/ under Verilator, same testbenches | 90 % | 99.2 % (645 of 650), no exclusions | `make coverage` |
| Mutants killed of 30 | 30, at most two waived | 28 killed, 2 waived (M19 and M33, each proved equivalent) | `make mutants`, `make formal` |

The layout of each unit is given below (`make pnr`). Setup slack is taken at
the slow corner (WC) and hold slack at both corners, after routing, at
2,500 ps. Every net is routed in every unit.

| Unit | Parameters | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Hold BC (ps) | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|
| vmt_regs | full size | 5,001 | 793 | +1,361.6 | +31.9 | +19.7 | 0 | proved |
| vmt_spy | full size | 19,431 | 8,686 | +1,114.3 | +29.2 | +16.8 | 0 | proved |
| vmt_decision | full size | 29,208 | 4,438 | +1,035.8 | +33.4 | +14.7 | 0 | proved |
| vmt_track_pool | ENGINES = 2 | 30,504 | 6,837 | +1,191.4 | +27.5 | +7.2 | 0 | proved |
| vmt_gather | full size | 67,759 | 9,614 | +759.1 | +32.3 | +13.8 | 0 | proved |
| vmt_align | full size | 97,816 | 12,839 | +736.2 | +27.5 | +10.7 | 0 | undecided (known issue) |
| vmt_dispatch | full size | 79,287 | 15,057 | +1,161.9 | +20.8 | +16.0 | 0 | proved |
| vmt_ident | full size | 220,394 | 30,212 | +1,186.1 | +17.3 | +11.2 | 0 | proved |

Cells are counted after layout, without fill and tap cells. The register file
and the tracking pool were laid out again after their last RTL change. The
RTL of the other six units has not changed since their layout.

## Known issues

| Issue | Reason |
|---|---|
| One duplicated word on a lane that holds 16 words at a pop can cost up to 143 crossings (142 measured), against the bound of 128 | beyond 140 cycles of skew the extra word overflows the 16-deep FIFO and destroys a real word up to 15 crossings ahead of the error pop, so the restart can miss that lane's marker (section 4.3 of the interface datasheet). test_dup_lead_lane and test_dup_lead_lane_steady_jitter fail for this reason and are listed in dv/known_issues.txt |
| Two faults can restart a lane misaligned | a false marker with the restart parity met while hunting is accepted, and the two sync flags show the error only about 128 crossings later. This is a limit of the flag scheme of the reference documents, stated in section 4.3 |
| The routed alignment netlist is not proved equal to its RTL, so `make pnr` exits 1 | the equivalence checker ends undecided (exit 2) after two attempts, the second with the reset named and its 2,833 s budget used. Synthesis drops the top bit of the restart wait counter and merges status bits, and the checker found no relation between the registers. The other seven units are proved |
| The tracking pool is laid out with two of its eight engines | the unit is past 40,000 cells at full size, and ENGINES is the parameter that reduces it. The top level, which only wires the units, the reset synchronizer and the cycle stamp, is not laid out |
| The gate-level test runs 50 crossings | the simulator runs the netlist at 2 to 6 cycles per second with the testbench attached, so a longer run takes hours |
| Slack before repair is thin on the gatherer's slot pick | it moves by up to 400 ps between synthesis runs of unchanged logic, because high-fanout nets are not buffered before repair |
| The counter saturation of the 32-bit event counters is not reached at the top level | it is tested in the counter unit bench at 12 bits, and that bench is not part of the coverage run, so two lines of vmt_regs_counter count as uncovered |
