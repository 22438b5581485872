..
   ===========================================================================
   microarchitecture.rst
   Units, schedule and storage of Vagos-CJT
   ===========================================================================

==============================
Vagos-CJT microarchitecture
==============================

1 Units
=======

The block is split into nine units around the shared types of
``vmt_cal_pkg``. The top level ``vmt_cal_top`` only connects them and holds
the reset synchronizer and the free-running cycle stamp. The units and their
modules are listed in the following table.

.. table:: Units

   ==============  ======================  ==========================================
   Unit            Instance                Modules
   ==============  ======================  ==========================================
   alignment       u_align                 vmt_cal_align, 36 vmt_cal_lane_fifo
   tower grid      u_grid                  vmt_cal_grid
   e/γ finder      u_egamma                vmt_cal_egamma
   jet finder      u_jet                   vmt_cal_jet
   sorters         u_eg_sort, u_jet_sort   vmt_cal_sort, vmt_cal_sort_group,
                                           vmt_cal_sort_merge
   energy sums     u_sums                  vmt_cal_sums
   frame builder   u_frame                 vmt_cal_frame, vmt_cal_frame_fifo,
                                           vmt_cal_frame_queue
   register file   u_regs                  vmt_cal_regs, vmt_cal_regs_counter
   spy             u_spy                   vmt_cal_spy
   ==============  ======================  ==========================================

Both sorters are instances of ``vmt_cal_sort``, with 32 inputs for the e/γ
clusters and 8 inputs for the jets. The RAMs are placed through
``vmt_ram_sp`` and the reset through ``vmt_reset_sync``.

2 Cycle stamp
=============

``stamp_q`` is a 10-bit counter that advances every cycle. The alignment unit
adds the latency of the pop's bank to it, and the header of the crossing
carries the sum as its release stamp. The frame queue starts a frame when the
release stamp of its head equals the stamp of the next cycle. Latencies are at
most 511, so the stamps are compared modulo 1,024.

3 Internal interfaces
=====================

The interfaces between the units are listed below, with the units named by
their instance without the ``u_`` prefix. Cycle numbers follow the convention
of the interface datasheet (section 1.1), and t is the cycle of the pop.

.. table:: Internal interfaces

   ============================  ========  ====================  ===========================================
   Signal                        From      To                    Meaning
   ============================  ========  ====================  ===========================================
   regs_all_cfg                  regs      align, egamma, jet,   both register banks, from flops
                                           sums, spy
   regs_all_active_bank          regs      align, spy            active bank
   regs_align_commit_ready       regs      align                 the next pop takes the standby bank, which
                                                                 already holds the shadow
   regs_align_enable             regs      align                 CTRL.ENABLE
   regs_all_lane_en              regs      align, grid           LANE_EN
   regs_grid_tower_mask          regs      grid                  tower mask, bit 24·i + j
   align_all_xing_valid          align     grid, frame, regs,    kept pop, high in cycle t
                                           spy
   align_all_xing                align     grid, frame, regs,    header of the crossing (``cal_xing_t``)
                                           spy                   with its release stamp
   align_all_lanes               align     grid, spy             the 36 lane FIFO head registers, read
                                                                 in cycle t
   align_regs_status             align     regs                  reading, hunting, idle and injecting
                                                                 state, LAST_ID and LANE_ERR from flops,
                                                                 NOT_READY from the current FIFO heads
   align_regs_event              align     regs                  recovery, discard and commit pulses
   align_spy_fetch_valid         align     spy                   in cycle p, fetch of input row
                                                                 align_spy_fetch_row for the injected pop
                                                                 in cycle p + 10
   spy_grid_lanes                spy       grid                  staging register, lane words of an
                                                                 injected pop
   grid_find_step                grid      egamma, jet           phase p and bank, in cycle t + 1 + p
   grid_find_window              grid      egamma, jet           window rows 0 to 9, holding grid rows 2p
                                                                 to 2p + 9
   grid_sums_colsum_valid        grid      sums, frame           pulse in cycle t + 9
   grid_sums_colsum              grid      sums                  16 core column sums of 13 bits, held until
                                                                 the next pulse
   grid_sums_colsum_bank         grid      sums                  bank of the column sums
   grid_frame_core_sat           grid      frame                 a core tower is saturated, with the pulse
   eg_sort_step, eg_sort_cand    egamma    eg_sort               32 anchors of phase p in cycle t + 4 + p
   jet_all_step, jet_all_cand    jet       jet_sort, sums        8 jets of block row p + 2 in cycle
                                                                 t + 4 + p
   jet_frame_valid               jet_sort  frame                 pulse in cycle t + 16, top four and count
                                                                 held until the next pulse
   eg_frame_valid                eg_sort   frame                 pulse in cycle t + 18, top four and count
                                                                 held until the next pulse
   sums_frame_valid              sums      frame                 pulse in cycle t + 23, et, ht, ex, ey and
                                                                 overflow held until the next pulse
   frame_all_done_valid          frame     regs                  flags and bank of a frame in the cycle
                                                                 after its last beat
   frm_valid, frm_first,         frame     spy                   frame port, recorded by the output spy
   frm_data
   regs_spy_freeze               regs      spy                   CTRL.FREEZE
   regs_spy_req                  regs      spy                   captured spy window access, valid in its
                                                                 access cycle
   spy_regs_resp                 spy       regs                  ready, error and read data, answered in the
                                                                 cycle before the access cycle
   spy_regs_frozen               spy       regs                  STATUS.SPY_FROZEN
   ============================  ========  ====================  ===========================================

