Schelde-JTP interface specification
===================================

Schelde-JTP is a clustering and jet trigger processor. Every bunch crossing it
takes one frame of twelve trigger-tower energies from each of up to 16 tower
links, finds clusters and jets in the grid of towers, and sends a record of
the best trigger objects, threshold multiplicities and the total energy on a
real-time output at a fixed latency. The record is also kept in a ring of 512
crossings. On each trigger accept the block reads the record of the accepted
crossing, and optionally its towers, out to the DAQ on a 128-bit
AXI4-Stream. Configuration and status use a 32-bit APB4 slave.

The processing path has no backpressure and no arbitration. Every crossing
enters it in the same cycle of its crossing and leaves it a fixed number of
cycles later. Only the readout path has queues, and it reads the processing
results from rings, so a blocked DAQ never delays the real-time output.

Build parameters
----------------

The block is configured at build time by one parameter ``CFG`` of type
``sch_jtp_cfg_t`` (``rtl/jtp/sch_jtp_pkg.sv``).

======================  ===========  ========  ===================================
Field                   Range        Default   Meaning
======================  ===========  ========  ===================================
``links`` (L)           8 to 16,     16        tower links, one a grid column
                        even
``top_k`` (K)           4 to 8       6         jets and clusters kept a crossing
``out_fifo_depth``      64           64        words of the output FIFO
======================  ===========  ========  ===================================

Ports
-----

All ports are synchronous to ``clk_i`` (320 MHz, eight cycles per bunch
crossing).

=====================  =====  ===========  ==================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ==================================================
``clk_i``              in     1            clock
``rst_ni``             in     1            asynchronous reset, active low
``link_valid_i``       in     L            frame present on the link this cycle
``link_data_i``        in     L x 128      frame of each link (layout below)
``link_error_i``       in     L            frame-error flag, qualified by ``link_valid_i``
``strobe_i``           in     1            bunch strobe, one cycle every eight cycles
``strobe_bcid_i``      in     12           BCID of the crossing that the strobe opens
``strobe_evid_i``      in     24           event ID that the next accept will carry
``accept_i``           in     1            trigger accept, at most one a crossing
``accept_bcid_i``      in     12           BCID of the accepted crossing
``accept_evid_i``      in     24           event ID of the accept
``rt_valid_o``         out    1            real-time word valid
``rt_first_o``         out    1            first word of a record
``rt_data_o``          out    128          real-time word
``busy_o``             out    1            busy to the trigger
``m_axis_tvalid_o``    out    1            AXI4-Stream valid
``m_axis_tready_i``    in     1            AXI4-Stream ready
``m_axis_tdata_o``     out    128          AXI4-Stream data
``m_axis_tlast_o``     out    1            last word of a fragment
``psel_i``             in     1            APB select
``penable_i``          in     1            APB enable
``pwrite_i``           in     1            APB write
``paddr_i``            in     12           APB byte address, bits 1:0 ignored
``pwdata_i``           in     32           APB write data
``pstrb_i``            in     4            APB write strobes
``pprot_i``            in     3            APB protection, ignored
``pready_o``           out    1            APB ready
``prdata_o``           out    32           APB read data
``pslverr_o``          out    1            APB error
=====================  =====  ===========  ==================================================

Packed array ports hold link ``l`` at bits ``[l*W +: W]`` of the flattened
vector, where W is the element width.

Clock and reset
---------------

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
inside the block through a two-stage synchronizer, so the logic leaves reset on
the second rising edge after ``rst_ni`` rises. While the block is in reset:

* ``busy_o`` is high,
* ``rt_valid_o`` and ``m_axis_tvalid_o`` are low,
* frames, strobes and accepts are ignored,
* ``pready_o`` is low, so an APB transfer is held until reset ends.

Reset returns every register to its reset value and all control state to its
idle value. The bank registers and tower tables are flops and are reset. The
tower rings, the record ring and the output FIFO are RAMs and are not reset.
All links and the global enable are off after reset.

