===================================================================
Flatworm-RCS Receive Interference Mitigation Specification
===================================================================

1 Block Description
===================

The receive interference mitigation block sits on the receive sample stream
between the ADCs and the range processing of one transceiver. FMCW radars of
other vehicles appear in the beat signal as short broadband bursts, while
the wanted targets are tones. The block finds those bursts in every receive
channel, replaces the affected samples by zero with a raised-cosine taper at
the edges of each zeroed run, and reports per chirp how much of the chirp was
lost. It is a block of its own, with the top level ``fw_rim_top``, its own
APB4 register space and interrupt, and it needs neither the chirp sequencer
nor the calibration engine.

The block has one clock, ``i_clk``, at 600 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every input is synchronous to ``i_clk``. The
block takes one vector of samples a cycle at the most and never stalls its
input, so it runs behind any ADC rate. Every value that it computes depends
only on the sequence of vectors and the settings, never on their spacing in
cycles.

1.1 Builds
----------

Two builds are parameter sets of ``fw_rim_top``. They are listed in the
following table.

.. table:: Build parameters

   ========= ===== ===== =====================================================
   Parameter Large Small Meaning
   ========= ===== ===== =====================================================
   NUM_RX    4     2     Receive channels, 16-bit signed samples each
   ========= ===== ===== =====================================================

The sample store holds 128 vectors in both builds: 128 x 64 bits in a
register-file macro in the large build and 128 x 32 bits in flops in the
small one. Register offsets are the same in both builds. Fields and
registers of channels that a build lacks read as zero and ignore writes.

1.2 Constants
-------------

The constants of the block are listed in the following table.

.. table:: Constants

   ============= ===== ============================================================
   Name          Value Meaning
   ============= ===== ============================================================
   DELAY         112   Look-ahead of the output, in vectors of the same chirp
   OUT_LAT       14    Cycles from the vector or close that makes a vector ready
                       to its output
   LAG           8     Vectors between a completed level block and its first use
   STARVE        1024  Seen vectors without a clean one after which a channel's
                       level is raised to the largest value
   APPLY_GAP     128   Accepted vectors between two settings changes taking effect
   ============= ===== ============================================================

1.3 Notation
------------

Cycles are numbered at the clock edge. "In cycle c" names the clock period
that ends with edge c. A vector is presented in cycle a when ``i_smp_valid``
is high in cycle a. A register written in cycle c holds the new value from
cycle c + 1. Shifts written ``>>`` and ``>>>`` are logical and arithmetic
shifts to the right, so both are floors. Vector n of a chirp is its
(n + 1)th accepted vector, and x_c[n] is its sample of channel c.

2 Ports
=======

The ports of ``fw_rim_top`` are listed in the following table. Outputs are
driven from flops. Channel c of a vector occupies bits [16c + 15 : 16c] of
the data ports, and bit c of the mask port.

.. table:: Top-level ports

   ================ ====== ========= ========================================================
   Port             Dir    Width     Description
   ================ ====== ========= ========================================================
   i_clk            in     1         Clock, 600 MHz
   i_rst_n          in     1         Synchronous reset, active low
   i_psel           in     1         APB select
   i_penable        in     1         APB enable
   i_pwrite         in     1         APB write
   i_paddr          in     12        APB byte address
   i_pwdata         in     32        APB write data
   i_pstrb          in     4         APB write strobes
   i_pprot          in     3         APB protection, ignored
   o_prdata         out    32        APB read data, valid with o_pready on a read
   o_pready         out    1         APB ready
   o_pslverr        out    1         APB error, valid with o_pready
   o_irq            out    1         Interrupt, level, active high
   i_smp_valid      in     1         Input vector strobe
   i_smp_first      in     1         Tag: first vector of a chirp
   i_smp_last       in     1         Tag: last vector of a chirp
   i_smp_data       in     16 NUM_RX Input samples, signed
   o_smp_valid      out    1         Output vector strobe
   o_smp_first      out    1         First vector of a chirp
   o_smp_last       out    1         Last vector of a chirp
   o_smp_data       out    16 NUM_RX Output samples, signed
   o_smp_mask       out    NUM_RX    Sample replaced by zero in SUPPRESS, or would be in DETECT
   o_rpt_valid      out    1         Chirp report strobe, with the last vector of a chirp
   o_rpt_masked     out    16        Masked vectors of the chirp
   o_rpt_bursts     out    16        Bursts of the chirp
   o_rpt_heavy      out    1         Masked vectors above HEAVY_LIMIT
   o_rpt_tag_error  out    1         The chirp was closed by the next chirp's first vector
   ================ ====== ========= ========================================================

