..
   ===========================================================================
   microarchitecture.rst
   Units, internal interfaces and their cycle contracts
   ===========================================================================

================================
Vagos-MTP microarchitecture
================================

1 Units
=======

The block is split into seven units around shared types in ``vmt_pkg``. The
top level ``vmt_top`` only connects them and holds the reset synchronizer and
the free-running cycle stamp ``now``.

.. table:: Units

   ===========================  ==============================================
   Unit                         Modules
   ===========================  ==============================================
   alignment and sync           vmt_align and its lane FIFOs
   identification array         vmt_ident and its evaluators
   candidate dispatcher         vmt_dispatch
   pad-map gatherer             vmt_gather
   tracking pool                vmt_track_pool, vmt_track_engine,
                                vmt_track_field, vmt_track_m1_search,
                                vmt_track_top_two, vmt_pt_lut
   decision builder             vmt_decision
   control and spy              vmt_regs, vmt_spy
   ===========================  ==============================================

2 Cycle stamp
=============

``now`` is a 12-bit counter that advances every cycle. Every unit sees the
same value, so a time carried in a record (``xing_t.ts``) can be compared
anywhere. A crossing popped in cycle t carries ts = t, the value of ``now`` in
that cycle. Distances of at most 511 cycles are compared modulo 4,096.

3 Internal interfaces
=====================

The internal interfaces and their timing are listed below. Cycle numbers
follow the convention of the interface datasheet (section 1.1).

.. table:: Internal interfaces

   =========================  ================================================
   Signal                     Contract
   =========================  ================================================
   align_all_xing_valid       high in cycle t + 1 for the crossing popped in
                              cycle t, with align_all_xing and align_all_hits
                              valid in that cycle; not raised for discarded
                              crossings
   align_regs_commit_ok       high in cycle t − 1 before every pop t, and in
                              every cycle while idle or hunting; never in the
                              restart wait or in a pop's own cycle
   regs_all_active_bank       value in cycle t tags the crossing popped in t
   align_spy_inj_req          pulse in cycle p with align_spy_inj_id; the spy
                              holds spy_align_inj_hits for that row stable
                              from cycle p + 8 until the next request; the
                              injected pop is in cycle p + 10
   ident_disp_valid           one pulse per opened crossing, with its list;
                              SYNC crossings pass with n = 0
   disp_gath_wr_valid         writes a candidate into a free slot; the slot
                              is not free from the next cycle on
   disp_dec_count_valid       one count word per opened crossing that is not
                              dropped as closed
   gath_pool_valid/ready      one load per cycle into the lowest free engine
   pool_dec_valid             one result per cycle, never stalled
   gath_dec_mismatch          bit X high in cycle e + 2 for a MISMATCH of
                              crossing X found in a reply of cycle e
   gath_all_late              bit k high in cycle e + 2 for a LATE reply of
                              cycle e on lane k
   gath_dec_waiting           bit X in cycle d + 1 is set when a slot of X
                              still waits for a reply, counting every reply
                              with e ≤ d − 1
   dec_all_open               bit X high from cycle t + 2 to cycle d − 1
   dec_disp_close_valid       high in cycle d − 1 with dec_disp_close_id = X,
                              the crossing whose open bit drops at the end
                              of that cycle
   dec_all_abort_valid        pulse in cycle d of a timed-out crossing; its
                              slots, engines, lookups and unpresented
                              requests are gone by cycle d + 2
   dec_valid                  high in cycle t + L
   dec_regs_bank_busy         bit b set while a crossing tagged b is in
                              flight: raised in cycle t + 2, cleared in the
                              cycle after its word leaves
   dec_spy_row_valid          in cycle t + L with the output spy row
   =========================  ================================================

4 Unit latencies
================

The latencies below were measured in simulation of each unit. They are not
visible at the ports, where only t + L is fixed, but they set the margins of
the budgets.

.. table:: Unit latencies

   ======================================  =====================================
   Step                                    Cycles
   ======================================  =====================================
   pop t to identification list            t + 17
   list to crossing start                  2
   list to candidate k in its slot         7 + k
   list to count word                      7 + n
   list to first request, lane empty       8 + n
   dispatcher busy per crossing            n + 6
   last reply beat e to engine load        e + 3, with a free engine
   engine load to result, 16 seeds         39 or 40
   result to word                          none, the word leaves at t + L
   ======================================  =====================================

5 Notes on the internal interfaces
==================================

The gatherer chooses the oldest complete slot again in every cycle, so
``gath_pool_cand`` can change while ``pool_gath_ready`` is low. The pool takes
whatever is presented in the cycle it is ready. Results leave the pool oldest
load first, so no result waits longer than the slowest engine. The pool and
the gatherer refuse loads and writes while they are in reset and in the cycle
after it.