The first cycle after reset ends can carry an APB access, a strobe, a frame or
an accept, and each is handled normally.

A reset drops ``m_axis_tvalid_o`` at once, also while a word is held with
TREADY low, so a packet in flight ends without TLAST. The DAQ must be reset
with the block, or discard words up to the next header.

Crossings and strobes
---------------------

The block counts strobes in a 16-bit crossing counter K, which is zero after
reset, so the first strobe opens crossing 1. Until the first strobe, K and its
BCID B are zero. The strobe that makes the counter
K opens the interval of crossing K, which lasts until the next strobe. All
crossing arithmetic is modulo 2^16, and "a before b" means that the signed
16-bit difference a − b is negative.

Strobes normally come every eight cycles with BCIDs that step by one modulo
the orbit length. A strobe is irregular when it comes other than eight cycles
after the previous strobe, or when its BCID is not the previous BCID plus one
modulo the orbit length. The first strobe after reset is never irregular. An
irregular strobe still opens a crossing. It sets the sticky timing-error bit
and increments the timing-error counter.

A strobe in the cycle right after a strobe that opened a crossing is ignored.
It opens no crossing, closes no interval and announces no event ID, and it
counts as a timing error. The next strobe is judged against the last strobe
that opened a crossing, and an ignored strobe cuts no crossing, so of strobes
in three consecutive cycles the first and the third are taken.

Strobe and accept BCIDs must be below the orbit length.

Processing schedule
-------------------

The alignment latency A (1 to 15 crossings) sets which crossing is processed.
When the global enable is set, the strobe that opens crossing K starts the
processing of crossing n = K − A. The processed crossing's BCID is
(B − A) mod orbit, where B is the BCID that the strobe carried. When the global
enable is clear, a strobe starts no processing.

No crossing is processed twice. A strobe starts no processing when n is at or
before the crossing P whose processing started last, where n and P are
counted in strobes from reset, without the modulo 2^16 wrap. While
the enable stays set n steps by one a strobe, so this happens only after
``ALIGN`` was raised during a disable shorter than the raise, for at most 14
strobes. Those strobes send no real-time words and write no record, so the
record ring keeps the records that the crossings up to P got before the
disable, and the first crossing processed since the enable is P + 1.

A crossing is invalid when either of these holds:

* its processing started at one of the first A strobes after reset, because
  its rows were never written,
* the next strobe came fewer than eight cycles after the strobe that started
  its processing (the crossing is cut).

Every crossing whose processing starts gets a record in the record ring. An
invalid crossing's record has its valid bit clear, its BCID and bank, and all
other fields zero, and it sends no real-time words. The invalid-crossing
counter counts it.

The first real-time word of a valid crossing whose processing started at a
strobe in cycle s is in cycle s + L/2 + 16, which is s + 24 at 16 links. The
record is written into the record ring in that same cycle, valid or not.

Link interface
--------------

A frame of link ``l`` carries the twelve towers of grid column ``l`` and the
low byte of its BCID:

==================  ====================================================
Bits of the frame   Content
==================  ====================================================
``[10*r +: 10]``    transverse energy of the tower in row r, unsigned
``[127:120]``       low eight bits of the frame's BCID
==================  ====================================================

A tower value of 1023 is saturated.

Each link has an arrival delay d (0 to 7 crossings). A frame that arrives in
the interval of K belongs to crossing K − d. When the next strobe closes the
interval, the link writes one row for crossing K − d into its ring slot
(K − d) mod 512. Frames before the first strobe after reset belong to no
interval and write no row, but they count in ``FRAMES``. The row holds:

* the towers of the first frame of the interval, its frame-error flag, and a
  BCID-mismatch bit when the frame's BCID byte differs from the low byte of
  (B_K − d) mod orbit, where B_K is the BCID that the strobe of K carried,