Every output of the sample and report groups is zero in a cycle in which its
strobe is low.

3 Sample Stream
===============

3.1 Chirps and Tags
-------------------

A chirp is open from its first vector until it is closed. A presented vector
is handled as listed in the following table.

.. table:: Input vectors

   ================================= ===========================================
   Vector                            Outcome
   ================================= ===========================================
   ``i_smp_first``, no chirp open    Accepted, a chirp starts with it
   ``i_smp_first``, a chirp open     The open chirp is closed at the vector
                                     accepted before, with a tag error (3.4);
                                     a chirp starts with this vector
   No ``i_smp_first``, a chirp open  Accepted into the open chirp
   No ``i_smp_first``, none open     Dropped as a stray vector, a tag error
   ================================= ===========================================

An accepted vector with ``i_smp_last`` closes its chirp after it, so a
vector with both tags is a chirp of one vector. ``i_smp_last`` on a dropped
vector has no effect. The close of a chirp happens in the cycle in which the
vector that closes it is presented: its own last vector, or the first vector
of the next chirp. A chirp that is never closed is held until the next
``i_smp_first`` or a reset. A chirp may start in the cycle after the last
vector of the previous one.

3.2 Ready Rule
--------------

The output is the sequence of accepted vectors, in order, with nothing added
or dropped. Let a(v) be the cycle in which vector v is presented, and C(v)
the close of its chirp. Vector v is ready in cycle

  ready(v) = OUT_LAT + min(a(v + DELAY), C(v)),

where v + DELAY is the vector DELAY places later in the same chirp, and
a(v + DELAY) is taken as infinite while that vector has not been presented
or when the chirp ends before it. A vector leaves in the first cycle in which
it is ready and the vector accepted before it has left in an earlier cycle:

  out(v) = max(ready(v), out(v - 1) + 1).

``o_smp_valid`` is high in cycle out(v) for every accepted vector v and in no
other cycle. The rule is the same in every mode. During a chirp at one vector
a cycle a vector therefore leaves DELAY + OUT_LAT = 126 cycles after it was
presented.

3.3 Drain
---------

Once a chirp is closed, every vector of it that is still held is ready
OUT_LAT cycles after the close, and the held vectors leave one a cycle. Since
the input never presents more than one vector a cycle, at most DELAY + OUT_LAT
vectors are held at any time, and every vector of a chirp closed in cycle C
leaves no later than cycle C + OUT_LAT + DELAY. The bound is reached by a
chirp of at least DELAY + 1 vectors presented at one vector a cycle, whose
last vector leaves exactly in cycle C + 126.

3.4 Output Tags and Chirp Report
--------------------------------

``o_smp_first`` is high with the first vector of every chirp and
``o_smp_last`` with the last vector of every closed chirp, also when the
chirp was closed by the first vector of the next one. The chirp report is
valid with ``o_smp_last``: ``o_rpt_valid`` is high in the same cycle and
``o_rpt_masked``, ``o_rpt_bursts``, ``o_rpt_heavy`` and ``o_rpt_tag_error``
carry the report of section 5.4. ``o_rpt_tag_error`` is set when the chirp
was closed by the next chirp's first vector.

4 Detection
===========

4.1 Vectors Seen by the Detector
--------------------------------

The detector sees the accepted vectors of every chirp whose MODE is DETECT
or SUPPRESS. The vectors of a BYPASS chirp pass it unseen. They leave every
level, block and count of this section unchanged, and their detections are
all zero.

4.2 High-Pass Magnitude
-----------------------

For vector n of a chirp and channel c the high-pass magnitude h_c[n] is
listed in the following table. h is an 18-bit unsigned value.

.. table:: High-pass magnitude

   ========== ============================================= =====================
   DIFF_ORDER h_c[n]                                        h_c[n] = 0 for
   ========== ============================================= =====================
   1          \|x_c[n] - x_c[n-1]\|                         n = 0
   2          \|x_c[n] - 2 x_c[n-1] + x_c[n-2]\|            n = 0 and n = 1
   ========== ============================================= =====================

