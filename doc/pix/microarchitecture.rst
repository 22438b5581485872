..
   ===========================================================================
   microarchitecture.rst
   Units, pipelines and storage of Vagos-PXR
   ===========================================================================

==============================
Vagos-PXR microarchitecture
==============================

1 Units
=======

The block is split into units around the shared types of ``vmt_pix_pkg``. The
top level ``vmt_pix_top`` only connects them, slices ``pix_hit`` into the
eight column readers and holds the reset synchronizer. The units and their
modules are listed in the following table.

.. table:: Units

   ===============  ===========================  ========  ============================================
   Unit             Instance                     Count     Modules
   ===============  ===========================  ========  ============================================
   crossing timing  u_bx                         1         vmt_pix_bx, vmt_ram_sp (crossing ring)
   trigger unit     u_trigger                    1         vmt_pix_trigger, vmt_pix_trigger_tags
   column reader    g_column[j].u_column         8         vmt_pix_column, vmt_pix_column_fifo
   core             g_core[i].u_core             8 each    vmt_pix_core
   pixel region     g_region[k].u_region         16 each   vmt_pix_region
   event builder    u_builder                    1         vmt_pix_builder
   register file    u_regs                       1         vmt_pix_regs, vmt_pix_regs_counter
   ===============  ===========================  ========  ============================================

Column reader j holds the cores of core rows i = 0 to 7, and core i of
column j holds the regions k = 4 · (row in core) + (column in core), so
region k sits at region column 4j + k mod 4 and region row 4i + k / 4. Every
size is derived from ``PIX_COLS`` and ``PIX_ROWS`` of the package.

2 Internal interfaces
=====================

The interfaces between the units are listed below, with the units named by
their instance without the ``u_`` prefix. Cycle numbers follow the convention
of the interface datasheet (section 1.1), and S is the cycle of an applied
strobe.

.. table:: Internal interfaces

   ==========================  ========  ==========  ===============================================
   Signal                      From      To          Meaning
   ==========================  ========  ==========  ===============================================
   regs_bx_config              regs      bx          CTRL, LATENCY, INJ_CTRL and the armed
                                                     injection, from flops that change at the end
                                                     of the completing cycle of a write
   regs_bx_mask                regs      bx          one mask command for one cycle, a write in
                                                     the cycle after its completion, a read two
                                                     cycles after its setup cycle
   bx_regs_inj_taken           bx        regs        in S, the applied strobe takes the armed
                                                     injection
   bx_column_capture           bx        column      in S, capture ``pix_hit``, combinational from
                                                     ``bx_strobe`` and a registered spacing flag
   bx_column_bcast             bx        column      strobe fields in S + 5, accept and tag
                                                     included, and mask commands between strobes
   bx_trigger_req              bx        trigger     in S + 3, trigger, ``ecr``, strobe error and
                                                     the ring entry of crossing t − L
   trigger_bx_grant            trigger   bx          in S + 4, accept and tag
   column_count                column    bx,         in S + 11, triggered and lost counts of the
                                         trigger     column with valid and accept
   column_bx_busy              column    bx          registered OR of the column's slots
   trigger_column_open         trigger   column      open pointer, from a flop
   trigger_builder_event       trigger   builder     entry of the oldest open tag, the next one
                                                     in the cycle of a release
   column_builder_head         column    builder     the two oldest records of the column FIFO
   builder_column_pop          builder   column      records taken from the FIFO, 0 to 2
   builder_trigger_release     builder   trigger,    in the cycle the trailer is taken
                                         regs
   trigger_regs_received,      trigger   regs        in S + 4, one cycle per requested and per
   trigger_regs_refused                              refused trigger
   trigger_regs_held           trigger   regs        allocation less release pointer
   bx_regs_strobe_err          bx        regs        in S + 1, one cycle per early or late strobe
   bx_regs_hits_lost           bx        regs        in S + 13, regions that lost hits at S
   bx_regs_busy                bx        regs        from a flop, slots held or a strobe with
                                                     ENABLE in the last 16 cycles
   column_regs_level           column    regs        column FIFO level
   column_regs_mask            column    regs        mask read data with valid
   ==========================  ========  ==========  ===============================================

3 Strobe schedule
=================

Every applied strobe follows the same schedule, and no unit stalls it. The
schedule of a strobe applied in cycle S that carries an accepted trigger is
listed in the following table. The readout rows give the earliest cycles,
for an event whose first record is in column reader 0 while no other event
is waiting.

