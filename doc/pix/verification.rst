..
   ===========================================================================
   verification.rst
   Test plan of Vagos-PXR
   ===========================================================================

===================
Vagos-PXR test plan
===================

1 Design
========

The top level ``vmt_pix_top`` is verified by a cocotb testbench against a
transaction-level reference model, which follows the interface datasheet and
gives every expected value. The model predicts every output word, every
APB read value and PSLVERR, and the ``irq`` level. The testbench drives the
ports after the falling edge of ``clk`` and samples them in the same cycle.
It collects every event from header to trailer and compares it bit for bit
with the model's event of the same acceptance, so a missing, extra or wrong
word fails the test. A word that changes, or an ``out_valid`` that falls,
while ``out_ready`` is low is an error too.

The datasheet leaves one time free. A triggered slot is freed at some point
between the strobe after its trigger and the cycle after its event's trailer
(interface section 5.2). The model therefore runs twice, with the slot freed
at the earliest and at the latest point. An event must equal one of the two
predictions, and the tests count the events that equal only one of them.
Where the two differ in whether a hit is lost, HIT_LOST is checked against
the prediction that the event follows.

The model takes every strobe, APB transfer and taken trailer with its cycle,
and works out each crossing once the trailers that decide its slot states
are known. It holds the 1,024 regions with their slots and open hits, the
masks, the crossing ring, the tags and the trigger table, the counters and
the injection sequencer.

Three units have benches of their own, with expected values from small Python
models written in each bench from the datasheet: the core with its sixteen
regions, the event builder, and the event counter at 10 bits with increments
of up to 3 bits, because its 32-bit saturation cannot be reached at the top
level. Every unit has a bound checker with concurrent assertions on its
handshakes, FIFOs, counters and pipeline timing, and all checkers are bound
in every simulation. A checker holds off until it has seen a reset, because a
simulation starts from a random state of every flop and its first clock edge
can come before the reset.

1.1 Files
---------

The testbench files are listed in the following table.

.. table:: Testbench files

   ================================  ==================================================
   File                              Contents
   ================================  ==================================================
   dv/pix/model/pix_model.py         model of the block and the word formats
   dv/pix/model/test_pix_*.py        self-tests of the model on worked cases, and the
                                     register header against the datasheet
   dv/pix/tb/pix_env.py              cycle loop, APB master, strobe driver, output
                                     sink, scoreboard and directed-case helpers
   dv/pix/tb/pix_traffic.py          hit, trigger and ``out_ready`` patterns
   dv/pix/tb/test_pix_*.py           top-level tests
   dv/pix/unit/<unit>/               unit benches of core, builder and regs_counter
   dv/checkers/vmt_pix_*_chk.sv      bound checkers, one per unit
   dv/checkers/vmt_pix_cover.sv      functional cover points, bound into the top
   formal/pix/                       SymbiYosys proofs
   dv/pix/mutants/mutants.tsv        deliberate test bugs and their killing cases
   formal/pix/mutants/               equivalence proofs of the surviving test bugs
   ================================  ==================================================

1.2 Stimulus
------------

Hits come as clusters of one to four pixels in eleven shapes, two clusters per
crossing over the matrix at the design occupancy. A pixel stays high for 1 to
12 crossings, and 5 % of the hits last 16 to 40 crossings, past the ToT cap.
A share of the clusters straddles region, core and column reader edges, and
dense regions take a new hit on most crossings until their slots run out.
Triggers come at random with bursts on consecutive crossings, and
``out_ready`` is held high, driven at a random duty, or held low in runs.
Between strobes ``trig``, ``bcr`` and ``ecr`` toggle at random, because the
block must ignore them there. APB accesses come with random gaps, and random
injections of random clusters and widths run beside the traffic in the
target runs.

2 Tests
=======

The top-level tests are listed in the following table. Each module runs as
one simulation in ``make pix-test`` with a fixed seed, from a random initial
state of every flop, except test_pix_targets, whose cases run as simulations
of their own. Every test is stopped by a cycle watchdog. It fails a test in
which no word is taken and no APB transfer completes for 5,000 cycles while
words are owed or an access waits, and a test that runs past its cycle
limit. Only the first 20 errors of a test are logged.