The first DIFF_ORDER vectors of a chirp are never clean (4.3). Second order
removes the strong low-frequency leakage tone that would otherwise set the
threshold.

4.3 Level
---------

Each channel c has a level L_c, an 18-bit value. The detector keeps per
channel a block sum, a block count and at most one pending block result.
For every vector n that it sees it takes the following steps, in this order.

1. If n is the first vector of a chirp, the block sum and count of every
   channel are cleared. If, in addition, LEVEL_CARRY is clear, or this is
   the first chirp that the detector sees after reset, every L_c is loaded
   with LEVEL_INIT and every pending block result is discarded.
2. A pending block result that was completed LAG seen vectors before this
   one becomes the level: L_c takes its value.
3. The threshold T_c, the hit and the detection of vector n are formed from
   L_c (4.4, 4.5).
4. Vector n is clean for channel c when channel c is enabled, n >= DIFF_ORDER,
   and no detection of channel c lies in [n - H, n] of the same chirp, where
   H = max(POST, GAP) is the hold-off of the level. A
   clean vector adds h_c[n] to the block sum of channel c and one to its
   count. When the count reaches 2^LEVEL_SHIFT the block is complete. Its
   result, sum >> LEVEL_SHIFT, becomes pending, and the sum and count restart
   from zero.

5. Channel c counts the seen vectors since its last clean vector, over
   vectors n >= DIFF_ORDER of chirps in which it is enabled, and restarts
   the count at a clean vector and at a LEVEL_INIT load. When the count
   reaches STARVE (1,024) at vector n, the largest level 2^18 - 1 becomes a
   pending result as in step 4, the block sum and count restart from zero,
   and so does the count.

So vector k + LAG of the seen sequence is the first to use a block completed
at vector k, whether or not a chirp started in between, unless step 1 of a
chirp without LEVEL_CARRY discarded it. A block has at least eight vectors,
so no second result is ever pending. A burst never raises its own threshold,
because its vectors and the H vectors after each detection are not clean.
The hold-off covers GAP as well as POST because the level cannot see a
bridge (5.1) that lies ahead of it. With it, the vectors in the hole of a
burst are not clean, so the hole never raises the threshold and never grows
past GAP by its own doing.
A partial block is discarded at every chirp start.

A level far below the signal detects on most vectors, which are then not
clean, so without step 5 the level could not rise again. This happens when
the signal steps up between chirps with LEVEL_CARRY set, or when LEVEL_INIT
is set too low. Step 5 ends it: after STARVE vectors without a clean one the
channel takes the largest level, sees no hit, and sets its level from the
signal with its next block. STARVE is far longer than any burst with its
hold-off, so a burst never triggers it. The reset value of LEVEL_INIT
is the largest level for the same reason: the first block after reset sees
no hit and sets the level from the signal.

4.4 Threshold and Hit
---------------------

The threshold of channel c for vector n is

  T_c[n] = max(THR_FLOOR, (L_c x THR_MULT) >> 3),

with THR_MULT an unsigned factor in eighths. Channel c hits on vector n when
it is enabled and h_c[n] > T_c[n], or when CLIP_LEVEL is not zero and
\|x_c[n]\| >= CLIP_LEVEL. The magnitude of -32,768 is 32,768. The clip test
applies to every vector of a chirp, the first DIFF_ORDER included.

4.5 Detection and Votes
-----------------------

With JOINT clear, each channel's detections are its own hits. With JOINT
set, vector n is a detection on every enabled channel when at least V
enabled channels hit on it, where V is VOTES, or one when VOTES is zero.
Interference enters every receiver of a chip at once, so a joint decision
allows a lower threshold for the same false-masking rate. VOTES above the
number of enabled channels can never be met, so no vector of such a chirp is
a detection. A disabled channel (CH_EN) passes unchanged, never hits, never
votes, is never clean and is never masked. With no channel enabled nothing
is detected and every sample passes unchanged.

5 Mask and Suppression
======================

5.1 Mask
--------

In DETECT and SUPPRESS mode sample n of channel c is masked when a detection
of channel c lies in [n - POST, n + PRE] of the same chirp (PRE 0 to 63, POST
0 to 255), or when it is bridged. Sample n of channel c is bridged when
channel c has detections at j1 and j2 of the same chirp with

  j1 < n < j2 and j2 - j1 <= GAP (GAP 0 to 63).

