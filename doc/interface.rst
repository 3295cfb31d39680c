Schelde-ROD interface specification
===================================

Schelde-ROD is a readout engine for up to 16 front-end links of up to 12
calorimeter channels each. Every link delivers one frame per bunch crossing.
The block keeps the last 512 crossings of every link in a ring. On each trigger
accept it copies a window of samples from every live link, reconstructs
amplitude, phase and quality factor for every channel by optimal filtering,
and sends one fragment per live link on a 128-bit AXI4-Stream. Configuration
and status use a 32-bit APB4 slave.

This document specifies everything that is visible at the ports and in the
registers. The reconstruction follows *Digital Signal Reconstruction in the
ATLAS Hadronic Tile Calorimeter* (sections on the optimal filtering method)
and the TileCal ROD DSP optimal filtering paper of 2012 (sections on the
fixed-point implementation and its validation).

Build parameters
----------------

The block is configured at build time by one parameter ``CFG`` of type
``sch_cfg_t`` (``rtl/sch_pkg.sv``).

============================  =========  ========  ======================================
Field                         Range      Default   Meaning
============================  =========  ========  ======================================
``links`` (L)                 4 to 16    16        front-end links
``channels`` (C)              6 to 12    12        channels a link
``max_window`` (M)            5 to 9     9         largest run-time window
``sample_width`` (N)          10 to 12   10        bits a sample
``pipelines`` (P)             1 or 2     2         filter pipelines
``record_fifo_depth``         32 or 64   64        words of each link's record FIFO
``raw_fifo_depth``            32 or 64   64        words of each link's raw FIFO
============================  =========  ========  ======================================

The frame width is C x N + 8 bits, which is 128 bits at the default.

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
``link_data_i``        in     L x (CN+8)   frame of each link (layout below)
``link_error_i``       in     L            frame-error flag, qualified by ``link_valid_i``
``strobe_i``           in     1            bunch strobe, one cycle every eight cycles
``strobe_bcid_i``      in     12           BCID of the crossing that the strobe opens
``strobe_evid_i``      in     24           event ID that the next accept will carry
``accept_i``           in     1            trigger accept, at most one a crossing
``accept_bcid_i``      in     12           BCID of the accepted crossing
``accept_evid_i``      in     24           event ID of the accept
``busy_o``             out    1            combined busy
``link_busy_o``        out    L            per-link busy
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

* ``busy_o`` and every bit of ``link_busy_o`` are high,
* frames, strobes and accepts are ignored,
* ``m_axis_tvalid_o`` is low,
* ``pready_o`` is low, so an APB transfer is held until reset ends.

Reset returns every register to the value in the register tables and all
control state to its idle value. RAM contents (rings, derandomizers,
coefficient banks, output buffers) are not reset. Software must therefore load
both coefficient banks after every reset before it enables the links. All
links are disabled after reset.

The first cycle after reset ends can carry an APB access, a strobe or an
accept, and each is handled normally.

A reset drops ``m_axis_tvalid_o`` at once, also while a word is held with
TREADY low, so a packet in flight ends without TLAST. The DAQ must be reset
with the block, or discard words up to the next header.

Link interface
--------------

A frame of link ``l`` carries C samples and the low byte of its BCID:

==================  ====================================================
Bits of the frame   Content
==================  ====================================================
``[c*N +: N]``      sample of channel c, unsigned
``[C*N +: 8]``      low eight bits of the frame's BCID
==================  ====================================================

The block counts strobes in a 16-bit crossing counter K, which is zero after
reset, so the first strobe opens crossing 1. The strobe that makes the counter
K opens the interval of crossing K, which lasts until the next strobe. A frame presented in the same cycle as a strobe belongs to the
interval that this strobe opens.

Each link has an arrival delay D (0 to 15 crossings). A frame that arrives in
the interval of K belongs to crossing K - D. When the next strobe closes the
interval, the link writes one row for crossing K - D into ring slot
(K - D) mod 512:

* the first frame of the interval, with its frame-error flag,
* or, when no frame arrived, a row marked missing with all samples zero.

A second or later frame in one interval is dropped, and the crossing counts
as errored. The frame's BCID byte is compared with the low byte of the BCID
of crossing K - D, which is (B - D) mod orbit, where B is the BCID that the
strobe of K carried and the orbit length is programmable. A difference marks
the row BCID-mismatched. A row therefore holds the samples and three status
bits (frame error, BCID mismatch, missing), and a crossing is errored when
any of them is set or a second frame arrived.

Rows are written for every link every crossing, whether the link is enabled
or not.

Frames before the first strobe after reset belong to no interval and are
ignored. That strobe opens crossing 1 and closes no interval, so it writes no
row and scores no link. It adds nothing to the error score, ``ERRORS``, the
clean run or the run of missing crossings that the stuck limit counts.

Timing interface
----------------