.. table:: Top-level tests

   ======================  ==============================================================
   Module                  Cases
   ======================  ==============================================================
   test_pix_smoke          400 crossings at the design occupancy, L = 32, a trigger in
                           eight crossings, ``out_ready`` high 60 % of the time
   test_pix_targets        20,000 random crossings at L = 16 and at L = 500 with every
                           event bit for bit, the hit loss at L = 500, and the output
                           use with a backlog of 32 events
   test_pix_regions        a ninth hit within L, two regions losing hits at one strobe,
                           the ToT cap, the re-arm after it and overlapping hits
   test_pix_dense          400 crossings with full regions and lost hits under
                           backpressure
   test_pix_commands       ``bcr`` and ``ecr`` with and without triggers, held behind
                           ``out_ready``, and with CTRL clear
   test_pix_refusal        32 triggers on consecutive crossings, refused triggers, the
                           slots of a refused crossing freed, STATUS with every tag held
   test_pix_strobe         early strobes with ``trig``, ``bcr``, ``ecr`` and hits of their
                           own, late strobes, random early and late strobes in traffic,
                           and a first strobe after reset that is not checked
   test_pix_strobe_more    directed early, late and first strobes with their events
   test_pix_modes          ENABLE and TRIG_EN in mid-traffic, LATENCY writes refused and
                           accepted, writes completing at every offset from a strobe,
                           every word of both masks, masks in traffic, and injection at
                           every width with and without INJ_TRIG
   test_pix_regs           reset values, every PSLVERR row, ERR, ``irq`` against every
                           IRQ_EN value, W1C against a new error, counter clears
   test_pix_reset          four resets in mid-traffic, in mid-event and during an access,
                           each followed by an access and a strobe in the first cycles
   test_pix_reset_more     the first access, strobe and trigger after reset, and every
                           register, mask and pending flag cleared by a reset
   test_pix_review         the cases of design review findings PR-2, PR-3, PR-4, PR-5
                           and PR-8
   test_pix_kill_reset     ``out_last`` low in reset and high only with a trailer
   ======================  ==============================================================

The unit benches are listed in the following table.

.. table:: Unit benches

   ============  ==============================================================
   Bench         Cases
   ============  ==============================================================
   core          random hits, ToT, masks, injection and backpressure at L = 16
                 and L = 41, sixteen records a tag at one a cycle, full tags
                 between empty ones, and a region running out of slots
   builder       a backlog of 32 events, one word a cycle with every record
                 waiting, 400 random events with random backpressure, a
                 full-matrix event, a trigger table that shows the next event a
                 cycle late, and a reset in mid-event
   regs_counter  counting to all ones and holding there, a clear with an event
                 in its cycle across the carries, and random events, clears and
                 resets
   ============  ==============================================================

``make pix-test-model`` runs the model's own tests, among them the worked
example of interface section 13, and compares the register header and the
package with the datasheet.

2.1 Formal proofs
-----------------

``make pix-formal`` runs the SymbiYosys proofs listed in the following table.
Every proof is unbounded, by k-induction. The target also runs the equivalence proofs of the surviving test bugs (section
2.3).

.. table:: Formal proofs (``make pix-formal``)

   =====================  ============================================  ====================
   Unit                   Property                                      Sizes
   =====================  ============================================  ====================
   vmt_pix_column_fifo    every record taken on a credit leaves once,   depth 2, 4 and 16
                          in order and unchanged, and credits never
                          run past the free entries
   vmt_pix_trigger_tags   allocation, open and release pointers stay    4 and 8 tags
                          in order, no more tags are held than exist,
                          and a trigger is judged on its strobe cycle
   vmt_pix_region         an allocation takes exactly the lowest free   full size
                          slot after expiry, one slot a start, and no
                          slot is lost or doubled
   =====================  ============================================  ====================

2.2 Cover points
----------------

The functional cover points are cover properties in ``vmt_pix_cover``, which
is bound into ``vmt_pix_top`` and reads the ports and the nets between the
units there. ``make pix-coverage`` builds with Verilator's
``--coverage-user``, reads the count of every labelled cover property of the
block's checkers from the merged coverage database, and fails naming each
point that is missed or absent from the database. The points are listed in
the following table with the tests that hit them.

