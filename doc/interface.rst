..
   ===========================================================================
   interface.rst
   Ports, registers and algorithm of Vagos-MTP
   ===========================================================================

=============================
Vagos-MTP interface datasheet
=============================

1 Design
========

Vagos-MTP is a level-0 muon trigger processor for one half of a five-station
pad detector. It runs on one clock (``clk``, 400 MHz, ten cycles per 25 ns
bunch crossing) with one active-low reset. Every crossing it aligns 56 section
links, identifies up to 12 muon candidates among 224 M3 seed sectors, requests
their pad maps from the front end, tracks them in eight engines and sends one
32-bit decision word exactly L cycles after the crossing was aligned.

The algorithm follows *The L0(µ) processor* (LHCb 99-008), sections 2.1 and
2.2, and the synchronization scheme of its section 5.

1.1 Cycle convention
--------------------

Times in this document are cycle numbers. Cycle n is the clock period that
starts at rising edge n. A signal "in cycle n" is the value that the receiving
flops sample at rising edge n + 1. A word is taken in the cycle in which its
valid (and ready, where present) is high.

2 Ports
=======

The top level is ``vmt_top``. Every port is synchronous to ``clk``.

.. table:: Top-level ports

   ==================  =====  =========  ==================================================
   Port                Width  Direction  Description
   ==================  =====  =========  ==================================================
   clk                 1      in         core clock, 400 MHz
   rst_n               1      in         asynchronous assertion, synchronized release
   psel                1      in         APB4 select
   penable             1      in         APB4 enable
   pwrite              1      in         APB4 write
   paddr               16     in         APB4 byte address
   pwdata              32     in         APB4 write data
   pstrb               4      in         APB4 write strobes, must be 4'hF on writes
   pprot               3      in         APB4 protection, ignored
   prdata              32     out        APB4 read data
   pready              1      out        APB4 ready
   pslverr             1      out        APB4 error
   sec_valid           56     in         section lane word valid, one bit per lane
   sec_data            56x18  in         section lane words, lane l in bits 18l+17:18l
   req_valid           8      out        request lane valid
   req_ready           8      in         request lane ready
   req_data            8x16   out        request words, lane k in bits 16k+15:16k
   rep_valid           8      in         reply lane valid, every beat is taken
   rep_data            8x32   in         reply beats, lane k in bits 32k+31:32k
   dec_valid           1      out        decision word valid, one cycle per word
   dec_data            32     out        decision word
   irq                 1      out        interrupt, active-high level
   ==================  =====  =========  ==================================================

2.1 Section lanes
-----------------

Lanes 0 to 13 carry M2, 14 to 27 M3, 28 to 41 M4 and 42 to 55 M5. Lane
14·k + s carries the sector hit bits of sectors 16·s to 16·s + 15 of station
k, sector 16·s + i in hit bit i. A lane has no flow control. The front end
sends one word per crossing on every lane. Lane l writes its word of crossing
n in cycle P\ :sub:`l` + 10·n + e, where the jitter e stays within ±2 cycles
and the words of one crossing arrive on all lanes within 150 cycles of each
other (15 crossings of skew, jitter included). A
word taken while its lane FIFO holds 16 words, with no pop in the same cycle,
is lost and marks an overflow.

2.2 Request and reply lanes
---------------------------

Request lanes 0 to 3 serve M1, and lanes 4, 5, 6 and 7 serve M2, M3, M4 and
M5. A request is a valid/ready transfer. Once a request is presented (valid
high) it stays unchanged until it is taken, whatever happens to its crossing.
Replies have no flow control, and a beat is taken in every cycle in which
``rep_valid`` is high. A reply comes back on the lane that carried its
request. An M1 or M2 reply is two consecutive beats on one lane, the low half
(pads 0 to 15) first and the high half (pads 16 to 31) second, both carrying
the same identifier and sector. M3 to M5 replies are one beat. Beats of one
reply need not be in adjacent cycles.

2.3 Decision port
-----------------

``dec_valid`` is high for exactly one cycle per word. There is no flow
control. Consecutive words may be in adjacent cycles.

3 Word formats
==============

Every field is unsigned unless stated. The sector address is
{half, sector}: bit 8 is the HALF register and bits 7:0 index the 224 sectors
of the half (0 to 223).

.. table:: Lane word (18 bits)

   =====  ======  ===========================================
   Bits   Field   Meaning
   =====  ======  ===========================================
   15:0   hits    sector hit map, sector 16·s + i in bit i
   16     flag0   bit 0 of the front end's crossing identifier
   17     flag1   set when that identifier equals RESTART_ID
   =====  ======  ===========================================

.. table:: Request word (16 bits)

   =====  ======  ==============================
   Bits   Field   Meaning
   =====  ======  ==============================
   8:0    sector  sector address {half, sector}
   15:9   id      crossing identifier
   =====  ======  ==============================

