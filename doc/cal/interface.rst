..
   ===========================================================================
   interface.rst
   Ports, registers and algorithm of Vagos-CJT
   ===========================================================================

=============================
Vagos-CJT interface datasheet
=============================

1 Design
========

Vagos-CJT is a level-1 calorimeter clustering and jet trigger for one trigger
region. The region's core is 16 by 16 towers, and the neighbouring regions
send a halo of four towers on every side, so 24 by 24 towers arrive every
crossing on 36 lanes. Every crossing the block finds e/γ clusters and jets,
keeps the four largest of each kind, forms the total ET, HT and the missing
energy components, and sends one frame of six 64-bit beats that starts exactly
L cycles after the crossing was aligned.

The block runs on one clock (``clk``, 400 MHz, ten cycles per 25 ns crossing)
with one active-low reset. It shares no port, register or file with the muon
processor of the same repository.

1.1 Cycle convention
--------------------

Times in this document are cycle numbers. Cycle n is the clock period that
starts at rising edge n. A signal "in cycle n" is the value that the receiving
flops sample at rising edge n + 1. A lane word is taken in the cycle in which
its valid is high. An APB access takes effect in its access cycle, the cycle
in which ``psel``, ``penable`` and ``pready`` are high.

1.2 Grid
--------

Towers are indexed by row i (η, 0 to 23) and column j (φ, 0 to 23). The core
is rows and columns 4 to 19. The raster order of two positions is the order of
their rows, then of their columns. A tower carries an ECAL energy E and an
HCAL energy H of 8 bits each (LSB 0.5 GeV). The value 255 means saturated, and
a tower is saturated when E or H is 255. Its tower sum is T = E + H (9 bits).

2 Ports
=======

The top level is ``vmt_cal_top``. Every port is synchronous to ``clk``.

.. table:: Top-level ports

   ==========  =======  =========  ==================================================
   Port        Width    Direction  Description
   ==========  =======  =========  ==================================================
   clk         1        in         core clock, 400 MHz
   rst_n       1        in         asynchronous assertion, synchronized release
   psel        1        in         APB4 select
   penable     1        in         APB4 enable
   pwrite      1        in         APB4 write
   paddr       16       in         APB4 byte address
   pwdata      32       in         APB4 write data
   pstrb       4        in         APB4 write strobes, must be 4'hF on writes
   pprot       3        in         APB4 protection, ignored
   prdata      32       out        APB4 read data
   pready      1        out        APB4 ready
   pslverr     1        out        APB4 error
   lane_valid  36       in         tower lane word valid, one bit per lane
   lane_data   36x258   in         tower lane words, lane l in bits 258l+257:258l
   frm_valid   1        out        frame beat valid
   frm_first   1        out        first beat of a frame
   frm_data    64       out        frame beat
   irq         1        out        interrupt, active-high level
   ==========  =======  =========  ==================================================

2.1 Tower lanes
---------------

Lane 6·r + c (r and c in 0 to 5) carries the 4 by 4 patch of rows 4r to
4r + 3 and columns 4c to 4c + 3. Lanes with r and c in 1 to 4 are the 16 core
lanes, and the other 20 are halo lanes. The lane word is listed in the
following table.

.. table:: Lane word (258 bits)

   ==================  ======  ==================================================
   Bits                Field   Meaning
   ==================  ======  ==================================================
   16k+7:16k           E       ECAL of patch tower k = 4a + b, row 4r + a,
                               column 4c + b (k = 0 to 15)
   16k+15:16k+8        H       HCAL of the same tower
   256                 flag0   bit 0 of the front end's crossing identifier
   257                 flag1   set when that identifier equals RESTART_ID
   ==================  ======  ==================================================

A lane has no flow control. The front end sends one word per crossing on
every lane. Lane l writes its word of crossing n in cycle P\ :sub:`l` + 10·n +
e, where the jitter e stays within ±2 cycles and the words of one crossing
arrive on all enabled lanes within 70 cycles of each other (seven crossings of
skew, jitter included). A word taken while its lane FIFO holds 8 words, with
no pop in the same cycle, is lost and marks an overflow.

The static LANE_EN register (section 9.1) switches lanes off, for example at
the edge of the detector. A disabled lane is not flag-checked, is not needed
for a pop, has its FIFO held empty, and reads as zero towers.

2.2 Frame port
--------------