Strobes normally come every eight cycles with BCIDs that step by one modulo
the orbit length. Strobe and accept BCIDs must be below the orbit length. A strobe is irregular when it comes other than eight cycles
after the previous strobe, or when its BCID is not the previous BCID plus one
modulo the orbit length. The first strobe after reset is never irregular. An
irregular strobe still advances the crossing counter, sets the sticky timing
error and increments the timing-error counter, and it records its crossing
number R. While K - R is below 512, every accept whose window starts before
R (by the signed 16-bit difference) is marked window-lost and strobe-error,
because rows written before R belong to a different BCID numbering. An accept
queued before the irregular strobe (in an earlier cycle) is marked in the same
way, in the fragment of link l, when the last crossing of its window is at or
after R - D_l (signed 16-bit difference), where D_l is the link's arrival
delay. Its crossing was found in the old numbering, while the rows of link l
from crossing R - D_l on are written from frames that arrived after the
irregular strobe.

An accept in a cycle with ``accept_i`` high is evaluated against the current
crossing K and its BCID B. An accept in the same cycle as a strobe is
evaluated against the crossing that the strobe opens. The accepted crossing
is

  A = K - d, with d = B - b if B >= b, else B - b + orbit,

where b is ``accept_bcid_i``. The window of the event covers the W crossings
from S = A + offset, where W and the signed offset are those of the bank that
the event is tagged with. All crossing arithmetic is modulo 2^16.

The accept's event ID is compared with the event ID that the most recent
strobe announced (the same-cycle strobe, if any). A difference flags the
event as an event ID jump in all its fragments and increments the event ID
mismatch counter. Only queued accepts from the first strobe on are compared
and counted.

Accepts are ignored while the global enable is clear or while the block is in
reset. An accept that finds the accept queue full (16 events) is dropped,
increments the lost-accept counter, sets the sticky accept-lost bit, and the
next queued event carries the accepts-lost flag.

An accept taken before the first strobe after reset is evaluated against no
crossing. While the global enable is set, it is queued and counted in
``ACCEPTS`` like any other accept, and it takes its bank, W and event ID tag
in the same way, including the bank swap. Its event is window-lost from the
start, so it reads no row and does not wait for one. Every live link sends a
window-lost fragment for it, with the BCID and event ID of the accept, and no
later irregular strobe marks it strobe-error. Its live mask holds every link
that is active at the accept, without the joining check, because the event has
no window start. Its event ID is not compared, so it never flags an
event ID jump. An accept in the same cycle as the first strobe is evaluated
against the crossing that this strobe opens, like any later accept. The
accepts-lost flag and the drop on a full queue apply as to any other accept.

Live links and health
---------------------

A link is active when it is enabled and not quarantined. A link is live for an
event when it is active at the accept and, while its joining bit is set, the
event's window starts at or after the link's clean-since crossing S_l (signed
16-bit difference). The event's live mask holds one bit a link and is fixed at
the accept. Every live link sends exactly one fragment for the event. Links
that are not live send none.

Joining
~~~~~~~

A link joins in two ways:

* When software enables it, the joining bit is set and S_l becomes K + 1 - D,
  where K is the crossing counter in the cycle in which the write completes
  (counting a strobe in that cycle, and zero before the first strobe) and D
  the arrival delay. That is the first crossing whose row is written entirely
  after the enable.
* When it rejoins from quarantine, the joining bit is set and S_l is the
  first crossing of the clean run that allowed the rejoin.

A write that leaves the enable set is no enable and does not restart joining.

The joining bit clears only when K - S_l reaches 1,024. Until then every
accept is checked against S_l, whatever accepts included the link before it,
so no window of a live link reaches a row written before S_l. A window that
starts before S_l after that is more than 510 crossings old and is window-lost,
so it reads no row. A rejoin after a clean run of 1,024 crossings or more
leaves the joining bit clear.

Error score and quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each enabled link keeps a leaky-bucket error score. Every errored crossing
adds the link's error weight, and every clean crossing subtracts one, with the
score held between zero and the error limit. The clamp is applied at every
crossing, so a limit lowered below the score quarantines the link at the next
crossing. The link is quarantined when any
of these holds:

* the score reaches the error limit (a limit of zero disables this cause),
* the last stuck-limit crossings were all missing (a stuck limit of zero
  disables this cause),
* software sets the force-quarantine bit.

Each cause is shown in the link status until the link rejoins, including a
cause whose condition comes to hold while the link is quarantined. The clean
run counts consecutive clean crossings and saturates at 65,535. It restarts
at zero on an errored crossing and on a write that changes the arrival delay.

A quarantined link is tested for rejoin only at strobes. At each strobe, after
the row that the strobe closes has been scored, the link rejoins when
force-quarantine is clear, auto-rejoin is set and the clean run has reached the
rejoin count (a count of zero acts as one). These fields are taken as in force
before the strobe's own cycle (see Requests that meet). A strobe after whose
row a cause's condition holds (the stuck limit reached by missing crossings,
or the score at the error limit) does not rejoin the link. A write of
``LINK_STUCK``, ``LINK_CTRL`` or ``LINK_HEALTH`` between strobes never rejoins a link by
itself, so a rejoin count lowered below the clean run, a released force or a
newly set auto-rejoin takes effect at the next strobe. At the rejoin the score
and the causes clear. Because the score saturates at the limit and clears at
the rejoin, the clean run decides when a link comes back.