.. table:: Reply beat (32 bits)

   ======  ======  =====================================================
   Bits    Field   Meaning
   ======  ======  =====================================================
   15:0    pads    pad map (M1, M2: pads 0-15 low beat, 16-31 high beat)
   24:16   sector  sector address {half, sector}
   31:25   id      crossing identifier
   ======  ======  =====================================================

.. table:: Decision word (32 bits)

   ======  ========  ===================================================
   Bits    Field     Meaning
   ======  ========  ===================================================
   6:0     id        crossing identifier
   14:7    pt1       highest pT of the crossing, 0 when rejected or none
   22:15   pt2       second highest pT, 0 when rejected or fewer than two
   23      decision  muon trigger decision
   31:24   flags     error flags, bit 24 + i is flag i of table 9.1
   ======  ========  ===================================================

.. table:: Count word (16 bits, held in output spy rows)

   ======  ========  ================================================
   Bits    Field     Meaning
   ======  ========  ================================================
   6:0     id        crossing identifier
   10:7    n         candidates dispatched, 0 to 12
   11      sync      crossing rejected by alignment
   12      overflow  more candidates than CAP
   13      busy      dispatcher queue full
   15:14   --        zero
   ======  ========  ================================================

4 Alignment and synchronization
===============================

4.1 Lane FIFOs and reading
--------------------------

Every lane has a FIFO of 16 words of 18 bits. A word taken in cycle w can be
popped from cycle w + 1 on. The supervisor pops all 56 lanes together, once
every ten cycles while reading. The cycle of a pop is the crossing's time t,
and the identifier of that crossing comes from a local counter that advances
by one (modulo 128) per pop. The hit maps of the 56 head words form the
aligned crossing (896 bits, lane l in bits 16·l + 15:16·l).

4.2 Sync check
--------------

At each pop, with counter value i, the supervisor checks every lane: flag0
must equal bit 0 of i, and flag1 must be set exactly when i equals RESTART_ID
of the active bank. The crossing is in error when any lane's flags disagree,
when any lane is empty at the pop, or when any lane overflowed since the
previous pop. An erroneous crossing is still opened and gets its word, with
SYNC set and decision 0, and it is not identified. LANE_ERR records which
lanes failed.

A pop in error pops every non-empty lane except those whose head word carries
flag1 = 1 while i equals RESTART_ID − 1 or RESTART_ID. Such a head word may be
the marker that recovery needs, so it is kept.

4.3 Hunting, recovery and restart
---------------------------------

A marker is a word with flag1 = 1 and flag0 equal to bit 0 of RESTART_ID.
After an erroneous pop, reading stops and every lane hunts: a lane whose head
is not a marker pops it (one word per cycle), and a lane that is empty drops
incoming words that are not markers. A lane whose head is a marker keeps it,
also when its FIFO holds 16 words. It gives the marker up only where a word
would otherwise be lost. When a word is taken while its FIFO holds 16 words,
its head is a marker and not every lane's head is a marker, that marker is
popped in the same cycle, the word is stored, and the lane hunts again.

Let c be the first cycle in which every lane's head is a marker. The restart
pop is in cycle c + 4, so the marker that completes the set, taken in cycle
c − 1, is popped START_WAIT = 5 cycles after it was taken. When the previous
pop was less than ten cycles before c + 4, the restart pop waits until ten
cycles after it, so pops are always at least ten cycles apart. No marker is
dropped during the wait, and other words keep arriving. In the restart pop
cycle r the supervisor checks the restart: if any of the 52 identifiers
RESTART_ID to RESTART_ID + 51 (modulo 128) is open (section 9.1) in cycle
r − 1, it pops every lane's marker and hunts again. Such a blocked restart
is a pop for the overflow rule of section 4.2, so an overflow before it does
not mark the next pop in error. Otherwise the pop in cycle
r is the crossing RESTART_ID, its word carries RESYNC, and reading goes on
every ten cycles. Identifiers skipped this way are lost crossings and have no word.

The first start after reset, after ENABLE is set, and after leaving injection
uses the same procedure, with the FIFOs emptied.

With a single fault and identifiers that follow the front end's counter,
recovery loses at most 128 crossings when the words of one crossing arrive
within 140 cycles of each other. At the full skew of section 2.1 this still
holds for flag errors, dropped words and a duplicated word on a lane that
holds at most 15 words at a pop, and the lanes of a first start meet at the
first marker crossing whose words all arrive after hunting began.

Beyond 140 cycles a lane can hold 16 words at a pop, and a duplicated word on
it overflows its FIFO. The overflow is an error at the next pop p. When the
duplicate itself is the word lost, the lane is intact. Otherwise the word lost
is crossing p + 15 and the duplicate stays in the FIFO ahead of it, so a
restart at a marker of crossings p + 1 to p + 15 leaves that lane misaligned
or without its marker, and the fault can cost up to 143 crossings.

Two faults can defeat the marker rule: a false marker with the restart parity
met while hunting restarts that lane misaligned, and the error is seen about
128 crossings later.

4.4 Release order and declared gaps
-----------------------------------