4 Crossing schedule
===================

Every kept crossing follows the same schedule, and no unit stalls. The grid
presents the crossing in eight phases, moving its window down by two grid rows
per phase, and the finders, sorters and sums take one phase per cycle. The
schedule of a crossing popped in cycle t is listed in the following table.

.. table:: Schedule of one crossing

   ====================  ========  ===============================================
   Cycle                 Unit      Event
   ====================  ========  ===============================================
   t                     align     pop, header and head words broadcast
   t                     frame     header written into the header FIFO
   t                     grid      towers masked, summed and loaded
   t + 1 to t + 8        grid      phase p in cycle t + 1 + p, and grid rows
                                   2p + 4 and 2p + 5 added to the column sums
   t + 4 to t + 11       egamma    candidates of phase p in cycle t + 4 + p
   t + 4 to t + 11       jet       candidates of phase p in cycle t + 4 + p
   t + 9                 grid      column sums and core saturation in the
                                   holding register
   t + 9 to t + 16       sums      two column sums read per cycle
   t + 16                jet_sort  top four jets and count
   t + 16                sums      HT ready
   t + 18                eg_sort   top four e/γ clusters and count
   t + 22                sums      et, ex and ey ready
   t + 23                sums      sums pulse
   t + 24                frame     all five result FIFOs hold the crossing, and
                                   the frame is assembled
   t + 25                frame     frame queue write, so D = 25
   t + L − 1             frame     head register starts the frame
   t + L to t + L + 5    frame     beats 0 to 5 on the frame port
   t + L + 6             frame     frame_done to the register file
   ====================  ========  ===============================================

The latencies of the units are listed in the following table. The last column
names the bound checker that asserts the figure in each simulation.

.. table:: Unit latencies

   ======================================  ======  ===================================
   Step                                    Cycles  Asserted by
   ======================================  ======  ===================================
   pop to grid phase 0                     1       vmt_cal_grid_chk
   grid phase to e/γ candidates            3       vmt_cal_egamma_chk
   grid phase to jet candidates            3       vmt_cal_jet_chk
   last e/γ phase to e/γ sorter result     7       vmt_cal_sort_chk
   last jet phase to jet sorter result     5       vmt_cal_sort_chk
   last grid phase to column sum pulse     1       vmt_cal_grid_chk
   column sum pulse to sums pulse          14      none
   last jet phase to HT ready              5       none
   sums pulse to frame queue write         2       none
   pop to frame queue write (D)            25      vmt_cal_frame_chk, constancy only
   frame start to beat 0                   1       vmt_cal_frame_chk
   ======================================  ======  ===================================