Clearing a link's enable clears its quarantine, causes and joining bit.
While a link is disabled, its score, clean run and run of missing crossings
are zero. The arrival delay can be changed only while the link is disabled
or quarantined and none of its events still waits for its window to be read
(``LINK_CTRL`` below gives the rule). A quarantined link whose delay changes
rejoins only after a whole clean run of rows written under the new delay, so
no window reaches rows written under two delays.

Accept queue and event building
-------------------------------

Accepts enter a 16-entry queue in arrival order with their event ID, BCID,
window start, W, bank, live mask and flags. Each link reads the queue in order
and skips entries for which it is not live. For a live entry it waits until
the row of the window's last crossing has been written to its ring, copies the
W rows into one of eight derandomizer slots, and ORs their status bits into
the event's frame-error, BCID-mismatch and missing flags.

Every crossing, each queued entry whose window start is more than 510
crossings older than K (signed difference) is marked expired, and stays so.
An event is window-lost when it was accepted before the first strobe, when its
entry is expired or strobe-error, or when, at the time its first row is read,
its window start is more than 510 crossings older than the last crossing
written to the link's ring. In crossing K that last crossing is K - 1 - D for
a link with arrival delay D. Because an entry is expired once K - S passes
510, a copy starts at most 509 - D crossings behind the last row written (509
at D = 0). A row is never read after a newer crossing has overwritten it. When a later row of the
window is more than 511 crossings older than the last crossing written at the
time it is to be read, the copy stops and the event is window-lost as well.
Strobes eight cycles apart leave every copy time enough, so this happens only
when strobes come closer together. Whether an event is window-lost is not
specified when a strobe comes less than eight cycles after the previous one
between the later of the accept and the strobe that writes the row of the
window's last crossing, and the completion of the event's fragment. Its
fragment then carries either its rows or the window-lost outcome below. A
window-lost event does not wait for its rows. Its fragment is sent with all
samples taken as zero and the window-lost flag set, and its frame-error,
BCID-mismatch and missing flags are zero. Its channels are reconstructed from
the zero samples like any others, so each carries the sample-low flag.

Busy
~~~~

A link's occupancy is the number of its derandomizer slots in use plus the
queue entries that it has not yet passed. An accept counts in the occupancy of
every link from the cycle after it is sampled, live for the link or not, until
the link passes its entry. Per-link busy is high while the
occupancy is at or above the link busy level (ten by default). Combined busy
is high while any active link is busy, while the accept queue holds at least
the queue busy level of entries (twelve by default), while the global enable
is clear, and during reset.

An accept sampled in cycle t that brings the accept queue to the queue busy
level raises ``busy_o`` in cycle t + 1, wherever in its crossing the accept
falls. An accept that brings an active link's occupancy to the link busy
level raises that link's bit of ``link_busy_o``, and ``busy_o``, in cycle
t + 1 as well. While the queue busy level is not lowered, the trigger may
send 16 less the queue busy level accepts (four at the default level), counted
from the cycle in which ``busy_o`` rises and including it, and none of them
finds the queue full. After a write that lowers the level below the entries
queued, the allowance is 16 less the entries queued in the cycle in which
``busy_o`` rises.

Scheduling
~~~~~~~~~~

Complete link events are handed to the pipelines by deficit round robin. At
the start of each round every link receives credit equal to its weight in
``LINK_SCHED``, and every grant of a link event costs one credit, because
every link event takes C channel cycles. A link that holds a complete event
and is active keeps at most one round of unspent credit into the next round.
A link that holds no complete event, or one that is not active, loses its
unspent credit, so an idle or quarantined link never banks credit. A link
holds an event from the cycle in which its derandomizer shows it complete
until its feeder has read it. At most one link event is granted a cycle.

The derandomizer shows its oldest complete event that has not been granted.
A grant takes that event, and from the next cycle on the derandomizer shows
the event after it, while the feeder may still be reading the granted one.
The feeder reads granted events in grant order. A link can be granted when
all of the following hold:

* its derandomizer shows a complete event,
* it was not granted in the previous cycle,
* fewer than two of its granted events are still to be read by its feeder,
* its record FIFO has room for one fragment besides every fragment already
  granted.

A link is therefore granted again two cycles after its previous grant at the
earliest. One backlogged link keeps its pipeline busy without an idle cycle
between its events whenever W <= C and its record FIFO has room for the
fragments granted within the pipeline's latency. That holds in every build
with 64-word record FIFOs. With 32-word record FIFOs a lone link can wait for
record room.