Let R be the release cycle t + L of the last crossing that was given a word.
A pop at cycle t whose bank has latency L is discarded unless t + L > R. A
discarded crossing is checked for sync errors (an error starts recovery and is
counted) but is not opened, not identified and has no word. After a latency
decrease from L0 to L1 in steady reading this discards
floor((L0 − L1) / 10) crossings. The first word after one or more discarded
crossings carries RESYNC.

A declared gap is a recovery, a first start, a latency-decrease discard or the
end of injection. Outside declared gaps, identifiers advance by one from word
to word. A flag error inside a latency-decrease gap has no word of its own.

4.5 Enable, disable and injection
---------------------------------

CTRL.ENABLE set starts the first-start procedure of section 4.3. ENABLE clear
stops reading after the next pop, and the crossings in flight finish on time.
That next pop is still taken from the links, or from the spy in injection
mode, with its usual sync check. From the cycle after it, or from the cycle
after the clear takes effect while hunting or in the restart wait, the lane
FIFOs are held empty and incoming words are dropped.

In injection mode the links are ignored and their FIFOs held empty. Crossings
are popped every ten cycles from the local counter, and crossing i takes its
hit maps from input spy row i, which the spy reads in the ten cycles before
the pop. When a pop t from the links finds OPMODE = inject in the active bank,
pop t still comes from the links and pop t + 10 is the first injected pop, so
identifiers and cadence continue without a gap. When the block is idle or
hunting with ENABLE set and OPMODE = inject, the counter loads RESTART_ID, and
the first injected pop, crossing RESTART_ID, follows 10 cycles later with
RESYNC. When an injected pop finds OPMODE other than inject, that pop is still
injected, and the first-start procedure follows. Injected crossings are never
in sync error. An error at a pop that leads to idle or injection is reported
with SYNC but starts no recovery.

5 Identification
================

Seeds are the 224 M3 sectors. A seed s is a candidate when its M3 sector is
hit and the coincidence of its bank holds. Stations M2, M4 and M5 use the
sector hit maps of the crossing and the neighbour configuration entry of s.

5.1 Neighbour configuration
---------------------------

An entry holds four section numbers sec\ :sub:`0..3` (0 to 13), a 64-bit mask
of the M4 and M5 neighbours and up to four M2 neighbours. The four sections
select a 64-sector window: window bit 16·j + i is sector 16·sec\ :sub:`j` + i.
A section number above 13 gives an empty window part. An M2 neighbour has a
valid bit, a side (left or right) and a window index (0 to 63). The limits are
that every neighbour lies within the four sections, an entry lists at most
four M2 neighbours, and the mask should not contain the seed itself.

5.2 Station match
-----------------

For M4 and M5: if sector s is hit, the match is s. Otherwise the station
matches only when exactly one window position with its mask bit set is hit,
and the match is that position's sector. For M2: if sector s is hit, the match
is s with side central. Otherwise it matches only when exactly one valid M2
neighbour is hit, and the match is that neighbour with its side. A window
position or M2 neighbour listed twice counts twice.

5.3 Coincidence
---------------

Fourfold coincidence requires M2, M4 and M5 to match. Threefold requires M4
and M5. In threefold mode a candidate whose M2 does not match takes the first
hit valid M2 neighbour in entry order 0 to 3, with its side, or sector s with
side central when no M2 neighbour is hit.

5.4 Candidate list
------------------

Candidates are listed in increasing seed order. The count is the number of all
candidates of the crossing. A crossing in sync error is not identified, and
its list has no candidates, a count of zero and no OVERFLOW. When the count exceeds CAP (1 to 12) the crossing
is OVERFLOW and no candidate is dispatched. Otherwise all of them are. A
candidate carries the sectors of M2 (with side), M3 (the seed), M4 and M5.

6 Dispatch and requests
=======================

6.1 M1 window and sector list
-----------------------------

The M1 window table entry at index 256·side + s (side 0 central, 1 left,
2 right) lists up to four M1 sectors in increasing x. Position j holds sector
``sector_j``, and 8'hFF means no sector. A candidate needs the M1 sectors of
its window and its four sectors in M2 to M5.

6.2 Requests
------------

Candidates of a crossing are dispatched in list order. For each candidate the
requests go out in the order M1 positions 0 to 3, then M2, M3, M4, M5. A
request is dropped as a duplicate when the same station and sector was already
requested for the same crossing. An M1 sector that is not a duplicate goes on
the lane equal to its window position in this candidate. A candidate that
shares an M1 sector with an earlier candidate of the crossing receives it on
the lane where it was first requested. M2 to M5 requests go on lanes 4 to 7.
Requests on one lane leave in dispatch order.

6.3 Queue, slots and BUSY
-------------------------

