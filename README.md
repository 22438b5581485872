# Vagos-MTP

The repository holds three blocks, each usable alone: the muon processor
(Vagos-MTP, top `vmt_top`, release 1.0), the calorimeter clustering and jet
trigger (Vagos-CJT, top `vmt_cal_top`) and the pixel readout
hit buffering and trigger matching (Vagos-PXR, top `vmt_pix_top`, first
build). The two companion blocks are described in their own sections below.
Their sign-off misses are listed under Known issues.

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
each applied to a copy of the RTL and run as a job of its own against the one
test case that kills it) and `coverage` (line, branch and cover-point
coverage with the same testbenches under Verilator) for the muon processor, `cal-ci`
for the calorimeter trigger and `pix-ci` for the pixel readout (sections
below). Every simulation writes its wall time beside its result, and the
job times of one CI run are tabulated in doc/verification.rst. On a clean
clone with an empty HOME, `.ci/run` pinned to two cores (`taskset -c 0,1`,
so `make -j2 ci`) passed in 3,759 s, about 63 minutes, for all three blocks
(`make ci-times`). The release checks run
outside CI:
`make synth` synthesizes the whole design at the slow corner and fails on any
negative slack before repair, `make gl-top` and `make gl-reset` simulate the
synthesized netlist, and `make pnr` lays out and proves every unit. The tools
behind each target are listed in tools/README.rst.

## Layout

`make pnr` places and routes the design unit by unit, because the whole design
holds about 514,000 cells (`make synth`) and a block past 40,000 cells must be
laid out at a reduced size or in parts. Each unit top is synthesized alone,
placed and routed from one configuration (syn/config.mk) and the constraint
files syn/vmt_top.sdc and syn/vmt_reset.sdc at 2,500 ps, timed at the slow
(WC) and fast (BC) corners, and its routed netlist is proved equal to its RTL
from reset. The
units run one after another, and `make pnr` fails if any of them has negative
slack, an unrouted net, a DRC violation or a failed proof.

The tracking pool is laid out with two of its eight engines (`ENGINES = 2`),
which keeps one pT table copy and the arbitration between engines. The
alignment, identification, dispatch and gathering units are past 40,000 cells
but have no parameter that reduces them, so they are laid out at full size.

The alignment unit is proved in parts, because its flat routed netlist did
not give the equivalence checker an answer within its budget. Its lane FIFO
(vmt_lane_fifo) is synthesized once with the ports of its text, and the
flow keeps that module in the routed netlist and lays out all 56 copies
alike, so the routed netlist holds it once. Two proofs are then run on the
same routed netlist, both from reset. The first proves the supervisor at full
size (vmt_align with its 56 lane FIFOs as black boxes, compared at their
pins) against the RTL of vmt_align with the same boxes. The second proves
the routed lane FIFO module against the RTL of vmt_lane_fifo. Every lane FIFO
instance of the routed netlist is that module, so the two proofs together
cover the unit. The other seven units are proved as one netlist each.

The cell count of each unit after its own synthesis, as laid out, is given
below (`make pnr`).

| Unit | Parameters | Cells after synthesis |
|---|---|---|
| vmt_align | full size, lane FIFO kept as a module | 76,006 |
| vmt_ident | full size | 185,988 |
| vmt_dispatch | full size | 69,603 |
| vmt_gather | full size | 58,942 |
| vmt_track_pool | ENGINES = 2 | 28,269 |
| vmt_decision | full size | 25,905 |
| vmt_regs | full size | 4,023 |
| vmt_spy | full size | 11,658 |

Port delays are given against a virtual clock that the router aligns with the
clock tree of the unit, because at the top the registers on the far side of
each port hang on the same tree. The top level itself, which holds the reset
synchronizer, the cycle stamp and the wiring between units, is not laid out.