With JOINT set the detections are the joint ones of section 4.5. A masked run
never crosses a chirp boundary, so a detection of the next chirp never closes
a bridge. In BYPASS mode no sample is masked. ``o_smp_mask`` carries the mask
bits in every mode.

An interfering sweep crosses zero frequency near the middle of its burst,
where its high-passed magnitude falls below the threshold and leaves a hole
in the detections. The bridge closes that hole, so PRE and POST need cover
only the rising and falling edges of a burst and the mask stays close to the
burst's own length. Every sample between j1 and j2 lies within PRE + POST + 1
of one of them, unless j2 - j1 >= PRE + POST + 2, so a GAP of at most
PRE + POST + 1 leaves the mask as it is (the level's hold-off of 4.3 still
uses it). GAP cannot tell a hole from the clean stretch between two bursts,
and two detections up to GAP apart are always joined.

A bridged sample is masked for every purpose: the output (5.3), the mask bit,
the taper distance (5.2) and the chirp report (5.4). Because it always lies
between two detections, which are masked themselves, it never changes the
distance d of an unmasked sample.

5.2 Taper
---------

An unmasked sample n of channel c has the distance d, the smallest \|n - j\|
over the masked samples j of channel c in the same chirp. It has no distance
when the channel has no masked sample in the chirp. The weight tables of the
four tapers are

  W_L[d] = round(2^15 sin^2(pi d / (2 (L + 1)))), for L in {4, 8, 16, 32} and
  1 <= d <= L,

rounded to the nearest integer. Every weight is below 2^15.

5.3 Modes
---------

The output sample y of x is listed in the following table.

.. table:: Output sample

   ======== ================================================== ==================
   MODE     Sample                                             y
   ======== ================================================== ==================
   SUPPRESS Masked                                             0
   SUPPRESS Unmasked, 1 <= d <= TAPER                          (x W_TAPER[d] +
                                                               2^14) >>> 15
   SUPPRESS Unmasked, no d or d > TAPER, or TAPER = 0          x
   DETECT   Any                                                x
   BYPASS   Any                                                x
   ======== ================================================== ==================

DETECT mode computes masks, reports and counters but passes every sample
unchanged. BYPASS passes every sample unchanged, with masks and report
counts at zero, and holds the level (4.1).

5.4 Bursts and Chirp Report
---------------------------

A vector is masked when at least one of its samples is masked. A burst is a
run of consecutive masked vectors of one chirp, bounded by unmasked vectors
or the chirp's ends. The report of a chirp is listed in the following table.

.. table:: Chirp report

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   MASKED         Masked vectors of the chirp, saturated at 65,535
   BURSTS         Bursts of the chirp, saturated at 65,535
   HEAVY          MASKED > HEAVY_LIMIT
   TAG_ERROR      The chirp was closed by the first vector of the next chirp
   ============== ===============================================================

A chirp with BURSTS of one or more is interfered. A chirp longer than 65,535
vectors is processed like any other, and only its counts saturate.

6 Settings
==========

6.1 Shadow and APPLY
--------------------

The settings registers (MODE, CH_EN, DETECT, LEVEL_CTRL, LEVEL_INIT, THR_MULT,
THR_FLOOR, CLIP_LEVEL, MASK and HEAVY_LIMIT) are written to a shadow copy, and
reads return the shadow. A write of APPLY with bit 0 set commits the shadow,
so that a change spread over several registers lands on one chirp, and sets
PENDING. An APPLY write acts in its ``o_pready`` cycle, and has no effect if a
change is pending in that cycle or if bit 0 is clear. While PENDING is set, a
write to a settings register is refused (7.1), so the committed change cannot
be altered before it takes effect.

6.2 Taking Effect
-----------------

A committed change takes effect at a chirp start, and every vector is
processed from end to end with the settings in effect at the start of its
chirp. Vectors are numbered in the order of acceptance from reset on. Let s
be the number of the first vector of a chirp, presented in cycle a, and
s_prev the number of the first vector of the chirp at which the previous
change took effect. A change whose APPLY write has its ``o_pready`` in cycle
w takes effect at the first chirp start with a >= w and s >= s_prev +
APPLY_GAP. The condition on s_prev holds for the first change after reset.

