..
   ===========================================================================
   interface.rst
   Ports, registers and algorithm of Vagos-PXR
   ===========================================================================

=============================
Vagos-PXR interface datasheet
=============================

1 Design
========

Vagos-PXR is the digital core of a hybrid pixel readout chip. It samples the
discriminator outputs of a 64 by 64 pixel matrix once per bunch crossing,
measures the time over threshold (ToT) of every hit, holds each hit in a
latency buffer of its pixel region for the trigger latency L, and tags the
hits of every triggered crossing. Column readers move the tagged hits to the
periphery, where the event builder sends one event per accepted trigger, in
trigger order, on a 64-bit output stream with backpressure. Hits of crossings
that are not triggered are dropped when their latency expires.

The block runs on one clock (``clk``, 400 MHz, ten cycles per 25 ns crossing)
with one active-low reset. It shares no port, register or file with the other
blocks of the repository, apart from the reset synchronizer and the RAM
wrappers.

1.1 Cycle convention
--------------------

Times in this document are cycle numbers. Cycle n is the clock period that
starts at rising edge n. A signal "in cycle n" is the value that the receiving
flops sample at rising edge n + 1. An output word is taken in the cycle in
which ``out_valid`` and ``out_ready`` are high. An APB transfer completes in
the cycle in which ``psel``, ``penable`` and ``pready`` are high.

1.2 Matrix
----------

Pixel (row r, column c), with r and c from 0 to 63, is ``pix_hit`` bit
64·r + c. Pixels are grouped into regions, regions into cores and cores into
column readers as listed in the following table.

.. table:: Matrix hierarchy

   =============  ============================  =====  ===========================================
   Unit           Size                          Count  Index of pixel (r, c)
   =============  ============================  =====  ===========================================
   region         2 by 2 pixels                 1,024  region column c / 2, region row r / 2
   pixel in a     1 pixel                       4      p = 2·(r mod 2) + (c mod 2)
   region
   core           4 by 4 regions, 8 by 8        64     core row r / 8 in column reader c / 8
                  pixels
   region in a    1 region                      16     k = 4·(region row mod 4) + (region
   core                                                column mod 4)
   column reader  8 cores, pixel columns 8j     8      j = c / 8
                  to 8j + 7
   =============  ============================  =====  ===========================================

Divisions round down. A region is named by its region column (0 to 31) and
region row (0 to 31), and these two numbers are carried in its records.

2 Ports
=======

The top level is ``vmt_pix_top``. Every port is synchronous to ``clk``.

.. table:: Top-level ports

   ==========  =====  =========  ===================================================
   Port        Width  Direction  Description
   ==========  =====  =========  ===================================================
   clk         1      in         core clock, 400 MHz
   rst_n       1      in         asynchronous assertion, synchronized release
   psel        1      in         APB4 select
   penable     1      in         APB4 enable
   pwrite      1      in         APB4 write
   paddr       16     in         APB4 byte address
   pwdata      32     in         APB4 write data
   pstrb       4      in         APB4 write strobes, must be 4'hF on writes
   pprot       3      in         APB4 protection, ignored
   prdata      32     out        APB4 read data
   pready      1      out        APB4 ready
   pslverr     1      out        APB4 error
   bx_strobe   1      in         crossing strobe, one cycle in ten
   pix_hit     4096   in         discriminator outputs, pixel (r, c) in bit 64·r + c
   trig        1      in         level-1 trigger, sampled with bx_strobe
   bcr         1      in         bunch counter reset, sampled with bx_strobe
   ecr         1      in         event counter reset, sampled with bx_strobe
   out_valid   1      out        output word valid
   out_ready   1      in         output word ready
   out_data    64     out        output word
   out_last    1      out        set with the trailer word of an event
   irq         1      out        interrupt, active-high level
   ==========  =====  =========  ===================================================

2.1 Front end
-------------