.. table:: Schedule of one strobe

   ============  ========  ==================================================
   Cycle         Unit      Event
   ============  ========  ==================================================
   S             bx        spacing check, column captures ``pix_hit``
   S + 1         bx        tick, expiry tick and configuration registered,
                           ring read of entry t − L, injection pulse
   S + 2         bx        ring data, valid bit applied
   S + 3         trigger   request judged, L1ID and table entry written
   S + 4         trigger   grant, counter events
   S + 5         bx        broadcast register
   S + 6         column    broadcast register
   S + 7         core      broadcast register, every region applies the
                           strobe
   S + 8         region    triggered and lost bits
   S + 9         core      triggered and lost counts of 16 regions
   S + 10        column    sums of core pairs
   S + 11        column    column counts
   S + 12        trigger   counts registered
   S + 12        bx        lost counts registered
   S + 13        trigger   total written, open pointer advanced
   S + 13        bx        lost sum and LOST bit of crossing t
   S + 14        trigger   head entry shown to the builder
   S + 14        bx        ring write of entry t (S + 15 when it meets a
                           read)
   S + 14        regs      ERR.HIT_LOST and CNT_HIT_LOST
   S + 15        builder   header on the output
   S + 15        core      open pointer seen, first grant decided
   S + 16        region    granted record shown, slot freed at the end of
                           the cycle
   S + 17        column    record taken from the core queue
   S + 18        column    FIFO write stage
   S + 19        builder   first hit word loaded
   S + 20        builder   first hit word on the output
   ============  ========  ==================================================

The latencies of the units are listed in the following table. The last column
names the bound checker that asserts the figure in each simulation.

.. table:: Unit latencies

   ======================================  ======  ===================================
   Step                                    Cycles  Asserted by
   ======================================  ======  ===================================
   strobe to trigger request               3       vmt_pix_bx_chk
   strobe to broadcast                     5       vmt_pix_bx_chk
   broadcast to region strobe              2       none
   region strobe to core counts            2       none
   core counts to column counts            2       vmt_pix_column_chk
   column counts to open pointer           2       vmt_pix_trigger_chk
   column counts to lost sum               2       none
   open pointer to core read pointer       2       none
   grant decision to queue head            2       none
   core queue take to FIFO head            2       none
   ======================================  ======  ===================================

All figures of both tables were read from the RTL, and the two bx latencies
are the package parameters ``PIX_BX_REQ_STAGES`` and ``PIX_BX_BCAST_STAGES``.
The header in S + 15 and the first hit word in S + 20 were seen once in a
simulation of ``vmt_pix_top`` at L = 16 outside the test suite, and the other
rows were not measured.

4 Strobe broadcast
==================

4.1 Strobe check and capture
----------------------------

``gap_q`` counts the cycles since the last applied strobe and rests at its
maximum after reset, and ``apply_ok_q`` holds its comparison with ten for the
next cycle. A strobe is applied when ``bx_strobe`` meets ``apply_ok_q``, so the
capture signal is one gate from the port, and each column reader loads its
512 pixels into a sample register in cycle S. The register holds until the
next capture, at least ten cycles later, and every core copies its 64 bits
into a register of its own, which the regions read in S + 7. An early strobe
sets ``early_seen_q``, which travels with the next applied strobe to the
trigger unit as its strobe error.

4.2 Stage 1 and the crossing ring
---------------------------------

Stage 1 (S + 1) registers the tick, the BCID with ``bcr`` applied, the expiry
tick t − L, ``trig`` gated by TRIG_EN, ``ecr``, the strobe error and the
configuration of cycle S. The injection sequencer is in the same stage. It
starts on the armed injection, loads INJ_WIDTH − 1 into ``inj_left_q`` and
marks the pulse of every crossing while the count is not zero.

The crossing ring is a single-port RAM of 512 entries of 15 bits behind
``vmt_ram_sp``. Entry t − L is read in stage 1 of every applied strobe, and
its valid bit is taken from a 512-bit flop vector in the same cycle, so an
entry not written since reset reads as zero in stage 2. Entry t is written
once the LOST bit of crossing t is back from the columns, from a four-entry
queue of crossings that wait for it. A write that meets a read waits one
cycle, and reads are ten cycles apart, so no write is delayed twice.

4.3 Broadcast pipeline and mask commands
----------------------------------------

The strobe fields pass stages 2 to 4 of ``vmt_pix_bx``. The accept bit and the
tag from the trigger unit join them in the broadcast register of S + 5. The
column and the core each add one register, so every region applies the
strobe in S + 7, and the next strobe reaches it ten cycles later at the
earliest. The enable bit and the injection pulse are carried with the strobe, so a
configuration write acts on every region at the same strobe.

A mask command shares the pipeline with the strobes. It joins stage 2 beside
the strobe sampled in the cycle before it, or stage 1 when that strobe was
applied, so it reaches the regions after every strobe sampled up to its
transfer and before every later one, and never in the same entry as an
applied strobe. A region writes its mask bits from the command, and the
core answers a read command from the mask bits of its 16 regions.

5 OR and count trees
====================

The region results of a strobe are counted and ORed on their way back, with a
register at each level of the hierarchy. The trees are listed in the
following table.

.. table:: Trees back from the regions

   ==================  ===============================================  ======
   Tree                Registered levels                                Stages
   ==================  ===============================================  ======
   triggered count     region bit, core sum of 16, column sums of       6
                       core pairs, column sum of four pairs, trigger
                       input register, total and open pointer
   lost count          region bit, core sum of 16, column sums of       6
                       core pairs, column sum of four pairs, bx input
                       register, sum of eight columns and OR
   busy                core OR of 16 region states, column OR of 8,     3
                       bx OR of 8 with the hold counter
   mask read           core word select, column OR of 8, reply          3
                       register of the register file after its OR
   ==================  ===============================================  ======