All figures of both tables were read from the RTL. D is also measured by
test_cal_depth of the top-level testbench (``make cal-test``), and the whole
schedule was measured once in a simulation of ``vmt_cal_top`` at L = 64, which
gave the same cycles for three consecutive crossings. ``vmt_cal_frame_chk``
asserts that D is the same for every crossing and at most ``CAL_DEPTH_MAX``
(40), but not its value. The sorter latency is the localparam ``LATENCY`` =
``LEVELS`` + 5 of ``vmt_cal_sort``, with two merge levels for the e/γ sorter
and none for the jet sorter.

4.1 Column sum holding register
-------------------------------

The grid adds grid rows 2p + 4 and 2p + 5 of the 16 core columns in each
phase, so the accumulators hold the column sums S\ :sub:`j` after phase 7. At
that phase the sums, the bank and the core saturation bit are copied into a
holding register, which pulses ``grid_sums_colsum_valid`` in cycle t + 9. The
holding register keeps its value until the pulse of the next crossing, in
cycle t + 19 at the earliest, while the accumulators restart at phase 0 of
that crossing in cycle t + 11 at the earliest. The sums unit reads two columns
per cycle from cycle t + 9 to t + 16 and keeps the bank in a register of its
own, so it uses eight of the ten cycles in which the sums are held.

4.2 Results and frame queue
---------------------------

The sorters and the sums unit hold their results until their next pulse. The
frame builder queues the header, the core saturation bit, both sorter results
and the sums in FIFOs of their own, with 4, 4, 2, 2 and 2 entries, and
assembles a frame in the first cycle in which all five hold an entry. For a
crossing popped in cycle t that is cycle t + 24, one cycle after the sums
pulse, because the sums come last. The assembled payload and release stamp
are registered and written into the queue RAM in cycle t + 25.

The queue RAM has a single port. A head read is issued when the RAM holds an
entry and the head register is free or starts its frame in that cycle, unless
the cycle has a write or follows a read. The head register is loaded in the
cycle after the read, so a head is valid two cycles after its read. The head
starts its frame in cycle t + L − 1, when its release stamp equals the stamp
of the next cycle, and beat 0 leaves in cycle t + L.

5 Pipelining for 400 MHz
========================

5.1 Alignment
-------------

Each lane FIFO keeps its head word in a register of its own, so the 36 words
of a pop leave the unit from flops. The other seven words are held in body
slots. The slot at the write pointer is written in each cycle in which it is
free, whether or not a word arrives, which keeps ``lane_valid`` off the
storage enables.

The sync check starts from registers and the static LANE_EN only. Five terms
are reduced over the 36 lanes from the head flags, the empty flags and the
overflow registers: any lane missing, and for each flag any head with it set
and any with it clear. For each bank, the expected flags from the counter and
that bank's RESTART_ID pick among these terms, giving that bank's error and
the flag1 heads it keeps. The pop bank, which follows the register file's
commit state, only selects between the two results, to keep its fanout off
the identifier compare. The release rule is kept in a down-counter
``floor_q``, which holds the smallest latency that keeps a pop in the current
cycle, so the keep decision is one 10-bit comparison per bank.

5.2 Tower grid
--------------

The tower sum T and the saturation bit of each tower are formed once at the
load and stored with the tower (``cal_cell_t``, 26 bits), so the finders read
them from flops. They are formed for the lane heads and for the staging
register alike, ahead of the select of injected towers, because that select
arrives late in the pop cycle. The grid shifts up by two rows per phase, and
the finders read fixed window positions without a row multiplexer. The grid
loads in every cycle without a shift, so the late pop decision reaches only
the phase counter and not the select of the 14,976 grid flops. Pops are at
least ten cycles apart, so a pop never falls in a shift cycle.

