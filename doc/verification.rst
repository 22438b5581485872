..
   ===========================================================================
   verification.rst
   Top-level test plan of Vagos-MTP
   ===========================================================================

=============================
Vagos-MTP top-level test plan
=============================

1 Design
========

The top level ``vmt_top`` is verified by a cocotb testbench against a
transaction-level reference model. Both are written from the interface
datasheet only. The model predicts every decision word, its release cycle,
the requests on the eight request lanes and the output spy rows. The
testbench drives and samples every port at the falling edge of ``clk`` and
counts cycles itself, so cycle n of the datasheet is the n-th falling edge.

The model is cycle-stepped but transaction-level. It holds the 56 lane
FIFOs, the alignment state, the two register banks and the two pT banks, the
ring of open crossings and one receiver per reply lane. It is fed with the
stimulus as applied (lane words, request handshakes, reply beats and APB
accesses of each cycle) and uses the identification, request and tracking
functions of the algorithm model for everything inside a crossing.

1.1 Files
---------

The testbench files are listed below.

.. table:: Testbench files

   ===============================  ==============================================
   File                             Contents
   ===============================  ==============================================
   dv/model/vmt_model.py            reference model of the block
   dv/model/vmt_algo.py             identification, requests and tracking
   dv/model/vmt_geometry.py         synthetic geometry and neighbour tables
   dv/model/test_vmt_model.py       self-consistency tests of the model
   dv/tb/vmt_env.py                 APB master, cycle loop, scoreboard
   dv/tb/vmt_links.py               section-link drivers and front-end responder
   dv/tb/vmt_traffic.py             crossing contents and pad maps
   dv/tb/vmt_scenarios.py           directed crossing contents
   dv/tb/vmt_regmap.py              register offsets parsed from sw/vmt_regs.h
   dv/tb/test_top_*.py              top-level tests
   dv/checkers/vmt_cover.sv         cover properties of section 5.1, with
                                    vmt_eval_cover.sv, vmt_engine_cover.sv and
                                    their bind files
   build/sim/top.f                  file list of the simulated design, made by make
   ===============================  ==============================================

2 Testbench components
======================

The components and their controls are given in the following table.

.. table:: Components

   ==================  ============================================================
   Component           Behaviour and controls
   ==================  ============================================================
   Section links       56 lanes, phase P\ :sub:`l` up to 150 cycles, jitter ±2
                       cycles per word, front-end counter with restart. The jitter
                       range of one lane can be fixed or follow a rule per
                       crossing. Faults per lane and crossing: flipped flag0 or
                       flag1, dropped, duplicated and extra words, a silent span,
                       a counter offset.
   Front end           128-crossing pad-map ring indexed by identifier, round trip
                       plus a random spread per reply, so replies of different
                       stations are reordered. Random backpressure on
                       ``req_ready`` and programmed holds per lane. Per reply:
                       missing, delayed, duplicated, wrong sector, wrong
                       identifier, wrongly split halves, or last beat at a given
                       cycle.
   Decision sink       samples ``dec_valid`` and ``dec_data`` every cycle with its
                       cycle number
   APB master          APB4 transfers with setup and access phases, offsets from
                       the register header, PSLVERR and read data compared with
                       the model where it predicts them
   Environment         programs geometry, neighbour, M1 window and pT tables, the
                       shadow bank and the control register, and enables the links
                       away from any marker
   ==================  ============================================================

3 Checks on every run
=====================

The checks below run in every test and fail the test on the first mismatch.

.. table:: Checks

   ====================================  =======================================
   Check                                 Rule
   ====================================  =======================================
   decision word                         equal to the model, all 32 bits
   release cycle                         exactly t + L, no word in other cycles
   order                                 identifiers advance by one from word
                                         to word unless the word has RESYNC
   requests                              per lane in the model's order and
                                         sector, stable until taken, never first
                                         presented two cycles after the deadline
   unpresented requests                  every request of a crossing is
                                         presented before its deadline unless the
                                         lane holds an earlier request
   reset                                 no ``dec_valid``, ``req_valid``,
                                         ``irq`` or ``pready`` while ``rst_n`` is
                                         low
   APB                                   PSLVERR and read data where the model
                                         predicts them
   output spy                            decision word, count word and results
                                         received of every recorded row, where a
                                         test freezes the spy
   event counters                        CNT_WORDS, CNT_LOST, CNT_RECOVERY,
                                         CNT_LATE and CNT_FLAG0..7, where a test
                                         stops the links and reads them
   ====================================  =======================================

3.1 Engine timing
-----------------

The datasheet does not fix when an engine finishes, so the model never guesses
it. A crossing whose dispatched sectors were not all answered before its
deadline times out with MISSING. A crossing whose last reply lands less than
two cycles before its deadline times out without MISSING, because its result
cannot be taken in time. Otherwise the model expects completion.