The dispatcher queue holds 16 crossing lists. The list of a crossing popped in
cycle t arrives in cycle t + 17, and the crossing is rejected with BUSY when
16 lists are queued at the start of that cycle. A list leaves the queue when
its crossing starts or is dropped (section 6.4), so the list being dispatched
does not count. Lists are taken strictly in crossing order. A crossing of n
candidates starts only when the gatherer has n free slots (of 24) and every
request FIFO (16 deep) has room for n requests. Its candidates then enter
slots at one per cycle. Its requests leave only after its last candidate holds
a slot. After the last candidate the count word (n dispatched) goes to the
decision builder. Crossings with no candidates, OVERFLOW, SYNC or BUSY send
their count word with n = 0 without waiting for the dispatcher.

Behind its FIFO a request lane has a staging register and the output register
that presents a request. Only the FIFO counts for room, so a lane that is
never ready holds 18 requests. With every request lane held from the start of
a burst of one candidate per crossing, crossings 1 to 18 of the burst start,
19 to 34 are queued and 35 is the first with BUSY, as long as none of them
has closed.

6.4 Closed crossings
--------------------

A queued crossing that is closed (section 9.1) before it starts is dropped and
dispatches nothing. A request of a closed crossing that is not yet presented
is discarded at the head of its FIFO. A presented request is held until taken
(section 2.2), and its reply will be LATE.

7 Replies and gathering
=======================

7.1 Pairing
-----------

Lanes 0 to 4 pair beats. The first beat is a low half. The next beat on that
lane is the high half if it carries the same identifier and sector, which
completes the reply. Otherwise it is a MISMATCH (section 7.3) and is taken as
a new low half. Lanes 5 to 7 complete a reply with every beat. The cycle in
which the last beat is taken is the reply's cycle e.

7.2 Fan-out
-----------

A complete reply for an open crossing is written into every slot of that
crossing that waits for that sector on that lane. A slot is complete when all
of its sectors have arrived. The oldest complete slot, by crossing order and
then by slot number, is loaded into the lowest free engine, one load per
cycle.

7.3 Reply errors
----------------

The following rules decide the flags of a reply with cycle e and identifier
X. X is open when e < d\ :sub:`X`, the deadline of X (section 9.1).

* X closed: LATE. It is reported in the first word whose deadline cycle is
  greater than e.
* X open and no slot of X waits for that sector on that lane (a wrong sector,
  a duplicate, or a wrong lane): MISMATCH in the word of X.
* Halves that disagree: MISMATCH in the word of the low half's crossing if it
  is open in cycle e, otherwise LATE.
* MISSING is set in the word of X when X times out and at least one of its
  dispatched sectors had no matching reply with e < d\ :sub:`X`. A sector
  counts when its candidate has entered a gatherer slot by cycle
  d\ :sub:`X`, whether or not its request was presented. A crossing still
  queued at its deadline therefore has no MISSING.

8 Tracking
==========

8.1 Projective frame
--------------------

The geometry table gives every sector s its region r (pad scale 2\ :sup:`r`)
and its origin (ox, oy) in finest-pad units, the same for every station.
Positions are kept in half units, so every pad centre is an integer.

.. table:: Pad centre of pad bit b

   =========  ==========  ======  ================================================
   Stations   Column c    Row w   Centre (X, Y) in half units
   =========  ==========  ======  ================================================
   M3 to M5   b mod 8     b / 8   (2·ox + (2c+1)·2^(r+1), 2·oy + (2w+1)·2^r)
   M1, M2     b mod 16    b / 16  (2·ox + (2c+1)·2^r, 2·oy + (2w+1)·2^r)
   =========  ==========  ======  ================================================

8.2 Fields of interest
----------------------

A field register holds a half-width in half pads of that station's pad in the
seed's region r\ :sub:`3`. The half pad in x is 2\ :sup:`r3` for M1 and M2
and 2\ :sup:`r3+1` for M4 and M5, and in y it is 2\ :sup:`r3` for every
station. A pad with centre (X, Y) is in the field of station k around
(X\ :sub:`ref`, Y\ :sub:`3`) when \|X − X\ :sub:`ref`\| ≤ FOI_X\ :sub:`k`·hx
and \|Y − Y\ :sub:`3`\| ≤ FOI_Y\ :sub:`k`·hy. The reset values follow table 1
of *The L0(µ) processor*: M1 16, M2 5, M4 3 and M5 5 half pads in x, and one
half pad in y.

8.3 Track search
----------------

Every hit M3 pad of the seed sector is a seed, in pad order 0 to 15. For a
seed at (X\ :sub:`3`, Y\ :sub:`3`):

1. M4 and M5 need any hit pad in their field around X\ :sub:`3`.
2. M2 takes the hit pad in its field with the smallest \|X − X\ :sub:`3`\|.
3. The M2-M3 line is extrapolated to M1: x1 = x2 + 3.5·(x2 − x3). In doubled
   half units E = 9·X\ :sub:`2` − 7·X\ :sub:`3`, and the M1 field test is
   \|2·X − E\| ≤ 2·FOI_X\ :sub:`M1`·2\ :sup:`r3`.
4. M1 takes the hit pad of the fetched M1 sectors in its field with the
   smallest \|2·X − E\|.