5.3 e/γ finder
--------------

The finder has three stages, listed in the following table. The products and
sums are registered ahead of the comparisons that use them.

.. table:: e/γ finder stages

   =====  ======================================================================
   Stage  Work
   =====  ======================================================================
   1      E sums and E saturation of 72 anchors (4 rows by 18 columns), H sums
          and tower saturation of the 32 reported anchors, EG_SEED, EG_HOE and
          EG_ISO of the phase's bank
   2      compare values, eight neighbour comparisons, seed comparison, 4 by 4
          square as the sum of the four corner 2 by 2 sums, limit EG_HOE · C
          as two partial products, of EG_HOE bits 1:0 and 4:2
   3      sum of the partial limits, 16 · Hc against it, square less C against
          EG_ISO, candidate
   =====  ======================================================================

5.4 Jet finder
--------------

The jet finder also has three stages, listed in the following table. A phase
reads block rows p + 1 to p + 3 and block columns 1 to 10 only, which are
window rows 2 to 7 and columns 2 to 21. The jet sum is split into column sums
of three blocks, formed beside the peak comparisons, and the sum of three
column sums in the last stage, so no stage adds more than four terms.

.. table:: Jet finder stages

   =====  ======================================================================
   Stage  Work
   =====  ======================================================================
   1      30 tower blocks (3 block rows by 10) with their saturation, JET_SEED
          of the phase's bank
   2      block compare values, eight neighbour comparisons and seed
          comparison of the eight central blocks, ten column sums of three
          blocks (13 bits) with their saturation
   3      jet sums of three column sums, jet ET, candidates
   =====  ======================================================================

The compare value of a block is its sum ORed with its saturation bit on all
11 bits, because 2047 is all ones and an unsaturated block is at most 2032.
A candidate is saturated exactly when its central block is, because a
saturated neighbour would beat an unsaturated central block. The finder still
forms the saturation over the 36 towers of the jet, as the interface
datasheet defines it.

5.5 Sorters
-----------

The inputs of a phase are sorted in groups of eight, in two stages. The
first compares each pair of entries on the key and the inverted position (28
comparisons) and counts the entries ahead of each one as its rank, and the
entries and ranks are registered. The second selects the top four by rank.
The comparisons are written as trees of bit-pair merges and the rank as a
tree of full adders, because the plain operators mapped to ripple chains that
missed the cycle. A merge level takes the top four of two sorted lists of four
from 16 cross comparisons, where an entry's rank is its index plus the entries
of the other list ahead of it. The group select and each merge level are
registered. The e/γ sorter has four groups and two merge levels, and the jet
sorter one group and none.

The eight phase lists of a crossing are then merged in a tree of three
registered merges. The list of an even phase waits in a hold register and is
merged with the list of the next phase, and the pair lists and the four-phase
lists are combined in the same way, the earlier list always taken as the
first. No merge feeds its own output back, so each has a whole cycle. The
last merge loads the result flops directly. Entries that are not candidates
are cleared in the group, so empty slots carry zero fields through all
stages. The counts of the groups are added along the tree, summed over the
phases with saturation at 255, and held at the last phase for the result.

5.6 Energy sums
---------------

The column part shares its multipliers between the 16 core columns. Two
columns are read per cycle over eight cycles, and each 13-bit column sum is
split into a high part of 7 bits and a low part of 6 bits, which are
accumulated apart. Even a 6 by 11-bit product misses the cycle, so each part
is multiplied by the signed 11-bit coefficient in 3-bit slices, and the top
bit of the high part selects the coefficient shifted by 6. The operands and
the slice products (four slices, two columns, two axes) are registered. The
next stage adds the slices of each part into a 19-bit part product, and the
accumulate stage adds that product into 22-bit accumulators kept apart per
column and part. The totals of the two columns are added in the next stage,
and the result stage shifts the high total by 6, adds the low total, takes
the floor by an arithmetic shift of 9 and clips to 16 bits. et is
accumulated beside them from the sum of each column pair.