Every request lane has a FIFO of 16 words, a head register and the output
register that drives ``req_valid`` and ``req_data``. The FIFO is popped only
while the head register is empty, so the pointers and the count depend on
flops alone and neither ``req_ready`` nor the open lookup reaches them. A
popped word is loaded straight into the output register when that register is
free and the crossing is open and does not close at the end of the cycle.
Otherwise it waits in the head register, which loads the output register
under the same condition. A newly presented request therefore always belongs
to an open crossing. A word of a closed or aborted crossing is dropped from
the head register. With ``req_ready`` held high a lane transfers one request
per cycle. The start check of a crossing counts the FIFO words only, because
the two registers behind it add room.

The decision builder merges a result into the pT fields of its slot in two
cycles. The slot is read in the cycle after the result is taken and written
in the cycle after that. A result that follows another one for the same slot
takes the merged value from the write stage, and the read at d + 1 for the
word does the same for a result taken at d − 1.

6 Alignment unit
================

6.1 Lane FIFOs
--------------

Every lane FIFO is a flop array of 17 slots for its 16 words, so the slot at
the write pointer is always free. That slot is written with the lane input in
every cycle, and the word counts as taken only when the write pointer moves
past it. The lane inputs therefore reach the storage through the slot decoder
alone, and no storage enable depends on the pop. The head word is read from
the slot at the read pointer, while its two flags are also held in registers
of their own, loaded from the next slot or from the arriving word. A word
taken while the FIFO is empty, or while only the head is held and popped,
loads these flags at once, which keeps the rule that a word taken in cycle w
can be popped from w + 1.

The registers of one lane FIFO are listed below.

.. table:: Lane FIFO registers

   ============  =======  ================================================
   Register      Bits     Content
   ============  =======  ================================================
   mem           17 x 18  words held, oldest at rd_ptr_q
   head_flag0_q  1        flag0 of the head word
   head_flag1_q  1        flag1 of the head word
   head_valid_q  1        a head word is held
   wr_ptr_q      5        free slot
   rd_ptr_q      5        slot of the head word
   rd_next_q     5        slot after rd_ptr_q
   count_q       5        words held
   full_q        1        count_q equals 16
   ============  =======  ================================================

Every register of the FIFO is given a next value with and without a pop, and
the pop only selects between them, because the pop is the last signal of the
cycle to settle.

6.2 Pop decision
----------------

The sync check and the marker test start from registers only. Six terms are
reduced over the 56 lanes from the head flag registers and overflow flags: any
lane empty, any lane overflowed, and for each flag, any head with it set and
any with it clear. The expected flags then pick among these terms. Flag0 is
bit 0 of the counter, or at a restart pop bit 0 of RESTART_ID registered in
the cycle before, which is exact because no commit lands in the wait. Flag1
comes from comparing the counter with the RESTART_ID of both banks, the active
bank being picked after the comparison. The same terms give the test that
every head is a marker. Only a lane whose head carries flag1 at a pop near
RESTART_ID needs the result of the 56-lane check to decide its own pop.

The restart wait counter has the two bits that its last value,
START_WAIT − 2, needs. The status word for the register file is registered,
except its LAST_ID field, which is read from the identifier of the crossing
register because that register is loaded with the same value at every
broadcast.

``make synth`` reports a worst slack before repair of +151.7 ps at 2,500 ps for
the endpoints of ``u_align`` (ideal clocks, slow corner).

7 Tracking pool
===============

7.1 Engine pipeline
-------------------

Each engine issues at most one seed every two cycles, in the cycle parity that
puts its pT lookup into the engine's table slot six cycles later. The table
below lists the work of each stage for one seed. A seed issued in cycle s is
looked up in cycle s + 6, and its pT value is merged in cycle s + 7.

.. table:: Engine stages

   =====  ====================================================================
   Stage  Work
   =====  ====================================================================
   1      seed offsets from the M3 pad to every reference sector
   2      M4 and M5 fields, M2 hits left and right of the seed, M1 rows
   3      nearest M2 column on each side and the tie between them
   4      extrapolation to M1 and the M1 column masks of each window
   5      nearest M1 hit per window and side
   6      nearest of the eight and the pT index
   7      pT lookup in the engine's slot
   8      top two and track count, result to the arbiter with the last seed
   =====  ====================================================================

The engine keeps the candidate registers, the seed issue and the stage flags.
The field edge tables and stage 2 are placed in ``vmt_track_field``, the
search of stages 5 and 6 in ``vmt_track_m1_search`` and the merge of stage 8
in ``vmt_track_top_two``.

Everything that depends only on the candidate is registered ahead of the
seeds, to keep the shifters and the field limits off the seed paths. The field
limits, the one-hot regions and the steps of the first seed are registered at
the load, so the first seed can issue in the next cycle. The field edge tables
of the M2, M4 and M5 columns and of the M1 and M2 rows follow in the cycle
after the load, before the first seed reaches stage 2. The 48 M2 column edges
read the one-hot M2 scale from four registers of their own, one for every four
columns, because a single register cannot drive the decode of all the edges in
that cycle. Later seeds take their steps from a register filled in the idle
cycle between two issues.