A link with an event in a feeder, or with channels between a feeder and its
packer, is bound to that pipeline and is granted only to the same feeder. Its
events therefore enter the pipelines in event order, a link is never in two
pipelines at once, and the record FIFO of a link has one writer at a time.
Record words are reserved at the grant, so in event order.

A round stays open while a link that holds an event and has record room still
has credit, including a link that waits for its own feeder. While the round
is open a free feeder is granted only to a link with credit, and it stays
idle when no such link can take it. The round ends when no link in it has
credit left, and the next round starts with the next grant. A pipeline can
therefore be idle while links bound to it hold events, when the weight bound
to the other pipeline is larger. With weights 2, 1, 1 and 1 on four links and
two pipelines that keep their links, the pipelines carry 5 of every 6
possible link events.

A link that shows a complete event that it can take, with record room,
waits for at most 4 x S + 2 grants to other links, where S is the sum of the
other links' weights (a weight of zero counts as one). Every grant of another
link in that time spends that link's credit, and the waiting link has credit
at the latest from the start of the next round. When every link is
backlogged and the pipelines are the bottleneck, each link's share of the
link events must be within 5% of its weight's share of the total weight, on
one pipeline and on two. The shares hold over whole rounds. A link that is
idle when a round starts keeps its weight of credit until that round ends, so
it can be up to its weight ahead in the round in which its backlog begins.

Reconstruction
--------------

Every channel of every event is reconstructed from its W samples S_0 to
S_(W-1), where S_0 is the sample of the window's first crossing, with the
coefficients of the event's bank for that link and channel. The pedestal is
p = S_0. All arithmetic below is exact integer arithmetic. ``floor`` rounds
toward minus infinity and ``sat16`` clamps to the signed 16-bit range.

Coefficient formats
~~~~~~~~~~~~~~~~~~~

====================  ============  ===============================================
Coefficient           Format        Scale of one LSB
====================  ============  ===============================================
a_i (amplitude)       signed 16     2^-12
b_i (phase)           signed 16     2^-8 ns
g_i (pulse shape)     signed 16     2^-14
h_i (derivative)      signed 16     2^-19 per ns
k1                    signed 16     2^-20 per ns
k2                    signed 16     2^-24 per ns^2
calib                 unsigned 16   2^-14
threshold             signed 16     one count of calibrated energy
====================  ============  ===============================================

For a pulse p + A g(t - tau), the weights satisfy sum a_i g_i = 1 and
sum b_i g_i = 0, sum a_i g'_i = 0 and sum b_i g'_i = -1, and h_i = -g'(t_i),
so that u estimates A and v estimates A tau. Coefficients at i >= W are
ignored.

Amplitude and phase
~~~~~~~~~~~~~~~~~~~

* u = sum over i < W of a_i S_i (2^-12 counts)
* v = sum over i < W of b_i S_i (2^-8 count ns)

The phase is invalid when u <= 0 or u < 2^12 x AMP_MIN, where AMP_MIN is
the minimum amplitude of the event's bank (see Coefficient banks). Then
tau = 0, the phase-invalid flag is set, and the correction below uses t = 0.

Otherwise the phase is v times a reciprocal of u. Let n = floor(log2 u) and
let m = floor(u x 2^(23-n)), so 2^23 <= m < 2^24. With j = floor(m / 2^17) - 64
and f = floor((m mod 2^17) / 2), and the table
T[k] = floor((2^22 + 64 + k) / (128 + 2k)) for k = 0 to 64 (which is
2^21 / (64 + k) rounded half up):

* r0 = T[j] - floor((T[j] - T[j+1]) x f / 2^16) (interpolation)
* e = m x r0
* d = floor((2^39 - e) / 2^16)
* r1 = floor(r0 x d / 2^14) (one Newton-Raphson step)
* t = floor((v x r1 + 2^(n+2)) / 2^(n+3)) (2^-16 ns)

t is clamped to the range -2^23 to 2^23 - 1, and the reported phase is
tau = sat16(floor((t + 2^7) / 2^8)) (2^-8 ns). The phase-clamped flag is set
when either clamp acts. The correction uses the clamped t, which keeps the
energy within one LSB of the float64 model where a phase rounded to 2^-8 ns
would not.

Correction and energy
~~~~~~~~~~~~~~~~~~~~~

* F = 2^30 + floor(k1 x t / 2^6) + floor(k2 x floor(t^2 / 2^16) / 2^10) (2^-30)
* A_c = floor((u x F + 2^29) / 2^30) (2^-12 counts)
* E = floor((A_c x calib + 2^21) / 2^22) (2^-4 counts)

E is clamped to the signed 20-bit range, with the energy-clamped flag set when
it is clamped. The raw request of the channel is E >= 16 x threshold, with the
clamped E.

Quality factor
~~~~~~~~~~~~~~