* or, when no frame arrived, zero towers and the missing bit,
* and the second-frame bit when a second or later frame arrived in the
  interval. Such frames are dropped.

The arrival delay and orbit length are those in force at the closing strobe.
Rows are written for every link every crossing, whether the link is enabled or
not. A crossing is errored when its row has any of the four status bits set.

The specification requires A > d for every enabled link, so a row is always
closed no later than the strobe that starts its processing. The registers
refuse any write that would break this.

Link health
-----------

A link is active when it is enabled and not quarantined. It is used in the
processing of a crossing when, after the updates made by the strobe that
starts that processing, it is active and its joining bit is clear.

Error score and quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each enabled link keeps a leaky-bucket error score, updated at every strobe
that closes an interval. Every errored crossing adds the link's error weight,
and every clean crossing subtracts one, with the score held between zero and
the error limit. The link is quarantined when any of these holds:

* the score reaches the error limit (a limit of zero disables this cause),
* the last stuck-limit crossings were all missing (a stuck limit of zero
  disables this cause),
* software sets the force-quarantine bit, which quarantines the link at once.

Each cause is shown in the link status until the link rejoins. The clean run
counts consecutive clean crossings of the link and stops at 65535. It restarts
at zero on an errored crossing and on a write that changes the arrival delay.
A quarantined link rejoins at a strobe when force-quarantine is clear,
auto-rejoin is set, and the clean run reaches the rejoin count (a count of
zero acts as one). At the rejoin the score and the causes clear. The rejoin is
judged after the score and the causes of the same strobe. A link quarantined
by its score at a strobe whose clean run already reaches the rejoin count, as
after the error limit is written below the score, therefore rejoins at that
strobe, and the quarantine counter still counts the entry. Clearing a link's
enable clears its quarantine, causes, score, clean run and joining bit. The
quarantine counter counts every entry into quarantine.

Joining
~~~~~~~

A link's towers are used only from its first usable crossing S on, so that a
row written before an enable, or under an earlier arrival delay, is never
used. An enable is a write that changes the enable bit of ``LINK_CTRL`` from 0
to 1. A write that leaves the enable bit set is not an enable and does not
restart joining.

* At an enable, S = K + 1 − d, where d is the arrival delay after the enabling
  write and K is the crossing open in the cycle in which the write completes,
  counting a strobe in that cycle.
* At a rejoin, S is the first crossing of the clean run that allowed the
  rejoin.

The link keeps a join distance G, the number of crossings from S to the open
crossing K, counted up to 16. Because the count stops at 16, neither a long
clean run nor the wrap of K affects it. An enable sets G = d − 1 (−1 when
d = 0), and a strobe in the cycle in which the enabling write completes adds
nothing to it. A rejoin sets G to R + d, or to 16 when that is larger, where R
is the clean run that allowed the rejoin. Every later strobe that opens a
crossing adds one to G, up to 16.

The joining bit is set at an enable. At every other strobe that opens a
crossing it becomes G < A, with G taken after the rejoin of that strobe, if
any, and with the A in force at that strobe. A raise of ``ALIGN`` while the
global enable is clear can therefore set the bit again, and the bit stays
clear once G reaches 16 because A is at most 15. S is kept for status only and
does not take part in the joining bit.

Tower preparation
-----------------

For every processed crossing the grid is the 12 rows by L columns of rows of
that crossing, column l from link l. Each tower is prepared with the settings
of the crossing's bank:

* all twelve towers of a link are zero when the link is not used in the
  crossing, or when its row is errored,
* otherwise a tower is zero when its mask bit is set or its value is below its
  noise cut, and keeps its value when not.

A tower is saturated when its row value is 1023 and it was not zeroed, so a
masked tower stuck at full scale, or an unused link, never makes a saturated
window.

The record's zeroed-link mask has bit l set when link l's towers were all
zeroed for one of the two link reasons above, and its inactive-link mask has
bit l set when link l was not used.

Clusters and jets
-----------------