A cycle in which ``bx_strobe`` is high is a strobe. ``trig``, ``bcr``,
``ecr`` and ``pix_hit`` are sampled in the cycle of a strobe and ignored in
every other cycle. The front end sends one strobe every ten cycles. Section
4.1 gives the rule for strobes that come early or late.

2.2 Output stream
-----------------

The output is a valid/ready stream of 64-bit words. Once ``out_valid`` is
high it stays high, with ``out_data`` and ``out_last`` unchanged, until the
word is taken or a reset cuts the event short. The words of one event are sent one after the other, and
``out_valid`` can be low between two words of an event while its records are
on their way from the matrix. Nothing is dropped at the output. With
``out_ready`` high, every event starts and ends within the bounds of section
7.2. While
``out_ready`` is low the events wait in the block, which refuses triggers once
32 events are held (section 6.2).

3 Word formats
==============

Every word carries its type in bits 63:62, so that a receiver can find the
next header after an event was cut short by a reset. The types are listed in
the following table.

.. table:: Word types

   ====  =======  ======================================
   Code  Type     Contents
   ====  =======  ======================================
   0     --       never sent
   1     HEADER   first word of an event
   2     HITS     two records
   3     TRAILER  last word of an event, with out_last
   ====  =======  ======================================

An event of n records is one header, ceil(n / 2) hit words and one trailer,
so an empty event is a header and a trailer. ``out_last`` is set with the
trailer only. The header and trailer fields are listed in the following
tables. Bits shown as zero are sent as zero.

.. table:: Header word

   =====  ======  =================================================
   Bits   Field   Meaning
   =====  ======  =================================================
   63:62  type    1
   61:57  tag     tag of the event, 0 to 31
   56:41  l1id    L1ID of the trigger
   40:29  bcid    BCID of the triggered crossing
   28:18  count   number of records of the event, 0 to 1,024
   17:4   --      zero
   3:0    flags   event flags of section 3.2
   =====  ======  =================================================

.. table:: Trailer word

   =====  ========  =================================================
   Bits   Field     Meaning
   =====  ========  =================================================
   63:62  type      3
   61:57  tag       tag of the event
   56:49  l1id_low  L1ID bits 7:0
   48:38  count     number of records of the event
   37:4   --        zero
   3:0    flags     event flags, equal to those of the header
   =====  ========  =================================================

3.1 Records and hit words
-------------------------

A record carries the hits of one region that started at the triggered
crossing. Its 30 bits are listed in the following table.

.. table:: Record (30 bits)

   =====  =======  =======================================================
   Bits   Field    Meaning
   =====  =======  =======================================================
   29:25  col      region column, 0 to 31
   24:20  row      region row, 0 to 31
   19:16  hit_map  bit p set when pixel p of the region has a hit
   15:0   tot      ToT of pixel p in bits 4p + 3:4p, zero where hit_map
                   bit p is clear
   =====  =======  =======================================================

A hit word holds two halves, each a valid bit and a record. The records of an
event are numbered r0, r1, ... in the readout order of section 7.1, and hit
word i holds r(2i) in its first half and r(2i + 1) in its second. The second
half of the last hit word is all zero when the count is odd.

.. table:: Hit word

   =====  =======  ===================================================
   Bits   Field    Meaning
   =====  =======  ===================================================
   63:62  type     2
   61     valid    1
   60:31  first    record r(2i)
   30     valid    1 when the second half holds a record, else 0
   29:0   second   record r(2i + 1), zero when there is none
   =====  =======  ===================================================

3.2 Event flags
---------------

The header and the trailer of an event carry the same flags, listed in the
following table.

.. table:: Event flags

   ===  ==========  ==============================================================
   Bit  Flag        Set when
   ===  ==========  ==============================================================
   0    HIT_LOST    a region lost hits at the triggered crossing (section 5.3)
   1    TRIG_LOST   a trigger was refused since the previous accepted trigger
   2    INJECTED    an injection started at the triggered crossing (section 8)
   3    STROBE_ERR  a strobe error came at or before this trigger's strobe and
                    after the previous accepted trigger's strobe (section 4.1)
   ===  ==========  ==============================================================