The reset input of a unit carries the synchronized release, which must reach
every asynchronous-reset flop of the unit within one cycle. In the unit
layouts rst_n is therefore given an input delay as from the synchronizer flop
(100 ps late, 40 ps early) by syn/vmt_reset.sdc, which the flow reads before
clock tree synthesis. Placement buffers the reset net, and the repairs after
clock tree synthesis size that tree for recovery and removal, which are
checked at both corners. Synthesis and placement time data pins only, because
the reset net is not buffered before then. The only exception on rst_n is the
false path at the top, where the asynchronous assertion enters the
synchronizer.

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
| Worst slack at 2,500 ps, slow corner, ideal clock, before repair, and total negative slack | not negative | +109.6 ps (u_dispatch.abort_id_s1 into the top-two sort of a tracking engine) over all 130,672 endpoints without a waiver, total negative slack 0 ps | `make synth` |
| Slack at 2,500 ps, slow corner, layout estimate after repair | not negative | +42 ps | `make synth` |
| Cells, registers, area | | 514,031 cells, 111,498 registers, 89,393 um2 | `make synth` |
| Synthesized netlist against the model, 50 random crossings from unknown state | pass | pass, 64 words, 6,752 cycles | `make gl-top` |
| Control outputs known after reset from unknown state, 2,000 cycles | all known | all known, 6 APB transfers | `make gl-reset` |
| Decision ring and abort path at four slots | proved | proved unbounded (k-induction) | `make formal` |
| Line coverage of rtl/ under Verilator, same testbenches | 90 % | 98.8 % (495 of 501), no exclusions | `make coverage` |
| Branch coverage of rtl/ under Verilator, same testbenches | 90 % | 99.2 % (647 of 652), no exclusions | `make coverage` |
| Cover points of the test plan hit, as cover properties of the bound checkers | all of the test plan's | 76 of 76 | `make coverage` |
| Mutants killed of 30 | 30, at most two waived | 28 killed, 2 waived (M19 and M33, each proved equivalent) | `make mutants`, `make formal` |

The layout of each unit is given below (`make pnr`). Every slack is taken
after routing at 2,500 ps, at the slow (WC) and the fast (BC) corner. The
recovery and removal slack is that of the worst path from rst_n to an
asynchronous reset pin. Every net is routed in every unit.

| Unit | Parameters | Cells | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Recovery WC (ps) | Recovery BC (ps) | Removal WC (ps) | Removal BC (ps) | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| vmt_regs | full size | 5,012 | 793 | +1,356.3 | +1,603.4 | +30.4 | +19.5 | +1,895.3 | +2,072.3 | +41.1 | +60.4 | 0 | proved |
| vmt_spy | full size | 20,903 | 8,819 | +1,053.9 | +1,201.9 | +25.8 | +15.4 | +1,360.4 | +1,770.1 | +45.8 | +72.6 | 0 | proved |
| vmt_decision | full size | 29,213 | 4,441 | +1,039.7 | +1,423.3 | +27.1 | +14.7 | +1,513.8 | +1,851.0 | +88.1 | +91.7 | 0 | proved |
| vmt_track_pool | ENGINES = 2 | 31,278 | 6,987 | +1,180.7 | +1,513.2 | +24.2 | +3.0 | +1,862.8 | +2,036.8 | +47.5 | +66.4 | 0 | proved |
| vmt_gather | full size | 67,738 | 9,599 | +806.1 | +1,079.5 | +27.8 | +13.9 | +1,459.0 | +1,811.5 | +46.2 | +75.3 | 0 | proved |
| vmt_align | full size, proved in parts | 124,017 | 15,114 | +470.9 | +908.4 | +35.5 | +18.8 | +1,069.5 | +1,581.4 | +82.8 | +100.7 | 0 | proved in parts |
| vmt_dispatch | full size | 77,469 | 14,939 | +1,162.2 | +1,477.5 | +18.1 | +16.0 | +1,442.5 | +1,821.9 | +83.9 | +83.3 | 0 | proved |
| vmt_ident | full size | 220,108 | 30,206 | +1,217.6 | +1,420.5 | +16.8 | +11.2 | +1,382.3 | +1,737.1 | +126.8 | +140.9 | 0 | proved |

Cells are counted after layout, without fill and tap cells. Every unit was
laid out from its current RTL. A second hold repair with a larger
buffer budget was added to the flow after the layouts of five of the units,
so only vmt_regs (same figures as before), vmt_track_pool and vmt_align were
laid out with it. The
alignment unit holds more cells and area than its flat layout (98,554 cells,
12,892 um2, `make pnr-align` without parts), because every copy of its lane
FIFO takes the buffers and sizes that the worst copy needs.

## Known issues