Let T(c, r) be the prepared tower of column c and row r. Rows 2 to 9 and
columns 2 to L − 3 are the core, and the two outer rows and columns on each
side are environment. At 16 links the core holds 96 positions. Positions are
ordered column first, then row: position (c', r') comes before (c, r) when
c' < c, or c' = c and r' < r.

The sums are

* S3(c, r), the sum of the 3 x 3 towers centred on (c, r), for columns 1 to
  L − 2 and rows 1 to 10,
* S5(c, r), the sum of the 5 x 5 towers centred on (c, r), for core positions.

A window is saturated when it holds a saturated tower. The energy of a window
is its sum, or the largest value of its field when it is saturated: E3 = 16383
for a saturated 3 x 3 window and E5 = 32767 for a saturated 5 x 5 window.

A value v at position p is a local maximum against its eight neighbours when
v is greater than the value of every neighbour that comes before p and at
least the value of every neighbour that comes after p. Two local maxima are
therefore never neighbours.

A cluster is a core position whose tower T is a local maximum of the towers
and at least the cluster seed (a seed of zero acts as one). Its energy is E3,
its saturated bit is that of its 3 x 3 window, and it is isolated when

  16 x (S5 − S3) <= f x S3 + 16 x o,

with the unforced sums, the isolation fraction f in sixteenths and the offset
o.

A jet is a core position whose key (E3, S3, T) is a local maximum of these
keys and whose E5 is at least the jet seed (a seed of zero acts as one). Keys
are compared in lexicographic order, E3 first, then the unclamped S3, then T,
and equal keys are ordered by position. Every neighbour of a core position has
a key, environment positions included. When a window is not saturated S3 = E3
and adds nothing, while among saturated windows it places the jet of a
saturated plateau where the unclamped sum is largest. A single tower at (c, r)
gives its jet at (c, r). Because the order is strict, two jets are never
neighbours, and a 2 x 2 block of the core holds at most one jet. A jet's
energy is E5 and its saturated bit is that of its 5 x 5 window.

Sums cannot wrap: S3 needs 14 bits and S5 15 bits.

Sorting, multiplicities and total
---------------------------------

Candidate a ranks above candidate b when its energy is greater, or when the
energies are equal and a's position comes first. Unlike the jet test, the rank
uses neither S3 nor the centre tower. The record holds the K highest-ranking
jets and the K highest-ranking clusters of the crossing in rank order, slot 0
first. Unused slots are zero, and because every candidate has an energy of at
least one an all-zero slot is empty. The jet or cluster overflow bit is set
when the crossing had more than K candidates of that kind.

Each of the eight jet multiplicities counts the jets whose energy is at least
its threshold. Each of the eight cluster multiplicities counts the clusters
whose energy is at least its threshold and, when the threshold's
isolated-only bit is set, that are isolated. Every candidate counts, not only
the K kept, and each count saturates at seven.

The total energy is the sum of the prepared core towers, or 131071 when any
core tower is saturated.

Record
------

The record of a crossing is four 128-bit words. Word 0 is the summary:

=========  ===================  ==================================================
Bits       Field                Content
=========  ===================  ==================================================
11:0       BCID                 processed crossing's BCID
12         valid                the crossing is valid
13         bank                 bank of the crossing's settings
14         jet overflow         more than K jets
15         cluster overflow     more than K clusters
32:16      total                total core energy
47:33      reserved             zero
71:48      jet multiplicities   threshold i in bits 48 + 3i + 2 : 48 + 3i
95:72      cluster mult.        threshold i in bits 72 + 3i + 2 : 72 + 3i
111:96     zeroed links         bit l: link l's towers zeroed
127:112    inactive links       bit l: link l not used
=========  ===================  ==================================================

Words 1 to 3 form one 384-bit field, in which bit b of the field is bit
b mod 128 of word 1 + floor(b / 128). Jet slot j is at field bits
24j + 23 : 24j and cluster slot k at field bits 192 + 24k + 23 : 192 + 24k.
Slots at and above K are zero.