The HT part registers the eight terms of a phase, adds them in two half sums
of four, adds the halves in the next stage and accumulates that phase sum.
The column and HT parts of a crossing each wait in their result register for
the other, and the HT part is always ready first.

5.7 Frame builder and register file
-----------------------------------

Beat 0 is loaded into ``frm_data`` in the cycle before the release, and the
other five beats into a shift register, so all beats leave from flops. The
queue RAM write has a fixed cycle, so the head read gives way to it and goes
one cycle later. The head register is free again from the cycle after its
frame starts, and the next frame starts six cycles later at the earliest, so
the delay cannot make a frame late.

The start of the head frame is taken from a flop. In each cycle the release
that the head register will hold in the next cycle (the RAM read data in the
cycle after a read) is compared with the stamp plus two, so the stamp
increment and the compare stay off the head read and level logic.

The register file copies the shadow into the standby bank as soon as a commit
is pending and the bank is empty. The bank fields therefore leave flops and
already hold the new values in the pop cycle that takes the commit. An APB
transfer is decoded in its setup cycle, and register read data is selected by
the captured address in the access cycle, so a read returns the value of that
cycle. The IDLE check of a static write is also made in the access cycle, and
it gates the static registers only, to keep the late IDLE term off the other
enables. IDLE takes the drained state of each bank from two flops that record
an in-flight count of zero and of one, so the count adder stays out of it.
Each event counter adds in two 16-bit halves, with the carry into the high
half taken from a flop that records the low half as all ones. A counter write
is decoded in the setup cycle into a clear flop that is high in the access
cycle only.

6 Storage
=========

The stores of the block are listed in the following table. Pipeline registers
of the finders, sorters and sums are not listed.

.. table:: Storage

   ===============================  =====  ========  ==================================
   Store                            Unit   Bits      Implementation
   ===============================  =====  ========  ==================================
   lane FIFO words, 36 × 8 × 258    align  74,304    flops, head register and 7 slots
   tower grid, 576 × 26             grid   14,976    flops, shift register
   column sums and holding copy     grid   416       flops
   input spy towers                 spy    147,456   vmt_ram_sp, 9 fakeram7_64x256
   input spy flags and status       spy    1,312     flops
   injection staging register       spy    9,298     flops
   output spy, 128 × 6 × 64         spy    49,152    vmt_ram_sp, 6 fakeram7_128x64
   spy row buffer and command       spy    399       flops
   admission bits                   spy    64        flops
   result FIFOs                     frame  594       flops
   queue write register             frame  274       flops
   frame queue, 64 × 274            frame  17,536    vmt_ram_sp, 2 fakeram7_64x256
   queue head register              frame  274       flops
   frame port registers             frame  384       flops
   shadow and two banks, 3 × 423    regs   1,269     flops
   tower mask and LANE_EN           regs   612       flops
   event counters, 7 × 32           regs   224       flops
   ===============================  =====  ========  ==================================

The input spy holds 16 rows of 36 lanes of 256 bits, and its flags and status
take 16 × (36 × 2 + 10) bits. The staging register holds 36 lane words of 258
bits and a 10-bit row status. The result FIFOs hold 4 headers of 22 bits, 4
core saturation bits and 2 entries each of the e/γ result (89 bits), the jet
result (97 bits) and the sums (65 bits).

A queue entry holds the 10-bit release stamp and a 264-bit payload, which is
the identifier, bank, flags, both counts, the four sums, four e/γ slots of 20
bits and four jet slots of 22 bits. The second macro of the queue uses 18 of
its 256 bits. Input spy macro m holds lanes m, m + 9, m + 18 and m + 27, with
lane l of row r at address 4r + l / 9 (rounded down). Each output spy macro
holds one beat, addressed by the identifier.

All three RAMs take ``HOLD = 0``, because each reader takes the data in the
cycle after the read. The arrays kept in flops either are read in the cycle of
their pointer (the lane FIFO body, the result FIFOs and the admission bits) or
are read or written whole (the grid, the staging register and the spy flags).