A frame is six beats on consecutive cycles with ``frm_valid`` high.
``frm_first`` is high with beat 0 only. There is no flow control. Frames do
not overlap, and consecutive frames can be in adjacent cycles.

3 Frame format
==============

Every field is unsigned unless stated. Beat k of a frame is the k-th beat
sent. The beats are listed in the following table.

.. table:: Frame beats

   ====  ======  ========  =====================================================
   Beat  Bits    Field     Meaning
   ====  ======  ========  =====================================================
   0     6:0     id        crossing identifier
   0     7       bank      register bank of the crossing
   0     15:8    flags     frame flags, bit 8 + f is flag f of section 3.1
   0     23:16   eg_count  e/γ candidates of the crossing
   0     31:24   jet_cnt   jet candidates of the crossing
   0     63:32   --        zero
   1     15:0    et        total ET
   1     31:16   ht        HT
   1     47:32   ex        missing energy x component, signed
   1     63:48   ey        missing energy y component, signed
   2     31:0    eg0       e/γ slot 0 (largest)
   2     63:32   eg1       e/γ slot 1
   3     31:0    eg2       e/γ slot 2
   3     63:32   eg3       e/γ slot 3
   4     31:0    jet0      jet slot 0 (largest)
   4     63:32   jet1      jet slot 1
   5     31:0    jet2      jet slot 2
   5     63:32   jet3      jet slot 3
   ====  ======  ========  =====================================================

The energy fields have an LSB of 0.5 GeV. The slots are listed in the
following table. An empty slot is all zero.

.. table:: Slot formats (32 bits)

   ======  ======  ===========================================================
   Kind    Bits    Field
   ======  ======  ===========================================================
   e/γ     9:0     et, cluster ET, 1023 when saturated
   e/γ     13:10   eta, anchor row i − 4
   e/γ     17:14   phi, anchor column j − 4
   e/γ     18      iso, isolation bit
   jet     14:0    et, jet ET, 32767 when saturated
   jet     17:15   eta, block row a − 2
   jet     20:18   phi, block column b − 2
   both    31      valid
   both    others  zero
   ======  ======  ===========================================================

3.1 Flags
---------

The frame flags are listed in the following table.

.. table:: Frame flags

   ===  =========  ===================================================================
   Bit  Flag       Set when
   ===  =========  ===================================================================
   0    SYNC       flags disagreed, a lane overflowed or an enabled lane was empty
   1    SATURATED  a core tower, or a tower of a reported cluster or jet, is saturated
   2    EG_LOST    more than four e/γ candidates
   3    JET_LOST   more than four jet candidates
   4    SUM_OVF    a sum saturated
   5    INJECTED   the crossing came from the input spy
   6    LANE_OFF   a core lane is disabled
   7    RESYNC     first frame after a declared gap (section 4.4)
   ===  =========  ===================================================================

A SYNC frame has every result field zero (counts, sums and slots), and
SATURATED, EG_LOST, JET_LOST and SUM_OVF are clear. Its id, bank, LANE_OFF
and RESYNC are set as for any frame. The towers of a reported cluster are its
four towers, and those of a reported jet its 36 towers, halo towers included.

4 Alignment and synchronization
===============================

4.1 Lane FIFOs and reading
--------------------------

Every lane has a FIFO of 8 words of 258 bits. A word taken in cycle w can be
popped from cycle w + 1 on. The supervisor pops all enabled lanes together,
once every ten cycles while reading. The cycle of a pop is the crossing's time
t, and the identifier of that crossing comes from a local counter that
advances by one (modulo 128) per pop. Every pop, a first start and a restart
included, comes at least ten cycles after the previous pop.

4.2 Sync check
--------------

At each pop from the links, with counter value i, the supervisor checks every
enabled lane: flag0 must equal bit 0 of i, and flag1 must be set exactly when
i equals RESTART_ID of the pop's bank. The crossing is in error when any
enabled lane's flags disagree, when any enabled lane is empty at the pop, or
when any enabled lane overflowed since the previous pop and has not popped a
word while hunting since then. An erroneous crossing is still processed and
gets its frame with SYNC set, unless the release rule of section 4.4 discards
it. LANE_ERR records which lanes failed.

A pop in error pops every non-empty enabled lane except those whose head word
carries flag1 = 1 while i equals RESTART_ID − 1 or RESTART_ID (modulo 128).
Such a head word may be the marker that recovery needs, so it is kept. The
restart pop of section 4.3 is no such pop: when it is in error, it pops every
non-empty enabled lane and keeps no marker.