4 Crossing timing
=================

4.1 Strobe check
----------------

A strobe is applied or ignored. An applied strobe is one crossing, and every
rule of this document that speaks of a strobe means an applied strobe unless
it says otherwise. The first strobe after reset is applied without a check.
Every later strobe is compared with the cycle of the previous applied strobe:

- ten cycles after it, the strobe is applied;
- fewer than ten cycles after it, the strobe is early. It is ignored together
  with the ``trig``, ``bcr``, ``ecr`` and ``pix_hit`` sampled with it, and the
  next strobe is still compared with the previous applied strobe;
- more than ten cycles after it, the strobe is late. It is applied.

An early or a late strobe is a strobe error. It sets ERR.STROBE_ERR and the
STROBE_ERR flag of the next accepted event. The flag is held pending from the
error until a trigger is accepted, and the event of that trigger carries it,
so a late strobe that carries an accepted trigger flags that trigger's event.
A trigger that is refused leaves the flag pending.

4.2 Tick and BCID
-----------------

Every applied strobe advances two counters. The tick (9 bits) is 0 at the
first applied strobe after reset, advances by one per applied strobe, wraps
from 511 to 0, and no command resets it. Crossing t below means the crossing
whose tick is t. The BCID (12 bits) is 0 at the first applied strobe after
reset and advances by one per applied strobe, wrapping from 4,095 to 0. A
``bcr`` sampled with an applied strobe makes the BCID of that crossing 0, so
the next crossing has BCID 1.

4.3 Crossing ring
-----------------

The crossing ring has one entry per tick value. Entry t is written for
crossing t with its BCID, its LOST bit (some region lost hits at that strobe,
section 5.3), its INJECTED bit (an injection started at that crossing) and its
injection trigger request (section 8). At the strobe of crossing t the
triggered crossing is t − L (modulo 512), and entry t − L is read for the
trigger of that strobe. Because L is at least 16 the entry was written, LOST
bit included, long before it is read, and it is read before it is written
again.

An entry that has not been written since reset reads as BCID 0, LOST,
INJECTED and the injection trigger clear. A trigger in the first L crossings
after reset reads such an entry, and its event is empty, because no hit of
that crossing can be held.

5 Pixel regions
===============

5.1 Samples
-----------

At every applied strobe each pixel takes one sample s:

   s = (``pix_hit`` bit OR (injection pulse AND inject mask bit)) AND enable
   mask bit AND CTRL.ENABLE

The injection pulse is high at the crossings of section 8. With CTRL.ENABLE
clear every sample is 0, so open hits close and no hit starts, while expiry,
triggers and readout go on as usual.

5.2 Strobe processing
---------------------

Each region holds eight slots. A slot is free, waiting or triggered. A waiting
or triggered slot holds the tick of its crossing, a hit map of four bits and
the ToT of each of its pixels, and a triggered slot also holds its tag. At
every applied strobe of crossing t each region takes three steps in this
order.

1. Expiry. A waiting slot whose tick equals t − L becomes triggered, with the
   tag of the trigger, when the strobe carries an accepted trigger (section
   6.2), and becomes free otherwise. A region holds at most one slot of a
   crossing, so at most one slot expires per strobe.
2. ToT. Every pixel whose hit is open adds one to its ToT when its sample
   is 1. The hit closes, without adding, when the sample is 0, and it closes
   after adding when its ToT reaches 15. A pixel whose hit closed at 15 starts
   no new hit until its sample has been 0 at one strobe.
3. Allocation. A pixel starts a hit when its sample is 1 and it has no open
   hit and is not held by the rule of step 2. All pixels of the region that
   start a hit at this strobe share one slot, the lowest-numbered slot that is
   free after step 1. The slot becomes waiting with tick t, a hit map of these
   pixels, and a ToT of 1 for each of them and 0 for the others.