* u_q = sat16(floor((u + 2^8) / 2^9)) (2^-3 counts)
* v_q = sat16(floor((v + 2^8) / 2^9)) (2 count ns)
* r_i = (S_i - p) x 2^18 - 2 x u_q x g_i - v_q x h_i, for i < W (2^-18 counts)
* q_i = sat16(floor((r_i + 2^13) / 2^14)) (2^-4 counts)
* Q = min(65535, floor((sum over i < W of q_i^2) / 2^8)) (counts^2)

The quality-clamped flag is set when any of u_q, v_q, q_i or Q was clamped.

Sample flags
~~~~~~~~~~~~

The sample-low flag is set when any S_i with i < W is zero, and the
sample-high flag when any is 2^N - 1.

Accuracy
~~~~~~~~

Compared with a float64 reconstruction that uses the same 16-bit weights,
E must be within one LSB and tau within 0.1 ns over -25 to +25 ns for
amplitudes above 50 ADC counts.

Coefficient banks
-----------------

There are two banks. Each holds, for every link and channel, one record of
forty 16-bit coefficients, and one window length W (5 to M, 7 by default, or
M when M is below 7), signed window offset (-3 by default) and minimum
amplitude. In staging order the record is a_0 to a_8, b_0 to b_8, g_0 to g_8,
h_0 to h_8, k1, k2, calib, threshold. Index positions i >= M are stored and
ignored.

Software writes a record into the 20 staging registers (coefficient 2w in
bits 15:0 and coefficient 2w+1 in bits 31:16 of staging word w) and then
writes ``COEF_CMD``. A store copies the staging area into the bank, link and
channel given. A load copies that record back into the staging area. Stores,
loads and writes of ``BANKn_WINDOW`` are allowed only to an idle bank and are
refused with PSLVERR otherwise, with nothing written.

Bank swap
~~~~~~~~~

Every accept is tagged with the active bank, and every coefficient read and
the W and offset of its event come from that bank. Software writes
``SWAP_EVID`` and arms the swap. While armed, the first queued accept whose
event ID e satisfies (e - ``SWAP_EVID``) mod 2^24 < 2^23 takes the other bank,
which becomes the active bank, and the arm clears. Later accepts keep the new
bank.

Each bank counts its link events in flight. The count rises by the number of
live links at each queued accept of that bank and falls by one as each of its
fragments is completed in the output buffer.

* While the global enable is clear and both counts are zero, both banks are
  idle.
* Otherwise a bank is idle when it is not the active bank, no swap is armed,
  and its count is zero.

Because a swap always goes towards the bank that is not active, and no store
is accepted to that bank while a swap is armed, a store never meets a swap.
The idle state, as shown in ``STATUS`` and as used to accept a store, follows
a change of the enable or the arm within four cycles, and a change of a count
at once. Software that clears the enable therefore polls ``STATUS`` until the
bank it needs is idle.

Minimum amplitude
~~~~~~~~~~~~~~~~~

The minimum amplitude of a bank follows ``AMP_MIN`` in every cycle in which
the bank is idle, as ``STATUS`` shows it, and holds in every other cycle. A
bank is not idle from the accept of its first event to the completion of its
last fragment, so every channel of an event uses one minimum. While the
global enable is clear and both banks are idle, a write reaches both banks,
and the events from the enable on use it. Once enabled, a write reaches the
idle bank only, and so the events from the next swap on. A bank that is idle
when the enable is set or a swap towards it is armed stays idle in the cycle
after that write completes, so it takes every earlier write. While neither
bank is idle, a write waits until one becomes idle, which then takes it.
``AMP_MIN`` reads back the value last written.

For example, with bank 0 active and bank 1 idle, a write of 0xFFFF leaves
every event up to the swap at the minimum that bank 0 took, and every channel
of every event from the swap on is phase-invalid.

Fragment format
---------------

Each live link sends one fragment for each event, as one AXI4-Stream packet:
one header word, ceil(C/2) record words, then the raw words that the header
counts, with TLAST on the last word.

Header
~~~~~~

=========  ===============  ==================================================
Bits       Field            Content
=========  ===============  ==================================================
127:120    marker           0xA5
119:116    link             link number
115:112    window           W of the event
111:108    channels         C
107        bank             bank of the event
106:104    reserved         zero
103:96     flags            event status flags (below)
95:72      event ID         accept's event ID
71:60      BCID             accept's BCID
59:48      raw mask         bit c set when channel c's raw samples are included
47:40      raw words        number of raw words that follow the records
39:16      reserved         zero
15:0       live mask        live links of the event, bit l for link l
=========  ===============  ==================================================

=====  ==================  =====================================================
Bit    Flag                Set when
=====  ==================  =====================================================
0      frame error         a row of the window carried the frame-error flag
1      BCID mismatch       a row of the window was BCID-mismatched
2      missing             a row of the window was missing
3      window lost         the window was lost (samples taken as zero)
4      event ID jump       the accept's event ID differed from the announced one
5      accepts lost        an accept was dropped since the previous queued one
6      raw dropped         a raw request of the fragment was not shipped
7      strobe error        the window started before an irregular strobe
=====  ==================  =====================================================