A field test against such a table is the sign of one sum. Column c of a
station is in the field when base + step(c) − limit − 1 < 0 and base +
step(c) + limit ≥ 0, where base is the seed's offset to the sector. The M1
test is reduced further to masks, because the M1 pad step (2c + 1)·2\ :sup:`r+1`
lets the floored window base stand for the whole window. With q =
floor((base + 2\ :sup:`r+1`) / 2\ :sup:`r+2`), column c lies below an edge
exactly when c + q < 0.

The nearer M2 column is chosen from the column numbers alone. The left column
c\ :sub:`l` is taken when c\ :sub:`l` + c\ :sub:`r` + 1 ≥ −(base >> r\ :sub:`2`),
which is the tie rule of the interface datasheet (section 8.3) for columns of
one sector.

7.2 Worst case
--------------

A candidate with all 16 M3 pads hit issues its last seed 30 cycles after its
first, so its result follows the load by 39 or 40 cycles, depending on the
cycle parity of the load. The figure is measured by test_worst_case of the
track unit bench (``make test-unit``).

7.3 pT table
------------

The table holds two banks in four copies, one per engine pair, and engine 2k
reads copy k in even cycles and engine 2k + 1 in odd ones. Each copy and bank
registers its own copy of the write from the register file, so the macros are
written one cycle after ``regs_pool_pt_wr``. Synthesis merges the four copies
of a bank into one register, which drives the sixteen macros of that bank.
All copies write in the same cycle, so no lookup can see an entry in two states. The register file only
writes the standby bank, and the pool checker asserts that no lookup reads the
written bank in the cycle of the port write or in the cycle after it.

8 Memories and register files
=============================

Every array that is read through one address per cycle is placed behind a RAM
wrapper. The single-port wrapper ``vmt_ram_sp`` keeps an array of 4,096 bits
or fewer in flops and builds a larger one from ASAP7 fakeram macros. The
one-read one-write wrapper ``vmt_ram_1r1w`` is built from flops only and
refuses a larger array at elaboration. In both, read data appears in the cycle
after the read and holds until the next read. The pT table copies leave out
the holding register of the macro form (``HOLD = 0``), because every lookup
takes its entry in the cycle after the read, and the select of that register
was the longest part of the path to the engines.

.. table:: Arrays behind the RAM wrappers

   ======================  ==============  ======================  ======  ======
   Array                   Module          Words × bits            Ports   Form
   ======================  ==============  ======================  ======  ======
   pT tables, 4 × 2 banks  vmt_pt_lut      8 × 1,024 × 32          sp      macros
   candidate rows          vmt_dispatch    16 × 408                sp      macros
   M1 windows              vmt_dispatch    1,024 × 32              sp      macros
   input spy RAM           vmt_spy         512 × 256               sp      macros
   output spy RAM          vmt_spy         128 × 64                sp      macros
   neighbour entry words   vmt_ident_eval  28 × 4 × 8 × 16 or 32   1r1w    flops
   ======================  ==============  ======================  ======  ======

Each evaluator holds the neighbour entries of its eight seeds in four
wrappers, one per 32-bit register word (sections, mask 31:0, mask 63:32 and
the M2 neighbours), because software writes the words one at a time and the
wrappers have no write mask. The section RAM is 16 bits wide. The read port
takes ``phase_s1`` as its address in every cycle, and its output register is
the stage 2 entry register. Stage 2 ignores the entry outside valid phases.
The write port takes a registered copy of the matched table write, so a
neighbour write reaches the RAM in cycle a + 2 after access cycle a. Table
writes are refused unless the block is idle, and the block must be enabled by
a later transfer before a crossing can read the entry, so no crossing can
observe the extra cycle. A single port would need an address multiplexer in
front of the write decode, which missed the clock in ``make synth``.

The arrays below stay register files, because they need more than one port
or must be reset.

.. table:: Register files

   ===================  ============  ===============================================
   Array                Module        Reason
   ===================  ============  ===============================================
   geometry table       vmt_dispatch  eight sectors of a candidate are read per cycle
   gatherer slots       vmt_gather    several writers and readers in one cycle
   decision ring        vmt_decision  several writers and readers in one cycle
   lane FIFOs           vmt_align     the head is read in the cycle of its pointer,
                                      for the pop decision
   spy row buffer       vmt_spy       eight words are written at once from the input
                                      spy RAM
   admitted crossings   vmt_spy       control state, reset with the block
   ===================  ============  ===============================================

9 Register file timing
======================

The APB address and data arrive late in the setup cycle, so the register file
indexes its read data by ``paddr`` directly. The control page and the
counters are each one indexed word array. A refused read always selects a
word that reads as zero, so the refusal decode is not on the read data path.
Read data, ``pready`` and ``pslverr`` leave the reply flops, and ``irq`` leaves
a flop loaded from the next values of ERR and IRQ_EN. A spy window response is
copied into the reply flops before it is driven, which adds one wait state to
every spy window access that reaches the spy.