| Issue | Reason |
|---|---|
| One duplicated word on a lane that holds 16 words at a pop can cost up to 143 crossings (142 measured), against the bound of 128 | beyond 140 cycles of skew the extra word overflows the 16-deep FIFO and destroys a real word up to 15 crossings ahead of the error pop, so the restart can miss that lane's marker (section 4.3 of the interface datasheet). test_dup_lead_lane and test_dup_lead_lane_steady_jitter fail for this reason and are listed in dv/known_issues.txt |
| Two faults can restart a lane misaligned | a false marker with the restart parity met while hunting is accepted, and the two sync flags show the error only about 128 crossings later. This is a limit of the flag scheme of the reference documents, stated in section 4.3 |
| The alignment unit is proved in parts, not as one routed netlist | the flat routed netlist ended undecided (exit 2) after 2,858 s, when its search for a relation between the registers used up its share of the 3,600 s budget, with the wait counter and the status word already reduced to the state they need. The parts proof relies on every lane FIFO instance of the routed netlist being the one shared module, and the shared layout takes 24 % more cells and 14 % more area than the flat one |
| The tracking pool is laid out with two of its eight engines | the unit is past 40,000 cells at full size, and ENGINES is the parameter that reduces it. The top level, which only wires the units, the reset synchronizer and the cycle stamp, is not laid out |
| The gate-level test runs 50 crossings | the simulator runs the netlist at 2 to 6 cycles per second with the testbench attached, so a longer run takes hours |
| The counter saturation of the 32-bit event counters is not reached at the top level | it is tested in the counter unit bench at 12 bits, and that bench is not part of the coverage run, so two lines of vmt_regs_counter count as uncovered |
| The reference model does not follow five rules of the interface datasheet | it does not model BUSY, refuses no static-table write set up in the cycle in which the last word leaves or the cycle after and no pT write set up in the cycle in which the last word of the standby pT bank leaves, leaves queued and presented requests out of IDLE, and counts a LATE reply in the cycle of the reply rather than three cycles later (sections 6.3, 10.1, 10.6 and 10.7). The tests avoid these cases, so none of them is checked against the model, and the design's behaviour in each was measured only by directed simulations outside the test suite |
| STATUS.IDLE comes a cycle late after ENABLE is cleared while hunting or in the restart wait | section 10.1 sets IDLE from a + 2 when ENABLE is cleared in access cycle a while reading has stopped, but vmt_regs forms it from the alignment unit's registered HUNTING flag, which follows ENABLE a cycle later. A HALF or static table write set up in a + 2 then ends with PSLVERR, and one set up in a + 3 is accepted. This was seen in a directed simulation outside the test suite, and no test covers it |
| A COMMIT written with ENABLE clear in the restart wait applies a cycle after the model | the design applies it in a + 2 and the model in a + 1. Section 11 applies it by the rule for stopped reading once the wait has ended, and section 4.5 does not fix whether the wait ends in a + 1 or a + 2, so the datasheet must decide first. This was seen in a directed simulation outside the test suite, and no test covers it |
| The reference model departs from the datasheet at three more edges | it accepts a HALF or static table write set up in cycle a + 1 after ENABLE is cleared in access cycle a while hunting, which section 10.1 refuses until a + 2, it accepts a shadow write set up in cycle a + 1 after a COMMIT written in access cycle a while reading is stopped, which section 10.6 and the design refuse because COMMIT_PENDING is set in that setup cycle, and it adds nothing to CNT_LOST when the cycle in which an ENABLE clear takes effect during a recovery falls a multiple of ten cycles after the error pop, which section 10.3 counts. The first two were seen in a directed simulation outside the test suite and the third was found by reading the model. No test covers any of them |

## Calorimeter trigger (Vagos-CJT)

Vagos-CJT is a level-1 calorimeter clustering and jet trigger for one trigger
region of 16 by 16 towers, with a halo of four towers from the neighbouring
regions. Every 25 ns crossing it aligns 36 tower lanes, finds e/γ clusters
and jets, keeps the four largest of each, forms the total ET, HT and the
missing energy components, and sends a frame of six 64-bit beats that starts
exactly L cycles after the crossing was aligned. It builds from its own file
list (rtl/cal/vmt_cal_top.f) and shares only the reset synchronizer and the
RAM wrapper with the muon processor.

```
 tower lanes (36)
 ----------------> [align] --> [grid] --+--> [e/γ finder] --> [sort] --+
                      |                 |                             |
                      |                 +--> [jet finder] --> [sort] --+--> [frame] --> frame beats
                      |                 |          |                   |
                      |                 +--> column sums --> [sums] ---+
                      |
 APB4 <---------> [regs] [spy]
```

### Features

- Alignment of 36 lanes in 8-deep FIFOs with a static lane enable, the sync
  flag check, recovery and restart, and pops at least ten cycles apart.
- A tower grid with a static 576-bit tower mask and a window of ten rows that
  moves two rows per phase, over eight phases of the crossing.