Records
~~~~~~~

Record word k holds channel 2k in bits 63:0 and channel 2k+1 in bits 127:64.
When C is odd the upper half of the last record word is zero.

=========  ==========  ===================================================
Bits       Field       Content
=========  ==========  ===================================================
63:44      energy      E, signed, 2^-4 counts
43:28      phase       tau, signed, 2^-8 ns
27:12      quality     Q, unsigned, counts^2
11:4       flags       channel flags (below)
3:0        channel     channel number
=========  ==========  ===================================================

=====  ==================  ===================================================
Bit    Flag                Set when
=====  ==================  ===================================================
0      sample low          a sample of the window is zero
1      sample high         a sample of the window is at full scale
2      energy clamped      E was clamped
3      phase clamped       tau was clamped
4      quality clamped     u_q, v_q, a q_i or Q was clamped
5      phase invalid       u <= 0 or u below the minimum amplitude
6      raw sent            the channel's raw samples are in the fragment
7      raw dropped         the channel requested raw and it was not shipped
=====  ==================  ===================================================

Raw words
~~~~~~~~~

The raw samples of the shipped channels are bit-packed in increasing channel
order, each channel's W samples from S_0 on, N bits a sample. Bit k of the
packed stream is bit k mod 128 of raw word floor(k / 128). Unused bits of the
last raw word are zero.

Raw credits
~~~~~~~~~~~

A channel whose raw request is set is shipped only if its link's raw credit
holds at least W x N bits and the link's raw buffer has room. Otherwise its
raw samples are dropped, its raw-dropped flag and the header's raw-dropped flag
are set, and the link's dropped-raw counter increments. The credit is a token
bucket that gains ``raw_rate`` quarter bits every crossing up to ``raw_burst``
bits, and loses W x N bits for each shipped channel. The bucket keeps the bits
spent and not yet earned back, and the credit is ``raw_burst`` less that
amount, so the credit is full after reset and a write of ``raw_burst`` changes
it at once. Records never wait for
raw data. The exact crossing at which a credit runs out is not specified at
the ports, but a fragment's raw mask, flags and raw words always agree.

The default credit is one bit a crossing with a burst of 2,048 bits. The rate
target is measured at that credit with every channel above threshold with a
probability of 5%.

Output stream
-------------

Each fragment is sent whole, so fragments of different links interleave only
at packet boundaries, and the fragments of one link leave in event order. A
fragment can be sent once it is completed in the output buffer, which happens
in the cycle in which the packer writes its header. Of the fragments that are
complete and first in their link's buffer, the output sends the one of the
oldest accept, in the order in which accepts enter the accept queue. Fragments
of one accept go in round-robin order, starting from the link after the link
of the previous packet (from link 0 after reset). A link whose fragment is not
yet complete never holds back the others. When fragments are ready and TREADY
is high, packets leave back to back with no idle cycle. TDATA and TLAST hold
while TVALID is high and TREADY is low.

The next packet is picked while the current one is read, so the order between
links is fixed only for fragments completed early enough. A fragment completed
at least two cycles before the transfer of the fourth word ahead of a
packet's header is taken into account for that packet. A fragment completed
later can leave after a fragment of a younger accept. In particular, when
TREADY is low from the first cycle in which a packet's header is valid, that
packet leaves first once TREADY rises, and the fragments completed two or more
cycles before the rise follow in accept order. When the output is idle, the
header of a fragment completed in cycle n is valid on TDATA from cycle n + 6.

Registers
---------

The APB4 slave answers every transfer with at least one wait state: PREADY is
low in the first access cycle. Byte addresses are given. A transfer answers
PSLVERR, and writes nothing, when the address is unmapped, when it writes a
read-only register, when a write has a PSTRB other than 0xF, or when a rule
below refuses it. Bits outside the listed fields read zero and ignore writes.
A read of a counter returns its value before any increment in the same
cycle.

Global registers
~~~~~~~~~~~~~~~~

=======  ==============  ======  =============  ===============================================
Offset   Name            Access  Reset          Fields
=======  ==============  ======  =============  ===============================================
0x000    ID              RO      0x53434844     block identifier
0x004    BUILD           RO      build          4:0 L, 11:8 C, 15:12 M, 19:16 N, 21:20 P
0x008    CTRL            RW      0              0 enable, 1 clear counters (write 1, reads 0)
0x00C    ORBIT           RW      3564           11:0 orbit length
0x010    AMP_MIN         RW      8              15:0 minimum amplitude for a valid phase, counts,
                                                taken by idle banks
0x014    BUSY_LEVEL      RW      0x0C0A         3:0 link busy level, 12:8 queue busy level
0x018    SWAP_EVID       RW      0              23:0 event ID of the swap
0x01C    SWAP_CTRL       RW      0              0 arm: write 1 arms, reads the armed state
0x020    STATUS          RO      (below)        0 active bank, 1 swap armed, 3:2 bank idle,
                                                4 busy, 20:16 queue entries