Ties at equal distance go to the smaller X, then the lower pad row within its
sector (pad bit 4 in M1 and M2), then the lower M1 window position, then the
lower pad bit. Only pads of the fetched sectors
take part. A seed with M4, M5, M2 and M1 found is a track.

8.4 pT lookup
-------------

Every track is looked up in the pT table bank of its crossing at the index
{r\ :sub:`1`, X\ :sub:`1`\ [11:10], off[7:0]}, where r\ :sub:`1` is the
region of the M1 hit's sector and off = floor((X\ :sub:`1` −
X\ :sub:`2`) / 2\ :sup:`r3+1`) is the M1-M2 offset in M1 pads of the seed's
region, as 8-bit two's complement.

The index covers every offset that the field registers allow. With the largest
registers (31 half pads in M1 and M2), \|X\ :sub:`2` − X\ :sub:`3`\| ≤
31·2\ :sup:`r3` and \|2·X\ :sub:`1` − E\| ≤ 62·2\ :sup:`r3`, so
\|2·(X\ :sub:`1` − X\ :sub:`2`)\| ≤ (62 + 7·31)·2\ :sup:`r3` = 279·2\ :sup:`r3`
and \|off\| ≤ 70, inside −128 to 127. No saturation is needed.

A candidate's result is its two highest pT values (pt1 ≥ pt2, 0 where there
are fewer tracks) and its track count.

9 Decision
==========

9.1 Ring, deadline and abort
----------------------------

Every crossing given a word opens the ring slot of its identifier in cycle t
with the bank tags of the crossing. Its deadline is d = t + L − D with
D = 4, and its word leaves in cycle t + L. The crossing is open in cycles t + 2
to d − 1 and closed before and after, so a reply for it in cycle t or t + 1 is
LATE.

In cycle d the crossing is complete when its count word has arrived and it has
received exactly n results, each taken in a cycle before d. Count words and
results for a crossing that is not open are ignored. A crossing that is
not complete times out: TIMEOUT is set, MISSING as section 7.3 says, and an
abort for its identifier is broadcast. By cycle d + 2 the dispatcher, the
gatherer, the engines and the pT table hold nothing of that crossing, except a
request already presented (section 2.2).

With a free engine and no older slot or result waiting, a candidate whose last
reply has cycle e is loaded into an engine in cycle e + 3, and its result is
taken 2·k + 7 or 2·k + 8 cycles after the load, by the cycle parity of the
load, where k (1 to 16) is the number of hit pads in its M3 reply. Such a
candidate is in time for its crossing when e ≤ d − 2·k − 12, and never when
e ≥ d − 2·k − 10.

9.2 Decision word
-----------------

pt1 and pt2 are the two highest pT values over all results of the crossing. A
crossing is rejected when SYNC, OVERFLOW, BUSY or TIMEOUT is set, and it then
reports zero pT values. The decision bit is set when the crossing is not
rejected, has at least one track, and pt1 ≥ PT_THRESHOLD of its bank.

.. table:: Error flags

   ===  ========  ===================================================  =======
   Bit  Flag      Set when                                             Rejects
   ===  ========  ===================================================  =======
   0    SYNC      flags disagree, lane overflow or empty lane at pop   yes
   1    OVERFLOW  more candidates than CAP                             yes
   2    BUSY      the dispatcher queue had no room                     yes
   3    TIMEOUT   not complete at the deadline                         yes
   4    MISSING   a reply was outstanding at the deadline              yes
   5    MISMATCH  a reply matched no request, or its halves disagreed  no
   6    LATE      a reply for a closed crossing (section 7.3)          no
   7    RESYNC    first word after a declared gap                      no
   ===  ========  ===================================================  =======

10 Registers
============

All registers are 32 bits wide at word-aligned byte addresses. Unlisted
addresses and bits read as zero. Section 10.6 lists every access that ends
with PSLVERR, and such an access has no effect.

10.1 Control and status
-----------------------

.. table:: Control and status registers

   ======  ===========  ======  ===========================================
   Offset  Name         Access  Fields
   ======  ===========  ======  ===========================================
   0x000   ID           RO      32'h564D_5450
   0x004   CTRL         RW      0 ENABLE, 1 COMMIT (W1), 2 LUT_SWAP (W1),
                                3 FREEZE
   0x008   STATUS       RO      0 READING, 1 HUNTING, 2 COMMIT_PENDING,
                                3 LUT_SWAP_PENDING, 4 IDLE, 5 ACTIVE_BANK,
                                6 ACTIVE_LUT_BANK, 7 SPY_FROZEN,
                                14:8 LAST_ID
   0x00C   ERR          W1C     sticky flags 7:0, one per error flag
   0x010   IRQ_EN       RW      7:0, irq = \|(ERR & IRQ_EN)
   0x014   HALF         RW      0 HALF (static)
   0x018   FREEZE_MASK  RW      7:0 error flags that freeze the spy
   0x020   LANE_ERR0    RO      lanes 31:0 in error at the last error pop
   0x024   LANE_ERR1    RO      lanes 55:32
   0x028   NOT_READY0   RO      lanes 31:0 empty, or hunting without marker
   0x02C   NOT_READY1   RO      lanes 55:32
   ======  ===========  ======  ===========================================