- e/γ finder over 256 anchors: 2 by 2 clusters, local maximum with the raster
  tie rule, seed, H/E and 4 by 4 isolation, with ECAL saturation.
- Jet finder over 64 positions, seeded on the local maximum of the 2 by 2
  tower blocks with the raster tie rule, with the 6 by 6 jet sum as its ET
  and saturation.
- Top four of each kind by ET and the full candidate counts.
- Total ET, HT and the missing energy components from 32 programmable
  coefficients on shared multipliers, each saturating with SUM_OVF.
- A 64-frame queue that starts every frame exactly at t + L, L from 64 to 511,
  with the release rule that keeps frames apart on the port.
- APB4 register file with two shadowed banks applied at a crossing boundary,
  sticky errors, interrupt and saturating counters, and the register header
  sw/vmt_cal_regs.h.
- Input spy of 16 crossings and output spy of 128 frames, with pattern
  injection from the input spy.

### Documents

| Document | Contents |
|---|---|
| doc/cal/interface.rst | ports, frame format, algorithm, registers and timing |
| doc/cal/microarchitecture.rst | units, schedule, storage and checkers |
| doc/cal/design_review.rst | review findings and the tests that cover them |
| doc/cal/verification.rst | test plan |

### Building and testing

`make cal-ci` runs `cal-lint` (Verilator -Wall, slang and Verible),
`cal-test` (the model's self-tests, five unit benches and the top-level
cocotb tests), `cal-elab` (structural checks), `cal-formal` (SymbiYosys
proofs of the frame FIFO, the frame queue's release and the alignment unit's
release rule, and the equivalence proofs of the surviving test bugs),
`cal-mutants` (the deliberate test bugs of dv/cal/mutants/, each on a copy of
the RTL against the one test case named in its row) and `cal-coverage` (line,
branch and functional coverage under Verilator, from a random start state).
The release checks run outside CI: `make cal-synth` synthesizes the block at
the slow corner, `make cal-gl-top` and `make cal-gl-reset` simulate the
synthesized netlist, and `make cal-pnr` lays out and proves every unit.

### Measured results

Every figure below was measured by the make target named beside it. The
targets are those of the block's specification.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Spread of the first-beat latency over 20,000 random crossings, L = 64 | 0 cycles | 0 cycles, 20,001 frames | `make cal-test` (test_cal_targets test_targets_l64) |
| Spread of the first-beat latency over 20,000 random crossings, L = 200 | 0 cycles | 0 cycles, 20,001 frames | `make cal-test` (test_cal_targets test_targets_l200) |
| Frames equal to the model bit for bit, one crossing every ten cycles, at each latency | every frame, none missing outside a declared gap | 20,001 of 20,001 at each latency, none missing, with 203 and 196 crossings of towers at 255 and 604 and 592 crossings with no energy | `make cal-test` (test_cal_targets) |
| Pipeline depth D from the pop to the frame queue | at most 40 cycles | 25 cycles, the same for 505 crossings | `make cal-test` (test_cal_depth) |
| Flag faults reported in their own crossing's frame, 20,000 crossings with single faults at 70 cycles of skew | all | 34 of 34 | `make cal-test` (test_cal_recovery test_target_recovery) |
| Crossings lost per recovery in the same run | at most 128 | at most 127 (mean 64.6) | `make cal-test` (same test) |
| Jets from deposits confined to one tower block, equal blocks, shared towers, saturated and halo neighbours (CR-11) | every case as the model and the datasheet rule | 5 of 5 tests, 48 directed cases and 400 random crossings | `make cal-test` (test_cal_jets) |
| Spy command writes at the edges of every busy window | PSLVERR and effect as the model | 45 of 45 commands in 5 tests | `make cal-test` (test_cal_spy_window) |
| Worst slack at 2,500 ps, slow corner, ideal clock, before repair, and total negative slack | not negative | +184.3 ps (e/γ sorter, from one list level to the next), total negative slack 0 ps | `make cal-synth` |
| Slack at 2,500 ps, slow corner, layout estimate after repair | not negative | +31 ps (u_spy.out_cmd_read_q to u_spy.buf_q[151]) | `make cal-synth` |
| Cells, registers, area | | 370,447 cells, 108,756 registers, 74,705 um2 | `make cal-synth` |
| Synthesized netlist against the model, 50 random crossings from unknown state | pass | pass, 58 frames, 1,040 cycles | `make cal-gl-top` |
| Control outputs known after reset from unknown state, 2,000 cycles | all known | all known, 10 APB transfers | `make cal-gl-reset` |
| Line coverage of rtl/cal/ under Verilator, same testbenches, random start state | 90 % | 99.2 % (386 of 389), no exclusions | `make cal-coverage` |
| Branch coverage of rtl/cal/ under Verilator, same testbenches, random start state | 90 % | 100 % (436 of 436), no exclusions | `make cal-coverage` |
| Functional cover points of the test plan | every point hit | 59 of 59 hit | `make cal-coverage` |
| Event counter at 8 bits run to saturation and held, clear against an event | pass | pass, 3 tests | `make cal-test` (regs_counter bench) |
| Frame FIFO order, nothing lost or duplicated, at depths 2, 3 and 4 | proved | proved unbounded (k-induction) | `make cal-formal` |
| Frame queue release: every frame starts exactly at its release, in write order, none lost or started twice, at depth 2 with a 4-bit stamp and depth 4 with a 5-bit stamp | proved | proved unbounded (k-induction) | `make cal-formal` |
| Alignment release rule: no two kept releases less than six cycles apart, full size | proved | proved unbounded (k-induction) | `make cal-formal` |
| Mutants of 30 | 30, at most two waived | 26 killed, 4 proved equivalent (C02, C26, C31, C33), none waived without proof | `make cal-mutants`, `make cal-formal` |

