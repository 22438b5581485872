..
   ===========================================================================
   verification.rst
   Test plan of Vagos-CJT
   ===========================================================================

===================
Vagos-CJT test plan
===================

1 Design
========

The top level ``vmt_cal_top`` is verified by a cocotb testbench against a
transaction-level reference model. Both were written from the interface
datasheet only, without the RTL. The model predicts every frame beat and its
cycle, every APB read value and PSLVERR, and the ``irq`` level. The testbench
drives the ports after the falling edge of ``clk``, samples them in the
read-only phase of the same cycle, and compares every cycle of the frame port
with the model, so a missing, extra, early, late or wrong beat fails at once.

The model is cycle-stepped. It holds the 36 lane FIFOs, the alignment state,
the release rule, the two register banks with the commit rules, the frame
queue, the counters and the spy RAMs. For the contents of a crossing it calls
the datapath functions of ``cal_algo.py``, which form the masked grid, both
finders, the sorting, the sums and the frame packing.

The four units whose logic is hardest to reach from the ports have unit
benches of their own, with expected values from small Python models written
in each bench from the datasheet. Every unit has a bound checker with
concurrent assertions on its handshakes, FIFOs, counters and schedule, and
all checkers are bound in every simulation.

1.1 Files
---------

The testbench files are listed in the following table.

.. table:: Testbench files

   ===============================  ==================================================
   File                             Contents
   ===============================  ==================================================
   dv/cal/model/cal_algo.py         datapath of one crossing and the frame packing
   dv/cal/model/cal_model.py        cycle-stepped model of the block
   dv/cal/model/test_cal_*.py       self-tests of the model on worked cases
   dv/cal/tb/cal_env.py             cycle loop, APB master, lane drivers, frame sink
   dv/cal/tb/cal_towers.py          tower generator and lane packing
   dv/cal/tb/test_cal_*.py          top-level tests
   dv/cal/unit/<unit>/              unit benches of align, egamma, jet and sort
   dv/checkers/vmt_cal_*_chk.sv     bound checkers, one per unit
   dv/cal/mutants/mutants.tsv       deliberate test bugs and their killing tests
   formal/cal/mutants/              equivalence proofs of the surviving test bugs
   ===============================  ==================================================

1.2 Stimulus
------------

Every lane l has its own phase P\ :sub:`l`, with up to 70 cycles between
the earliest and the latest lane and a jitter of ±2 cycles per word. Faults
are injected per lane and crossing: a flipped flag0 or flag1, a dropped word
and a duplicated word. The tower generator mixes electromagnetic showers,
jets of several widths, noise, saturated towers, exact ties between
neighbouring cluster and jet sums, clusters on the core edge with halo
neighbours, crossings with every tower at 255 and crossings with no energy.
Register banks are drawn at random within the datasheet's ranges, with the
missing-energy coefficients of a φ position.

2 Tests
=======

The top-level tests are listed in the following table. Each module runs as
one simulation in ``make cal-test`` with a fixed seed, from a random initial
state of every flop.

.. table:: Top-level tests

   ==================  ==============================================================
   Module              Cases
   ==================  ==============================================================
   test_cal_random     3,000 random crossings at L = 200
   test_cal_targets    20,000 random crossings at L = 64 and at L = 200: exact
                       latency, every frame bit for bit, no frame missing outside
                       a declared gap
   test_cal_depth      pipeline depth D from the pop to the frame queue, read at
                       two internal nets
   test_cal_review     CR-3 back-to-back φ profiles, the four CR-4 saturation
                       cases, exact ties, edge clusters with halo neighbours, the
                       tower mask and the lane enable of core and halo lanes
   test_cal_recovery   flag0 and flag1 flips, a dropped and a duplicated word, an
                       overflow and an empty lane at a read, each on a leading and
                       a lagging lane at 70 cycles of skew, the restart at
                       RESTART_ID, and 20,000 crossings with single faults
   test_cal_modes      latency decreases with every last digit (CR-1), a restart in
                       a discard window, restarts at every offset of the slowest
                       marker (CR-2), a restart at the largest skew (CR-8), a
                       commit during a burst, a latency increase, identifier
                       wrap, ENABLE cleared with frames in flight, and static
                       writes while busy
   test_cal_spy        recording and freeze, a freeze at every offset of a
                       crossing, a freeze by FREEZE_MASK, injection of rows 0 to 15
                       with INJECTED and the restart on exit, refused commands
   test_cal_regs       reset values, every field, every PSLVERR row, the commit
                       rules, STATUS timing, counters, ERR and ``irq``, LANE_ERR
                       and NOT_READY
   test_cal_reset      reset from a random state, a reset in mid-traffic and in
                       mid-frame, short reset pulses, and an APB access and lane
                       words in the first cycle after release
   test_cal_apb        back-to-back reads and writes without wait states, refused
                       writes, each test stopped by a watchdog of 4,000 cycles
   test_cal_hunting    a commit of a new RESTART_ID that applies in the cycle a
                       lane takes the marker of that identifier
   ==================  ==============================================================

The unit benches are listed in the following table.

.. table:: Unit benches

   ========  ==============================================================
   Bench     Cases
   ========  ==============================================================
   align     first start with skew and jitter, faults on leading and
             lagging lanes, CR-1, CR-2 and CR-8, lane enable, injection
             fetch timing, commits at error, hunting and discarded pops, and
             random runs
   egamma    every tie direction, the CR-4 cases, halo neighbours, EG_SEED,
             EG_HOE and EG_ISO at their limits, and random windows
   jet       every tie direction, saturated jets beside larger ones, JET_SEED
             at its limit, halo neighbours, and random windows
   sort      ties within and across phases, no and all candidates, count
             saturation, back-to-back crossings, at both parameter sets
   ========  ==============================================================

2.1 Formal proofs
-----------------

``make cal-formal`` proves with SymbiYosys that the frame builder's FIFO
(``vmt_cal_frame_fifo``) returns every pushed word exactly once, in order and
unchanged, with its count, full and empty flags consistent, at depths 2, 3
and 4 and a width of 4 bits, unbounded by k-induction. A word is tracked by a
free select input, so the proof covers every word. The same properties run as
concurrent assertions in the bound checker in every simulation. The target
also runs the equivalence proofs of the surviving test bugs.

3 Results
=========

The figures of the targets are in the README, each with the make target that
measured it. The tests that fail and stay in the suite are listed in
``dv/cal/known_issues.txt``.

4 Not covered
=============

The following were not tested at the top level: a counter reaching all ones
(32 bits), a hunting lane giving up its marker when a word arrives at its full
FIFO (possible only beyond the skew of the datasheet), the number of wait
states of a spy command, and lane words during reset, which are not
observable because ENABLE is clear after a reset. The checks for unknown
values on ``frm_*`` and ``irq`` can barely fail in a two-state simulation.
Every test runs on one seed.