4.3 Hunting, recovery and restart
---------------------------------

A marker is a word with flag1 = 1 and flag0 equal to bit 0 of RESTART_ID.
After an erroneous pop in cycle t, reading stops and from cycle t + 1 every
enabled lane hunts: a lane
whose head is not a marker pops it (one word per cycle), and a lane that is
empty drops incoming words that are not markers. A lane whose head is a marker
keeps it, also when its FIFO holds 8 words. It gives the marker up only where
a word would otherwise be lost. When a word is taken while its FIFO holds 8
words, its head is a marker and not every enabled lane's head is a marker,
that marker is popped in the same cycle, the word is stored, and the lane
hunts again.

Let c be the first cycle in which every enabled lane's head is a marker. The
restart pop is in cycle c + 4, so the marker that completes the set, taken in
cycle c − 1, is popped 5 cycles after it was taken. When the previous pop was
less than ten cycles before c + 4, the restart pop waits until ten cycles after
it. No marker is dropped during the wait, and other words keep arriving. The
counter loads RESTART_ID for the restart pop, its frame carries RESYNC, and
reading goes on every ten cycles. Identifiers skipped this way are lost
crossings and have no frame. RESTART_ID is that of the active bank while
hunting.

The first start after reset, after ENABLE is set, and after leaving injection
uses the same procedure, with the FIFOs empty when hunting begins.

A restart pop in error starts hunting again from the next cycle, and the
restart then waits for the markers that the front end sends 128 crossings
later. This bounds a recovery whose restart pop fails as well, for example
because a lane that holds 8 words overflows while every head is a marker and
the pop waits for its ten-cycle spacing.

With a single fault and identifiers that follow the front end's counter,
recovery loses at most 128 crossings at the skew of section 2.1.

4.4 Release rule and declared gaps
----------------------------------

Let R be the release cycle t + L of the last crossing that was kept. A pop at
cycle t whose bank has latency L is kept only when t + L ≥ R + 6, because a
frame takes six cycles on the port. The first pop after reset is always
kept. A discarded crossing is checked for sync errors (an error starts
recovery and is counted) but is not processed and has no frame. After a
latency decrease from L0 to L1 in steady reading this discards the crossings
whose release would come less than six cycles after the last kept one, up to
45 crossings. The first frame after one or more discarded crossings carries
RESYNC.

A declared gap is a recovery, a first start, a switch into or out of
injection, or a release-rule discard. Outside declared gaps, identifiers
advance by one from frame to frame.

4.5 Enable and injection
------------------------

A pop happens only in a cycle in which CTRL.ENABLE is set. ENABLE written in
the access cycle a takes its new value from cycle a + 1. When it is cleared
the last pop is at most in cycle a, and the crossings in flight finish on
time. An error at that last pop is reported as any other but starts no
hunting. While ENABLE is clear the lane FIFOs are held empty and incoming
words are dropped. When it is set, hunting for the first start (section 4.3)
begins in cycle a + 1, and words taken from cycle a + 1 on are stored.

In injection mode the links are ignored and their FIFOs held empty, and
crossings are popped every ten cycles from input spy rows 0, 1, ..., 15, 0,
... in turn, the first injected pop from row 0. The transitions are:

- A pop from the links in cycle t whose bank has OPMODE = inject is still
  taken from the links. The pop in cycle t + 10 is the first injected pop,
  and the counter goes on by one. Hunting after an error at pop t is then
  skipped.
- Let h be the first cycle in which alignment is hunting (a first start or a
  recovery) and the active bank has OPMODE = inject. The FIFOs are emptied,
  the counter loads RESTART_ID, and the first injected pop is in cycle h + 10,
  or ten cycles after the previous pop if that is later. The first injected
  pop is crossing RESTART_ID.
- An injected pop in cycle t whose bank has an OPMODE other than inject is
  still injected. Hunting for a first start begins in cycle t + 1.

The first injected frame and the first frame from the links after injection
carry RESYNC. Injected crossings are never in sync error and carry INJECTED.
The release rule applies to injected pops as to any other.

5 Tower grid
============

On a kept pop the towers of the crossing are loaded. Towers of a disabled
lane, and towers whose bit is set in the static TOWER_MASK, read as zero
(E = H = 0) in every step below. Every result of the crossing is formed from
these towers.