0x024    STICKY          W1C     0              0 timing error, 1 accept lost, 2 event ID jump
0x028    LIVE            RO      0              active links
0x02C    LINK_BUSY       RO      0              per-link busy (all ones during reset)
0x030    BANK_COUNT      RO      0              11:0 bank 0, 27:16 bank 1 link events in flight
0x040    BANK0_WINDOW    RW      0xFD07 (1)     3:0 W, 15:8 signed offset (idle bank only)
0x044    BANK1_WINDOW    RW      0xFD07 (1)     3:0 W, 15:8 signed offset (idle bank only)
0x050    COEF_CMD        RW      0              1:0 command (1 store, 2 load), 4 bank,
                                                11:8 link, 15:12 channel
0x080    STAGING0-19     RW      0              staging words 0 to 19 (0x080 to 0x0CC)
0x100    ACCEPTS         RO      0              queued accepts
0x104    ACCEPTS_LOST    RO      0              accepts dropped on a full queue
0x108    EVID_MISMATCH   RO      0              event ID jumps
0x10C    TIMING_ERRORS   RO      0              irregular strobes
=======  ==============  ======  =============  ===============================================

(1) W resets to 7, or to M when M is below 7 (0xFD05 or 0xFD06).

A write of ``ORBIT`` below 16 is refused, so the orbit is never shorter than
an arrival delay.
A write of ``BANKn_WINDOW`` with W outside 5 to M is refused. A write of
``COEF_CMD`` is refused when the command is not 1 or 2, the link is not below
L, the channel is not below C, or the bank is not idle. A load holds PREADY
low until the record is in the staging area, which takes three wait states,
so PREADY is high in its fourth access cycle. A store and a refused command
have the one wait state of other transfers. These waits are fixed, whatever
the traffic, the swap state and the pipelines' coefficient reads, because the
coefficient store serves a command in the cycle after the write is taken and
a command reaches only an idle bank, which no pipeline reads.
``SWAP_CTRL`` writes of zero have no effect. The arm can be cleared only by
the swap or by reset.

Per-link registers
~~~~~~~~~~~~~~~~~~

Link l has 16 words at 0x400 + 0x40 l. Addresses of links at or above L are
unmapped.

=======  ==============  ======  ============  ==================================================
Offset   Name            Access  Reset         Fields
=======  ==============  ======  ============  ==================================================
0x00     LINK_CTRL       RW      0x4           0 enable, 1 force quarantine, 2 auto-rejoin,
                                               11:8 arrival delay
0x04     LINK_HEALTH     RW      0x01000010    7:0 error weight, 31:16 error limit
0x08     LINK_STUCK      RW      0x01000040    15:0 stuck limit, 31:16 rejoin count
0x0C     LINK_SCHED      RW      1             3:0 scheduler weight (zero acts as one)
0x10     LINK_RAW        RW      0x08000004    7:0 credit rate (quarter bits a crossing),
                                               31:16 credit burst (bits)
0x14     LINK_STATUS     RO      0             0 active, 1 quarantined, 2 joining, 3 busy,
                                               4 forced, 5 stuck, 6 score, 31:16 score
0x18     LINK_CLEAN      RO      0             15:0 clean run, 31:16 clean-since crossing
0x20     EVENTS          RO      0             fragments completed
0x24     ERRORS          RO      0             errored crossings while enabled
0x28     BUSY_XINGS      RO      0             crossings with per-link busy high
0x2C     RAW_DROPPED     RO      0             channels whose raw samples were dropped
=======  ==============  ======  ============  ==================================================

The clean-since crossing in ``LINK_CLEAN`` reads zero after reset and keeps
its value while the link is disabled.

A write of ``LINK_CTRL`` whose delay field differs from the link's arrival
delay has three more wait states than other transfers, whether it is taken or
refused, so PREADY is high in its fifth access cycle. Such a write is refused,
and writes no field, unless both of these hold:

* the link is disabled or quarantined in each of the first four access
  cycles, where the state in a cycle is the one left by the writes completed
  before the transfer and by the strobes two or more cycles earlier,
* the link's builder has read the window of every accepted event whose live
  mask includes the link.

The window of an event that is not window-lost is read no earlier than the
strobe that writes the row of its last crossing, and every window is read
before the event's fragment from that link is sent. The write is therefore
refused while such an event still waits for that strobe, and it is accepted at
the latest once every fragment of those events has been sent. Between these two
points the outcome is not specified. A disabled link is judged by the same
rule, so a write that enables a link and sets its delay at once is allowed when
the link was disabled and holds no such event.

The first condition therefore sees the strobes up to the second access cycle,
and a strobe there that rejoins the link refuses the write. When the write is
taken, a strobe in its third, fourth or fifth access cycle neither counts in
the clean run nor rejoins the link, even if it ends a clean run. The clean run
starts again at zero with the row closed by the first strobe after the fifth
access cycle, which is written under the new delay. A refused write leaves the
clean run and the rejoin as they would be without it, so such a strobe then
counts and rejoins the link as usual.