The rule counts accepted vectors, not cycles, so the chirp that a change
lands on never depends on the input spacing. Because no vector is held while
more than DELAY + OUT_LAT later vectors arrive, every vector of the chirps
before s_prev has left the block by the time a change can take effect, and
two active copies of the settings serve every vector in flight.

PENDING reads 1 from cycle w + 1, and 0 from cycle a + 2 for the chirp start
presented in cycle a that takes the change. STATUS.MODE shows the MODE of the
change from the same cycle.

7 Registers
===========

7.1 APB Transfers
-----------------

The slave follows APB4. ``o_prdata`` and ``o_pslverr`` are valid only in the
cycle in which ``o_pready`` is high, and ``o_prdata`` is zero on writes and
on refused transfers. Every access, mapped or not, has exactly two wait
states: ``o_pready`` is high in the third access cycle, and a write takes
effect at the end of that cycle. A read returns the value of the first
access cycle, and every error verdict is taken in the first access cycle.
Bits that a register does not list are ignored on writes. While ``i_rst_n``
is low ``o_pready`` is low.

``o_pslverr`` is raised, and the transfer has no effect, in the following
cases:

* an address that is not in the register map (7.2), or not word-aligned;
* a write to a read-only register;
* a write with any strobe low;
* a write of MODE 3, of DIFF_ORDER 0 or 3, of LEVEL_SHIFT outside 3 to 10, or
  of TAPER other than 0, 4, 8, 16 or 32;
* a write to a settings register while PENDING is set.

7.2 Register Map
----------------

The registers are listed in the following table. Access types are RW (read
and write), RO (read only), WO (write only, reads as zero), W1C (read, write
one to clear) and WC (read, any write clears). The settings registers are
marked S. Bits not listed read as zero. The reset values of DETECT, THR_MULT
and MASK differ between the builds and are given with the default settings
in section 11.

.. table:: Register map

   ========= ============= ====== ============ ===================================================
   Offset    Name          Access Reset        Fields
   ========= ============= ====== ============ ===================================================
   0x000     ID            RO     0x52490101   [31:16] 0x5249, [15:8] major 1, [7:0] minor 1
   0x004     BUILD         RO     build        [2:0] NUM_RX
   0x008     MODE          RW S   0            [1:0] MODE: 0 BYPASS, 1 DETECT, 2 SUPPRESS
   0x00C     CH_EN         RW S   all          [NUM_RX-1:0] channel enables
   0x010     DETECT        RW S   per build    [0] JOINT, [6:4] VOTES, [9:8] DIFF_ORDER (1 or 2)
   0x014     LEVEL_CTRL    RW S   0x108        [3:0] LEVEL_SHIFT (3 to 10), [8] LEVEL_CARRY
   0x018     LEVEL_INIT    RW S   0x3FFFF      [17:0] initial level
   0x01C     THR_MULT      RW S   per build    [7:0] threshold factor in eighths
   0x020     THR_FLOOR     RW S   8            [17:0] threshold floor
   0x024     CLIP_LEVEL    RW S   0            [15:0] clip level, 0 disables the clip test
   0x028     MASK          RW S   per build    [5:0] PRE, [15:8] POST, [21:16] TAPER,
                                               [29:24] GAP
   0x02C     HEAVY_LIMIT   RW S   64           [15:0] masked vectors above which HEAVY is set
   0x030     APPLY         WO     0            [0] APPLY
   0x034     STATUS        RO     see text     [0] PENDING, [1] OPEN, [2] BUSY, [5:4] MODE in effect
   0x038     IRQ_STATUS    W1C    0            interrupt status (8)
   0x03C     IRQ_EN        RW     0            interrupt enables (8)
   0x040     CHIRP_COUNT   WC     0            chirps reported
   0x044     INTF_COUNT    WC     0            interfered chirps
   0x048     HEAVY_COUNT   WC     0            chirps with HEAVY
   0x04C     BURST_COUNT   WC     0            sum of the reports' BURSTS
   0x050     MASKED_COUNT  WC     0            sum of the reports' MASKED
   0x054     TAG_COUNT     WC     0            tag errors
   0x060     RPT_MASKED    RO     0            [15:0] MASKED of the last report
   0x064     RPT_BURSTS    RO     0            [15:0] BURSTS of the last report
   0x068     RPT_FLAGS     RO     0            [0] HEAVY, [1] TAG_ERROR, [2] interfered,
                                               [31] a report since reset
   0x080+4c  LEVEL[c]      RO     0x3FFFF      [17:0] L_c, c = 0 to 3
   ========= ============= ====== ============ ===================================================