6 e/γ finder
============

An anchor (i, j) names the 2 by 2 cluster of rows i, i + 1 and columns j,
j + 1. Anchors with i and j in 4 to 19 are reported, and anchors with i or j
equal to 3 or 20 serve as neighbours only. For each anchor:

- the cluster sum C is the sum of the four E values (10 bits), and Hc the sum
  of the four H values;
- the cluster is saturated when one of its four E values is 255, and its
  compare value V is then 1023, otherwise V = C;
- the anchor is a local maximum when V is greater than the V of each of the
  eight neighbouring anchors that come before it in raster order and greater
  than or equal to the V of each that comes after it;
- it is a candidate when it is a reported anchor, a local maximum,
  V ≥ EG_SEED, and either it is saturated or 16·Hc ≤ EG_HOE·C;
- its isolation bit is set when the sum of E over the 4 by 4 square of rows
  i − 1 to i + 2 and columns j − 1 to j + 2, less C, is at most EG_ISO.

A candidate's ET is V. HCAL saturation plays no part in the e/γ finder.

7 Jet finder
============

Tower blocks TB(a, b), for a and b in 0 to 11, are the sums of T over rows 2a,
2a + 1 and columns 2b, 2b + 1 (11 bits). A block is saturated when one of its
four towers is saturated, and its compare value VB is then 2047, otherwise
VB = TB(a, b). Jets are seeded on their central block at the positions (a, b)
with a and b in 2 to 9. Blocks in rows or columns 1 and 10 serve as neighbours
and jet towers only. For each position:

- the jet sum J(a, b) is the sum of TB over rows a − 1 to a + 1 and columns
  b − 1 to b + 1, a 6 by 6 tower square (15 bits);
- the jet is saturated when one of its 36 towers is saturated, and its ET is
  then 32767, otherwise J(a, b);
- the position is a candidate when VB(a, b) is a local maximum over the eight
  neighbouring blocks (a ± 1, b ± 1) with the tie rule of section 6, and
  VB(a, b) ≥ JET_SEED.

A candidate's ET is its jet ET, and the sorter and the HT sum take that value.
A saturated block passes the seed and wins against every unsaturated
neighbour. A deposit inside the core that passes JET_SEED gives a jet at its
largest block however small the deposit is. Two jets whose central blocks are
two blocks apart share towers, and both are reported.

8 Sorting, sums and frame
=========================

8.1 Sorting
-----------

Each kind keeps its four largest candidates by ET in slots 0 to 3, slot 0
largest. Equal ETs go to the lower raster position of the anchor or block.
eg_count and jet_cnt count every candidate of the crossing, saturating at 255.
EG_LOST and JET_LOST are set when the count is above four.

8.2 Sums
--------

The sums are formed from the towers of section 5.

- et is the sum of T over the 256 core towers.
- ht is the sum of the ET of every jet candidate (not only the four reported)
  whose ET is at least HT_THR.
- S\ :sub:`j` is the sum of T over rows 4 to 19 of core column j. With the
  signed 11-bit coefficients COS\ :sub:`j` and SIN\ :sub:`j` of the crossing's
  bank, ex = floor(Σ S\ :sub:`j`·COS\ :sub:`j` / 512) and ey = floor(Σ
  S\ :sub:`j`·SIN\ :sub:`j` / 512) over j = 4 to 19, so a coefficient of 512
  is +1 and −512 is −1.

et and ht saturate at 65,535, and ex and ey at −32,768 and +32,767. SUM_OVF is
set when any of the four saturated.

8.3 Frame timing
----------------

The first beat of the frame of a kept crossing popped in cycle t leaves in
cycle t + L, where L is the latency of its bank, and beat k in cycle t + L +
k. Frames leave in pop order. The results of a crossing are complete and
queued D cycles after its pop. D is fixed and must be at most 40, and it was
measured as 25 (``make cal-test``, test_cal_depth). The frame queue holds 64
frames, which covers the largest latency of 511.

9 Registers
===========

All registers are 32 bits wide at word-aligned byte addresses. Unlisted
addresses and bits read as zero. Section 9.7 lists every access that ends
with PSLVERR, and such an access has no effect.

9.1 Control and status
----------------------

The control and status registers are listed in the following table.