7 Commit and bank path
======================

Each crossing is tagged with the bank of its pop, and the units take their
fields from that bank. The alignment unit reads LATENCY, RESTART_ID and OPMODE
of the pop bank, and while hunting the RESTART_ID and OPMODE of the active
bank. The e/γ and jet finders register their thresholds with the first stage
of each phase, and the sums unit reads the coefficients by the bank of the
column sums and HT_THR by the bank of the jet step. The spy takes the
recording request from the header and its busy terms from the OPMODE of the
active bank.

The register file counts the crossings in flight per bank. A kept pop adds one
to its bank, and ``frame_all_done`` takes one off in the cycle after the last
beat. A count of zero in cycle x therefore means that all crossings of the
bank had their last beat leave by cycle x − 2.

COMMIT written in access cycle a sets ``commit_pending_q`` from cycle a + 1.
While it is pending and the standby bank is empty, the shadow is copied into
that bank in each cycle. ``commit_ready_q`` is registered from the pending
state and the next count of the standby bank, so it is high from cycle a + 2
at the earliest. In a pop cycle with ``regs_align_commit_ready`` high the pop
takes the standby bank, and the alignment unit raises the commit event for a
kept or a discarded pop alike. The register file then flips
``active_bank_q`` and clears the pending state at the end of that cycle.
While ``enable_q`` is clear or alignment is idle or hunting, the register
file applies the commit by itself in a cycle without a pop once the standby
bank is empty, and the bank is active from the next cycle. The alignment
unit's idle flag rises a cycle after ``enable_q`` clears, so ``enable_q`` is
checked as well.

Shadow writes and COMMIT are checked against the pending state that the
access cycle will see, because a commit applied in the setup cycle clears it
before the write lands.

8 Spy and injection paths
=========================

8.1 Recording
-------------

A kept pop from the links whose bank has OPMODE = spy is recorded when
CTRL.FREEZE is clear in its cycle. The 36 head words and the row status are
captured into the staging register in the pop cycle t. The towers are then
written in four steps in cycles t + 1 to t + 4, nine lanes per step, one lane
to each input spy macro. The flags and the status of the row are written into
flops with the first step.

Every kept pop pushes one admission bit, set when the crossing was recorded or
injected and FREEZE was clear. The bit is popped when the frame's first beat
leaves, and a set bit writes the six beats into the six output spy macros at
the row of the identifier, one beat per cycle. The register file sets
CTRL.FREEZE when a finished frame carries a flag of FREEZE_MASK, and
``spy_regs_frozen`` is raised once FREEZE is set, no input row write is under
way and no admitted frame is in flight or being recorded.

8.2 Injection
-------------

The alignment unit requests the input row of an injected pop ten cycles ahead,
at the pop or the entry into injection that schedules it. The first request
after entering injection reads row 0 and each later one the next row. The spy
reads the row in four steps into the staging register, the flags with step 0.
A fetch waits behind the writes of a recorded row and is still complete before
the injected pop. In the pop cycle the grid loads the towers of an injected
crossing from ``spy_grid_lanes`` in place of the lane FIFO heads, with LANE_EN
and the tower mask applied as for any crossing.

8.3 Register window
-------------------

The register file captures a spy window access in its setup cycle like any
other and shows the captured address and data to the spy from then on. The
access takes one wait state. In the first cycle of its access phase the spy
answers from the captured fields: the read data of the addressed word and, for
a command write, the range check and a forecast of the busy terms it owns.
The register file adds its own terms and loads the answer into its reply
flops, which drive ``pready``, ``pslverr`` and ``prdata`` in the next cycle,
the access cycle. In that cycle the request is valid and the spy takes the
access. A buffer write lands, and a command is checked against the busy terms
of the interface datasheet (section 11.3) and moves its row. A refused
command moves nothing, and the row buffer is filled from the RAM in the cycle
after a read command.

