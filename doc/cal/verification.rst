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

A lane's bits are taken only with its valid, and one write of the 9,288-bit
lane bus costs the simulator more than the rest of a cycle. The testbench
therefore writes ``lane_data`` only when a word due in that cycle is not yet
on it, and each write puts the next word of every lane on the bus, which
comes to about one write per crossing. A lane whose valid is low carries its
last word or its next one.

The model is cycle-stepped. It holds the 36 lane FIFOs, the alignment state,
the release rule, the two register banks with the commit rules, the frame
queue, the counters and the spy RAMs. For the contents of a crossing it calls
the datapath functions of ``cal_algo.py``, which form the masked grid, both
finders, the sorting, the sums and the frame packing.

The four units whose logic is hardest to reach from the ports have unit
benches of their own, with expected values from small Python models written
in each bench from the datasheet. The event counter has a bench as well, at
8 bits, because its 32-bit saturation cannot be reached at the top level.
Every unit has a bound checker with concurrent assertions on its handshakes,
FIFOs, counters and schedule, and all checkers are bound in every
simulation. A checker holds off until it has seen a reset, because a
simulation starts from a random state and its first clock edge can come
before the reset.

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
   dv/cal/unit/<unit>/              unit benches of align, egamma, jet, sort and
                                    regs_counter
   dv/checkers/vmt_cal_*_chk.sv     bound checkers, one per unit
   dv/checkers/vmt_cal_cover.sv     functional cover points, bound into the top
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
state of every flop, except test_cal_targets and test_cal_recovery, whose
cases run as simulations of their own so that they run side by side. Every
test is stopped by a cycle watchdog sized from the crossings it asks for, so
a hang ends as a failure. A test also ends at its 21st error in the cycle
loop, because a failed run gains nothing by going on.

.. table:: Top-level tests

   ====================  ==============================================================
   Module                Cases
   ====================  ==============================================================
   test_cal_random       3,000 random crossings at L = 200
   test_cal_targets      20,000 random crossings at L = 64 and at L = 200: exact
                         latency, every frame bit for bit, no frame missing outside
                         a declared gap
   test_cal_depth        pipeline depth D from the pop to the frame queue, read at
                         two internal nets
   test_cal_review       CR-3 back-to-back φ profiles, the four CR-4 saturation
                         cases, exact ties, edge clusters with halo neighbours, the
                         tower mask and the lane enable of core and halo lanes
   test_cal_recovery     flag0 and flag1 flips, a dropped and a duplicated word, an
                         overflow and an empty lane at a read, each on a leading and
                         a lagging lane at 70 cycles of skew, the restart at
                         RESTART_ID, a word of crossing RESTART_ID − 1 sent twice
                         on the latest lane while the earliest lane is full, which
                         fails the restart pop, and 20,000 crossings with single
                         faults
   test_cal_modes        latency decreases with every last digit (CR-1), a restart in
                         a discard window, restarts at every offset of the slowest
                         marker (CR-2), a restart at the largest skew (CR-8), a
                         commit during a burst, a latency increase, identifier
                         wrap, ENABLE cleared with frames in flight, and static
                         writes while busy
   test_cal_spy          recording and freeze, a freeze at every offset of a
                         crossing, a freeze by FREEZE_MASK, injection of rows 0 to 15
                         with INJECTED and the restart on exit, refused commands
   test_cal_regs         reset values, every field, every PSLVERR row, the commit
                         rules, STATUS timing, counters, ERR and ``irq``, LANE_ERR
                         and NOT_READY, a commit written with ENABLE clear at every
                         offset from a pop while reading and injecting and while
                         hunting, and CNT_RECOVERY when ENABLE clears at an error
                         pop or the cycle after it
   test_cal_reset        reset from a random state, a reset in mid-traffic and in
                         mid-frame, short reset pulses, and an APB access and lane
                         words in the first cycle after release
   test_cal_apb          back-to-back reads and writes without wait states, refused
                         writes, each test stopped by a watchdog of 4,000 cycles
   test_cal_hunting      a commit of a new RESTART_ID that applies in the cycle a
                         lane takes the marker of that identifier
   test_cal_cover        et, ht, ex and ey saturated at both ends, and injection
                         entered from idle
   test_cal_points       an equal neighbour at each of the eight positions of both
                         finders, four and five candidates of each kind, and every
                         switch between the normal, spy and inject modes
   test_cal_jets         deposits confined to one block at each of its four tower
                         positions, in the middle of the core and on each core edge
                         next to the halo, equal blocks side by side, diagonal and
                         one above the other, jets two blocks apart that share
                         towers, a saturated block beside a larger one, a halo
                         neighbour maximum (CR-11), and 400 random crossings
   test_cal_spy_window   spy command writes in the last cycle before each busy
                         window of the input and output spy, in its first and last
                         cycle, and in the first cycle after it
   ====================  ==============================================================