COMMIT and LUT_SWAP read as zero. Their pending state is in STATUS. IDLE is
set when ENABLE is clear, reading has stopped, no crossing is in flight and no
request is queued or presented on a request lane, in that cycle and in the
cycle before. LAST_ID is the identifier of the last crossing given a word,
from the cycle after its pop. READING is also set while injecting, including
the wait before the first injected pop, and HUNTING is set while hunting and
in the restart wait.

10.2 Shadow registers
---------------------

The shadow registers hold the run-time modes. CTRL.COMMIT copies them into
the standby bank, which becomes active (section 11).

.. table:: Shadow registers

   ======  ============  ========================================  ==============
   Offset  Name          Fields                                    Reset
   ======  ============  ========================================  ==============
   0x040   MODE          0 COINC (0 fourfold, 1 threefold),        0
                         5:4 OPMODE (0 normal, 1 spy, 2 inject)
   0x044   CAP           3:0, 1 to 12                              12
   0x048   LATENCY       8:0, 64 to 511                            200
   0x04C   PT_THRESHOLD  7:0                                       0
   0x050   RESTART_ID    6:0                                       0
   0x054   FOI_X         4:0 M1, 12:8 M2, 20:16 M4, 28:24 M5       16, 5, 3, 5
   0x058   FOI_Y         2:0 M1, 10:8 M2, 18:16 M4, 26:24 M5       1, 1, 1, 1
   ======  ============  ========================================  ==============

Both banks reset to the shadow reset values, and bank 0 is active.

10.3 Counters
-------------

Counters are 32 bits, saturate at all ones and clear on any write.

.. table:: Event counters

   ======  ==============  ================================================
   Offset  Name            Counts
   ======  ==============  ================================================
   0x100   CNT_WORDS       decision words sent
   0x104   CNT_LOST        crossings with no word (recovery, discard)
   0x108   CNT_RECOVERY    recoveries started
   0x10C   CNT_LATE        LATE replies
   0x110   CNT_FLAG0..7    words with flag i set, at 0x110 + 4·i
   ======  ==============  ================================================

After an error pop in cycle t\ :sub:`e` that starts a recovery, CNT_LOST adds
one in every cycle t\ :sub:`e` + 10·k (k ≥ 1) before the restart pop. When
ENABLE is cleared during a recovery, only the cycles t\ :sub:`e` + 10·k up to
and including the cycle in which the clear takes effect add one. Every
discarded crossing also adds one. CNT_RECOVERY adds one for every error pop
that starts hunting, and none for an error pop that leads to idle or
injection.

10.4 Static tables
------------------

Static tables are write-only. A write while the block is not IDLE ends with
PSLVERR.

.. table:: Static tables

   ===============  ===============  ===========================================
   Range            Table            Layout
   ===============  ===============  ===========================================
   0x0400-0x077C    geometry         entry s at 0x400 + 4·s: 9:0 ox, 19:10 oy,
                                     21:20 region
   0x1000-0x1DFC    neighbour        entry s at 0x1000 + 16·s + 4·w;
                                     w0 15:0 sections (sec j at 4j+3:4j),
                                     w1 mask 31:0, w2 mask 63:32,
                                     w3 M2 neighbour j at 8j+7:8j
                                     (7 valid, 6 right, 5:0 window index)
   0x2000-0x2BFC    M1 window        entry 256·side + s at 0x2000 + 4·index;
                                     sector j at 8j+7:8j, 8'hFF none
   ===============  ===============  ===========================================

Entries for s ≥ 224 and side 3 are not mapped.

10.5 pT table
-------------

The pT table window 0x4000 to 0x4FFC writes four 8-bit entries 4a to 4a + 3
of the standby bank at 0x4000 + 4·a, entry 4a in bits 7:0. It is write-only.

10.6 PSLVERR
------------

.. table:: Accesses that end with PSLVERR

   ==========================================================  ============
   Access                                                      Effect
   ==========================================================  ============
   unmapped address, or paddr[1:0] not zero                    none
   write with pstrb other than 4'hF                            none
   write to a read-only register, read of a write-only table   none
   shadow write or COMMIT while COMMIT_PENDING                 none
   CAP outside 1 to 12, LATENCY outside 64 to 511, OPMODE 3    none
   LUT_SWAP while LUT_SWAP_PENDING                             none
   pT table write while LUT_SWAP_PENDING or while a crossing   none
   tagged with the standby pT bank is in flight
   static table write while not IDLE                           none
   spy window access while the datapath uses that spy RAM      none
   ==========================================================  ============

The rows that depend on the state of the block are judged on that state in
the setup cycle, as sections 10.1 and 11 define it. Section 12.3 gives the
setup cycles in which a spy RAM is in use.