A test that makes TIMEOUT or BUSY possible states it in one of three ways. A
loose test accepts, for any crossing with candidates, either the model's word
or a rejected word with zero pT values, decision 0, TIMEOUT (with or without
MISSING) or BUSY, and the same RESYNC, MISMATCH and LATE flags. A margin of m
cycles accepts TIMEOUT without MISSING only where the last reply lands within
m cycles of the deadline. A rule on the crossing's contents makes only the
matching crossings loose. Release cycle, order and the request order hold in
every case. Target-2 traffic is never loose.

4 Tests
=======

Every test runs on a fixed seed. Random initial state is applied by the run
command. The number of crossings of the long runs is read from the
environment variable ``VMT_XINGS``.

4.1 Random traffic, reset and enable
------------------------------------

The following tests run random traffic and the reset and enable procedures.

.. table:: Random, reset and enable tests

   ====================================  =========================================
   Test                                  Stimulus and checks
   ====================================  =========================================
   test_random_l80, test_random_l200     0 to 4 muons and 2 % background per
                                         crossing, round trip 16 (L = 80) or 24
                                         plus 0 to 12, 20 % backpressure, reply
                                         gaps, loose
   test_first_access_after_reset         static-table write and ID read set up in
                                         the first cycle after ``rst_n`` rises
   test_reset_mid_traffic                reset with requests and replies in
                                         flight, first access and lane words in
                                         the first cycle after, reset values,
                                         IDLE, traffic again
   test_register_access                  every refused access of the PSLVERR
                                         table that needs no traffic, write
                                         strobes, shadow read-back, commit while
                                         stopped
   test_enable_disable_under_traffic     ENABLE cleared five cycles after a pop,
                                         one more pop, words of crossings in flight
                                         on time, IDLE, re-enable with a new
                                         latency, event counters
   test_spy_freeze_by_mask               FREEZE_MASK of zero, of other flags and
                                         of SYNC, freeze when the SYNC word
                                         leaves, FREEZE and SPY_FROZEN read back,
                                         input and output rows paired
   test_lost_and_recovery_counters       CNT_LOST and CNT_RECOVERY after flag
                                         faults, a long recovery, a
                                         latency-decrease discard and a flag
                                         error inside the gap
   ====================================  =========================================

4.2 Corner cases
----------------

The corner cases of the requirements are covered by these tests.

.. table:: Corner-case tests

   ====================================  =========================================
   Test                                  Stimulus and checks
   ====================================  =========================================
   test_boundary_seed_two_neighbours     M4 central empty with two and with one
                                         mask neighbour hit, M2 with 0 to 2
                                         neighbours, fourfold then threefold
   test_cap_and_cap_plus_one             CAP 4, 12 and 1 with cap and cap + 1
                                         candidates, spy mode, output rows read
   test_seed_without_m1_window           central seeds whose M1 window lists no
                                         sector, beside seeds with full windows
   test_reply_around_deadline            M3 reply ending at d − 1, d and d + 1
   test_identifier_wrap_and_recovery     RESTART_ID 127, wraps in reading and
                                         after a recovery restart
   test_decrease_gap_then_flag_error     L = 511 to 64 with 44 crossings
                                         discarded, flag0 flipped on the first
                                         kept crossing, one word with SYNC and
                                         RESYNC
   test_m1_and_m2_ties                   M1 pads at equal distance and different
                                         x, M2 pads at columns 2c and 2c + 1,
                                         pT table making the tie visible
   test_mode_write_during_burst          commits of cap, field widths,
                                         coincidence, latency up and down,
                                         threshold and a pT bank swap under
                                         traffic, shadow writes while pending
   test_reply_faults                     6 % of replies missing, duplicated, with
                                         a wrong sector or identifier, wrongly
                                         split or 300 cycles late, event counters
   ====================================  =========================================

4.3 Design-review findings
--------------------------

Each design-review finding that simulation can show has its own test, listed
below. DR-12 concerns the RAM mapping and is covered by synthesis.