Each latency of test_cal_targets takes one run of 20,000 crossings, which
gives both its latency spread and its frame comparison. test_target_recovery
keeps a run of its own. Its single faults start a recovery about every 350
crossings, and the crossings that a recovery loses have no frame. Its 20,000
crossings gave 16,376 frames after 57 faults (``make cal-test``), so that run
could not give 20,000 frames of fault-free traffic at L = 64 or L = 200.

The unit benches are listed in the following table.

.. table:: Unit benches

   ============  ==============================================================
   Bench         Cases
   ============  ==============================================================
   align         first start with skew and jitter, faults on leading and
                 lagging lanes, CR-1, CR-2 and CR-8, lane enable, injection
                 fetch timing, commits at error, hunting and discarded pops, and
                 random runs
   egamma        every tie direction, the CR-4 cases, halo neighbours, EG_SEED,
                 EG_HOE and EG_ISO at their limits, and random windows
   jet           every tie direction, saturated jets beside larger ones, JET_SEED
                 at its limit, halo neighbours, and random windows
   sort          ties within and across phases, no and all candidates, count
                 saturation, back-to-back crossings, at both parameter sets
   regs_counter  the event counter at 8 bits: counting to all ones and holding
                 there, a clear with an event in the same cycle at every count,
                 and random events, clears and resets against a count kept in
                 the bench
   ============  ==============================================================

2.1 Formal proofs
-----------------

``make cal-formal`` runs the SymbiYosys proofs listed in the following table.
Every proof is unbounded, by k-induction, and every property of the table
also runs as a concurrent assertion in the unit's bound checker in every
simulation. The target also runs the equivalence proofs of the surviving test
bugs.

.. table:: Formal proofs (``make cal-formal``)

   ===================  ==========================================  ===========================
   Unit                 Property                                    Sizes
   ===================  ==========================================  ===========================
   vmt_cal_frame_fifo   every pushed word leaves exactly once, in   depth 2, 3 and 4, 4 bits
                        order and unchanged, and the count and
                        flags agree
   vmt_cal_frame_queue  every written frame starts exactly at its   depth 2 with a 4-bit stamp,
                        release, in write order, and none is lost   depth 4 with a 5-bit stamp,
                        or started twice                            2-bit payload
   vmt_cal_align        no two kept releases are less than six      full size
                        cycles apart
   ===================  ==========================================  ===========================

In the FIFO proof a word is tracked by a free select input, so the proof
covers every word.

The queue proof compares the queue with a reference queue of the written
frames. ``head_start`` must be high exactly in the cycles in which the stamp
is one short of the release of the oldest frame held, so that the first beat
of that frame leaves at its release. The frame started must carry that frame's
payload, and no held frame's release may pass. The stamp starts at a free
value, so the proof covers every position of its wrap. The writer is assumed
to do no more than the frame builder does, as listed in the following table,
where w is the stamp width. The queue's bound checker asserts the same limits
at full size in every simulation.

.. table:: Writer assumptions of the queue proof

   ==================================  ===================  =================
   Assumption                          Proof                Frame builder
   ==================================  ===================  =================
   cycles between writes               at least 2           at least 10
   cycles from a write to its release  4 to 2^w − 1         24 to 511
   cycles between releases             at least 6           at least 6
   frames held at a write              fewer than depth     at most 50 of 64
   ==================================  ===================  =================

The alignment proof covers the whole unit at full size with every input free
in every cycle. Commits, latency changes, restarts, ENABLE, injection switches
and discards therefore come in any order, including orders the register file
cannot produce. Its cover run, with every lane disabled to keep it short,
reaches a kept release exactly six cycles after the last one, a discard, a
kept pop with a commit and a switch between injected and link pops.

2.2 Cover points
----------------

The functional cover points are cover properties in ``vmt_cal_cover``, which
is bound into ``vmt_cal_top`` and reads only nets of the top level: the frame
port, the aligned crossing with its events, the register banks and the window
that the grid presents to both finders. The finder points form the anchor
sums and tower blocks from that window themselves, so they do not depend on
how a finder is built. ``make cal-coverage`` builds with Verilator's
``--coverage-user``, reads the count of every labelled cover property of the
block's checkers from the merged coverage database, and fails naming each
point that is missed or absent from the database.

