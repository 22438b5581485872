..
   ===========================================================================
   design_review.rst
   Faults found in the plan and their coverage
   ===========================================================================

=====================
Design review results
=====================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown by a concrete case.
The table gives the case, its severity, the fix and the test or run that
covers it. Tests marked (unit) are in ``dv/unit``, the others in ``dv/tb``,
and all run in ``make test``.

.. table:: Review findings

   =====  ===============================================  ========  ==============================================  ==============================
   Id     Failing case                                     Severity  Fix                                             Covered by
   =====  ===============================================  ========  ==============================================  ==============================
   DR-1   The two smallest offsets were chosen before the  high      Every track is looked up, the engine keeps the  test_directed (unit), test_dr1
          lookup, so a high pT on a larger offset was                two highest pT values. Four table copies, one
          lost and the decision bit was wrong.                       per engine pair on alternate cycles.
   DR-2   Threefold mode requested the empty central M2    high      The first hit M2 neighbour in configured order  test_corners (unit), test_dr2
          sector, so threefold never formed a track.                 is taken, else the central sector.
   DR-3   A pending commit absorbed later shadow writes.   medium    COMMIT_PENDING, with shadow writes and a        test_dr3, test_mode_write_*
                                                                     second commit refused with PSLVERR.
   DR-4   Spy rows of one identifier came from different   medium    Input recording stops at a pop boundary and     test_dr4_spy_freeze
          crossings, and a freeze could half-write a row.            output recording when that crossing's word
                                                                     has left.
   DR-5   A latency decrease of 5 cycles discarded a       low       Crossings are discarded only when their         test_dr5_dr9_latency_decrease
          crossing.                                                  release would not be later than the last one.
   DR-6   An error read popped the marker that recovery    high      An error pop keeps a head with flag1 set at     test_dr6_faults_around_marker*
          needed, losing about 256 crossings.                        RESTART_ID − 1 and RESTART_ID, and a lane
                                                                     holding a marker gives it up only when a word
                                                                     would otherwise be lost (CF-1).
   DR-7   A restart reused identifiers still open in the   high      A restart needs the 52 identifiers from         test_dr7_leave_injection
          ring after leaving injection.                              RESTART_ID to be closed.
   DR-8   An aborted crossing stayed open, so its held     medium    A crossing closes at its deadline. Replies for  test_dr8, test_reply_around_*
          request could leave and late replies were                  closed crossings are LATE.
          flagged MISMATCH or lost.
   DR-9   A latency decrease skips crossings, and a flag   medium    None to the mechanism. The gap is marked by     test_dr5_dr9_latency_decrease
          error inside the gap has no word.                          RESYNC and bounded, and its flags are still
                                                                     checked.
   DR-10  The pT index did not fit 4,096 entries.          medium    Folded 12-bit index with an offset in M1 pads   test_dr10_offset_range
                                                                     of the seed region, shown to cover the
                                                                     largest field registers.
   DR-11  Three adjacent worst-case crossings time out.    medium    None to the mechanism. The capacity is stated   test_dr11_three_worst_case_*
                                                                     and target-2 traffic respects it.
   DR-12  Multi-port arrays exceed the RAM rule.           low       Multi-port arrays are flop register files.      make synth
   =====  ===============================================  ========  ==============================================  ==============================

2 Second review
===============

A second reading of the plan found the cases below. Each held for the plan
and was fixed in the specification before the RTL was written.

.. table:: Second review findings

   =====  ===============================================  ========  ==============================================  ==============================
   Id     Failing case                                     Severity  Fix                                             Covered by
   =====  ===============================================  ========  ==============================================  ==============================
   SR-1   A flag1 error on one lane four crossings before  high      An error pop keeps a flag1 head only at         test_false_marker_four_before
          the restart identifier is kept as a marker, and            RESTART_ID − 1 and RESTART_ID, and a marker
          reading restarts with that lane misaligned                 must also carry flag0 equal to bit 0 of
          without SYNC.                                              RESTART_ID.
   SR-2   A recovery inside a latency-decrease gap lets a  high      A count of discards is replaced by one rule     test_recovery_in_latency_gap
          new crossing queue behind older releases, so               for every pop: it is discarded unless its
          its word is late or lost.                                  release is later than the last one queued.
   SR-3   After two worst-case crossings the four-list     medium    The queue holds 16 lists, and BUSY counts as    test_worst_pair_then_singles
          queue overflows and ordinary crossings are                 a failure in the target-2 run.
          rejected with BUSY.
   SR-4   The permitted target-2 traffic exceeds the       medium    Target-2 traffic has six empty crossings        test_target2_traffic
          pool's capacity, so a later worst-case crossing            after a single worst-case crossing and twelve
          times out.                                                 after a pair.
   SR-5   Discarding a presented request at the abort      medium    A presented request stays unchanged until it    test_dr8, request assertion
          breaks the valid/ready contract.                           is taken, and its reply is LATE.
   SR-6   Reading starts on the cycle after the last       medium    The first pop is five cycles after the last     test_jitter_never_sync
          marker, so one cycle of arrival jitter empties             marker is taken, and the port contract allows
          the slowest lane at a pop.                                 ±2 cycles of jitter.
   =====  ===============================================  ========  ==============================================  ==============================