.. table:: Design-review tests

   =====  ========================================  ================================
   Case   Test                                      Stimulus and checks
   =====  ========================================  ================================
   DR-1   test_dr1_top_two_after_lookup             multi-track candidates, random
                                                    pT table, at least one crossing
                                                    where the two smallest offsets
                                                    do not hold the two highest pT
   DR-2   test_dr2_threefold_m2_neighbours          threefold, M2 central empty,
                                                    0, 1 and 2 neighbours hit
   DR-3   test_dr3_write_during_pending_commit      commit pending behind L = 511,
                                                    shadow write, latency write and
                                                    second commit refused
   DR-4   test_dr4_spy_freeze                       spy mode, freeze, all output
                                                    rows and the last input rows
   DR-4   test_spy_command_after_freeze             spy command writes at every
                                                    offset around a freeze, PSLVERR
                                                    inside the row-write window
   DR-5   test_dr5_dr9_latency_decrease             decreases of 5, 10 and 15
                                                    cycles, then 511 to 64
   DR-6   test_dr6_faults_around_marker,            drop, duplicate and flags at
          test_dr6_faults_around_marker_max_skew    R − 1, R and R + 1, crossings
                                                    within 140 cycles (loss at most
                                                    128) and 150 cycles (at most
                                                    141)
   DR-7   test_dr7_leave_injection                  injection left a few crossings
                                                    before the front end's marker,
                                                    restart blocked once
   DR-8   test_reply_around_deadline,               late replies and a request
          test_dr8_request_held_past_deadline       held past its deadline
   DR-9   test_dr5_dr9_latency_decrease             flag error inside the 44-word
                                                    gap, no word, one recovery
   DR-10  test_dr10_offset_range                    largest field registers, M1 hit
                                                    at both edges of the field
   DR-11  test_dr11_three_worst_case_crossings      three adjacent worst-case
                                                    crossings, later single
                                                    candidates complete
   =====  ========================================  ================================

Further alignment and capacity cases are covered by the following tests.

.. table:: Alignment and capacity tests

   ======================================  =============================================
   Test                                    Check
   ======================================  =============================================
   test_false_marker_four_before           flag1 set four crossings before the marker on
                                           one lane, restart at the real marker, no
                                           later SYNC
   test_recovery_in_latency_gap            dropped word inside a 511 to 64 gap
   test_restart_seven_cycles_after_error   every head a marker two cycles after an
                                           error pop, restart pop seven cycles after
                                           it, SYNC word without TIMEOUT
   test_worst_pair_then_singles            two 12-candidate worst-case crossings, then
                                           single candidates, no BUSY
   test_target2_traffic                    section 15 traffic, no TIMEOUT or BUSY
   test_dr8_request_held_past_deadline     held request stable, its reply LATE
   test_jitter_never_sync                  jitter ±2 over 1,500 crossings, no SYNC
   test_silent_lane_and_counter_restart    a lane silent for 30 crossings, a front end
                                           restarting its counter, a lane counter two
                                           ahead
   ======================================  =============================================

The commit and pT swap rules around the first injected pop and the restart
wait (section 11 of the interface datasheet) are covered by the following
tests. Each checks the PSLVERR of the named accesses and the pT values or
decision bit of the crossings against the bank contents.

.. table:: Commit and pT swap tests

   ========================================  ===========================================
   Test                                      Check
   ========================================  ===========================================
   test_lut_swap_before_first_injected_pop   LUT_SWAP in the cycle before the first
                                             injected pop waits for the next pop, a pT
                                             write set up after the pop is refused, and
                                             the crossing keeps the old pT bank
   test_lut_swap_in_injection_wait           LUT_SWAP in the wait applies to the first
                                             injected pop, a pT write in the wait is
                                             refused, one after the pop reaches the
                                             next crossing after a second swap
   test_commit_before_first_injected_pop     COMMIT in the cycle before the first
                                             injected pop applies to the next pop, a
                                             shadow write after the pop is refused
   test_commit_in_injection_wait             COMMIT in the wait applies to the first
                                             injected pop
   test_commit_with_enable_into_injection    ENABLE and COMMIT in one write from idle,
                                             the commit applies in the entry cycle and
                                             the counter loads the old RESTART_ID
   test_commit_in_restart_wait               COMMIT in the restart wait applies to the
                                             pop after the restart pop
   ========================================  ===========================================

4.4 Targets
-----------

The targets are measured by the tests below over ``VMT_XINGS`` crossings,
20,000 by default. Each prints its figures in the log.

.. table:: Target tests

   ========  ==========================================  ==================================
   Target    Test                                        Measured
   ========  ==========================================  ==================================
   1         test_target1_latency_80,                    words, release spread, timing
             test_target1_latency_200                    errors, rejected words
   2         test_target2_no_timeout                     worst-case crossings, TIMEOUT and
                                                         BUSY words (both must be zero)
   3         test_target3_flag_mismatch_and_recovery,    one lane fault every 280 to 420
             test_target3_full_skew                      crossings on a random lane, outer
                                                         lanes 140 and 150 cycles apart in
                                                         the marker pattern of section 4.5,
                                                         SYNC of a flag fault in its own
                                                         word, crossings lost per fault
   ========  ==========================================  ==================================

Every target figure comes from a run of its own. No two targets share both the
latency and the traffic: target 1 at L = 200 runs random crossings while
target 2 runs worst-case crossings at the same latency, and target 3 adds lane
faults, whose recoveries lose crossings that target 1 would count. The two
target-3 runs differ in skew.

4.5 Recovery at the full skew
-----------------------------