The ToT of a hit is thus the number of consecutive applied strobes, starting
with the first, at which its sample was 1, capped at 15. A pixel starts a hit
at exactly those strobes at which its sample is 1 and its sample at the
previous applied strobe was 0, the sample before the first strobe after reset
counting as 0. Every ToT is final by crossing t + 14, before its slot can
expire at crossing t + L.

A triggered slot is read by its column reader and freed at a time that is not
fixed. It is never free for the allocation of the strobe that triggered it,
and it is free for every strobe sampled in a cycle after the one in which the
trailer of its event is taken. A slot whose record is waiting can therefore
make a later hit of its region lost while ``out_ready`` is held low.

5.3 Lost hits
-------------

When pixels start hits at a strobe and no slot is free after expiry, all of
those hits are lost. Their pixels behave as if their hits were open, so they
start no new hit until their sample has been 0 at one strobe, but nothing is
stored. The region reports a lost hit for that crossing. A strobe at which at
least one region lost hits sets the LOST bit of its ring entry and
ERR.HIT_LOST, and CNT_HIT_LOST adds the number of regions that lost hits at
that strobe. The event of a trigger of that crossing carries HIT_LOST.

5.4 Masks
---------

Every pixel has an enable mask bit (reset 1) and an inject mask bit (reset
0), written and read through MASK_ADDR and MASK_DATA (section 9.3). A mask
write acts from the first applied strobe sampled in a cycle after the cycle
in which its transfer completes, in every region at the same strobe. A slot
that already holds a hit of a newly masked pixel keeps it, and an open hit of
a newly masked pixel closes at the next strobe because its sample is 0.

6 Triggers
==========

6.1 Requests and L1ID
---------------------

An applied strobe requests a trigger when ``trig`` is sampled high with
CTRL.TRIG_EN set, or when the crossing ring entry read at this strobe holds an
injection trigger request (section 8). Both at one strobe make one trigger.
The triggered crossing is t − L. Every requested trigger adds one to
CNT_TRIG and takes an L1ID, which is the number of triggers requested since
reset or since the last ``ecr``, modulo 65,536, so the first is 0. An ``ecr``
acts at its strobe before that strobe's trigger, which therefore gets L1ID 0.
``trig`` with TRIG_EN clear is ignored. ``ecr`` and ``bcr`` act whatever the
values of CTRL. Refused triggers take an L1ID too, so the receiver sees them
as a gap in L1ID.

6.2 Acceptance and tags
-----------------------

A requested trigger is accepted when fewer than 32 tags are held. Accepted
triggers take the tags 0, 1, ..., 31, 0, ... in order, the first after reset
taking tag 0. A tag is held from the strobe that accepts it until the cycle
after the cycle in which its trailer is taken.

The trigger of a strobe sampled in cycle s is judged on the tags held in
cycle s. A trailer taken in cycle s − 1 or earlier has freed its tag for that
trigger, and a trailer taken in cycle s has not. STATUS.HELD counts a tag from
cycle s + 4 to the cycle in which its trailer is taken.

A refused trigger adds one to CNT_REFUSED, sets ERR.TRIG_REFUSED and the
TRIG_LOST flag of the next accepted event, and is treated by the regions as
no trigger, so the waiting slots of crossing t − L are freed.

6.3 Event contents
------------------

Every accepted trigger gives one event, and events leave in acceptance order.
The event of a trigger accepted at the strobe of crossing t carries:

- its tag and L1ID;
- the BCID, HIT_LOST and INJECTED of ring entry t − L;
- TRIG_LOST and STROBE_ERR as sections 6.2 and 4.1 give;
- one record for every region that holds a waiting slot of crossing t − L at
  that strobe, with the hit map and ToT of that slot.

7 Readout
=========

7.1 Order
---------

