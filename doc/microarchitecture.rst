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
   tracking pool                vmt_track_pool, vmt_track_engine, vmt_pt_lut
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
                              every cycle while reading is stopped and no pop
                              follows in the next cycle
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
   list to first request and count word    7 + n
   dispatcher busy per crossing            n + 6
   last reply beat e to engine load        e + 3, with a free engine
   engine load to result, 16 seeds         38 or 39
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

6 Memories and register files
=============================

Every array that is read through one address per cycle is placed behind a RAM
wrapper. The single-port wrapper ``vmt_ram_sp`` keeps an array of 4,096 bits
or fewer in flops and builds a larger one from ASAP7 fakeram macros. The
one-read one-write wrapper ``vmt_ram_1r1w`` is built from flops only and
refuses a larger array at elaboration. In both, read data appears in the cycle
after the read and holds until the next read.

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

7 Register file timing
======================

The APB address and data arrive late in the setup cycle, so the register file
indexes its read data by ``paddr`` directly. The control page and the
counters are each one indexed word array. A refused read always selects a
word that reads as zero, so the refusal decode is not on the read data path.
Read data, ``pready`` and ``pslverr`` leave the reply flops, and ``irq`` leaves
a flop loaded from the next values of ERR and IRQ_EN. A spy window response is
copied into the reply flops before it is driven, which adds one wait state to
every spy window access that reaches the spy.