The recovery tests drive the links at the full skew of the port contract.
Lane 3 leads and lane 50 lags by exactly 150 cycles in every crossing, and the
other lanes jitter by ±2 cycles between them. In the marker pattern both outer
lanes are 2 cycles late on a marker crossing and 2 cycles early on the 15
crossings after it, so the lead lane holds 16 words a few cycles before the lag
lane's marker arrives. With steady jitter the outer lanes have none, and the
lead lane holds 16 words at every pop. The links start with steady jitter,
and the pattern applies from the first word on.

A fault test places one fault on one outer lane at R − 1, R, R + 1 and R + 14
for a marker crossing R, 300 crossings apart. Crossings lost are counted from
the decision words. The identifiers of two consecutive words give the gap
modulo 128, and their release cycles select the wrap. The losses of every
recovery that one fault causes are added and compared with 128. A flag fault
must be reported in the word of its own crossing. Links that have not
restarted 300 crossings after the marker are restarted through ENABLE before
the next fault.

The tests are listed in the following table.

.. table:: Full-skew recovery tests

   ==========================================  =========================================
   Test                                        Stimulus and checks
   ==========================================  =========================================
   test_flip0_lead_lane,                       flag0 flipped on lane 3 or lane 50,
   test_flip0_lag_lane                         marker pattern, loss per fault, own word
   test_flip1_lead_lane,                       flag1 flipped, as above
   test_flip1_lag_lane
   test_drop_lead_lane,                        dropped word, loss per fault
   test_drop_lag_lane
   test_dup_lead_lane,                         duplicated word, loss per fault
   test_dup_lag_lane
   test_dup_lead_lane_steady_jitter,           duplicated word with steady jitter, where
   test_dup_lag_lane_steady_jitter             a duplicate of R − 1 on lane 3 pushes
                                               marker R out of the full FIFO
   test_first_start_full_skew,                 first start in the marker pattern or with
   test_first_start_full_skew_steady_jitter    steady jitter, first pop START_WAIT
                                               cycles after the last marker of the first
                                               marker crossing taken wholly after
                                               ENABLE, no SYNC in 300 crossings
   ==========================================  =========================================

The model's own tests repeat every fault case with both jitter schedules. The
four cases in which a duplicate on lane 3 costs more than 128 crossings, as
section 4.3 of the datasheet admits, are marked as expected failures.

4.6 Register file
-----------------

The register file is tested at the top level by ``dv/tb/test_top_regs.py``.
The model predicts ERR, IRQ_EN, FREEZE_MASK, LANE_ERR, NOT_READY and every
event counter, and ``irq`` is compared with the model in every cycle of these
tests.

.. table:: Register-file tests

   ========================================  =========================================
   Test                                      Stimulus and checks
   ========================================  =========================================
   test_first_access_and_refused_accesses    seven accesses queued from the first
                                             cycle after ``rst_n`` rises, then every
                                             row of the PSLVERR table that needs no
                                             traffic (unmapped and misaligned
                                             addresses, write strobes, read-only
                                             registers, write-only tables, range
                                             checks on all 32 bits), nothing changed
                                             afterwards, accepted edge values,
                                             ``pprot`` ignored, no wait state
                                             outside the spy window
   test_spy_window_wait_states               spy buffer and command accesses while
                                             IDLE, at least two wait states each
   test_refusals_under_traffic               static table and HALF writes outside
                                             IDLE, shadow write and COMMIT while
                                             COMMIT_PENDING, LUT_SWAP and pT write
                                             while LUT_SWAP_PENDING, pT write while
                                             the standby bank is in flight, spy
                                             commands while the spy records
   test_error_register_and_irq               RESYNC, SYNC, OVERFLOW, TIMEOUT, MISSING,
                                             MISMATCH and LATE each left alone in ERR,
                                             then enabled, masked, all enabled, ERR
                                             written with zero and cleared, with
                                             ``irq`` held steady for 40 cycles each
                                             time, CNT_WORDS cleared under traffic,
                                             every counter cleared after the stop
   test_busy_irq                             request lanes held for 450 cycles at
                                             L = 511 until BUSY, then the same ERR
                                             and ``irq`` sequence for BUSY, loose
   test_lane_status_hunting_and_error        NOT_READY, LANE_ERR, HALF and HUNTING
                                             read through a first start, LANE_ERR
                                             bits 3 and 45 and NOT_READY through the
                                             recovery that follows, HALF write
                                             refused while hunting
   ========================================  =========================================

Counter saturation cannot be reached at 32 bits in simulation, so it is
tested in the unit bench ``dv/unit/counter`` with ``vmt_regs_counter`` at
COUNT_W = 12, set in its file list. Section 10.7 does not fix the cycle in
which an increment is added, so the bench accepts a count that follows one of
three readings in every cycle of a test: the increment added at the next edge,
held one cycle first, or held one cycle first and dropped together with the
held one by a clear. The reading that held is printed in the log. In the run
of ``make build/unit/counter/results.xml`` every test followed the first.