Events leave in tag order, which is acceptance order. Within an event the
records are ordered by column reader 0 to 7, then within a column by core row
0 to 7 (ascending region row), and then within a core by region index k
ascending (section 1.2). Hit words pair records in this order without regard
to columns, so one word can hold the last record of one column and the first
of the next column that has records.

7.2 Latency and output rate
---------------------------

An event can be built once its trigger is accepted, because the hits of the
triggered crossing are final and held in their slots by then (section 5.2).
The trigger latency L therefore adds nothing after the trigger, and counted
from the strobe of the triggered crossing it adds 10·L cycles when the strobes
are ten cycles apart. With ``out_ready`` held high, the header and the
trailer of an event of n records leave by the bounds in the following table,
where s is the cycle of the strobe that accepted the trigger and t the cycle
in which the trailer of the event before it was taken. Each leaves by the
later of its two bounds.

.. table:: Event latency with out_ready high

   =======  ===============  =========================
   Word     From the strobe  From the previous trailer
   =======  ===============  =========================
   header   s + 15           t + 1
   trailer  s + 20 + n       t + 2 + n
   =======  ===============  =========================

When no older event waits, the header thus leaves at most 15 cycles after the
strobe, and each record adds at most one cycle to the trailer. An older event
that is still waiting holds the header until the cycle after its trailer, and
every such event adds at most n + 2 cycles, n being its own count. An event
that has not started by these bounds is stuck.

When the records of waiting events are in the column FIFOs and ``out_ready``
is high, one word leaves per cycle, with no idle cycle between columns or
between events. Each column reader has a FIFO of 16 records and fills it at
one record per cycle, and a hit word takes two records. An event with more
records in one column than its FIFO holds therefore leaves at the reader's
rate while that column is read, about one hit word every two cycles, so a
full-matrix event (1,024 records, 514 words) takes nearly twice as many cycles
as it has words.

Backpressure stops the builder, then fills the column FIFOs, stops the
readers and keeps triggered slots occupied in the regions, which can then
lose hits (section 5.2).

8 Injection
===========

A write of INJ_CMD with START set arms an injection. The first applied strobe
sampled in a cycle after the cycle in which the write completes starts it.
That crossing and the next INJ_WIDTH − 1 applied crossings carry the
injection pulse, which reaches every pixel whose inject mask bit is set
(section 5.1). The start crossing is marked INJECTED in its ring entry. When
INJ_TRIG is set at the start, its ring entry also holds an injection trigger
request, so the strobe whose triggered crossing is the start crossing, L
crossings later, requests a trigger for it. INJ_WIDTH and INJ_TRIG are taken
at the start strobe.

An injection starts, and marks its crossing, whatever CTRL.ENABLE, but with
ENABLE clear its pulse gives no samples. A start while a pulse is running
restarts the width count from the new start. An injection is armed from the
cycle after its write completes until its start strobe. Any write of INJ_CMD
that completes in that time, the cycle of the start strobe included, ends
with PSLVERR. Outside it, a write with START clear has no effect.

9 Registers
===========

All registers are 32 bits wide at word-aligned byte addresses. Unlisted bits
read as zero and are ignored on writes, except for the LATENCY check of
section 9.2. Section 9.5 lists every access that
ends with PSLVERR, and such an access has no effect. The access types are RO
(read only, a write is refused), RW (read and write), W1C (read, a write of 1
clears the bit), WO (write only, a read is refused) and WC (read only, any
write clears the register).

9.1 Register map
----------------

The registers are listed in the following table with their value after reset.