==========  ===============  ==========  ===================
Jet bits    Field            Cluster     Field
==========  ===============  ==========  ===================
14:0        energy E5        13:0        energy E3
18:15       row              17:14       row
22:19       column           21:18       column
23          saturated        22          isolated
                             23          saturated
==========  ===============  ==========  ===================

Real-time output
----------------

A valid crossing's four record words leave on ``rt_data_o`` in four
consecutive cycles, word 0 first, with ``rt_valid_o`` high in each and
``rt_first_o`` high with word 0. The first word is in cycle s + L/2 + 16 of
the strobe in cycle s that started the crossing's processing. The real-time
output has no backpressure. ``rt_data_o`` and ``rt_first_o`` are zero while
``rt_valid_o`` is low. Because only a crossing that was given at least eight
cycles is valid, the words of two crossings never overlap.

Accepts
-------

An accept in a cycle with ``accept_i`` high is evaluated against the current
crossing K and its BCID B. An accept in the same cycle as a strobe is
evaluated against the crossing that the strobe opens. The accepted crossing
is

  a = K − dist, with dist = B − b if B >= b, else B − b + orbit,

where b is ``accept_bcid_i``. Accepts are ignored while the global enable is
clear or while the block is in reset.

Accepts enter a 16-entry queue in arrival order with their event ID, BCID,
crossing and flags. An accept that finds the queue full is dropped,
increments the lost-accept counter and sets the sticky accept-lost bit, and
the next queued accept carries the accepts-lost flag. The accept's event ID is
compared with the event ID that the most recent strobe announced (the
same-cycle strobe, if any), and a difference sets the event-ID-jump flag, the
sticky bit and the counter. Before the first strobe after reset no event ID
has been announced and no jump is flagged. The tower-readout bit in force in the accept's
cycle is kept with the entry.

An entry is expired, and stays so, when any of these holds:

* at its accept, dist is 504 or more,
* at its accept, a is before the first crossing F processed since reset or
  since the global enable was last set, and K − F is below 504. Until a
  strobe has started that processing, F is K + 1 − A, or P + 1 when K + 1 − A
  is at or before the crossing P whose processing started last (see Processing
  schedule). Once K is 504 crossings
  past F, every accept that is not expired by its distance names a crossing at
  or after F, so the test is no longer made and never wraps,
* at a strobe, K − a is 504 or more for the crossing K that the strobe opens,
* a write clears the global enable while the processing of a has not started.

Expiry at 504 crossings leaves eight crossings of the ring's reach. Strobes
closer than eight cycles can close them in 16 cycles, so the readout stops the
ring reads of an entry that expires, as described under Readout.

Readout
-------

The readout takes the queue's entries in order, one fragment an entry. It
takes the oldest entry once the output FIFO has room for its whole fragment
and the entry is either expired or its crossing's record has been written. An
entry that is expired when it is taken gives a fragment of one header word
with the expired flag.

The ring reads of a fragment start in the cycle after its take and are made one
a cycle at most, the record first and then, with tower words, the row of each
link in link order. An entry that expires after its take, by a strobe in cycle
s, is read out whole only when all ring reads of its fragment were made by
cycle s + 1. Otherwise the words already built are discarded, none of them
leaves the block, and the entry gives the expired fragment exactly as if it had
been expired at its take. Whether an entry near the age of expiry is read out
whole or expired therefore depends on the output's backpressure and on the
strobe spacing, but a fragment never holds a row or record of a crossing other
than its own.

The fragment of an entry that is not expired is the header, the four record
words as held in the record ring, and, when the entry's tower-readout bit is
set, one tower word for each link in link order. A tower word of link l holds
the row of the accepted crossing from link l's ring. Its towers and status are
zero when the record is invalid or has link l in its inactive-link mask.

Header
~~~~~~