Counters
~~~~~~~~

Counters are 32 bits wide and wrap. Writing 1 to ``CTRL`` bit 1 clears every
counter in that cycle, and an increment in the same cycle is lost.
``BUSY_XINGS`` increments at every strobe for which the link's bit of
``link_busy_o`` is high in the cycle after the strobe.
A fragment counts in ``EVENTS`` when it is completed in the output buffer,
before it is sent. A counter or sticky bit changes within four cycles of the
port event that causes it, and a read returns the value of the first access
cycle. ``LINK_STATUS``, ``LINK_CLEAN`` and ``LIVE`` follow a strobe or a write
within four cycles. ``STATUS``, ``SWAP_CTRL`` and ``BANK_COUNT`` show an
accept (queue level, count, active bank, arm) within eight cycles.

Errors
------

=================================  ================  =================================================
Case                               Detected by       Response
=================================  ================  =================================================
Frame-error flag                   link ingress      row bit, error score, counter, header flag
BCID byte mismatch                 link ingress      row bit, error score, counter, header flag
Missing frame                      link ingress      missing row, error score, counter, header flag
Second frame in a crossing         link ingress      frame dropped, error score, counter
Stuck link or error flood          link ingress      quarantine, no fragments from the next accept
Link fails mid-event               row status        fragment sent with the window status flags
Window overwritten before read     event builder     window-lost flag, samples taken as zero
Accept waits past the ring         synchronizer      expired entry, window-lost fragment at once
Accept before the first strobe     synchronizer      window-lost fragment at once, no event ID or
                                                     joining check
Irregular strobe                   synchronizer      sticky, counter, strobe-error and window-lost
                                                     flags on windows that start before it, and on
                                                     queued windows whose rows are not all written
                                                     before it
Accept on a full queue             synchronizer      dropped, counter, sticky, flag on the next event
Event ID jump                      synchronizer      header flag, counter, sticky
Raw credit or buffer exhausted     packer            raw dropped, flags, counter
Store, load or window write to a   registers         PSLVERR, nothing written
bank in use
Delay write to an active link, or  registers         PSLVERR, nothing written
to one with windows still to read
Amplitude below minimum or         filter pipeline   phase zero, phase-invalid flag, no correction,
negative                                             energy keeps its sign
=================================  ================  =================================================

Requests that meet
------------------

A register write completes in the cycle in which PREADY is high. Frames,
strobes and accepts from the next cycle on see the written value, and those in
the completing cycle or earlier see the old one. In particular, a strobe
writes the row that it closes, scores the link by it and tests its rejoin with
the arrival delay, orbit length, error weight, error limit, stuck limit,
rejoin count, force-quarantine bit and auto-rejoin bit in force before its own
cycle, and the clean-since crossing of an enable is
counted from the crossing that is current in the cycle in which the write
completes. An
accept sees the link health and live state of the cycles before its own, and
a strobe in the accept's cycle changes only its crossing, BCID, announced
event ID and irregular-strobe record, so the row that the strobe closes
counts for later accepts only.

==============================================  =========================================================
Requests in one cycle                           Outcome
==============================================  =========================================================
Accept and strobe                               accept evaluated against the new crossing
Frame and strobe                                frame belongs to the interval the strobe opens
Counter read and increment                      read returns the old value, the increment is kept
Counter clear and increment                     counter is zero, the increment is lost
Sticky bit set and its write-1-to-clear         bit stays set
Swap taking effect and a store                  cannot meet: a store to the swap's bank is refused
                                                while armed
Accept and a write of ``SWAP_CTRL``             the accept sees the arm state before the write
Accept and a write of ``AMP_MIN``               cannot meet on one bank: the accept's bank is not
                                                idle, so its minimum holds
Accept and a write of ``LINK_CTRL``             the accept sees the link state before the write
Strobe and a write of ``LINK_HEALTH`` or        the row that the strobe closes is scored with the
``LINK_STUCK``                                  old fields, and the rejoin is tested with the old count
Strobe and a write of ``LINK_CTRL``             the rejoin is tested with the old force-quarantine and
                                                auto-rejoin bits
Strobe that rejoins a link and a write of       the link rejoins and is quarantined by the force at
``LINK_CTRL`` that sets force-quarantine        once. The score is zero, forced is the only cause,
                                                the joining bit and clean-since crossing are those of
                                                the rejoin, and the clean run goes on counting. The
                                                link is not active in any cycle, so an accept in the
                                                strobe's cycle or the next leaves it out
Strobe that rejoins a link and a write of       the link is disabled, and its clean-since crossing
``LINK_CTRL`` that clears the enable            keeps the value it had before the strobe
Two accepts for the same crossing               both queued as separate events
==============================================  =========================================================