.. table:: Control and status registers

   ======  ===========  ======  ===========================================
   Offset  Name         Access  Fields
   ======  ===========  ======  ===========================================
   0x000   ID           RO      32'h5643_4A54
   0x004   CTRL         RW      0 ENABLE, 1 COMMIT (W1), 3 FREEZE
   0x008   STATUS       RO      0 READING, 1 HUNTING, 2 COMMIT_PENDING,
                                4 IDLE, 5 ACTIVE_BANK, 6 INJECTING,
                                7 SPY_FROZEN, 14:8 LAST_ID
   0x00C   ERR          W1C     sticky flags 7:0, one per frame flag
   0x010   IRQ_EN       RW      7:0, irq = \|(ERR & IRQ_EN)
   0x018   FREEZE_MASK  RW      7:0 frame flags that freeze the spy
   0x020   LANE_ERR0    RO      lanes 31:0 in error at the last error pop
   0x024   LANE_ERR1    RO      lanes 35:32
   0x028   NOT_READY0   RO      lanes 31:0 empty, or hunting without marker
   0x02C   NOT_READY1   RO      lanes 35:32
   0x030   LANE_EN0     RW      lanes 31:0 enabled (static)
   0x034   LANE_EN1     RW      lanes 35:32 enabled (static)
   ======  ===========  ======  ===========================================

COMMIT reads as zero, and its pending state is in STATUS. READING is set
while pops are taken from the links, and INJECTING while they come from the
input spy, so the two are never set together. HUNTING is set from the start of
a first start or a recovery until its restart pop or until ENABLE is clear.
IDLE is set when ENABLE is clear, no pop can happen and no crossing is in
flight. LAST_ID is the identifier of the last kept pop. NOT_READY bits of disabled lanes are
zero. LANE_EN resets to all ones, and the other registers of this table to
zero.

9.2 Shadow registers
--------------------

The shadow registers hold the run-time modes. CTRL.COMMIT copies them into
the standby bank, which becomes active (section 10). They are listed in the
following table.

.. table:: Shadow registers

   ===============  ===========  ===================================  =====
   Offset           Name         Fields                               Reset
   ===============  ===========  ===================================  =====
   0x040            MODE         5:4 OPMODE (0 normal, 1 spy,         0
                                 2 inject)
   0x048            LATENCY      8:0, 64 to 511                       200
   0x050            RESTART_ID   6:0                                  0
   0x060            EG_SEED      9:0                                  8
   0x064            EG_HOE       4:0, H/E limit in 1/16               4
   0x068            EG_ISO       11:0                                 8
   0x06C            JET_SEED     10:0                                 10
   0x070            HT_THR       14:0                                 60
   0x080 + 4·(j−4)  COS_j        10:0, signed, j = 4 to 19            0
   0x0C0 + 4·(j−4)  SIN_j        10:0, signed, j = 4 to 19            0
   ===============  ===========  ===================================  =====

Both banks reset to the shadow reset values, and bank 0 is active. A write
takes the listed bits of pwdata and ignores the others, except that LATENCY
is range-checked on all 32 bits and MODE checks bits 5:4 only.

9.3 Counters
------------

Counters are 32 bits, saturate at all ones and clear on any write. They are
listed in the following table.

.. table:: Event counters

   ======  ===============  ================================================
   Offset  Name             Counts
   ======  ===============  ================================================
   0x100   CNT_FRAMES       frames sent
   0x104   CNT_SYNC         frames with SYNC
   0x108   CNT_RECOVERY     recoveries started
   0x10C   CNT_SATURATED    frames with SATURATED
   0x110   CNT_EG_LOST      frames with EG_LOST
   0x114   CNT_JET_LOST     frames with JET_LOST
   0x118   CNT_DISCARD      pops discarded by the release rule
   ======  ===============  ================================================

A frame is counted, and its flags are added to ERR, in the cycle after its
last beat. A pop event (a recovery or a discard) is counted in the cycle after
the pop, and a read shows an addition from the following cycle on.
CNT_RECOVERY adds one for every error pop that starts hunting. A write clears
a counter, the clear winning over an addition in the same cycle.

9.4 Tower mask
--------------

The static tower mask is 18 words at 0x200 + 4·k (k = 0 to 17). Bit b of word
k masks tower 24·i + j = 32·k + b. It resets to zero.

9.5 Static writes
-----------------