The counters are 32 bits wide and saturate. An event in the same cycle as a
counter's clear is counted after the clear. STATUS.OPEN is set while a chirp
is open at the input and STATUS.BUSY while an accepted vector has not yet
left. Both, and LEVEL[c], follow the stream with a delay of up to 16 cycles,
so they are exact when no vector was presented in the 16 cycles before the
first access cycle. The reset value of STATUS is 0.

7.3 Visibility
--------------

A chirp report in cycle r updates CHIRP_COUNT, INTF_COUNT, HEAVY_COUNT,
BURST_COUNT, MASKED_COUNT, the RPT registers and the INTERFERED and HEAVY
status bits, and each reads the report from cycle r + 1. A tag error of a
vector presented in cycle a is counted in TAG_COUNT and sets the TAG_ERROR
status bit, both visible from cycle a + 3.

8 Interrupts
============

Each event sets its bit in IRQ_STATUS. ``o_irq`` is high in exactly the
cycles in which a bit of IRQ_STATUS AND IRQ_EN is set. Writing a one clears a
bit, and an event in the same cycle as the clear sets it again. The sources
are listed in the following table.

.. table:: Interrupt sources

   === ============= =======================================================
   Bit Name          Event
   === ============= =======================================================
   0   INTERFERED    A chirp report with BURSTS of one or more
   1   HEAVY         A chirp report with HEAVY
   2   TAG_ERROR     A stray vector, or a first vector while a chirp is open
   === ============= =======================================================

9 Errors and Ordering
=====================

The error cases and their outcome are listed in the following table.

.. table:: Errors

   ================================================ ================================================
   Case                                             Outcome
   ================================================ ================================================
   ``i_smp_first`` while a chirp is open            The open chirp is closed at its previous vector,
                                                    its report carries TAG_ERROR, TAG_ERROR is
                                                    raised and counted, and the new chirp starts
   No ``i_smp_last`` and no next chirp              The open chirp is held until the next
                                                    ``i_smp_first`` or a reset
   A vector without ``i_smp_first``, no chirp open  Dropped, TAG_ERROR raised and counted
   VOTES of zero with JOINT set                     Taken as one
   VOTES above the enabled channel count, JOINT set No detection, nothing masked
   No channel enabled                               No detection, nothing masked, levels held
   A chirp longer than 65,535 vectors               Counts saturate, processing unchanged
   Refused APB transfer (7.1)                       PSLVERR, no effect
   ================================================ ================================================

Requests that meet on one resource resolve as listed in the following table.

.. table:: Ordering

   ================================================ ================================================
   Meeting                                          Outcome
   ================================================ ================================================
   APPLY ``o_pready`` and a chirp start presented   The chirp start takes the change, if the
   in one cycle                                     APPLY_GAP condition holds (6.2)
   Settings write while a change is pending         Refused
   Chirp report and a counter clear in one cycle    The counter reads the report's contribution
   Tag error and TAG_COUNT clear in one cycle       TAG_COUNT reads 1
   Event and its IRQ_STATUS clear in one cycle      Bit stays set
   LEVEL, OPEN or BUSY read during traffic          Order free within 16 cycles (7.2)
   Last vector of one chirp and first of the next   Both accepted, no idle needed
   in consecutive cycles
   ================================================ ================================================

10 Reset
========

From the first clock edge with ``i_rst_n`` low, every output is low or zero,
``o_pready`` is low, and presented vectors are ignored. Vectors in flight are
lost and never leave, and no chirp is open after reset, so a vector without
``i_smp_first`` is a stray vector until the next first. Every register has
its reset value, no change is pending, and the first chirp that the detector
sees loads LEVEL_INIT (4.3). A vector presented in the first cycle with
``i_rst_n`` high is handled as in section 3.1, and an access whose setup
cycle is the first cycle with ``i_rst_n`` high is served with the usual two
wait states.

11 Default Settings and Hit Rates
=================================

The default settings are the reset values of the settings registers, with
MODE set to SUPPRESS. The targets of section 12 are measured with them. The
two builds differ in VOTES, THR_MULT, PRE, POST and GAP, because two channels
cannot vote as reliably as four. The defaults are listed in the following
table.