=========  ===============  ==================================================
Bits       Field            Content
=========  ===============  ==================================================
127:120    marker           0x5A
119:96     event ID         accept's event ID
95:84      BCID             accept's BCID
83:80      reserved         zero
79:72      flags            fragment flags (below)
71:64      words            words of the fragment, the header included
63:16      reserved         zero
15:12      K                top-K depth of the build
11:8       reserved         zero
7:0        L                links of the build
=========  ===============  ==================================================

=====  ==================  =====================================================
Bit    Flag                Set when
=====  ==================  =====================================================
0      expired             the entry was expired, no data follows
1      accepts lost        an accept was dropped since the previous queued one
2      event ID jump       the accept's event ID differed from the announced one
3      towers              tower words follow the record
=====  ==================  =====================================================

A fragment has 1 word when expired, 5 without towers and 5 + L with towers.

Tower words
~~~~~~~~~~~

=========  ===============  ==================================================
Bits       Field            Content
=========  ===============  ==================================================
119:0      towers           tower of row r at bits 10r + 9 : 10r
120        frame error      row status
121        BCID mismatch    row status
122        missing          row status
123        second frame     row status
127:124    link             link number
=========  ===============  ==================================================

Output stream
~~~~~~~~~~~~~

Fragments leave in accept order, exactly one an entry, each as one
AXI4-Stream packet with TLAST on its last word. TDATA and TLAST hold while
TVALID is high and TREADY is low. The output FIFO holds at least two whole
fragments.

Busy
~~~~

``busy_o`` is high during reset and while any of these holds:

* the global enable is clear,
* the queue holds at least the queue busy level of entries (twelve by
  default),
* the oldest entry is not expired and K − a is at least 512 less the age
  margin (64 by default) for its crossing a.

An accept sampled in cycle t that brings the queue to the queue busy level
raises ``busy_o`` in cycle t + 1, wherever in its crossing the accept falls.
An accept counts before a take in its own cycle, so with the queue one entry
below the level such a pair can raise ``busy_o`` for one cycle.
An accept in the completing cycle of a ``BUSY_LEVEL`` write is judged
against the level before the write. ``busy_o`` follows the other conditions,
and falls, within three cycles. While the queue busy level is not lowered,
the trigger may send 16 less the queue busy level accepts (four at the default
level), counted from the cycle in which ``busy_o`` rises and including it,
and none of them finds the queue full. After a write that lowers the level
below the entries queued, the allowance is 16 less the entries queued in the
cycle in which ``busy_o`` rises.

Registers
---------

Every APB transfer has exactly one wait state: PREADY is low in the first
access cycle and high in the second, in which the transfer completes. A read
returns the value of the first access cycle. A transfer answers PSLVERR, and
writes nothing, when the address is unmapped, when it writes a read-only
register, when a write has a PSTRB other than 0xF, or when a rule below
refuses it. Bits outside the listed fields read zero and ignore writes.
Refusal rules are judged in the completing cycle unless stated
otherwise. Writes take effect at the end of the completing cycle, and frames,
strobes and accepts in the completing cycle or later see the new value.

Global registers
~~~~~~~~~~~~~~~~

=======  ==============  ======  ============  ==================================================
Offset   Name            Access  Reset         Fields
=======  ==============  ======  ============  ==================================================
0x000    ID              RO      0x534A5450    block identifier
0x004    BUILD           RO      build         4:0 L, 11:8 K
0x008    CTRL            RW      0             0 enable, 1 clear counters (write 1, reads 0),
                                               2 tower readout
0x00C    ORBIT           RW      3564          11:0 orbit length
0x010    ALIGN           RW      4             3:0 alignment latency A
0x014    BUSY_LEVEL      RW      0x0040000C    4:0 queue busy level, 24:16 age margin
0x018    SWAP_BCID       RW      0             11:0 BCID of the swap
0x01C    SWAP_CTRL       RW      0             0 arm: write 1 arms, reads the armed state
0x020    STATUS          RO      (below)       0 active bank, 1 swap armed, 2 bank 0
                                               writable, 3 bank 1 writable, 4 busy,
                                               20:16 queue entries