.. table:: Counter unit tests

   ====================================  =========================================
   Test                                  Stimulus and checks
   ====================================  =========================================
   test_reset_value_and_single_events    zero after reset, single increments
   test_random_events_and_clears         4,000 cycles of random increments and
                                         clears, count compared in every cycle
   test_carry_between_halves             every increment across the boundary of
                                         the low half, never falling
   test_saturation                       all ones held under further increments,
                                         every approach to all ones, clears at
                                         all ones with increments in the same
                                         cycle
   test_reset_while_counting             reset with a count, count from zero
   ====================================  =========================================

With these tests ``make coverage`` measured 96 of 96 lines and 66 of 66
branches of ``vmt_regs.sv``. The counter bench is not part of that run, and
``vmt_regs_counter.sv`` reached 4 of its 6 lines there.

5 Cover points
==============

A coverage run needs the cover points below in addition to line and branch
coverage.

.. table:: Cover points of the test plan

   ===========================  ==================================================
   Cover point                  Bins
   ===========================  ==================================================
   candidates per crossing      0, 1, 2 to 11, 12, cap + 1 (OVERFLOW)
   CAP                          1, 4, 12
   coincidence                  fourfold, threefold × M2 central, one neighbour,
                                first of two neighbours, central fallback
   station match                M4 and M5 central, single neighbour, two neighbours
   M2 side                      central, left, right
   M1 sectors per candidate     0 to 4, shared with an earlier candidate
   duplicate requests           per station
   reply event                  complete, MISMATCH sector, MISMATCH identifier,
                                MISMATCH halves, duplicate, LATE
   reply cycle                  d − 1, d, d + 1
   request held at deadline     yes
   decision flags               each of the eight flags, and SYNC × RESYNC
   sync error cause             flag0, flag1, empty lane, overflow
   recovery                     restart taken, restart blocked by open identifiers
   latency decrease             discard 0, 1, 44, error inside the gap
   commit                       in reading, while stopped, pending with refusal
   pT swap                      under traffic
   operating mode               normal, spy, inject from idle, inject from reading,
                                leaving injection
   identifier wrap              127 to 0 in reading and at restart
   tracking ties                M1 equal distance, M2 equal distance
   reset                        mid-traffic, access in the first cycle after
   ===========================  ==================================================

5.1 Cover properties
--------------------

Every bin is a labelled cover property in one of three bound checkers.
``vmt_cover`` is bound into ``vmt_top`` and reads the ports, the nets of the
top level and, through the bind, internal nets of the alignment supervisor,
dispatcher, gatherer and register file. ``vmt_eval_cover`` is bound into each
of the 28 seed evaluators and ``vmt_engine_cover`` into each tracking engine,
and a point of these two is hit when any instance hits it. Every point is
held off until the checker has seen a reset, which loads a 32-bit key, so a
random start state never counts.

Duplicate requests have no M3 bin, because the M3 sector of a candidate is its
seed and two candidates of one crossing never share a seed. The deadline d of
a crossing is t + L − 4, taken from the pop stamp and the latency of its bank,
and a reply's cycle is that of its last beat. ``make coverage`` builds with
Verilator's ``--coverage-user``, reads the count of every labelled cover
property of the block's checkers from the coverage databases of all runs, and
fails naming each point that is missed or absent from the databases. The
points are listed in the following table.