.. table:: Default settings

   ============ ======= =======
   Setting      Large   Small
   ============ ======= =======
   CH_EN        0xF     0x3
   JOINT        1       1
   VOTES        2       1
   DIFF_ORDER   2       2
   LEVEL_SHIFT  8       8
   LEVEL_CARRY  1       1
   LEVEL_INIT   0x3FFFF 0x3FFFF
   THR_MULT     30      44
   THR_FLOOR    8       8
   CLIP_LEVEL   0       0
   PRE          3       7
   POST         3       7
   TAPER        8       8
   GAP          20      40
   HEAVY_LIMIT  64      64
   ============ ======= =======

The reset words are DETECT 0x221, LEVEL_CTRL 0x108 and MASK 0x14080303 in the
large build, and DETECT 0x211, LEVEL_CTRL 0x108 and MASK 0x28080707 in the
small one.

On white Gaussian noise of rms sigma, second-order differences have the rms
sigma_y = sqrt(6) sigma, and the level, the mean of \|y\|, tends to
sqrt(2 / pi) sigma_y = 0.798 sigma_y. The threshold is THR_MULT / 8 x 0.798
sigma_y, which is 2.99 sigma_y in the large build and 4.39 sigma_y in the
small one. One channel then hits on a fraction p = 2 Q(2.99) = 0.28% of
vectors in the large build and p = 2 Q(4.39) = 1.1e-5 in the small one.

A detection masks a window of W = PRE + POST + 1 vectors. The bridge adds
the vectors between two detections that lie more than W vectors and at most
GAP apart, on average r (GAP - W)(GAP - W + 1) / 2 vectors per detection at a
detection rate r. The rates and the share of masked vectors are listed in
the following table.

.. table:: Hit rates of the default settings on Gaussian noise

   ===== ===================================== ======== ===================== ==============
   Build Detection rate per vector             Window W Bridged per detection Masked vectors
   ===== ===================================== ======== ===================== ==============
   Large 1 - P(0 or 1 of 4 hit) = 4.6e-5       7        0.0042 vectors        0.032%
   Small 1 - (1 - p)^2 = 2.3e-5                15       0.0074 vectors        0.034%
   ===== ===================================== ======== ===================== ==============

On noise the bridge adds less than 0.1% to the masked share. A block of 256
vectors estimates the level with a relative error of about 4.7% rms, which
raises the rates above by about half, to 0.048% and 0.052%, and the
false-masking test of the testbench measures 0.046% and 0.077%. Tones raise the
rms of the clean high-passed signal but not its tails, so the rates above
are the worst case of a scene without bursts.

The narrow window of the large build pays for a THR_MULT of 30, low enough to
catch the weak edges of 15 dB bursts with two votes of four. With two
channels, two votes need a threshold so low that false masking exceeds 0.1%
before detection reaches 99%, so the small build detects on either channel
at a higher THR_MULT of 44 and covers the weak edges with a wider window.

An interfering sweep leaves a hole in the detections where it crosses zero
frequency, and the hole grows with the burst's length. In the suppression
scene of section 12 the longest hole between two detections of one burst is
9 vectors for bursts of up to 51 vectors and 16 for bursts of up to 100 in
the large build, and 13 and 19 in the small one. GAP 20 closes every such
hole in the large build. In the small build a window of 15 already closes
the holes of short bursts, and GAP 40 also joins the sparse detections of
weak bursts, which the detection target needs. A GAP of 20 or 40 joins two
bursts that lie closer than that, and the mask then grows by the clean
stretch between them.

12 Testbench Scene and Figures of Merit
=======================================

The targets are measured in the testbench on chirps from a scene model and
with the default settings of section 11. The scene and the figures are
defined here so that the measurements can be repeated.

12.1 Scene
----------

Each chirp holds white Gaussian noise of rms sigma on every channel, tones, a
leakage tone at the low end of the band and, when it is interfered, bursts. A
burst is a linear FM sweep under a smooth envelope, and it reaches every
channel with a gain and phase of its own. The noise rms, the leakage tone and
the tones are kept for a segment of chirps, which starts with a reset and,
except in the throughput test, two chirps without bursts. The phases of the
tones and the leakage tone are drawn from 0 to 2 pi again for every chirp and
channel. The scene model draws every quantity uniformly from the range listed
in the following table, a level in dB uniformly in dB, with the values of each
test where they differ. Frequencies are in cycles per vector.