The three uncovered line points are the body of a constant function of the
alignment unit (core_lane_mask), which runs only at elaboration.

### Layout

`make cal-pnr` lays out the block unit by unit from the same configuration
as the muon processor (syn/config.mk), with the block's constraints
(syn/vmt_cal_top.sdc) and the reset release timed as in syn/vmt_reset.sdc.
Each unit is synthesized alone, placed and routed at 2,500 ps, timed at the
slow (WC) and fast (BC) corner, and its routed netlist is proved equal to its
RTL from reset. The alignment, grid and spy units are past 40,000 cells and
have no parameter that reduces them, so they are laid out at full size, and
the alignment unit is laid out and proved in parts as the muon processor's
is, with its lane FIFO (vmt_cal_lane_fifo) kept as one module. The two
sorters are laid out with the parameters of their instances. The units whose
ports outnumber the pin places at 45 % utilization take a square die of the
side given in the table, with pins on every track of M4 to M7.

The layout of each unit is given below (`make cal-pnr`). Every slack is taken
after routing, in ps, and every net is routed in every unit that finished.

| Unit | Parameters | Cells after synthesis | Cells | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | Recovery WC | Recovery BC | Removal WC | Removal BC | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| vmt_cal_regs | full size | 8,548 | 10,946 | 1,618 | +957.1 | +1,281.7 | +16.9 | +19.2 | +1,937.1 | +2,109.7 | +44.5 | +43.1 | 0 | proved |
| vmt_cal_spy | full size, die 270 um | 45,659 | 73,164 | 25,579 | +646.3 | +1,057.7 | +21.1 | +13.8 | +1,282.3 | +1,632.7 | +231.9 | +141.2 | 0 | proved |
| vmt_cal_frame | full size | 4,745 | 6,450 | 4,087 | +1,567.5 | +1,761.0 | +38.1 | +15.0 | +1,988.7 | +2,141.4 | +58.3 | +54.2 | 0 | proved |
| vmt_cal_sums | full size | 5,906 | 7,519 | 1,096 | +953.6 | +1,555.5 | +32.2 | +10.0 | +2,028.7 | +2,162.8 | +57.2 | +49.9 | 0 | proved |
| vmt_cal_sort (e/γ) | INPUTS = 32, KEY_W = 10, POS_W = 8, DATA_W = 2 | 15,687 | 16,774 | 2,196 | +1,039.8 | +1,507.0 | +20.4 | +11.0 | +2,076.6 | +2,183.9 | +84.0 | +63.3 | 0 | proved |
| vmt_cal_sort (jets) | INPUTS = 8, KEY_W = 15, POS_W = 6, DATA_W = 1 | 6,317 | 6,827 | 941 | +1,042.6 | +1,513.5 | +24.8 | +11.2 | +2,049.3 | +2,175.7 | +42.7 | +42.0 | 0 | proved |
| vmt_cal_egamma | full size, die 120 um | 22,924 | 27,276 | 3,871 | +1,079.4 | +1,531.4 | +22.0 | +10.9 | +1,727.1 | +1,991.0 | +59.1 | +58.7 | 0 | proved |
| vmt_cal_jet | full size, die 100 um | 5,204 | 6,782 | 873 | +1,116.7 | +1,554.6 | +21.5 | +10.7 | +2,130.5 | +2,208.2 | +75.0 | +56.4 | 0 | proved |
| vmt_cal_grid | full size, die 230 um | 76,315 | 105,635 | 13,244 | +1,199.7 | +1,571.5 | +26.5 | +9.4 | +1,333.7 | +1,736.3 | +96.7 | +103.2 | 0 | proved |
| vmt_cal_align | full size, die 360 um, in parts | 274,694 | 371,157 | 48,590 | +370.9 | +972.3 | +22.3 | +20.3 | +1,163.8 | +1,521.0 | +127.8 | +159.0 | 0 | proved in parts |