.. table:: Register map

   ======  ============  ======  ===========  =========================================
   Offset  Name          Access  Reset        Contents
   ======  ============  ======  ===========  =========================================
   0x00    ID            RO      0x5058_0100  block identifier
   0x04    CTRL          RW      0x0000_0000  hit processing and trigger enables
   0x08    LATENCY       RW      0x0000_0064  trigger latency L
   0x0C    STATUS        RO      0x0000_0100  tags held and IDLE
   0x10    FIFO_LEVEL0   RO      0x0000_0000  FIFO levels of column readers 0 to 3
   0x14    FIFO_LEVEL1   RO      0x0000_0000  FIFO levels of column readers 4 to 7
   0x18    ERR           W1C     0x0000_0000  sticky errors
   0x1C    IRQ_EN        RW      0x0000_0000  interrupt enables, one per ERR bit
   0x20    INJ_CTRL      RW      0x0000_0001  injection width and trigger
   0x24    INJ_CMD       WO      --           injection start
   0x28    MASK_ADDR     RW      0x0000_0000  mask select and word
   0x2C    MASK_DATA     RW      --           mask word at MASK_ADDR
   0x30    CNT_TRIG      WC      0x0000_0000  triggers requested
   0x34    CNT_REFUSED   WC      0x0000_0000  triggers refused
   0x38    CNT_EVENTS    WC      0x0000_0000  trailers taken
   0x3C    CNT_HIT_LOST  WC      0x0000_0000  regions that lost hits, summed over strobes
   ======  ============  ======  ===========  =========================================

The fields are listed in the following table. A register without a field row
is a single 32-bit value.

.. table:: Register fields

   ============  =====  ============  =====  ================================================
   Register      Bits   Field         Reset  Meaning
   ============  =====  ============  =====  ================================================
   CTRL          0      ENABLE        0      samples are taken (section 5.1)
   CTRL          1      TRIG_EN       0      ``trig`` requests triggers
   LATENCY       8:0    LATENCY       100    L in crossings, 16 to 511
   STATUS        5:0    HELD          0      number of tags held, up to 32
   STATUS        8      IDLE          1      no slot waiting or triggered, no tag held
   FIFO_LEVEL0   7:0    COLUMN0       0      records in the FIFO of column reader 0
   FIFO_LEVEL0   15:8   COLUMN1       0      records in the FIFO of column reader 1
   FIFO_LEVEL0   23:16  COLUMN2       0      records in the FIFO of column reader 2
   FIFO_LEVEL0   31:24  COLUMN3       0      records in the FIFO of column reader 3
   FIFO_LEVEL1   7:0    COLUMN4       0      records in the FIFO of column reader 4
   FIFO_LEVEL1   15:8   COLUMN5       0      records in the FIFO of column reader 5
   FIFO_LEVEL1   23:16  COLUMN6       0      records in the FIFO of column reader 6
   FIFO_LEVEL1   31:24  COLUMN7       0      records in the FIFO of column reader 7
   ERR           0      STROBE_ERR    0      an early or late strobe (section 4.1)
   ERR           1      TRIG_REFUSED  0      a trigger was refused (section 6.2)
   ERR           2      HIT_LOST      0      a region lost hits (section 5.3)
   IRQ_EN        2:0    IRQ_EN        0      irq enable of ERR bit i in bit i
   INJ_CTRL      3:0    INJ_WIDTH     1      crossings of injection pulse, 1 to 15
   INJ_CTRL      8      INJ_TRIG      0      request a trigger for the injection
   INJ_CMD       0      START         --     1 arms an injection (section 8)
   MASK_ADDR     6:0    WORD          0      mask word
   MASK_ADDR     8      SELECT        0      0 enable mask, 1 inject mask
   ============  =====  ============  =====  ================================================

9.2 Control, status and errors
------------------------------

CTRL, LATENCY, INJ_CTRL and the masks act from the first applied strobe
sampled in a cycle after the cycle in which the write completes, and a strobe
sampled in that cycle or before still uses the old value. A LATENCY write is
refused unless CTRL.ENABLE is clear and STATUS.IDLE is set in the setup cycle
of the write, and the written value is 16 to 511, checked on all 32 bits of
``pwdata``. Waiting slots were stamped for the old latency, so the write must
wait until none is left. Software clears ENABLE, waits until STATUS.IDLE reads
set, and then writes LATENCY. An INJ_CTRL write with INJ_WIDTH 0 is refused.