A tie point is hit when a reported anchor or jet position passes its seed,
equals neighbour n and beats the other seven under the tie rule, so the tie
alone decides whether it is a local maximum. The neighbour n is up_left, up,
up_right, left, right, down_left, down or down_right, and each of the eight
has a point for each finder. The mode switches are normal_to_spy,
normal_to_inject, spy_to_normal, spy_to_inject, inject_to_normal and
inject_to_spy. The points are listed in the following table with the tests
that hit them.

.. table:: Cover points

   =============================  ==============================================  =================================
   Point                          Hit when                                        Tests
   =============================  ==============================================  =================================
   c_sync_set                     a frame with SYNC                               test_cal_recovery, test_cal_modes
   c_sync_clear                   a frame without SYNC after one with it          test_cal_recovery, test_cal_modes
   c_saturated_set                a frame with SATURATED                          test_cal_review, test_cal_random
   c_saturated_clear              a frame without SATURATED after one with it     test_cal_review, test_cal_random
   c_eg_lost_set                  a frame with EG_LOST                            test_cal_points, test_cal_random
   c_eg_lost_clear                a frame without EG_LOST after one with it       test_cal_points, test_cal_random
   c_jet_lost_set                 a frame with JET_LOST                           test_cal_points, test_cal_random
   c_jet_lost_clear               a frame without JET_LOST after one with it      test_cal_points, test_cal_random
   c_sum_ovf_set                  a frame with SUM_OVF                            test_cal_cover, test_cal_random
   c_sum_ovf_clear                a frame without SUM_OVF after one with it       test_cal_cover, test_cal_random
   c_injected_set                 a frame with INJECTED                           test_cal_spy, test_cal_points
   c_injected_clear               a frame without INJECTED after one with it      test_cal_spy, test_cal_points
   c_lane_off_set                 a frame with LANE_OFF                           test_cal_review, test_cal_points
   c_lane_off_clear               a frame without LANE_OFF after one with it      test_cal_points
   c_resync_set                   a frame with RESYNC                             test_cal_modes, test_cal_recovery
   c_resync_clear                 a frame without RESYNC after one with it        test_cal_modes, test_cal_recovery
   c_cr4_sat_beside_400           an unsaturated anchor with C of at least 400    test_cal_review, test_cal_random
                                  beside an anchor with E = 255
   c_cr4_sat_skips_hoe            a saturated anchor that is a local maximum and  test_cal_review, test_cal_random
                                  fails H/E by its sum
   c_cr4_hcal_sat_small           an anchor with H = 255, no E = 255 and C        test_cal_review, test_cal_random
                                  between 1 and 254
   c_cr4_sat_jet_beside_larger    a saturated central block beside an             test_cal_review, test_cal_jets
                                  unsaturated block with a larger sum
   c_eg_tie_<n>                   an anchor whose local maximum the tie with      test_cal_points, test_cal_review
                                  neighbour n decides
   c_jet_tie_<n>                  a central block whose local maximum the tie     test_cal_points, test_cal_jets
                                  with neighbour n decides
   c_eg_lost_at_five              eg_count of 5 with EG_LOST                      test_cal_points, test_cal_random
   c_eg_kept_at_four              eg_count of 4 without EG_LOST                   test_cal_points, test_cal_random
   c_jet_lost_at_five             jet_cnt of 5 with JET_LOST                      test_cal_points, test_cal_random
   c_jet_kept_at_four             jet_cnt of 4 without JET_LOST                   test_cal_points, test_cal_random
   c_et_high                      et of 65,535                                    test_cal_cover
   c_ht_high                      ht of 65,535                                    test_cal_cover
   c_ex_high                      ex of +32,767                                   test_cal_cover
   c_ex_low                       ex of -32,768                                   test_cal_cover
   c_ey_high                      ey of +32,767                                   test_cal_cover
   c_ey_low                       ey of -32,768                                   test_cal_cover
   c_id_wrap                      a frame with id 0 without RESYNC after one      test_cal_modes, test_cal_random
                                  with id 127
   c_discard_after_decrease       a discarded pop while the active latency is     test_cal_modes
                                  below that of the last kept crossing
   c_commit_in_burst              a commit applied at a pop while a frame is on   test_cal_modes, test_cal_spy
                                  the port
   c_restart_at_restart_id        a kept RESYNC pop after a recovery with id      test_cal_recovery, test_cal_modes
                                  equal to a non-zero RESTART_ID of its bank
   c_mode_normal                  a kept pop whose bank has OPMODE normal         test_cal_random, test_cal_points
   c_mode_spy                     a kept pop whose bank has OPMODE spy            test_cal_spy, test_cal_points
   c_mode_inject                  a kept pop whose bank has OPMODE inject         test_cal_spy, test_cal_points
   c_<a>_to_<b>                   a kept pop in mode b after one in mode a, for   test_cal_points
                                  each of the six ordered pairs
   =============================  ==============================================  =================================