Cells are counted after layout, without fill and tap cells. Every unit was
laid out from the RTL of this release. The port delays of a unit layout are
given against the propagated clock at one of the unit's own registers
(`-reference_pin` in syn/vmt_cal_top.sdc), so that they follow the unit's
clock tree at each corner. The cells added over synthesis are mostly the
flow's buffer on every port (25,504 in the grid, 18,741 in the spy) and hold
buffers (1,210 in the grid and 2,212 in the spy). Every copy of the
alignment unit's lane FIFO takes the sizes that the worst copy needs.

### Release

The block's release checks pass: `make cal-ci`, `make cal-synth` with no
negative slack before repair, `make cal-gl-top`, `make cal-gl-reset`, and
`make cal-pnr` with every unit routed, no DRC, no negative setup, hold,
recovery or removal slack at WC and BC, and every routed netlist proved. The
block is not yet declared at release 1.0, because the reset port of its unit
layouts is timed against one virtual clock for both corners, and its APB read
data and part of its PSLVERR are not driven from flops (known issues).

### Known issues

| Issue | Reason |
|---|---|
| The layout estimate after repair is close to the limit | `make cal-synth` gives +31 ps after repair on the spy's row buffer path (u_spy.out_cmd_read_q to u_spy.buf_q[151]), and single endpoints moved by up to about 500 ps between runs of unchanged logic |
| The reset port of a unit layout is still timed against the virtual clock | syn/vmt_reset.sdc, which the muon processor's layouts share, gives rst_n one latency for both corners. Removal at the fast corner is met by hold buffers on the reset net (about 28 in series in the spy). Changing the shared file would mean laying out every muon unit again |
| prdata and pslverr are not driven from flops | prdata is the register select of the access applied to the current register values, and the PSLVERR of a static table write is judged against IDLE in the access cycle, so both pass through logic after the register file's flops. pready is a flop |
| Hold margins of the alignment unit are thin | +22.3 ps at WC and +20.3 ps at BC after routing (`make cal-pnr-align`) |
| The grid flops load in every cycle without a shift | this keeps the late pop decision off the select of 14,976 flops at 400 MHz, at the cost of more flop activity between crossings |
| Some busy window edges are probed only near the edge | a freeze set or cleared by a CTRL write can be probed three cycles from its access cycle only, because the cycles next to it are the setup cycles of APB transfers, and the first cycle of the row write, injection read and recorded frame windows always lies inside a spy or injection window |
| A burst of five or more copies of one word on the full earliest lane can cost more than 128 crossings | at 70 cycles of skew without jitter, the copies make that lane give its marker up, and the model then restarts a full round later, 134 crossings after the first SYNC frame. Up to four copies stay within the bound, and no test sends such a burst. This was found with the model alone. A burst of copies is more than the single fault that section 4.3 bounds |

## Pixel readout (Vagos-PXR)

Vagos-PXR is the digital core of a hybrid pixel readout chip with a matrix of
64 by 64 pixels. Once per 25 ns crossing it samples the discriminators,
measures the time over threshold (ToT) of every hit, holds each hit in a
latency buffer of its 2 by 2 pixel region for the trigger latency L (16 to
511 crossings), tags the hits of every triggered crossing and sends one event
per accepted trigger, in trigger order, on a 64-bit valid/ready stream. It
builds from its own file list (rtl/pix/vmt_pix_top.f) and shares only the
reset synchronizer and the RAM wrapper with the other blocks.

```
 pix_hit (4,096), bx_strobe, trig, bcr, ecr
 -----+-------------------------------> [bx: strobe check, tick, BCID, ring, injection]
      |                                      |  strobe broadcast         ^  lost OR
      v                                      v                           |
 [column reader x8: samples, counts, merge, FIFO] <--> [core x8] <--> [region x16]
      |                                      |  tagged counts
      |                                      v
      +------> [builder] <-- events -- [trigger: tags, L1ID, table]
                   |
 event words <-----+
 APB4 <---------> [regs]  irq
```