.. table:: Scene distributions

   ============== ======================================================================
   Quantity       Range
   ============== ======================================================================
   Chirp length   512 vectors (detection), 1,024 (false masking, suppression, bridge,
                  burst pair, level step), 256 + (37k mod 512) for chirp k (throughput)
   Noise sigma    60 to 80 LSB per segment, lowered with the tones and the leakage tone
                  where a burst 40 dB above the clean high-passed rms would pass
                  30,000 LSB (suppression, bridge, burst pair)
   Leakage tone   Frequency 1/1024 to 3.5/1024, rms 20 to 40 dB above sigma
   Tone count     0 and 1 to 8 in alternate segments (detection, false masking),
                  1 to 8 (suppression, bridge, burst pair), 0 to 8 (throughput),
                  0 and then 8 without a reset (level step)
   Tone frequency 0.02 to 0.48, at least 24/1024 from every other tone
   Tone level     rms 0 to 20 dB above sigma
   Burst count    1 to 3 (detection, suppression, bridge), 0 to 3 in every third chirp
                  and 1 to 3 in the others (throughput), 2 (burst pair), none (false
                  masking, level step)
   Burst length   20 to 100 vectors, drawn again, and the count lowered, until the
                  bursts of a chirp together cover at most all of it (detection),
                  5% or 10% of it in alternate chirps (suppression, bridge) or 40%
                  (throughput), and 25 and 26 vectors (burst pair)
   Burst start    Anywhere that keeps the burst inside the chirp and at least 8 vectors
                  from every other burst, and for the burst pair centred with GAP - 8
                  or GAP vectors between the bursts
   Sweep rate     Linear over the L vectors of the burst from a start frequency 0.35
                  to 0.5 on one side of zero, either side equally often, to an end
                  frequency 0.35 to 0.5 on the other, so 0.7/(L - 1) to 1/(L - 1)
                  per vector
   Envelope       Raised-cosine rise over the first quarter of the burst, flat middle,
                  raised-cosine fall over the last quarter
   Burst level    rms of the flat middle 10 to 40 dB above sigma before the channel
                  gain (detection, throughput), or a high-passed peak 30 to 40 dB
                  (suppression, bridge) or 40 dB (burst pair) above the clean
                  high-passed rms, drawn for each channel
   Channel gain   0.7 to 1.0 per burst and channel, with no effect where the level is
                  drawn for each channel
   Channel phase  0 to 2 pi per burst and channel
   ============== ======================================================================

A burst level set against the clean high-passed rms places the burst higher
above the noise when the chirp carries strong tones. The rms of a channel's
clean high-passed signal is that of second-order differences of the chirp
without its bursts. Burst levels in the figures below are stated against that
rms, tones included, so that a burst is measured against the signal in which
the detector must find it.

12.2 Figures
------------

The figures and their targets are listed in the following table.

.. table:: Figures of merit

   ============== ==================================================================== ==========
   Figure         Definition                                                           Target
   ============== ==================================================================== ==========
   Detection      Over at least 1,000 bursts whose high-passed peak is at least 15 dB  >= 99%
                  above the rms of the channel's clean high-passed signal, the share
                  of samples with a burst high-passed magnitude above three times
                  that rms that are masked
   False masking  Share of masked vectors in chirps without bursts                     <= 0.1%
   Floor          In chirps with bursts whose high-passed peak is 30 dB or more above  <= 3 dB
                  the clean high-passed rms, covering at most 10% of the
                  chirp, the noise floor of the range spectrum (Hann window, bins at
                  least eight from any tone) against the same chirp without bursts
                  passed through the same mask and taper
   Tones          Every tone in the same chirps, against the same reference            <= 0.5 dB
   Tone loss      Every tone where the bursts cover at most 5% of the chirp, against   <= 1.5 dB
                  the chirp without bursts and without suppression
   Control        The floor of the same chirps without suppression, against the        >= 10 dB
                  reference                                                            higher
   Throughput     1,000 back-to-back chirps at one vector a cycle, vectors lost        0
   ============== ==================================================================== ==========

Tone loss is also reported, without a target, for each tone alone passed
through the same mask and taper, with no noise, no leakage tone and no other
tone. The mask alone sets that figure, while the figure of the table also
holds the leakage tone that the mask edges spread into the other bins, so
the two together show what the mask length costs.