.. table:: Cover properties

   ===============================  ================================================
   Point                            Hit when
   ===============================  ================================================
   c_cand_0, c_cand_1,              a crossing leaves identification with 0, 1, 2 to
   c_cand_2_to_11, c_cand_12        11 or 12 candidates found
   c_cand_cap_plus_1                a crossing with OVERFLOW and exactly CAP + 1
                                    candidates found
   c_cap_1, c_cap_4, c_cap_12       a crossing identified under CAP 1, 4 or 12 with
                                    at least CAP candidates
   c_coinc_fourfold                 a seed evaluator hits in fourfold mode
   c_coinc_three_m2_central         a threefold hit with the M2 central sector hit
   c_coinc_three_one_neighbour      a threefold hit, M2 central empty, exactly one
                                    M2 neighbour hit
   c_coinc_three_first_of_two       a threefold hit, M2 central empty, exactly two
                                    M2 neighbours hit, the first taken
   c_coinc_three_fallback           a threefold hit, M2 central and neighbours empty
   c_m4_central, c_m5_central       a seed with the M4 (M5) central sector hit
   c_m4_one_neighbour,              a seed with the M4 (M5) central sector empty and
   c_m5_one_neighbour               exactly one masked neighbour hit
   c_m4_two_neighbours,             a seed with the M4 (M5) central sector empty and
   c_m5_two_neighbours              exactly two masked neighbours hit
   c_m2_side_central, _left,        an evaluator hit whose candidate has M2 side
   _right                           central, left or right
   c_m1_sectors_0 to _4             a candidate enters the request search with 0 to
                                    4 M1 window sectors
   c_m1_shared                      an M1 sector of a candidate was requested by an
                                    earlier candidate of the crossing
   c_dup_m1, c_dup_m2, c_dup_m4,    a candidate's request on that station's lane is
   c_dup_m5                         dropped as already requested
   c_reply_complete                 a reply is taken by a waiting slot
   c_reply_mismatch_sector          a reply of an open crossing is refused while a
                                    slot holds its identifier and no slot of its
                                    crossing lists its sector on that lane
   c_reply_mismatch_id              a reply of an open crossing is refused, no slot
                                    of its crossing lists its sector on that lane,
                                    and a slot of another crossing waits for it
   c_reply_mismatch_halves          the two halves of an M1 or M2 reply of an open
                                    crossing disagree
   c_reply_duplicate                a reply is refused whose sector a slot of its
                                    crossing has already received on that lane
   c_reply_late                     a reply arrives for a closed identifier
   c_reply_before_deadline,         a complete reply whose last beat is in cycle
   _at_deadline, _after_deadline    d − 1, d or d + 1 of its crossing
   c_req_held_at_deadline           a request is presented and not taken in the
                                    cycle in which its crossing closes
   c_flag_<flag>                    a decision word with SYNC, OVERFLOW, BUSY,
                                    TIMEOUT, MISSING, MISMATCH, LATE or RESYNC
   c_flag_sync_resync               a decision word with SYNC and RESYNC
   c_sync_flag0, c_sync_flag1       a sync error at a link pop with a filled lane
                                    whose flag0 (flag1) differs from the expected
   c_sync_empty, c_sync_overflow    a sync error at a link pop with an empty lane
                                    or a lane that overflowed
   c_restart_taken                  a restart pop in a recovery
   c_restart_blocked                a restart refused by open identifiers
   c_decrease_discard_0, _1, _44    a kept pop at a lower latency than the previous
                                    kept pop, after 0, 1 or 44 discarded pops
   c_decrease_error_in_gap          a discarded pop with a sync error
   c_commit_reading                 a commit applied while reading
   c_commit_stopped                 a commit applied while reading is stopped
   c_commit_pending_refusal         a shadow or COMMIT write refused while a commit
                                    is pending
   c_pt_swap_traffic                a pT bank swap applied while reading with
                                    crossings open
   c_mode_normal, c_mode_spy        a kept pop whose bank has OPMODE normal or spy
   c_inject_from_idle               injection entered from idle
   c_inject_from_reading            a link pop that enters injection
   c_inject_leave                   an injected pop that leaves injection for
                                    hunting
   c_id_wrap_reading                a read pop with identifier 0 after a read pop
                                    with identifier 127
   c_id_wrap_restart                a read pop with identifier 0 after a restart
                                    pop with identifier 127
   c_m1_tie                         two or more M1 hits at the nearest distance of
                                    a candidate
   c_m2_tie                         M2 hits left and right of the extrapolation,
                                    the two nearest columns exactly as far
   c_reset_mid_traffic              ``rst_n`` low in the cycle after one with a
                                    crossing open or a request presented
   c_access_after_reset             ``psel`` high in the first cycle with ``rst_n``
                                    high
   ===============================  ================================================

6 Model rules for open points
=============================

Where the interface datasheet leaves a cycle or an outcome open, the model
uses the rules below. Tests avoid the cases the rules cannot settle, and the
rules apply until the datasheet says otherwise.

.. table:: Model rules

   ==========================================  ==============================================
   Point                                       Rule used
   ==========================================  ==============================================
   ENABLE written in access cycle a            in force from cycle a + 1, so an injected
                                               start from idle pops at a + 11
   commit of OPMODE inject while hunting       first injected pop 10 cycles after the first
                                               cycle in which the new bank is active
   leaving injection at pop t                  hunting takes lane words from t + 1
   empty lane while hunting                    drops a non-marker word taken in a cycle in
                                               which it was empty at the start
   overflow in the wait of a blocked restart   cleared when the lanes hunt again, so it
                                               does not fail the next restart pop
   ENABLE cleared in access cycle a            the first pop after cycle a is the last
   input spy row of a discarded crossing       not written, tests avoid it
   bank tag bits 905 and 906 of an input row   not compared, although the datasheet
                                               places them (section 12)
   register read in setup cycle s              shows the state at the end of one of the
                                               cycles s − 3 to s − 1, and ``irq`` in
                                               cycle c follows ERR and IRQ_EN of one of
                                               the cycles c − 3 to c − 1
   ERR and CNT_FLAG events                     the flags of each word as it leaves
   counter written in access cycle a           events of cycles a − 1 and a may or may
                                               not be counted, which differs from the
                                               datasheet's rule (section 10.7)
   ==========================================  ==============================================

