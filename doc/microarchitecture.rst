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
top level ``vmt_top`` only connects them and holds the reset synchronizer, the
free-running cycle stamp ``now`` and the flop that drives ``irq``.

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