The forecast is made from the next values of the flops behind the busy terms,
so it equals the busy state of the access cycle. The spy forecasts its row
write, fetch, admission level and output recording, and the register file
the OPMODE of the bank that is active in the next cycle (the standby bank,
holding the shadow if it is copied now, when a commit applies) and FREEZE. In
the access cycle the spy reports its decision in place of the forecast, and
the register file checker requires it to equal ``pslverr``
(``a_spy_answer_completes``). The buffer cannot change between the two
cycles, which ``a_spy_read_current`` checks.

Every APB output is driven from flops. ``pready`` is the reply flop,
``pslverr`` is the reply error flop or, for a static write, the IDLE check of
the access cycle, and ``prdata`` is the register read select, steered by the
captured address, or the spy reply flops. No input port reaches them within
a cycle, so ``psel`` and ``penable`` are not read after the setup cycle.

9 Reset
=======

``vmt_reset_sync`` asserts the block reset with ``rst_n`` and releases it
after two clock edges, and all units take the synchronized reset. All control
registers have an asynchronous reset. The data stores without a reset are the
lane FIFO words, the grid, the jet finder pipeline, the sorter ranks and
lists, the result FIFO words, the spy flags, status and staging register and
the RAMs. Each of them is written before it is read, under a valid or a
pointer that is reset, except that a spy row reads as whatever it last held.

After reset the FIFOs and the queue are empty, no valid is set, and the
alignment unit is idle with ``floor_q`` at 6, so the first pop is kept. Both
banks and the shadow hold their reset values, and LANE_EN is all ones. The
frame port and ``irq`` are low from the assertion of ``rst_n``, and a frame
being sent is cut short. The spy RAMs, flags and status keep their contents.

10 Assertions
=============

Each of the nine units has a checker module under ``dv/checkers``, bound by
``vmt_cal_*_bind.sv``. The assertions are disabled while the unit is in
reset, except the check that no transfer completes during reset.

10.1 Alignment
--------------

The checks of ``vmt_cal_align_chk`` are listed in the following table.

.. table:: Alignment checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   lane FIFOs          count bound and step, empty and full against the count,
                       overflow only on a write to a full FIFO without a pop,
                       flush empties the FIFO, a disabled lane is flushed
   hunting             a marker head is kept unless a word would be lost, other
                       heads are popped, no overflow before all heads are
                       markers
   pop cadence         pops only while enabled and at least ten cycles apart,
                       a pop each tenth cycle while reading, restart pop on
                       time after the wait, a restart pop in error pops every
                       non-empty enabled lane and is followed by hunting
   state               counter bounds, one of idle, hunting, reading and
                       injecting in STATUS, NOT_READY and LANE_ERR for enabled
                       lanes only, NOT_READY set for each empty lane at once
   broadcast           valid only for a kept pop, bank, release stamp,
                       LANE_OFF, injected crossings without SYNC, commit,
                       discard and recovery events
   release rule        keep decision against a cycle count of the checker,
                       identifier step outside RESYNC, LAST_ID
   injection fetch     each injected pop fetched ten cycles ahead, rows in
                       turn from row 0
   ==================  ==========================================================

10.2 Tower grid
---------------

The checks of ``vmt_cal_grid_chk`` are listed in the following table.

.. table:: Tower grid checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   loads and phases    loads ten cycles apart, phases 0 to 7 in cycles t + 1 to
                       t + 8 with the bank of the load
   window              each window row equals the reference grid row 2p + w,
                       formed from the lanes or the staging register with the
                       masks
   column sums         pulse at cycle t + 9, sums, bank and core saturation
                       against the reference grid, held between pulses
   ==================  ==========================================================

10.3 Finders
------------

The checks of ``vmt_cal_egamma_chk`` and ``vmt_cal_jet_chk`` are listed in the
following table.

