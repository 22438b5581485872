..
   ===========================================================================
   design_review.rst
   Faults found in the pixel readout plan and their coverage
   ===========================================================================

================================
Vagos-PXR design review results
================================

1 Findings of the plan review
=============================

The plan of the pixel readout was reviewed before design work by a reviewer
who had only the requirements and the plan. Each finding below was shown by a
concrete case. The table gives the case, its severity, the fix and the test or
run that covers it. Tests are named as module.case, and every module is a
top-level test in ``dv/pix/tb`` run by ``make pix-test``. A module named
alone is covered by all of its cases.

.. table:: Review findings

   =====  ================================================  ========  ================================================  ====================================================
   Id     Failing case                                      Severity  Fix                                               Covered by
   =====  ================================================  ========  ================================================  ====================================================
   PR-1   The output target could not be met. Triggers on   serious   The target is measured with a backlog. The        test_pix_targets.test_target_backlog,
          consecutive crossings open a tag only every ten             output is held off until all 32 tags are held,    with the other targets in
          cycles, so 32 events of about 128 words in all              and from the rise of ``out_ready`` to the last    test_pix_targets.test_target_l16,
          spread over at least 314 cycles (41 % busy),                trailer it must carry a word on at least 90 % of  test_pix_targets.test_target_l500,
          whatever the builder does.                                  the cycles.                                       test_pix_targets.test_target_loss_l500
   PR-2   A column FIFO overruns. Records reach it about    serious   Cores and column readers grant on credits (free   test_pix_review.test_pr2_backpressure_many_records,
          three cycles after their grant, so a reader that            entries less records in flight), and the column   the overflow assertion of the column FIFO
          stops on the full flag at 15 entries still                  FIFO carries an overflow assertion.
          pushes three records, two are lost, and the
          builder waits forever for the column's count.
   PR-3   With ``out_ready`` low and all 32 tags open, a    serious   Allocation, open, release and per-reader          test_pix_review.test_pr3_all_tags_held_then_reuse
          reader that has finished tags 0 to 31 returns to            pointers have one bit more than the tag. A core
          tag 0, whose trailer has not left, and reads it             or reader works only between its own pointer and
          again with its old count (hang), or reads the               the open pointer, and a tag is held until the
          records of the reused tag under the old count.              cycle after its trailer is taken (interface
                                                                      section 6.2).
   PR-4   A trigger in the first L crossings after reset    serious   A 512-bit valid vector of the crossing ring,      test_pix_review.test_pr4_triggers_after_reset
          reads a ring entry that was never written                   cleared by reset. An entry that is not valid
          (L = 500, trigger at tick 20 reads entry 32), so            reads as BCID 0 with no flags (interface
          its BCID and flags are stale or unknown.                    section 4.3).
   PR-5   Masking a core while its grant is in flight lets  serious   Each core streams its records of a tag in region  test_pix_review.test_pr5_two_cores_one_column
          a later core of the column overtake it (regions             order into a skid queue and masks only regions,
          2 and 7 of core 0 with region 0 of core 1 leave             and the reader merges the cores strictly in row
          as c0r2, c1r0, c0r7), so a few per cent of                  order by their per-core counts (interface
          events differ from the model in record order.               section 7.1).
   PR-6   A column reader supplies one record per cycle     minor     The rate is stated (interface section 7.2), and   test_pix_targets.test_target_backlog
          and a hit word holds two, so a full-matrix event            the builder pairs records of two columns where
          runs at about half the output rate.                         both are waiting.
   PR-7   Checking a strobe against the previous strobe     minor     Spacing is checked against the previous applied   test_pix_strobe
          received lets one glitch drop the next real                 strobe. An early strobe is ignored, a late one
          strobe too, and a missing strobe shifts the tick            is applied, and both set STROBE_ERR (interface
          against the real crossing without a flag.                   section 4.1).
   PR-8   The outcome of same-cycle meetings was not        minor     ``ecr`` acts first (L1ID 0), a tag is held until  test_pix_review.test_pr8_collisions
          stated: ``ecr`` with ``trig``, a trailer against            the cycle after its trailer, both triggers make
          the tag limit, an external with an injection                one, and a write acts from the first strobe
          trigger, and a register write between                       sampled after its transfer, carried down the
          ``bx_strobe`` and the regions' strobe.                      strobe pipeline (interface section 11).
   PR-9   A reset cuts an event short without               minor     Every word carries a 2-bit type (interface        test_pix_reset
          ``out_last``, and the receiver takes the next               section 3).
          header as a hit word.
   PR-10  Budget slips: 0.3 % of 500 crossings is 1.5       minor     Both corrected in the plan's budgets. No test,    none
          waiting slots, not 1.7, and a slot is written at            because the figures are arithmetic.
          the strobe and again when it is granted.
   =====  ================================================  ========  ================================================  ====================================================