3 Integration findings
======================

The top-level runs found the case below after the units were integrated. The
plan was changed and the change reviewed in the same way.

.. table:: Integration findings

   =====  ===============================================  ========  ==============================================  ==============================
   Id     Failing case                                     Severity  Fix                                             Covered by
   =====  ===============================================  ========  ==============================================  ==============================
   IF-1   With 16 gatherer slots the second crossing of a  high      The gatherer holds 24 slots, so the second      test_target2_no_timeout
          worst-case pair can start only after eight                 crossing of a pair is dispatched right after
          candidates of the first have entered engines.              the first. The run of 2,000 target-2
          Its requests leave near t + 97 and its last                crossings then has no timeout.
          result arrives near t + 209, after its deadline
          t + 206, so target 2 fails.
   =====  ===============================================  ========  ==============================================  ==============================

4 Closure findings
==================

Retiming the design for 400 MHz and testing recovery at the full lane skew
changed the alignment rules. The cases below were worked through the changed
plan in the same way before the RTL was changed, and the table keeps them.

.. table:: Closure findings

   =====  ===============================================  ========  ==============================================  ==============================
   Id     Failing case                                     Severity  Fix                                             Covered by
   =====  ===============================================  ========  ==============================================  ==============================
   CF-1   At 150 cycles of skew the lead lane holds 16     high      A lane keeps its marker in a full FIFO and      test_first_start_full_skew,
          words a few cycles before the lag lane's                   gives it up only when a word is taken while     test_flip*_lane, test_drop_*,
          marker arrives. Dropping the marker of a full              the FIFO is full and not every head is a        test_target3_full_skew
          lane there meant that a first start or a                   marker.
          recovery never ended.
   CF-2   A duplicated word on a lane that holds 16 words  medium    None. A 16-deep FIFO cannot hold the extra      test_dup_lead_lane,
          at a pop overflows the FIFO and destroys a real            word, and the port contract allows the skew.    test_dup_lead_lane_steady_jitter
          word up to 15 crossings ahead of the error pop,            Section 4.3 states the bound of 143, and the    (known failures)
          so recovery can cost up to 143 crossings.                  README lists the miss.
   CF-3   An overflow during the wait before a blocked     medium    A blocked restart pop is a pop for the          test_dup_lag_lane_steady_jitter
          restart marked the next restart pop in error,              overflow rule, so the overflow is not carried
          so the lanes could hunt forever.                           into the next pop.
   CF-4   The pT table write reached 32 macros from one    medium    Each copy and bank registers the write before   make synth, assertion
          register in one cycle and missed the clock by              its macros, so the standby bank is written one  a_staged_write_other_bank
          1,027 ps.                                                  cycle later, in every copy at once.
   CF-5   Registering the request outputs could present a  medium    The decision builder announces each close one   test_dr8, request assertion
          request in the cycle its crossing closes.                  cycle ahead, and the output register loads
                                                                     only a request whose crossing stays open.
   =====  ===============================================  ========  ==============================================  ==============================

5 Release findings
==================

A directed simulation after release 1.0 found the case below. The datasheet
states the rule, the RTL follows it, and the case is a test.

.. table:: Release findings

   =====  ===============================================  ========  ==============================================  ==============================
   Id     Failing case                                     Severity  Fix                                             Covered by
   =====  ===============================================  ========  ==============================================  ==============================
   RF-1   A LUT_SWAP pending at the first injected pop     high      Injection counts as reading from the cycle      test_lut_swap_*,
          applied in the pop's own cycle, so the crossing            after its entry, so no commit or pT swap        test_commit_before_first_*,
          kept the old pT bank, which then looked idle               applies in a pop's cycle (section 11).          test_commit_in_injection_wait,
          for one cycle. A pT write set up in the cycle              Assertions a_no_commit_at_pop and               test_commit_with_enable_*
          after the pop was accepted and changed that                a_tags_active_after_pop
          crossing's pT. COMMIT behaved the same way.
   =====  ===============================================  ========  ==============================================  ==============================