### Features

- Strobe check against the previous applied strobe: an early strobe is
  ignored with everything sampled with it, a late one is applied, and both
  set STROBE_ERR and flag the next event.
- Free-running 9-bit tick, 12-bit BCID with bcr, and a crossing ring of 512
  entries behind the RAM wrapper with a valid vector cleared by reset.
- 1,024 regions of four pixels, each with eight hit slots, ToT with a cap of
  15 and its re-arm rule, the lowest free slot shared by the hits that start
  at one strobe, and lost hits flagged per crossing.
- Up to 32 held events with 6-bit tag pointers, refusal of the 33rd trigger
  with TRIG_LOST and the gap in L1ID, and ecr acting before a trigger at the
  same strobe.
- Readout by column readers that merge their cores by core row on credits,
  16-entry column FIFOs, and an event builder that sends one word per cycle
  while records wait, pairing records of two columns in one hit word.
- Header, hit and trailer words with a 2-bit type, so that a receiver finds
  the next header after a reset cut an event short.
- APB4 register file with every output from a flop, enable and inject masks
  through an address and data window, digital injection with an internal
  trigger L crossings later, sticky errors with an interrupt, saturating
  counters, and the register header sw/vmt_pix_regs.h.

### Documents

| Document | Contents |
|---|---|
| doc/pix/interface.rst | ports, word formats, algorithm, registers and timing |
| doc/pix/microarchitecture.rst | units, strobe schedule, trees, readout pipelines and storage |
| doc/pix/design_review.rst | review findings and the tests that cover them |
| doc/pix/verification.rst | test plan |

### Building and testing

`make pix-ci` runs `pix-lint` (Verilator -Wall, slang and Verible),
`pix-test` (the model's self-tests and the register header check, three unit
benches and the top-level cocotb tests against the model), `pix-elab`
(structural checks), `pix-formal` (SymbiYosys proofs of the tag pointers,
the column credit loop and FIFO and the region slot allocation, and the
equivalence proofs of surviving test bugs), `pix-mutants` (the deliberate
test bugs of dv/pix/mutants/, each on a copy of the RTL against the one case
named in its row). `make pix-synth` synthesizes the block at the slow corner
outside CI. `make pix-coverage` measures line, branch and cover-point
coverage under Verilator, but is not yet part of CI (known issues).

Each 20,000-crossing target case of test_pix_targets takes six to seven
minutes of one core on the simulator with the testbench attached (388 to
399 s in the two-core run of `.ci/run`, `make ci-times`).

### Measured results