.. table:: Cover points

   ====================  =================================================  ========================================
   Point                 Hit when                                           Tests
   ====================  =================================================  ========================================
   c_event_empty         a header with count 0 is taken                     test_pix_commands, test_pix_kill_reset
   c_event_odd           a hit word with an empty second half is taken      test_pix_regions, test_pix_dense
   c_pair_two_columns    a hit word holds records of two column readers     test_pix_dense, test_pix_review
   c_tot_max             a record with a ToT of 15 is taken                 test_pix_regions, test_pix_modes
   c_region_full_map     a record with all four pixels hit is taken         test_pix_dense, test_pix_modes
   c_back_to_back        a header is taken in the cycle after a trailer     test_pix_commands, test_pix_refusal
   c_tag_wrap            a header of tag 0 follows one of tag 31            test_pix_refusal, test_pix_dense
   c_out_stall           ``out_valid`` is high and ``out_ready`` low        test_pix_commands, test_pix_review
   c_fifo_full           a column FIFO holds 16 records                     test_pix_review, test_pix_reset
   c_flag_hit_lost       a header carries HIT_LOST                          test_pix_regions, test_pix_dense
   c_flag_trig_lost      a header carries TRIG_LOST                         test_pix_refusal, test_pix_review
   c_flag_injected       a header carries INJECTED                          test_pix_modes, test_pix_review
   c_flag_strobe_err     a header carries STROBE_ERR                        test_pix_strobe_more, test_pix_refusal
   c_strobe_early        a strobe is ignored as early                       test_pix_strobe_more, test_pix_refusal
   c_strobe_late         a strobe is applied more than ten cycles after     test_pix_strobe_more
                         the previous applied strobe
   c_strobe_err          a strobe error reaches the register file           test_pix_strobe_more, test_pix_regs
   c_bcr                 ``bcr`` comes with an applied strobe               test_pix_commands, test_pix_strobe_more
   c_ecr_with_trigger    ``ecr`` and a trigger come at one strobe           test_pix_commands, test_pix_review
   c_injection_trigger   a ring entry requests the injection trigger        test_pix_modes, test_pix_review
   c_trig_refused        a trigger is refused                               test_pix_refusal, test_pix_regs
   c_tags_all_held       32 tags are held                                   test_pix_refusal, test_pix_review
   c_hits_lost           regions lose hits at a strobe                      test_pix_regions, test_pix_dense
   c_pslverr             an access ends with PSLVERR                        test_pix_regs, test_pix_modes
   c_latency_change      LATENCY takes a new value                          every top-level test
   c_mask_write_inject   a MASK_DATA write reaches the inject mask          test_pix_modes, test_pix_review
   c_mask_read           a MASK_DATA read is sent through the matrix        test_pix_regs, test_pix_reset_more
   c_irq                 ``irq`` is high                                    test_pix_regs, test_pix_reset_more
   ====================  =================================================  ========================================

2.3 Test bugs
-------------

Every row of ``dv/pix/mutants/mutants.tsv`` is run by ``make pix-mutants``
against one short case, which must fail on the faulty copy. A failed check of
the testbench, a failed assertion of a bound checker and the cycle watchdog
count as a kill. A build error or a run stopped by the wall-clock limit does
not. The cases are listed in the following table.

.. table:: Killing cases of the test bugs (``make pix-mutants``)

   ================================================  ==========================================
   Case                                              Test bugs
   ================================================  ==========================================
   test_pix_regs test_reset_values_and_pslverr       P01, P04, P05, P06, P07, P09, P10, P11,
                                                     P15, P22, P25, P26
   test_pix_regs test_err_irq_and_counters           P13, P17
   test_pix_kill_reset test_out_last_trailer_only    P19
   builder bench test_one_word_per_cycle             P02, P03, P08, P18, P23, P24, P29, P31
   core bench test_full_core_rate                    P12, P27
   regs_counter bench test_saturate_and_hold         P14, P16, P20
   equivalence proof                                 P28, P30
   ================================================  ==========================================