2.3 Test bugs
-------------

Every row of ``dv/cal/mutants/mutants.tsv`` is run by ``make cal-mutants``
against one short case, which must fail on the faulty copy. A failed check of
the testbench, a failed assertion of a bound checker and the cycle watchdog
count as a kill. The cases are listed in the following table.

.. table:: Killing cases of the test bugs (``make cal-mutants``)

   ===============================================  =======================================
   Case                                             Test bugs
   ===============================================  =======================================
   test_cal_cover test_sum_saturation               C01, C04, C05, C11, C12, C13, C14, C15,
                                                    C18, C23, C27, C32, C34, C35
   test_cal_jets test_jet_single_block              C09
   test_cal_modes test_enable_cleared_in_flight     C17
   test_cal_regs test_reset_values                  C16, C30, C36
   test_cal_regs test_pslverr_while_commit_pending  C26
   test_cal_hunting test_commit_meets_marker        C10
   test_cal_spy test_freeze_by_mask                 C29
   align bench test_first_start_and_steady          C06, C07, C22, C25
   sort bench test_directed                         C08
   sort bench test_random                           C02
   test_cal_random test_random_l200                 C31, C33
   ===============================================  =======================================

test_sum_saturation sends about 36 frames in which et, ht, ex and ey are
saturated at each end and in range, so a fault of the sums or of the frame
path shows within them. C14 and C34 leave every frame correct and are killed
by the bound checkers of the sums unit and the frame FIFO. C09 adds jets below
HT_THR to HT, and test_jet_single_block has such jets at HT_THR = 60. C17
counts the frame queue level down on a write, so the queue goes on fetching
once it has run empty and sends a stale frame. Its case clears ENABLE with
frames in flight, after which the queue runs empty. C02, C26, C31 and C33
survive their cases and are proved equivalent (section 2.1). Seventeen of the
rows named test_cal_random before, which took a run of 3,000 crossings each.

3 Results
=========

The figures of the targets are in the README, each with the make target that
measured it. The tests that fail and stay in the suite are listed in
``dv/cal/known_issues.txt``.

``make cal-coverage`` runs every unit bench and every top-level case under
Verilator, from a random state of every flop, and merges their coverage of
``rtl/``. It leaves out five long runs of 3,000 crossings each: both cases of
test_cal_targets, test_target_recovery, test_random_l200 and test_depth. They
reach no line, branch or cover point that the other runs miss, and they still
run in ``make cal-test``. The results are listed in the following table,
together with those of the same script with no run left out, on the same
RTL and tests.

.. table:: Coverage (``make cal-coverage``)

   ============  ======  ======================  ======================
   Measure       Target  Measured                With the long runs
   ============  ======  ======================  ======================
   line          90%     99.2% (386 of 389)      99.2% (386 of 389)
   branch        90%     100.0% (436 of 436)     100.0% (436 of 436)
   cover points  all     59 of 59                59 of 59
   tests                 94 passed, 0 failed     99 passed, 0 failed
   ============  ======  ======================  ======================

The three lines missed are the body of the constant function
``core_lane_mask`` in ``vmt_cal_align``, which is evaluated during
elaboration and never at run time. The points LANE_OFF clear, spy to inject
and inject to spy are hit by test_cal_points alone.

4 Not covered
=============

The following were not tested at the top level: a counter reaching all ones
at 32 bits (the unit bench reaches it at 8 bits), a hunting lane giving up its marker when a word arrives at its full
FIFO (possible only beyond the skew of the datasheet), the number of wait
states of a spy command, and lane words during reset, which are not
observable because ENABLE is clear after a reset. The checks for unknown
values on ``frm_*`` and ``irq`` can barely fail in a two-state simulation.
Every test runs on one seed.