Every access completes without wait states, except a spy window read, or a
spy window write with all four strobes set, which inserts at least two. The
release of ``rst_n`` is synchronized, so when ``rst_n`` is first high in cycle
r no access completes before cycle r + 3. An access set up in cycle r takes
two wait states, one set up in cycle r + 1 takes one, and later ones take
none.

10.7 Register side effects
--------------------------

A write to a static table or the pT table in access cycle a takes effect in
cycle a + 1. A counter adds a word and its flags in cycle t + L + 1 of a word
that leaves in cycle t + L, a CNT_LOST or CNT_RECOVERY event of cycle p
(section 10.3) in cycle p + 2, and a LATE reply of cycle e in cycle e + 3. A
write in access cycle a clears the events added up to cycle a, and those added
from cycle a + 1 on are counted. CAP and LATENCY are range-checked on all 32
bits of the write. MODE checks bits 5:4 only. A freeze by FREEZE_MASK sets
CTRL.FREEZE in every operating mode, so software writes FREEZE = 0 to restart
recording and keeps the bit in every CTRL write. HALF obeys the same IDLE rule
as the static tables. CTRL, IRQ_EN, HALF, FREEZE_MASK, ERR and the counters
reset to zero.

11 Commit and pT swap
=====================

A crossing is in flight from its pop, if it is given a word, up to and
including the cycle in which its word leaves. Every crossing is tagged with
the active register bank and the active pT bank at its pop.

COMMIT written in the APB access cycle a sets COMMIT_PENDING from cycle
a + 1. It applies to the first pop in a cycle t ≥ a + 2 such that every
crossing tagged with the standby bank had its word leave in a cycle at most
t − 2. The shadow is copied into the standby bank, which is active from that
pop on. When reading is stopped, the commit applies in the first cycle
c ≥ a + 1 in which no crossing of the standby bank is in flight, and the bank
is active from cycle c + 1. COMMIT_PENDING is clear from the pop that the
commit applies to, or from cycle c + 1 when reading is stopped. LUT_SWAP
follows the same rules with the pT bank tags and LUT_SWAP_PENDING.

No commit or pT swap applies in the restart wait, from cycle c + 1 of section
4.3 up to and including the restart pop r, although reading is stopped. One
that is pending then applies to the first pop after r that meets the rule
above, or, when the restart is blocked or ENABLE is cleared, by the rule for
stopped reading once the wait has ended.

Injection counts as reading from the cycle after the counter loads
RESTART_ID (section 4.5), as STATUS.READING shows. A commit or pT swap that is
pending in the wait before the first injected pop therefore applies to that
pop, or to a later one, by the rule for reading, and never in the cycle of a
pop. In the cycle in which the counter loads RESTART_ID reading is still
stopped, and a commit can apply there by the rule for stopped reading.

A commit and the start of a recovery may meet at one pop: the commit applies
to that pop whatever its sync result.

12 Spy and injection
====================

The input spy RAM holds 128 rows indexed by identifier: the 896 hit bits in
bits 895:0, the identifier in bits 902:896, SYNC in bit 903, RESYNC in bit
904, the register bank in bit 905, the pT bank in bit 906, and zero above.
The output spy RAM holds 128 rows of 64 bits indexed by identifier: the
decision word in bits 31:0, the count word in bits 47:32, the number of
results received in bits 51:48 and zero above.

12.1 Recording and freeze
-------------------------

A crossing whose bank has OPMODE = spy is recorded: its input row when it is
popped and its output row when its word leaves. An output row is written only
for a crossing whose input row was admitted, so the two rows of one identifier
always belong to the same crossing. Recording stops when
CTRL.FREEZE is set or a word leaves with a flag in FREEZE_MASK. Input
recording stops at the next pop boundary, so the last recorded crossing is the
last one popped before the freeze. Output recording stops after that
crossing's word has left. STATUS.SPY_FROZEN is set once both have stopped.
Clearing FREEZE restarts recording at the next pop.

12.2 Injection
--------------

In injection mode (section 4.5) crossing i takes its hit maps from input spy
row i, and its output row is recorded. Input rows are not written while
injecting.

12.3 Access
-----------

Software reaches the spy RAMs through a row buffer. Words 0 to 28 of the
buffer are at 0x8000 + 4·k and the command register at 0x8080, which reads
back the last command. Buffer words 29 to 31 are not mapped. A command
write with bit 12 set copies the buffer into row bits 6:0, and with bit 12
clear copies the row into the buffer. Bit 8 selects the output spy RAM
(buffer words 0 and 1) instead of the input spy RAM. The datapath uses the
input spy RAM while the active bank is spy and not frozen, while it is inject,
and while a row write or injection read is under way. It uses the output spy
RAM while the active bank is spy or inject and not frozen, and until the last
recorded word leaves. A command write to the output spy RAM set up in the
cycle before that word leaves is still refused, and one set up in the cycle in
which it leaves is not. The input row of a crossing popped in cycle t is
written in cycles t + 1 to t + 4, so a command write to the input spy RAM whose
setup cycle falls in that window is refused, even when recording was frozen in
the meantime. Only command writes can be refused, so software freezes the spy
or selects normal mode before it reads rows.