The register file's test bugs are caught by the reset values, the PSLVERR
rows and the refused accesses of test_reset_values_and_pslverr, which take
about 400 cycles. P06 makes every free slot count as busy, so STATUS.IDLE
reads clear after reset. P15 answers without ``psel``, which the register
file checker flags at once, and P26 keeps the register file busy after reset,
so that the first read waits until the cycle watchdog stops the test. P17
subtracts the column counts, and test_err_irq_and_counters holds events with
records whose header count then differs from the model. P19 sets ``out_last``
during reset, where no other test looks at it, and test_out_last_trailer_only
was written for it. It checks that ``out_last`` is low in every reset cycle
and high only with a trailer on the port, through three events after the
reset.

P28 and P30 survive their cases and are proved equivalent by
``formal/pix/mutants/P28_equiv.sby`` and ``P30_equiv.sby``, which
``make pix-formal`` runs. P28 sets ``mask_wait_q`` at reset, which the first
transfer loads again before any mask word can return. Its proof assumes that
a mask word comes back only while a MASK_DATA read waits for it, which is how
the column readers answer a read command. P30 sets ``high_full_q`` at reset,
which is loaded again in every cycle and read only beside a carry out of the
low part, and a zero count has none. Both are listed in
``dv/pix/mutants/waived.txt``. P21 left the table when its line was removed
from the core, and P31 was drawn in its place.

3 Results
=========

The figures of the targets are in the README, each with the make target that
measured it. The tests that fail and stay in the suite are listed in
``dv/pix/known_issues.txt``, which holds none at present.

``make pix-coverage`` runs every unit bench and every top-level case under
Verilator, from a random state of every flop, and merges their coverage of
``rtl/pix``. It leaves out eight runs: the four cases of test_pix_targets,
test_pr4_triggers_after_reset, test_pr5_two_cores_one_column,
test_mask_window and test_strobe_early_and_late. They still run in
``make pix-test``. The four directed cases reach no line, branch or cover
point that the other runs miss, as the run that adds them shows in the
following table. The target cases take hours each under Verilator, as under
the simulator, and a run of ``make pix-coverage PIX_LEFT_OUT=``, which leaves
no run out, had not finished when these figures were taken, so it is not yet
shown that they add no point.

.. table:: Coverage (``make pix-coverage``)

   ============  ======  ======================  ============================
   Measure       Target  Measured                With the four directed cases
   ============  ======  ======================  ============================
   line          90%     100.0% (275 of 275)     100.0% (275 of 275)
   branch        90%     99.7% (357 of 358)      99.7% (357 of 358)
   cover points  all     27 of 27                27 of 27
   tests                 34 passed, 0 failed     38 passed, 0 failed
   ============  ======  ======================  ============================

The branch missed is the else branch of ``LAST != FIRST`` in the count tree
of ``vmt_pix_column``, which only a column reader with an odd number of
cores can take. No line or branch is excluded from the figures. The reset
synchronizer and the RAM wrapper, which the block shares with the processor,
are counted in the processor's coverage.

The Verilator build of the top level differs from the simulations of
``make pix-test``. The regions are kept as modules
(``-fno-inline``) and the C++ is compiled without optimization, because the
logic of each of the 1,024 regions is written out once per instance. The
region checker is left out of the build for the same reason. The register
file checker is left out because its counter assertions take ``$past``
inside a generate loop, which Verilator 5.052 evaluates wrongly, so that they
fail on a correct counter. Both checkers run in every simulation of
``make pix-test``, and the region checker also in the core bench under
Verilator.

The wall times of the jobs are listed in the following table. They were
measured with two job slots on a machine that other work shared, so they
vary from run to run.

.. table:: Job times

   ===========================  =========  ==========================================
   Job                          Wall time  Notes
   ===========================  =========  ==========================================
   ``make pix-coverage``        903 s      352 s of it for the Verilator build of the
                                           top level, 1,287 s of simulation in all
   ``make pix-mutants``         155 s      30 rows, 2 to 34 s each, 292 s in all
   ``make pix-formal``          157 s      about 10 s of it for the two equivalence
                                           proofs
   ===========================  =========  ==========================================

4 Not covered
=============

The following were not covered. A counter reaching all ones at 32 bits is
reached only in the unit bench, at 10 bits. The assumption of the P28 proof,
that a mask word comes back only while a MASK_DATA read waits, is a property
of the column readers that no proof covers. The cover points are taken at the
top level only, so that no point names a region, core or column reader.
Every test runs on one seed.