0x024    STICKY          W1C     0             0 timing error, 1 accept lost, 2 event ID jump
0x028    LIVE            RO      0             bit l: link l active
=======  ==============  ======  ============  ==================================================

A write of ``ORBIT`` below 16 is refused. A write of ``ALIGN`` is refused while
the global enable is set, when A is zero, or when an enabled link has an
arrival delay of A or more. A write of ``SWAP_CTRL`` with bit 0 clear
has no effect, and the arm clears only at the swap or at reset.

Counters
~~~~~~~~

=======  ==================  ===========================================================
Offset   Name                Counts
=======  ==================  ===========================================================
0x100    PROCESSED           records written, valid or not
0x104    INVALID             invalid records written
0x108    JET_OVERFLOWS       valid crossings with the jet overflow bit
0x10C    CLUSTER_OVERFLOWS   valid crossings with the cluster overflow bit
0x110    ACCEPTS             accepts queued
0x114    ACCEPTS_LOST        accepts dropped on a full queue
0x118    EXPIRED             fragments sent with the expired flag, counted when taken,
                             or when the reads of an entry that expires are stopped
0x11C    FRAGMENTS           fragments whose last word was transferred
0x120    BUSY_XINGS          strobes taken while ``busy_o`` was high
0x124    TIMING_ERRORS       irregular and ignored strobes
0x128    EVID_MISMATCH       queued accepts with an event ID jump
=======  ==================  ===========================================================

Counters and the per-link counters below are 32 bits wide, read-only and
wrap. Writing 1 to ``CTRL`` bit 1 clears every counter in that cycle, and an
increment in the same cycle is lost. A counter changes within four cycles of
the event that causes it.

Bank settings
~~~~~~~~~~~~~

Two banks hold the trigger settings and the tower tables. Bank b's settings
are at 0x200 + 0x80 b, and its tower table at 0x800 + 0x400 b. All reset to
zero.

=============  ====================  ==========================================================
Offset         Name                  Fields
=============  ====================  ==========================================================
0x00           CLUSTER_SEED          9:0 cluster seed, tower counts
0x04           JET_SEED              14:0 jet seed, on E5
0x08           ISOLATION             7:0 fraction f in sixteenths, 29:16 offset o
0x20 + 4i      JET_THRESHOLD_i       14:0 threshold of jet multiplicity i (i 0 to 7)
0x40 + 4i      CLUSTER_THRESHOLD_i   13:0 threshold of cluster multiplicity i, 31 isolated only
0x30 l + 4 r   tower table entry     9:0 noise cut, 16 mask, of the tower of link l, row r
=============  ====================  ==========================================================

Tower table entries of links at or above L are unmapped.

Bank swap
~~~~~~~~~

The active bank is bank 0 after reset. Software writes the idle bank, writes
``SWAP_BCID`` and arms the swap. At the first strobe that starts the
processing of a crossing whose BCID equals ``SWAP_BCID`` while the swap is
armed, the active bank flips and the arm clears. That crossing and every
later one use the new bank, and each crossing uses the settings of one bank
throughout.

A write to a bank's settings or tower table is refused when the bank is
active, while a swap is armed, or when the strobe that swapped away from the
bank was in cycle s and the write completes before cycle s + 32. The
``STATUS`` bits show when each bank can be written. Reads of either bank are
always allowed.

Per-link registers
~~~~~~~~~~~~~~~~~~

Link l has 16 words at 0x400 + 0x40 l. Addresses of links at or above L are
unmapped.

=======  ==============  ======  ============  ==================================================
Offset   Name            Access  Reset         Fields
=======  ==============  ======  ============  ==================================================
0x00     LINK_CTRL       RW      0x4           0 enable, 1 force quarantine, 2 auto-rejoin,
                                               10:8 arrival delay