LANE_EN and the tower mask are static. A write to them while the block is not
IDLE ends with PSLVERR. Reads are always allowed.

9.6 Spy window
--------------

Software reaches the spy RAMs through a row buffer of 12 words at 0x8000 +
4·k (k = 0 to 11) and a command register at 0x8040, which reads back the last
command. The command fields are listed in the following table.

.. table:: Spy command (0x8040)

   ======  ======  ==================================================
   Bits    Field   Meaning
   ======  ======  ==================================================
   6:0     row     row, 0 to 15 in the input spy, 0 to 127 in the output spy
   13:8    lane    lane word of an input spy row, 0 to 35
   16      output  0 input spy, 1 output spy
   17      write   1 buffer to row, 0 row to buffer
   ======  ======  ==================================================

For the input spy, buffer words 0 to 7 hold the lane's towers (word w is lane
bits 32w + 31:32w), word 8 holds flag0 in bit 0 and flag1 in bit 1, and word 9
holds the row status: the identifier in bits 6:0, SYNC in bit 7, RESYNC in bit
8 and the bank in bit 9. A write command writes the lane's towers and flags
and leaves the status unchanged. For the output spy, buffer words 2k and
2k + 1 hold bits 31:0 and 63:32 of beat k (k = 0 to 5). A command with row
above 15 for the input spy, lane above 35, or both output and lane set ends
with PSLVERR.

Every access to the row buffer or the command register takes exactly one wait
state, so its access cycle is the second cycle of its access phase. A write
there with pstrb other than 4'hF completes without a wait state, like every
access outside the spy window.

9.7 PSLVERR
-----------

The accesses that end with PSLVERR are listed in the following table.

.. table:: Accesses that end with PSLVERR

   ==========================================================  ============
   Access                                                      Effect
   ==========================================================  ============
   unmapped address, or paddr[1:0] not zero                    none
   write with pstrb other than 4'hF                            none
   write to a read-only register                               none
   shadow write or COMMIT while COMMIT_PENDING                 none
   LATENCY outside 64 to 511, OPMODE 3                         none
   LANE_EN or tower mask write while not IDLE                  none
   spy command write while the datapath uses that spy RAM      none
   spy command with fields out of range (section 9.6)          none
   ==========================================================  ============

The release of ``rst_n`` is synchronized, so when ``rst_n`` is first high in
cycle r no access completes before cycle r + 3.

10 Commit
=========

A crossing is in flight from its kept pop until its last beat leaves. Every
crossing is tagged with the active register bank at its pop, and every unit
uses the values of that bank for it.

COMMIT written in the APB access cycle a sets COMMIT_PENDING from cycle
a + 1. It applies to the first pop in a cycle t ≥ a + 2 such that every
crossing tagged with the standby bank had its last beat leave in a cycle at
most t − 2. The shadow is copied into the standby bank, which is active from
that pop on. While ENABLE is clear (section 4.5) or alignment is hunting, the
commit also applies in the first cycle c ≥ a + 1 without a pop such that
every crossing tagged with the standby bank had its last beat leave in a
cycle at most c − 2. The bank is then active from cycle c + 1.
COMMIT_PENDING clears when the commit applies.

A commit and the start of a recovery may meet at one pop: the commit applies
to that pop whatever its sync result. A discarded pop takes a pending commit
like any other pop. A restart pop that takes a commit gets the identifier and
the sync check of its own bank's RESTART_ID, while the markers it was waiting
for were chosen by the active bank, so a commit that changes bit 0 of
RESTART_ID during the restart wait makes that pop an error and recovery starts
again.

11 Spy and injection
====================

The input spy holds 16 rows, row r holding the 36 lane words and the status
of a crossing whose identifier is r modulo 16. The output spy holds 128 rows
indexed by identifier, each the six beats of a frame.

11.1 Recording and freeze
-------------------------

A kept crossing from the links whose bank has OPMODE = spy is recorded: its
input row when it is popped and its output row when its frame leaves. An
output row is written only for a crossing whose input row was admitted, so the
rows of one identifier always belong to the same crossing. An injected
crossing records its output row only. Recording stops when CTRL.FREEZE is set
or a frame leaves with a flag in FREEZE_MASK, which also sets CTRL.FREEZE.
Input recording stops at the next pop, so the last recorded crossing is the
last one popped before the freeze. Output recording stops after that
crossing's frame has left. STATUS.SPY_FROZEN is set once both have stopped.
Clearing FREEZE restarts recording at the next pop. Software keeps the FREEZE
bit as it wants it in every CTRL write.