STATUS.HELD is the number of tags held (section 6.2). STATUS.IDLE is never
set while a slot is waiting or triggered or a tag is held, a slot counting
from the cycle after the strobe that allocates it is sampled. IDLE also reads
clear in cycles s + 1 to s + 16 after every strobe sampled with CTRL.ENABLE
set in cycle s, whether or not that strobe started a hit, so it stays clear
while ENABLE is set and strobes arrive. Otherwise IDLE is set again within 20
cycles after the last slot is freed and the last tag is released. The FIFO
levels are 0 to 16.

An ERR bit is set by its event and stays set until a write of 1 to it. ``irq``
comes from a flop and is high in exactly the cycles in which ERR & IRQ_EN is
not zero.

9.3 Masks
---------

Each mask has 128 words of 32 bits. Bit i of word w is the pixel of
``pix_hit`` bit 32·w + i. MASK_ADDR.SELECT picks the enable mask (0) or the
inject mask (1), and MASK_ADDR.WORD the word. A MASK_DATA read returns that
word, and a MASK_DATA write replaces it. After every MASK_DATA access that
completes without PSLVERR, MASK_ADDR.WORD advances by one, wrapping from 127
to 0, and SELECT is unchanged. A read returns the mask as left by every
MASK_DATA write completed before it. The enable mask resets to all ones and
the inject mask to all zeros.

9.4 Counters
------------

Counters are 32 bits and saturate at all ones. CNT_TRIG counts requested
triggers, CNT_REFUSED refused triggers, CNT_EVENTS trailers taken, and
CNT_HIT_LOST the regions that lost hits, summed over the applied strobes
(section 5.3). Any write to a counter clears it and is not an error, and the
clear wins over events in the same cycle. A counter and an ERR bit include an
event within 20 cycles of the strobe, or of the taken trailer, that caused it.

9.5 PSLVERR
-----------

The accesses that end with PSLVERR are listed in the following table.

.. table:: Accesses that end with PSLVERR

   =================================================================  ======
   Access                                                             Effect
   =================================================================  ======
   address 0x40 or above, or paddr[1:0] not zero                      none
   write with pstrb other than 4'hF                                   none
   write to ID, STATUS, FIFO_LEVEL0 or FIFO_LEVEL1                    none
   read of INJ_CMD                                                    none
   LATENCY write with CTRL.ENABLE set, STATUS.IDLE clear, or a value  none
   outside 16 to 511
   INJ_CTRL write with INJ_WIDTH 0                                    none
   INJ_CMD write while an injection is armed (section 8)              none
   =================================================================  ======

An access that ends with PSLVERR leaves every register unchanged, and
MASK_ADDR does not advance. The read data of such an access is zero. ``pstrb`` is ignored on reads, and ``pprot`` always.

9.6 Access timing
-----------------

``prdata``, ``pready`` and ``pslverr`` come from flops. The register file
takes an access in its setup cycle and answers in the first cycle of the
access phase, so every access except a MASK_DATA read completes without wait
states. A read returns the value of the register in its setup cycle. A
MASK_DATA read is carried through the matrix and takes a bounded number of
wait states, at most 16. The release of ``rst_n`` is synchronized, so when
``rst_n`` is first high in cycle r no access completes before cycle r + 3. An
access set up in cycle r takes two wait states, one set up in cycle r + 1
takes one, and later ones take none.

10 Reset
========

``rst_n`` is asserted asynchronously, and its release is synchronized inside
the block. While ``rst_n`` is low no sample or trigger is taken,
``out_valid`` is low, ``irq`` is low and ``pready`` is low, so no APB transfer
completes. An event being sent is cut short, and a receiver finds the next
event by the type of its header.