7 Running
=========

``make test`` runs the unit benches and every top-level module on the
simulator, with ``vmt_top`` as the top, the RTL, the macro models and every
bound checker, and ``dv/tb``, ``dv/model`` and ``dv/unit`` on the Python path.
The model's own tests run with pytest in ``dv/model``. A failed cocotb test
leaves the simulator's exit status at zero, while a failing concurrent
assertion makes it non-zero without failing the cocotb test, so
``dv/check_results.py`` reads both the results file and the exit status. It
counts a failed case as a known issue only when ``dv/known_issues.txt`` lists
the case with a pattern that matches its whole failure message, and a
non-zero exit status always fails. The fault tests of test_top_recovery
therefore report a loss above 128 crossings in a failure of its own, raised
only after every other check of the test has passed. The
target runs take ``VMT_XINGS`` crossings, 20,000 by default.

The cases of test_top_targets, test_top_recovery and test_top_review run as
simulations of their own, so that ``make -j`` runs them side by side. Every
test is stopped by a cycle watchdog sized from the crossings it asks for, so
a hang ends as a failure and never as a wall-clock time-out. ``make mutants``
runs every deliberate test bug as a job of its own, on a copy of the
repository, against the one test case named in its row of
``dv/mutants/mutants.tsv``. Every row names a short directed case, never a
random or target run.

``make ci`` starts the longest jobs first: the target runs of both blocks,
then the formal proofs, the coverage builds, the other tests, the mutants,
and last lint and elaboration. Every simulation writes its wall time in seconds
to ``sim.seconds`` beside ``sim.rc``, and the jobs without a simulator write
``job.seconds`` in their folder. ``make ci-times`` lists them all for a build
folder, longest first (section 10).

The simulator compiles the design at the start of every run, in about one
second of wall time. Its work cache, which would keep the compiled design
for later runs, is not used with a random initial state, so every run
compiles again.

8 Coverage
==========

``make coverage`` runs the unit benches and the top-level tests unchanged
under Verilator with line coverage, the cover properties of section 5.1 and
assertions on, and merges the results on the source lines of ``rtl/``. It
fails when lines or branches are below 90 % or when a cover property is
missed. Tests that read ``VMT_XINGS`` run 2,000
crossings. The Verilator model of ``vmt_top`` is built once, and every
top-level run starts from that build. The cases of test_top_targets,
test_top_random, test_top_recovery and test_top_review run one per
simulation, so that each case's points can be weighed. No line or branch
is excluded.

The runs of random or target traffic are left out of this build:
test_target1_latency_80, test_target1_latency_200, test_target2_no_timeout,
test_target3_flag_mismatch_and_recovery, test_target3_full_skew,
test_random_l80, test_random_l200 and test_jitter_never_sync. They reach no
line or branch that the directed runs miss, and they still run in
``make test``. This was measured by one coverage run of all 43 simulations
(the two random cases then ran as one), whose databases were merged once
with all of them and once without the seven that held these cases. That
comparison counts lines and branches only. The figures are given below.

.. table:: Coverage with and without the random and target runs

   ======  ===============  ===============
   Metric  All 43 runs      Without the 7
   ======  ===============  ===============
   line    495 of 501       495 of 501
   branch  647 of 652       647 of 652
   ======  ===============  ===============

The same lines and branches are covered in both, not only as many. The seven
runs took 1,043 of the 4,770 simulation seconds of that coverage run. Every
cover property is hit without them. The figures of ``make coverage`` are
given below.

.. table:: Coverage of rtl/ (make coverage)

   ============  =======  ======  ========
   Metric        Covered  Points  Coverage
   ============  =======  ======  ========
   line          495      501     98.8 %
   branch        647      652     99.2 %
   cover points  76       76      100 %
   ============  =======  ======  ========

The uncovered lines lie in the units listed below, as read from the
annotated sources in ``build/coverage/annotated``.

.. table:: Uncovered lines

   ==================  =====  ====================================================
   File                Lines  Reason
   ==================  =====  ====================================================
   vmt_dispatch.sv     1      the default arm of the state machine, which cannot
                              be reached, and a direct count word taken while the
                              previous one is still held, which no test provokes
   vmt_regs.sv         1      the default arm of the control page decode, which
                              cannot be reached because only mapped words are
                              decoded
   vmt_spy.sv          1      the error arm for a word index that the register
                              file never forwards
   vmt_regs_counter    2      saturation of the 32-bit counters, which a
                              top-level run cannot reach, and the counter bench
                              covers it at 12 bits outside this run
   vmt_align.sv        1      ENABLE cleared while the unit waits for a restart,
                              which no test does
   ==================  =====  ====================================================

9 Gate-level runs
=================