11.2 Injection
--------------

In injection mode (section 4.5) crossings take their lane words from input
spy rows in turn. Flags are ignored, and input rows are not written while
injecting.

11.3 Access while running
-------------------------

The datapath uses the input spy RAM while the active bank is spy and not
frozen, while it is inject, and until the last input row write or injection
read has ended. It uses the output spy RAM while the active bank is spy or
inject and not frozen, and until every recorded frame has left. A spy command
write whose access cycle falls in one of those times ends with PSLVERR. Only
command writes can be refused, so software freezes the spy or selects normal
mode before it moves rows.

The times are the union of the windows in the following table, each given by
the first and the last cycle in which a command write on that RAM is refused.
A commit applies in cycle x, which is the pop that takes it or the cycle c
without a pop of section 10. For this check the new bank counts from cycle
x + 1 in both cases. A pop is recorded when it is kept, comes from the links,
its bank has OPMODE = spy and FREEZE reads clear in its cycle. A frame is
recorded when its crossing was recorded or injected with FREEZE clear at the
pop. An injection read is requested in cycle q by an injected pop whose bank
has OPMODE = inject (for the next row), by a pop from the links whose bank has
OPMODE = inject, and in the first cycle h of section 4.5 (both for row 0).

.. table:: Windows in which a spy command write ends with PSLVERR

   =========================================  ======  ==============  =============
   Window                                     RAM     First cycle     Last cycle
   =========================================  ======  ==============  =============
   spy mode, opened by a commit in x,         input,  x + 1           x'
   closed by a commit in x'                   output
   injection, opened by a commit in x,        input,  x + 1           x'
   closed by a commit in x'                   output
   FREEZE set by a CTRL write in access       input,  --              a
   cycle a (spy mode)                         output
   FREEZE set by a frame flag, the frame's    input,  --              b + 1
   last beat in cycle b (spy mode)            output
   FREEZE cleared by a CTRL write in access   input,  a + 1           --
   cycle a (spy mode)                         output
   input row write of a pop recorded in t     input   t + 1           t + 4
   injection read requested in q              input   q + 1           q + 5
   frame recorded at a pop in t, its last     output  t + 1           b
   beat in cycle b = t + L + 5
   =========================================  ======  ==============  =============

An injection read requested while an input row write is under way waits for
it, and then its last cycle is five cycles after the last cycle of the row
write. In injection FREEZE closes and opens the window of the output RAM in
the cycles given for spy mode, and leaves that of the input RAM open. A FREEZE
write and a frame flag in the same cycle leave FREEZE set. A command write in
the cycle before the first cycle of a window, or in the cycle after the last,
is taken when no other window holds that cycle.

A command is checked and moves its row in its access cycle. A command that
reads a row fills the row buffer in the following cycle, so the next access
already sees the new contents.

12 Reset
========

While ``rst_n`` is low no lane word is taken, ``frm_valid`` is low, ``irq`` is
low and ``pready`` is low, so no APB transfer completes. A reset stops the
frame port at once, so a frame being sent is cut short, and a receiver finds
the next frame by its first beat. After release every register holds its
reset value, the FIFOs and the frame queue are empty, and the first crossing
follows the first-start procedure once ENABLE is set. The spy RAMs are not
cleared by reset. There is one clock domain, so a reset of the domain is a
reset of the block.

13 Meeting requests
===================

The cases in which two requests meet on one resource are listed in the
following table with their outcome.

.. table:: Requests that meet on one resource

   ============================================  =================================
   Case                                          Outcome
   ============================================  =================================
   static write while the datapath runs          refused with PSLVERR
   spy command while the datapath uses the RAM   refused with PSLVERR
   commit at the pop where recovery starts       commit applies to that pop
   commit at a discarded pop                     commit applies to that pop
   freeze in the cycle an input row is written   that row completes
   counter write and event in one cycle          the clear wins
   ERR write-one-to-clear and a new flag         the flag stays set
   frame queue write and head read               never on one port in one cycle
   ============================================  =================================

14 Capacity
===========

Every crossing takes the same cycles, so the block takes one crossing every
ten cycles at any occupancy, with no stall. The frame queue holds at most
ceil((511 − D) / 10) + 1 frames, which is below its 64 entries.