.. table:: Finder checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   step                three cycles after the grid step, with its phase and
                       bank
   candidates          empty entries all zero, position of each entry, ET at
                       least the seed, e/γ ET at most 1016 or saturated, jet
                       saturated if and only if its ET is 32767
   peaks               no two neighbouring candidates in one phase, and no jet
                       next to a jet of the phase before
   jet rule            every jet entry equal to one formed from the window of
                       its grid step by the block peak rule, with the jet ET
                       summed over its 36 towers
   ==================  ==========================================================

10.4 Sorters
------------

The checks of ``vmt_cal_sort_chk`` are listed in the following table.

.. table:: Sorter checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   phases              phases start at 0 and follow on consecutive cycles
   result              pulse LATENCY cycles after the last phase, count against
                       a saturating reference count, held between pulses
   slots               slots filled up to the count, packed from slot 0, sorted
                       by ET and then by position, empty slots zero
   running list        packed and sorted in each cycle
   ==================  ==========================================================

10.5 Energy sums
----------------

The checks of ``vmt_cal_sums_chk`` are listed in the following table.

.. table:: Energy sums checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   inputs              jet phases in order, column sum pulses at least ten
                       cycles apart and held while they are read
   pairing             neither part overwritten before the output, at most two
                       crossings waiting per part, a pulse only with both
   values              et, ht, ex, ey and the overflow against a reference in
                       32-bit integers, one-cycle pulse, held between pulses
   ==================  ==========================================================

10.6 Frame builder
------------------

The checks of ``vmt_cal_frame_chk`` are listed in the following table.

.. table:: Frame builder checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   FIFOs and queue     no FIFO or queue overflow, no result ahead of its header,
                       no queue write and head read in one cycle, D equal for
                       every crossing and at most 40, head release ahead
   release             first beat in the cycle of the release stamp and in no
                       other, not before the crossing was queued
   frame shape         six consecutive beats, ``frm_first`` with beat 0 only,
                       frame done in the cycle after the last beat
   contents            each beat against the frame built from the recorded
                       header and results, done record against the frame
   ==================  ==========================================================

Every instance of the small FIFO ``vmt_cal_frame_fifo`` also carries
``vmt_cal_frame_fifo_chk``, which tracks one pushed word at a time and checks
that it leaves exactly once, in order and unchanged, with the count, full and
empty flags consistent. The same properties are proved by ``make cal-formal``.

10.7 Register file
------------------

The checks of ``vmt_cal_regs_chk`` are listed in the following table.

.. table:: Register file checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   APB                 ``pready`` only in an access cycle and never in reset,
                       ``pslverr`` with ``pready``, no wait state on a register
                       access and exactly one on a spy window access, STATUS
                       and ERR reads with the values of the access cycle, spy
                       request only in an access cycle after the wait state,
                       held until answered, issued once and completing the
                       transfer with the spy's decision, spy read data
                       unchanged since the wait state
   commit and banks    bank flips only from a pending commit and clears it,
                       ready only with an empty standby that holds the shadow,
                       a pending commit applied while ENABLE is clear once the
                       standby is empty, bank fields held while in flight,
                       in-flight count bound
   errors              ``irq`` follows ERR and IRQ_EN, ERR bits clear only by a
                       write, static registers change only when idle
   counters            steps of at most one, clear by a write, a frame
                       counted in the cycle of its frame done
   ==================  ==========================================================

10.8 Spy
--------

The checks of ``vmt_cal_spy_chk`` are listed in the following table.

.. table:: Spy checks

   ==================  ==========================================================
   Group               Checks
   ==================  ==========================================================
   RAM ports           one user per RAM and cycle, no recording or fetch over a
                       running one
   injection           fetch complete nine cycles after its request, staging
                       register stable at the pop, injected pop ten cycles after
                       its request
   recording           admission bits without overflow or underflow, six beats
                       written per admitted frame, nothing written while frozen
   register window     commands refused while the datapath uses the RAM, a
                       refused command moves nothing, and the busy forecast of
                       the wait state equal to the row write, fetch and frame
                       state of the access cycle
   ==================  ==========================================================