Every core reports a strobe in the same cycle, so the valid and accept bits of
the first core stand for all of them in the column, and those of the first
column in the trigger and bx units. The core keeps each accepted strobe's
count of triggered regions in a table of 32 entries of 5 bits, one per tag,
which the grants of that tag count down. The column keeps, for each accepted
strobe with records in it, the tag and the cores that hold them in a work
queue of 32 entries, so an empty tag or core costs no merge cycle. The
trigger unit writes the eight column counts and their total into the entry of
the oldest accepted tag without counts and advances the open pointer in the
same cycle.

The busy OR lags the slots by three cycles. The bx unit therefore holds busy
for 16 cycles after every strobe sampled with ENABLE set, from S + 1, which
covers the slots of that strobe until they show in S + 11.

6 Readout
=========

6.1 Grant pipeline
------------------

A core works on the tag of its own 6-bit read pointer while that pointer
differs from the open pointer it sees, which arrives through one register in
the column and one in the core. While the tag has grants left, the core
decides one grant per cycle for the lowest requesting region, registers it in
``grant_q``, and in the next cycle the region shows the record of its
triggered slot of that tag and frees the slot. The granted region keeps its
request up in that cycle, and the grant in flight masks it, so the next
region is decided without a gap. The record enters a four-entry skid queue
with a last bit, set on the last grant of the tag. When the count of the tag
reaches zero, the pointer moves in one step to the next tag with grants left,
or to the open pointer.

6.2 Merge and credit loop
-------------------------

The column reader takes the tags of its work queue in order, once the open
pointer has passed each, and within a tag the cores in row order, each up to
the record that carries its last bit. It takes one record per cycle from the
selected core queue when the FIFO has a credit. The FIFO has 16 entries and
starts with 16 credits. A take spends one, a pop by the builder returns one
or two, and the record is written through a register one cycle after the
take, so the credits are the free entries less the record in flight and the
FIFO cannot overflow. The core uses the same rule for its skid queue, with
the queue level plus the grant in flight below four. The column FIFO checker
asserts the credit loop in simulation, and ``make pix-formal`` proves it, with
the order of the records, by induction at FIFO depths of 2, 4 and 16.

6.3 Event builder
-----------------

The trigger unit keeps the entry of the oldest open tag and the one behind it
in flops, and shows the second in the cycle of a release, so the header of
the next event can follow a trailer at once. The builder sends the header
when the entry's tag is its own next tag, then the hit words, then the
trailer. A hit word takes the two heads of the current column, or its last
record and the first head of the next column that has records, and pops up to
two records from each FIFO. The column counts of the entry tell the builder
where each column ends, so it never waits to learn that a column is empty.
The output register loads when it is empty or its word is taken, so one word
leaves per cycle while records wait.

7 Register file
===============

A transfer is captured in its setup cycle, decoded and checked there, and
answered from flops in the first cycle of its access phase, so no access but
a MASK_DATA read has a wait state. The LATENCY check reads CTRL.ENABLE,
the busy flag and the held count of the setup cycle. A MASK_DATA read issues
its command in the cycle after the setup cycle, and the regs_bx_mask register
drives it one cycle later. The command reaches the cores four cycles after
that, the core and the column each register the word, and the reply register
takes it in the next cycle. The read therefore has 10 wait states, or 11 when
the command joins the broadcast behind an applied strobe.

Writes take effect at the end of the completing cycle. ``irq`` is registered
from the next values of ERR and IRQ_EN, so it moves with them. Each counter
adds in three parts, the low part one bit wider than an increment, and the
middle and high parts take an increment and an all-ones flag registered a
cycle earlier, so no carry runs the whole 32 bits in one cycle.

8 Storage
=========

The stores of the block are listed in the following table. Pipeline
registers are not listed.

.. table:: Storage

   =================================  ===========  =======  ====================================
   Store                              Unit         Bits     Implementation
   =================================  ===========  =======  ====================================
   slots, 1,024 × 8 × 36              region       294,912  flops
   pixel state, 4,096 × 9             region       36,864   flops
   masks, 2 × 4,096                   region       8,192    flops
   samples, column and core copies    column,      8,192    flops
                                      core
   tag counts, 64 × 32 × 5            core         10,240   flops
   skid queues, 64 × 4 × 31           core         7,936    flops
   work queues, 8 × 32 × 14           column       3,584    flops
   column FIFOs, 8 × 16 × 30          column       3,840    flops
   crossing ring, 512 × 15            bx           7,680    vmt_ram_sp, 2 fakeram7_256x32
   ring valid bits                    bx           512      flops
   trigger table, 32 × 107            trigger      3,424    flops
   event counters, 4 × 32             regs         128      flops
   =================================  ===========  =======  ====================================

The figures were computed from the RTL.
