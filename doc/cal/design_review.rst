..
   ===========================================================================
   design_review.rst
   Faults found in the calorimeter plan and their coverage
   ===========================================================================

================================
Vagos-CJT design review results
================================

1 Findings of the plan review
=============================

The plan of the calorimeter trigger was reviewed before design work by a
reviewer who had only the requirements, the muon processor's architecture and
the plan. Each finding below was shown by a concrete case. The table gives the
case, its severity, the fix and the test or run that covers it. Tests named
with a module are top-level tests in ``dv/cal/tb`` and run in ``make
cal-test``. Tests marked (unit) are in ``dv/cal/unit`` and run in the same
target.

.. table:: Review findings

   =====  ================================================  ========  ================================================  ===========================================
   Id     Failing case                                      Severity  Fix                                               Covered by
   =====  ================================================  ========  ================================================  ===========================================
   CR-1   A latency decrease that discards only             serious   A crossing is kept only if its release is at      test_cal_modes.test_latency_decrease_every_digit,
          floor((L0 − L1) / 10) crossings lets frames                 least six cycles after the last kept release,     test_cal_modes.test_restart_in_discard_window,
          overlap on the port (200 to 195, 80 to 64).                 checked at every pop (interface section 4.4).     align (unit)
   CR-2   A restart pops 1 to 10 cycles after the SYNC      serious   Every pop comes at least ten cycles after the     test_cal_modes.test_restart_offsets,
          crossing's pop and reloads the grid while the               previous one (section 4.1).                       align (unit)
          previous crossing's phases run.
   CR-3   The column sums of the next crossing overwrite    serious   The 16 column sums are copied into a holding      test_cal_review.test_cr3_back_to_back_phi_profiles
          those that the shared multipliers still read,               register that changes only once per crossing.
          so Ex and Ey mix two crossings.
   CR-4   Saturation forced only the reported ET, so a      serious   A saturated object's compare value is the         test_cal_review.test_cr4_saturation_cases,
          saturated cluster could lose the local maximum,             largest value for the local maximum, seed and     egamma (unit), jet (unit)
          fail H/E, or count HCAL saturation as e/γ.                  sort. H/E is skipped for an ECAL-saturated
                                                                      cluster, and only ECAL saturation counts.
   CR-5   The restart check against queued identifiers      minor     Dropped. Frames leave in queue order, the head's  test_cal_targets (frame order and timing)
          guarded nothing and searched a RAM.                         release time is in flops, and the queue's write
                                                                      and read never share a port in one cycle.
   CR-6   The spy and injection move a crossing over ten    minor     A 36 × 258-bit staging register holds the raw     test_cal_spy.test_recording_and_freeze,
          cycles, but the grid loads in one.                          crossing for the spy and for injection.           test_cal_spy.test_injection
   CR-7   SATURATED covered core towers only, while edge    minor     SATURATED covers the core and the towers of       test_cal_review.test_cr4_saturation_cases,
          objects hold halo towers.                                   every reported object.                            test_cal_review.test_edge_clusters_with_halo
   CR-8   At seven crossings of skew a lane fills in the    minor     A hunting lane gives up its marker only when a    test_cal_modes.test_restart_at_largest_skew,
          cycle of the slowest marker, and a rule that                word arrives at its full FIFO.                    align (unit)
          drops the marker on full never restarts.
   CR-9   Signed 10-bit coefficients at 1/512 cannot        minor     Coefficients are signed 11 bits.                  test_cal_review.test_cr3_back_to_back_phi_profiles
          hold +1.
   CR-10  A reset during a frame cuts it short.             minor     Stated in section 12. The receiver finds the      test_cal_reset
                                                                      next frame by its first beat.
   =====  ================================================  ========  ================================================  ===========================================

The budgets of the plan were recomputed in the same review and found sound:
a pipeline depth near 21 to 25 cycles against the limit of 40, every internal
sum wide enough, a frame payload of about 251 bits in six beats, and at most
about 52 queued frames against 64.

2 Findings during design
========================

The findings below were made while the units and the reference model were
written and tested. Each was shown by a worked case.

.. table:: Findings during design

   =====  ================================================  ========  ================================================  ===========================================
   Id     Failing case                                      Severity  Fix                                               Covered by
   =====  ================================================  ========  ================================================  ===========================================
   CR-11  A deposit confined to one tower block gives a     serious   Jets are seeded on the local maximum of the       test_cal_jets.test_jet_single_block,
          3 by 3 plateau of equal jet sums. The tie rule              block compare values, a saturated block           test_cal_jets.test_jet_ties,
          picks the top-left position, whose own block is             comparing as 2047, and the ET is the 6 by 6 jet   test_cal_jets.test_jet_shared_towers,
          empty, so no jet is found below JET_SEED. A                 sum around the seed (interface section 7).        test_cal_jets.test_jet_saturation_and_halo,
          small deposit elsewhere in the window can move                                                                test_cal_jets.test_jet_random_blocks,
          the unique maximum onto an empty block as well.                                                               model test test_single_block_deposit_seeds_its_block
   CR-12  A lone tower in core row or column 4 is not       none      Intended. The tied halo anchor comes first in     model test test_eg_edge_anchor_uses_halo_neighbours
          reported by this region.                                    raster order, so the neighbouring region
                                                                      reports the cluster and it is not counted twice.
   CR-13  One duplicated word of RESTART_ID − 1 on the      serious   A restart pop in error keeps no marker. It pops   test_cal_recovery.test_dup_before_marker_restart_loop,
          latest lane at 70 cycles of skew makes every                every non-empty enabled lane, and hunting starts  align (unit)
          restart pop fail, because the earliest lane                 again from the next cycle, so the restart waits
          overflows while every marker is kept for the                for the next markers (interface sections 4.2
          next restart pop. Alignment never resumes.                  and 4.3).
   =====  ================================================  ========  ================================================  ===========================================