Every figure below was measured by the make target named beside it, with the
model checking every event bit for bit. The targets are those of the block's
specification.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Events at L = 16, 20,000 random crossings at the design occupancy with long hits, triggers at a mean of one in 40 with bursts, out_ready low on a random half of the cycles | one per accepted trigger, in order, equal to the model | 522 of 522 accepted triggers, 522 events equal | `make pix-test` (test_pix_targets test_target_l16) |
| Events at L = 500, same traffic | as above | 525 events equal, none refused | `make pix-test` (test_pix_targets test_target_l500) |
| Refused triggers at L = 500, design occupancy, one in 40, out_ready high, 20,000 crossings | 0 | 0 | `make pix-test` (test_pix_targets test_target_loss_l500) |
| Pixel hits lost in the same run | at most 0.1 % | 0.026 % (23 of 89,255), none in a triggered crossing | `make pix-test` (same test) |
| Output busy from out_ready rising to the last trailer, backlog of 32 triggers on consecutive crossings | at least 90 % | 100 % in each of 4 runs (475 words) | `make pix-test` (test_pix_targets test_target_backlog) |
| Column FIFO overrun with out_ready low and 240 records waiting per column (PR-2) | none, every event complete and in order | FIFO levels 16, 6 of 6 events equal | `make pix-test` (test_pix_review test_pr2_backpressure_many_records) |
| Tag reuse with every tag held (PR-3) | no event lost, merged or repeated | tag 0 reused with TRIG_LOST while 31 tags waited, all events equal | `make pix-test` (test_pix_review test_pr3_all_tags_held_then_reuse) |
| Triggers in the first L strobes after reset from random state (PR-4) | BCID 0, no flags | 86 triggers, all BCID 0 with no flags | `make pix-test` (test_pix_review test_pr4_triggers_after_reset) |
| Regions of two cores of one column in one crossing (PR-5) | order of the model | 16 of 16 cases equal | `make pix-test` (test_pix_review test_pr5_two_cores_one_column) |
| Early and late strobes (PR-7) | ignored or applied, STROBE_ERR in the next event | 28 early and 24 late strobes, 72 events equal | `make pix-test` (test_pix_strobe) |
| Full regions under backpressure | every event within the model's slot-hold bounds | 87 events, 46 equal and 41 within the bounds, none differing | `make pix-test` (test_pix_dense) |
| PSLVERR rows of the register map | refused, no effect | 9 rows, 61 of 61 accesses | `make pix-test` (test_pix_regs) |
| Mask words written and read back | equal | 520 reads, none wrong, 10 wait states each | `make pix-test` (test_pix_modes) |
| Line, branch and cover-point coverage of rtl/pix under Verilator, same testbenches, random start state, target runs left out | 90 %, 90 %, every point | 100 % of lines (275 of 275), 99.7 % of branches (357 of 358), 27 of 27 cover points, no exclusions | `make pix-coverage` |
| Tag pointers at 4 and 8 tags: no tag reused while held, open never ahead of allocation, release in order | proved | proved unbounded (k-induction, depth 6) | `make pix-formal` |
| Column credit loop and FIFO at depths 2, 4 and 16: no overflow, order kept, nothing lost or duplicated | proved | proved unbounded (k-induction, depth 8) | `make pix-formal` |
| Region slot allocation: lowest free slot, one slot of a tag, no slot lost or doubled | proved | proved unbounded (k-induction, depth 2) | `make pix-formal` |
| Mutants of 30 (deliberate test bugs, P21 replaced by P31 after its line was gone) | 30, at most two waived | 28 killed (P15 and P26 by the cycle watchdog), 2 proved equivalent (P28, P30) | `make pix-mutants`, `make pix-formal` |
| Worst slack at 2,500 ps, slow corner, ideal clock, before repair, and total negative slack | not negative | −78.9 ps (core skid queue write in g_column[1]), −1,622.7 ps over 31 endpoints (known issues). Every other unit is at +22.4 ps or more | `make pix-synth` |
| Slack at 2,500 ps, slow corner, layout estimate after repair | not negative | +58 ps | `make pix-synth` |
| Cells, registers, area | | 1,733,583 cells, 404,054 registers, 229,041 um2 | `make pix-synth` |

### Release

The block is a first build and is not declared at a release. Its layout,
gate-level runs and timing closure are not done, and the misses below stand.

### Known issues

| Issue | Reason |
|---|---|
| `make pix-synth` misses the clock before repair | after two rounds of RTL fixes on the failing paths (the core's tag table and read pointer, the column's work queue, the builder's column selects, the region's slot enables and the fan-out of the broadcast registers, which the synthesis merged across cores), 31 endpoints of one core's skid queue write miss by up to 78.9 ps, −1,622.7 ps in all. The path runs from the grant register through the OR of 16 grants to the write enables of the queue. Registering the push and one-hot entry enables is the next fix. The first synthesis had missed by 152.8 ps over 308 endpoints |
| The HIT_LOST check of the loss target had nothing to check | no lost hit of that run fell in a triggered crossing. The flag is checked in test_pix_dense (72 events with HIT_LOST) and test_pix_review (PR-4) |
| Where a full region loses a hit while triggered records wait, the events are checked against two predictions | a triggered slot is freed when the column reader takes its record, which the ports do not show, so the model gives one event for a slot freed at acceptance and one for a slot held until the trailer, and the testbench accepts either (41 of 87 events of test_pix_dense). An event that neither predicts fails |
| The event latency bounds of section 7.2 of the pixel datasheet are not checked by any test | they were derived from the RTL, and a directed simulation outside the test suite at L = 16 and 40 met them without exceeding any. No make target measures them |
| Wrap-around of the tick, BCID and L1ID is not reached at the top level | the runs are shorter than 512, 4,096 and 65,536 crossings with a trigger each |
| Counter saturation is tested only in the counter bench, and irq is compared only after the model settles | the 32-bit counters cannot saturate in a simulation, so dv/pix/unit/regs_counter runs the counter at 10 bits |
| Coverage of rtl/pix is not part of CI | `make pix-coverage` passes on the current RTL (measured results), but it is not in `make pix-ci`. It took about 17 minutes of one core when it was last run, and the two-core rehearsal of `.ci/run` that gave 63 minutes was made without it |
| The block is not laid out | layout, the gate-level runs and the release checks of the other two blocks are still to be done for this block |