Two targets outside CI simulate the netlist that ``make synth`` writes, with
the PDK's cell models and the macro models, starting from unknown values in
every register and memory. Both fail when the netlist is older than the RTL.

``make gl-top`` runs ``dv/gl/test_gl_top.py`` with the top-level environment
and the reference model. It uses the ports alone, since the netlist holds no
bound checker and no RTL hierarchy. After all tables are written, it sends 50
crossings (``VMT_XINGS``) of light random traffic at L = 120, with request
backpressure and reply gaps, disables the links, drains every word and reads
the event counters. Every word is compared exactly with the model. The test
also fails on unknown ``dec_valid`` or ``req_valid`` and on unknown data of a
lane whose valid is high.

``make gl-reset`` runs ``dv/gl/vmt_gl_reset_tb.sv``. It holds ``rst_n`` low
for eight cycles with all inputs idle, then releases it and starts an APB
transfer in the first cycle after release. From the third reset cycle on,
``dec_valid``, ``req_valid``, ``pready`` and ``irq`` must be low, and in each
of the 2,000 cycles after release ``dec_valid``, ``req_valid``, ``pready``,
``pslverr`` and ``irq`` must be known. Six transfers (ID and STATUS reads, a
write with partial strobes, an unmapped read, IRQ_EN and CTRL.ENABLE writes)
must each complete within eight wait states with the PSLVERR of section 10.6.
The links stay idle because the tables are not written.

The figures below were measured by the two targets.

.. table:: Gate-level results

   ==============  =======  =========================================  =========
   Target          Cycles   Checked                                    Result
   ==============  =======  =========================================  =========
   make gl-top     6,752    64 words, 105 candidates, 100 tracks,      pass
                            47 decisions, counters
   make gl-reset   2,008    2,000 cycles of five outputs, 6 transfers  pass
   ==============  =======  =========================================  =========

10 CI job times
===============

``make ci`` runs every job of the three blocks under one make, with as many
job slots as the machine has cores. Every simulation writes its wall time to
``sim.seconds`` beside ``sim.rc``, the mutant runs keep theirs in their
``.outcome`` files, and the lint, elaboration, formal, model and coverage
jobs of the processor and the calorimeter write ``job.seconds``. The pixel
lint, elaboration, formal and model jobs write no time. ``make ci-times``
prints one line per job (target, job folder, seconds), longest first, for the
build folder given by ``BUILD``. The figure of a coverage job includes its own
runs, which draw on the same job slots.

The times below come from ``.ci/run`` on a clean clone with an empty
``HOME``, pinned to two cores (``taskset -c 0,1``, so ``make -j2 ci``). The
machine has eight cores, and other work ran only on the other six. The run
passed in 3,759 s of wall time, and the jobs listed add up to 7,446 s. The
runs of a coverage job are counted in that job and not listed again.

.. table:: CI job times (make ci-times)

   ==============  ============================================================  =======
   Target          Job                                                           Seconds
   ==============  ============================================================  =======
   cal-coverage    cal/coverage                                                     1370
   coverage        coverage                                                         1226
   formal          formal                                                            475
   pix-test        pix/top/test_pix_targets/test_target_l500                         468
   pix-test        pix/top/test_pix_targets/test_target_loss_l500                    412
   pix-test        pix/top/test_pix_targets/test_target_l16                          408
   test-top        top/test_top_targets/test_target1_latency_200                     212
   test-top        top/test_top_targets/test_target2_no_timeout                      209
   test-top        top/test_top_targets/test_target1_latency_80                      198
   test-top        top/test_top_targets/test_target3_flag_mismatch_and_recovery      169
   test-top        top/test_top_targets/test_target3_full_skew                       161
   cal-formal      cal/formal                                                        151
   cal-test        cal/top/test_cal_targets/test_targets_l64                         113
   cal-test        cal/top/test_cal_targets/test_targets_l200                        109
   cal-test        cal/top/test_cal_recovery/test_target_recovery                    102
   test-top        top/test_top_corners                                               66
   pix-test        pix/top/test_pix_review                                            50
   test-top        40 shorter jobs, together                                         595
   cal-test        27 shorter jobs, together                                         235
   pix-test        16 shorter jobs, together                                         200
   mutants         30 shorter jobs, together                                         172
   cal-mutants     30 shorter jobs, together                                         116
   pix-mutants     30 shorter jobs, together                                         109
   test-model      1 shorter job                                                      46
   lint            1 shorter job                                                      37
   cal-lint        1 shorter job                                                      19
   test-unit       4 shorter jobs, together                                           13
   cal-test-model  1 shorter job                                                       4
   elab            1 shorter job                                                       1
   cal-elab        1 shorter job                                                       0
   ==============  ============================================================  =======

The processor's jobs take about 60 minutes of one core, the calorimeter's
about 37 and the pixel readout's about 27, of which its three
20,000-crossing target cases take 22.