A reset clears every control state. Every slot is freed, every open hit
closes, the column FIFOs are emptied, no tag is held, the next accepted
trigger takes tag 0, the L1ID count and the pending TRIG_LOST and STROBE_ERR
flags are cleared and no injection is armed or running. Every register and
both masks take their reset values. The valid bits of the crossing ring are
cleared, and its contents are not. The first applied strobe after reset has
tick 0 and BCID 0 and is not checked. When ``rst_n`` is first high in cycle
r, a strobe in cycle r + 2 or later can be applied, and strobes before it are
not sampled. There is one clock domain, so a reset of the domain is a reset of
the block.

11 Meeting requests
===================

The cases in which two requests meet on one resource are listed in the
following table with their outcome.

.. table:: Requests that meet on one resource

   ===================================================  ==============================================
   Case                                                 Outcome
   ===================================================  ==============================================
   ``ecr`` and ``trig`` at one strobe                   ``ecr`` first, the trigger gets L1ID 0
   ``bcr`` at a strobe                                  that crossing has BCID 0
   ``trig`` and an injection trigger at one strobe      one trigger, one L1ID, counted once
   trailer taken in the cycle of a strobe with trigger  its tag still counts as held (section 6.2)
   expiry and allocation in one region at one strobe    expiry first, the freed slot can be taken
   hits of several pixels of a region at one strobe     one slot, the lowest free
   slot read and allocation in one region               order free, within the bounds of section 5.2
   register write completing in the cycle of a strobe   the strobe uses the old value
   MASK_DATA write completing in the cycle of a strobe  the strobe uses the old mask
   INJ_CMD write completing in the cycle of a strobe    that strobe does not start the injection
   injection start while a pulse is running             the width count restarts
   early strobe with ``trig``, ``bcr`` or ``ecr``       all are ignored with the strobe
   counter write and counter event in one cycle         the clear wins
   ERR write of 1 and a new error in one cycle          the bit stays set
   ===================================================  ==============================================

12 Capacity
===========

Each region holds eight slots, so it keeps the hits of at most eight crossings
within one latency. The block holds 32 events, and a burst of 32 triggers on
consecutive crossings opens every tag, so the 33rd is refused unless a trailer
has been taken. At the design occupancy of two clusters of one to four pixels
per crossing over the matrix, a region is hit in about 0.3 % of crossings,
so at L = 500 it holds about 1.5 waiting slots on average and a new hit finds
all eight slots full about once in 3,000 (computed, not measured).

13 Worked example
=================

This example follows three pixels through one event. After reset software
sets CTRL.ENABLE and CTRL.TRIG_EN before the first strobe, L is 100 and no
``bcr`` or ``ecr`` is sent. At crossing 200 (tick 200, BCID 200) pixel (0, 0)
is high for one strobe, pixel (13, 42) for three strobes and pixel (12, 43)
for 20 strobes. ``trig`` is high at crossing 300, the first trigger after
reset.

Pixel (0, 0) is pixel 0 of region (0, 0), index 0 of core row 0 in column
reader 0, with ToT 1. Pixels (13, 42) and (12, 43) are pixels 2 and 1 of
region (21, 6), index 9 of core row 1 in column reader 5. Both start at one
strobe and share one slot. Pixel (13, 42) has ToT 3. Pixel (12, 43) closes
at ToT 15 at crossing 214 and starts no new hit while it stays high. The
trigger requests crossing 300 − 100 = 200, is accepted with tag 0 and L1ID 0,
and the event carries two records, listed in the following table.

.. table:: Example event

   =======  =====================  ===============================================
   Word     out_data               Contents
   =======  =====================  ===============================================
   header   0x4000_0019_0008_0000  tag 0, L1ID 0, BCID 200, count 2, no flags
   hits     0xA000_8000_EA66_03F0  r0 = 0x0001_0001 (region (0, 0)),
                                   r1 = 0x2A66_03F0 (region (21, 6))
   trailer  0xC000_0080_0000_0000  tag 0, L1ID bits 7:0 0, count 2, no flags,
                                   with out_last
   =======  =====================  ===============================================
