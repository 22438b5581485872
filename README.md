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
`test` (unit and top-level cocotb tests on the simulator) and `elab`
(structural checks for latches, loops, undriven and multiply driven nets).
`make synth` synthesizes the whole design at the slow corner. `make mutants`
runs the mutant table of `dv/mutants/`. The tools behind each target are
listed in tools/README.rst.

## Measured results

No figure has been measured yet.