0x04     LINK_HEALTH     RW      0x01000010    7:0 error weight, 31:16 error limit
0x08     LINK_STUCK      RW      0x01000040    15:0 stuck limit, 31:16 rejoin count
0x0C     LINK_STATUS     RO      0             0 active, 1 quarantined, 2 joining, 3 forced,
                                               4 stuck, 5 score, 31:16 score
0x10     LINK_CLEAN      RO      0             15:0 clean run, 31:16 first usable crossing S
0x20     FRAMES          RO      0             frames received since reset
0x24     ERRORS          RO      0             errored crossings while enabled
0x28     QUARANTINES     RO      0             entries into quarantine
=======  ==============  ======  ============  ==================================================

A write of ``LINK_CTRL`` is refused when the written value has the enable set
and an arrival delay of A or more. A write that changes the arrival delay is
refused when the link is active after every strobe up to cycle c − 2 and every
write completed before cycle c, where c is the completing cycle. When such a
write is taken, the clean run restarts at zero, and a strobe in cycle c − 1
neither counts in the clean run nor rejoins the link. The first row that
counts is the one closed by the first strobe in cycle c or later, which is
written under the new delay. A strobe in cycle c therefore counts its row.

Errors
------

=================================  ================  =================================================
Case                               Detected by       Response
=================================  ================  =================================================
Frame error, BCID mismatch,        link ingress      row status bit, towers of the link zeroed for
missing or second frame                              that crossing, zeroed-link bit, error score,
                                                     counter
Error flood or stuck link          link ingress      quarantine: towers zeroed and inactive-link bit
                                                     every crossing until the rejoin
Saturated tower                    tower prep        saturated bit and full-scale energy on every
                                                     window that holds it, total at full scale
More than K candidates             sorter            the K best kept, overflow bit, counter,
                                                     multiplicities count all
Irregular strobe                   timing            sticky bit, counter, cut crossing recorded
                                                     invalid with no real-time words
Strobe right after a strobe        timing            ignored, sticky bit, counter
Accept for a crossing not yet      readout           waits for the record
processed
Accept past the ring's reach less  timing            expired, header-only fragment
eight crossings, or before the
first processed crossing
Expiry while ring reads of the     readout           reads stopped, header-only fragment with the
entry's fragment remain                              expired flag
Accept on a full queue             timing            dropped, counter, sticky bit, flag on the next
                                                     queued accept
Event ID jump                      timing            header flag, counter, sticky bit
Write to a bank that is not        registers         PSLVERR, nothing written
writable, delay written to an
active link, alignment written
while enabled
=================================  ================  =================================================

Requests that meet
------------------

==============================================  =========================================================
Requests in one cycle                           Outcome
==============================================  =========================================================
Accept and strobe                               accept evaluated against the crossing the strobe opens
Frame and strobe                                frame belongs to the interval the strobe opens
Register write completing and a strobe, frame   they see the new value
or accept
Counter read and increment                      read returns the old value, the increment is kept
Counter clear and increment                     counter is zero, the increment is lost
Sticky bit set and its write-1-to-clear         bit stays set
Swap taking effect and a bank write             cannot meet: bank writes are refused while armed
Swap taking effect and a write arming the swap  the arm is clear afterwards, and one swap is made
Two accepts for the same crossing               both queued as separate entries
Global enable cleared and queued accepts        entries whose processing has not started expire
Delay write and a strobe that ends a clean run  as stated under the per-link registers
Score quarantine and rejoin at one strobe       the link rejoins, the entry is counted
==============================================  =========================================================

A link's ring port serves one processing read, one row write and readout reads
in each crossing. The processing read comes first and the row write next, and
readout reads wait for a free cycle. A processing read of a row that is still
waiting to be written takes it from the write register. The record ring is
written once a crossing, and readout reads of it wait for a free cycle. None of
this is visible at the ports except through the readout latency.