13 Reset
========

While ``rst_n`` is low no lane word is taken, ``req_valid`` and ``dec_valid``
are low, ``irq`` is low and ``pready`` is low, so no APB transfer completes.
After release every register holds its reset value, the FIFOs and the ring are
empty, and the first crossing follows the first-start procedure once ENABLE is
set. The static tables, the pT table and the spy RAMs are not cleared by reset,
so software writes every table entry after power-up. There is one clock domain, so a reset of the domain is a reset of the
block.

14 Meeting requests
===================

.. table:: Requests that meet on one resource

   ============================================  =================================
   Case                                          Outcome
   ============================================  =================================
   APB table write while the datapath runs       refused with PSLVERR
   two replies for one slot in one cycle         both are written, order free
   commit at the pop where recovery starts       commit applies to that pop
   freeze in the cycle an input row is written   that row completes
   LATE event in a deadline cycle                reported in the next word formed
   abort and result for one crossing together    the result is dropped
   ============================================  =================================

15 Capacity
===========

A worst-case candidate (16 M3 pads hit, every station full) needs at most 40
engine cycles. The eight engines give 80 engine cycles per crossing, so a
crossing of 12 worst-case candidates uses the pool for six crossings. Target-2
traffic has worst-case crossings alone or in pairs, at least six empty
crossings after a single and twelve after a pair. Heavier traffic times out by
design.

16 Worked example
=================

This example follows one candidate through every step. It uses HALF = 1,
fourfold coincidence, CAP = 12, FOI_X = (16, 5, 3, 5) and FOI_Y = (1, 1, 1, 4)
for M1, M2, M4 and M5. The geometry and neighbour entries are listed first.

.. table:: Example geometry

   ======  ======  ==========  ===================
   Sector  Region  Origin      Geometry word
   ======  ======  ==========  ===================
   70      1       (64, 120)   0x0011_E040
   71      1       (64, 124)   0x0011_F040
   86      1       (96, 120)   0x0011_E060
   ======  ======  ==========  ===================

The neighbour entry of seed 70 has sections (15, 4, 5, 3), so window part 0 is
empty. Its mask 0x0078_00E0_00A0_0000 selects sectors 69, 71, 85, 86, 87, 51,
52, 53 and 54. Its M2 neighbours are 86 (right), 53 (left), 52 (left) and one
unused entry. The four words are 0x354F, 0x00A0_0000, 0x0078_00E0 and
0x38B4_B5E6. The M1 window entry at index 512 + 70 (right side) lists
sectors 70, 86 and 102 (word 0xFF66_5646).

16.1 Identification
-------------------

The crossing hits M2 sector 86 (lane 5, bit 6), M3 sector 70 (lane 18, bit 6),
M4 sector 70 (lane 32, bit 6) and M5 sector 71 (lane 46, bit 7). M4 matches
its central sector 70. M5 has no central hit, and exactly one masked window
position (71) is hit, so it matches 71. M2 has no central hit, and exactly one
valid neighbour (86, right) is hit, so it matches 86 on the right side. The
candidate is seed 70, M2 86, M4 70, M5 71, side right. The count is one.

16.2 Requests
-------------

The candidate requests M1 sectors 70, 86 and 102 on lanes 0, 1 and 2
(request sectors 0x146, 0x156 and 0x166), M2 sector 86 on lane 4 (0x156), and
sectors 70, 70 and 71 on lanes 5, 6 and 7 (0x146, 0x146 and 0x147).

16.3 Tracking
-------------

The replies carry M3 pads 0x0080, M4 0x0080, M5 0x0040, M2 0x0001_0003 and M1
window maps 0x0000_8000, 0x0000_0060 and 0. The steps are listed in the
following table, in half units.

.. table:: Example track

   ==========  ==============================================================
   Step        Result
   ==========  ==============================================================
   seed        M3 pad 7: X3 = 128 + 15·4 = 188, Y3 = 242
   M4          pad 7 at X 188, distance 0 within 3·4 = 12
   M5          pad 6 at (180, 250), distance 8 within 20 in x and 8 in y
   M2          pad 0 at X 194 (distance 6) beats pad 1 at 198 (distance 10),
               pad 16 is outside the y field
   M1 line     E = 9·194 − 7·188 = 430, M1 field \|2X − 430\| ≤ 64
   M1          window 1 pad 5 at X 214 (distance 2) beats window 1 pad 6 at
               218 (distance 6) and window 0 pad 15 at 190 (distance 50)
   index       off = floor((214 − 194) / 4) = 5, X1[11:10] = 0, r1 = 1,
               index = 1,029
   result      with table entry 1,029 = 77 the result is pT 77 and 0, one track
   ==========  ==============================================================

With FOI_Y of M5 set to 3 the M5 pad falls outside the field and the seed
gives no track.
