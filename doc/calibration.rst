============================================================
Flatworm-RCS Ramp-Linearity Calibration Engine Specification
============================================================

1 Block Description
===================

The ramp-linearity calibration engine sits on the modulator path between a
ramp generator and the PLL modulator. It adds a piecewise-linear correction
to the frequency control word (FCW) of every ramp update, so that the slope of
each ramp segment is predistorted, and it learns that correction from the
frequency error that the PLL reports. The engine is a block of its own, with
the top level ``fw_rlc_top``, its own APB4 register space and interrupt. It
can be placed behind the chirp sequencer, whose tagged FCW stream (section 7.1
of the Flatworm-RCS Interface Specification) it takes as it is, or behind any
generator that keeps the input contract of section 3.

The engine has one clock, ``i_clk``, at 600 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every input is synchronous to ``i_clk``.

1.1 Builds
----------

Two builds are parameter sets of ``fw_rlc_top``. They are listed in the
following table.

.. table:: Build parameters

   ============== ===== ===== ==========================================
   Parameter      Large Small Meaning
   ============== ===== ===== ==========================================
   NUM_PROFILES   16    4     Profiles with a node table of their own
   ============== ===== ===== ==========================================

The node table holds NUM_PROFILES x 64 words: 1,024 in the large build and
256 in the small one. Register offsets are the same in both builds. The
SEG_SHIFT registers, PROF_EN bits and table words of profiles that a build
lacks read as zero and ignore writes. The error cases of section 6.1 apply to
them as to those of existing profiles.

1.2 Notation
------------

Cycles are numbered at the clock edge. "In cycle c" names the clock period
that ends with edge c. A register written in cycle c holds the new value from
cycle c + 1. A value "visible from cycle v" is seen by every use in cycle v
and later. Divisions written ``>>>`` are arithmetic shifts, that is, floors.

2 Ports
=======

The ports of ``fw_rlc_top`` are listed in the following table. Outputs are
driven from flops.

.. table:: Top-level ports

   ================ ====== ===== ==========================================================
   Port             Dir    Width Description
   ================ ====== ===== ==========================================================
   i_clk            in     1     Clock, 600 MHz
   i_rst_n          in     1     Synchronous reset, active low
   i_psel           in     1     APB select
   i_penable        in     1     APB enable
   i_pwrite         in     1     APB write
   i_paddr          in     13    APB byte address
   i_pwdata         in     32    APB write data
   i_pstrb          in     4     APB write strobes
   i_pprot          in     3     APB protection, ignored
   o_prdata         out    32    APB read data, valid with o_pready on a read
   o_pready         out    1     APB ready
   o_pslverr        out    1     APB error, valid with o_pready
   o_irq            out    1     Interrupt, level, active high
   i_fcw            in     32    Frequency control word from the ramp generator
   i_fcw_valid      in     1     Update strobe of ``i_fcw`` and its tag
   i_fcw_start      in     1     Tag: the update is the first word of a ramp
   i_fcw_ramp       in     1     Tag: the update belongs to a ramp
   i_fcw_profile    in     4     Tag: profile of the ramp
   o_fcw            out    32    Frequency control word to the PLL modulator
   o_fcw_valid      out    1     Update strobe of ``o_fcw``
   i_err            in     16    Frequency error sample of the PLL, signed, FCW units
   i_err_valid      in     1     Sample strobe of ``i_err``
   ================ ====== ===== ==========================================================

3 Input Stream
==============

3.1 Contract
------------

The generator presents an update with ``i_fcw_valid`` high for one cycle.
Updates must be at least four cycles apart, and exactly four cycles apart
from the first to the last update of a ramp. A ramp should have at least 16
updates, which the chirp sequencer's commit rule 1 ensures. A shorter ramp is
played and learned by the same rules, but short ramps back to back may then be
skipped (5.5).

3.2 Ramps
---------

The tag of an update is read as listed in the following table. An update is
a continuation of an open ramp when it arrives exactly four cycles after the
previous update of that ramp with ``i_fcw_ramp`` high and ``i_fcw_start``
low.

.. table:: Tag of an update

   =========== ========== ============================ ==========================================
   i_fcw_start i_fcw_ramp Update                       Effect
   =========== ========== ============================ ==========================================
   1           any        Start update                 Closes any open ramp, opens a new ramp
   0           1          Continuation of an open ramp Next position of that ramp
   0           1          Any other                    Passes unchanged, TAG_ERROR
   0           0          Untagged                     Passes unchanged, closes any open ramp
   =========== ========== ============================ ==========================================

The profile of a ramp is ``i_fcw_profile`` of its start update, and the field
is ignored on the other updates. A ramp is open from the cycle of its start
update to the third cycle after its last update. A ramp whose fourth cycle
after an update holds no continuation ends with that update. The position p
of an update counts the updates of its ramp from 0 at the start update and
saturates at 2^18 - 1.

A start update with ``i_fcw_profile`` >= NUM_PROFILES raises TAG_ERROR. Its
ramp is open as usual, so its continuations raise nothing, but every update
of it passes unchanged and it is not learned.

4 Playback
==========

4.1 Settings of a Ramp
----------------------

MODE, PROF_EN and SEG_SHIFT are shadowed. A write changes the shadow copy at
the end of its ``o_pready`` cycle. A ramp uses the shadow values of the cycle
of its start update, that is, those written before its start update arrives,
so a write during a ramp takes effect at the next ramp start. The active copy
is loaded from the shadow copy at the end of the cycle of every start update
and of every cycle in which no ramp is open, so it holds a ramp's values from
the cycle after its start update. STATUS shows the active MODE. The rules
below that name the active MODE in the cycle of a start update mean the
shadow MODE of that cycle, which the ramp takes.

A ramp of profile q is applied when, in the cycle of its start update, the
active MODE is APPLY or LEARN, PROF_EN bit q is set, q < NUM_PROFILES and no
table clear runs (6.3). It is learned when it is applied, the active MODE is
LEARN and fewer than 16 learned ramps are in flight (5.5). L = 2^SEG_SHIFT
is the segment length of the ramp's profile.

4.2 Correction
--------------

Each profile has 64 nodes n_0 to n_63, signed 24-bit values. For an update at
position p = k x L + r with 0 <= r < L of an applied ramp, the correction is

* for k < 63, C = n_k x L + r x (n_(k+1) - n_k), an exact integer, and
  c = (C + L/2) >>> SEG_SHIFT;
* for k >= 63, c = n_63.

The correction at a node is therefore exactly the node value,
c(k x L) = n_k, and it has no drift from segment to segment.

4.3 Output Word
---------------

Every input update gives one output update: ``o_fcw_valid`` is high in cycle
u + 4 for an update in cycle u, in every mode. ``o_fcw`` then carries the
output word and holds it until the next output update. For an update of an
applied ramp the output word is i_fcw + c, where ``i_fcw`` is unsigned and c
signed, saturated to [0, 2^32 - 1]. A word that is saturated raises FCW_SAT.
Every other update passes unchanged. After reset ``o_fcw`` is zero.

The word on ``o_fcw`` in cycle x is said to be in effect in cycle x. The
output span of a ramp with start update in cycle s and N updates is the cycles
s + 4 to s + 4N + 3. The word in effect at any cycle of the span is the ramp's
word at position (x - s - 4) >>> 2.

4.4 Node Reads
--------------

Each node value that a ramp uses is taken from the table once, and that
value serves every position of the ramp. A ramp reads n_0 in cycle s + 1, n_1
in cycle s + 2, and n_j for 2 <= j <= 63 in the cycle after its update at
position (j - 2) x L + 1 arrives, if the ramp reaches that position. A read
returns the value visible in its cycle. A learned node value (5.4) is visible
from a cycle that this specification gives exactly. An APB table write meets
the reads in an order that is free: a ramp uses either the old or the new
value of the node.

5 Learning
==========

5.1 Error Samples
-----------------

The PLL delivers ``i_err`` with ``i_err_valid`` at any rate up to one sample
per cycle. A sample is the PLL's frequency error relative to the word it held
when it measured, reported MEAS_LAT cycles later. A sample presented in cycle
t has the measurement instant tau = t - MEAS_LAT and the window instant
w = tau - LEAD. Its error against the nominal ramp is e = m + c(tau), where m
is ``i_err`` and c(tau) the correction of the word in effect at tau.

The sample is used only if all of the following hold, and is discarded
otherwise:

* tau lies in the output span of a learned ramp, and the word in effect at
  tau was not saturated;
* w lies in the output span of a learned ramp B, which may differ from the
  ramp at tau;
* the position q of the word in effect at w lies in a window of B (5.2).

MEAS_LAT (0 to 255) is the PLL's reporting latency. LEAD (0 to 511) is the
loop's group delay, and it moves the sample back to the word that caused the
error.

5.2 Windows
-----------

Node 0 of a ramp has the window of positions [0, L/2), and node k, 1 <= k <=
63, the window [k x L - L/2, k x L + L/2). Positions from 63 x L + L/2 on
belong to no window. A ramp of N updates reaches the nodes 0 to
K = min(63, (N - 1 + L/2) >>> SEG_SHIFT). Each used sample adds e to the
window sum S_k of its node, a 40-bit signed value.

A window closes in the first cycle t whose window instant w lies past the
window's last position or past the ramp's output span. For a ramp with start
update in cycle s and N updates, window k closes in cycle
s + 4 + 4 x min(N, k x L + L/2) + MEAS_LAT + LEAD. The samples of cycles
before it count. Window K closes with the ramp's end, except in a ramp longer
than 63 x L + L/2 updates, whose window 63 closes at position 63 x L + L/2.
The retire cycle (5.4) is taken from the ramp's end in either case.

5.3 Node Update
---------------

When a window with at least one sample closes in cycle t, its node is
written as

  n_k = clamp(p_k - R, -NODE_LIMIT, NODE_LIMIT)

where p_k is the value that the ramp read for node k (4.4), not the value the
table holds now, and R = S_k for GAIN_SHIFT = 0 and
R = (S_k + 2^(GAIN_SHIFT - 1)) >>> GAIN_SHIFT otherwise (rounding half up). A
value outside the limits raises NODE_SAT. The new value is visible from cycle
t + 8. A window without a sample leaves its node unchanged and raises MISSING.
Nodes beyond K are not touched.

Several ramps of one profile may be in flight at once. Each writes the value
derived from its own p_k, in the order of the windows' closing cycles, and the
last write stands.

5.4 Retirement and Residual
---------------------------

A learned ramp is in flight from the cycle after its start update to its
retire cycle r = s + 4 + 4N + MEAS_LAT + LEAD + 8, inclusive. In its retire
cycle LEARN_COUNT counts it, and if at least one of its windows had a sample,
the largest magnitude of S_k over its windows, saturated to 2^32 - 1, is
written to RESIDUAL and its profile to RESID_INFO. CONVERGED is raised then if RESIDUAL is at or
below CONV_THRESH. A learned ramp without any sample leaves RESIDUAL unchanged
and raises no CONVERGED. The new values are visible from the retire cycle + 1.

5.5 In-Flight Limit
-------------------

At most 16 learned ramps are in flight. A ramp that would be learned, but
whose start update arrives in a cycle in which 16 learned ramps are in flight,
is applied and not learned, and it raises SKIPPED. With ramps of 16 or more
updates and the largest MEAS_LAT and LEAD at most 14 ramps are in flight, so a
ramp is skipped only when shorter ramps follow each other closely.

5.6 LEARN_BUSY
--------------

LEARN_BUSY is set in every cycle in which the active MODE is LEARN or a
learned ramp is in flight. While it is set, the learning settings (MEAS_LAT,
LEAD, GAIN_SHIFT, NODE_LIMIT and CONV_THRESH), table writes and CLEAR are
refused with PSLVERR, because a learning write could otherwise overwrite
their effect up to MEAS_LAT + LEAD + 4 x L/2 + 8 cycles after the ramp ends.
The verdict is taken in the first access cycle and the write takes effect at
the end of the ``o_pready`` cycle, so a learned ramp whose start update
arrives in between uses the new learning setting. Its first output word comes
after that, so the whole ramp is learned with one setting.

6 Registers
===========

6.1 APB Transfers
-----------------

The slave follows APB4. ``o_prdata`` and ``o_pslverr`` are valid only in the
cycle in which ``o_pready`` is high, and ``o_prdata`` is zero on writes and
on refused transfers. Every register access, mapped or not, has exactly two
wait states: ``o_pready`` is high in the third access cycle, and a write takes
effect at the end of that cycle. A read returns the value of the first access
cycle. Every error verdict is taken in the first access cycle.

A refused transfer, a table access included, has exactly two wait states. A
table access that is not refused has between 2 and 16 wait states. It is
served by the table in a cycle in which no playback read, learning write or
clear uses the table, and it is never delayed by more than 16 cycles. A table
read returns the node value sign-extended to 32 bits. A table write stores
bits [23:0] of ``i_pwdata``, and the new value is visible to playback reads
from the cycle after its ``o_pready`` cycle. A CMD write without the CLEAR
bit has no effect and no error.

While ``i_rst_n`` is low ``o_pready`` is low.

``o_pslverr`` is raised, and the transfer has no effect, in the following
cases:

* an address that is not in the register map (6.2), or not word-aligned;
* a write to a read-only register;
* a write with any strobe low;
* a write of MODE 3 to CTRL, or of SEG_SHIFT outside 4 to 12;
* a write to a learning setting, a table write or CLEAR while LEARN_BUSY is
  set;
* a table access or CLEAR while a clear runs; a refused table read returns 0;
* CLEAR while the active or the shadow MODE is not BYPASS.

6.2 Register Map
----------------

The registers are listed in the following table. Access types are RW (read
and write), RO (read only), WO (write only, reads as zero), W1C (read, write
one to clear) and WC (read, any write clears). Bits not listed read as zero.

.. table:: Register map

   ============ ============= ====== ============ ===================================================
   Offset       Name          Access Reset        Fields
   ============ ============= ====== ============ ===================================================
   0x000        ID            RO     0x524C0100   [31:16] 0x524C, [15:8] major 1, [7:0] minor 0
   0x004        BUILD         RO     build        [4:0] NUM_PROFILES
   0x008        CTRL          RW     0            [1:0] MODE: 0 BYPASS, 1 APPLY, 2 LEARN (shadowed)
   0x00C        CMD           WO     0            [0] CLEAR
   0x010        STATUS        RO     see text     [0] LEARN_BUSY, [1] CLEAR_BUSY, [5:4] active MODE,
                                                  [12:8] learned ramps in flight
   0x014        PROF_EN       RW     0            [NUM_PROFILES-1:0] profile enables (shadowed)
   0x018        MEAS_LAT      RW     0            [7:0] measurement latency in cycles (learning)
   0x01C        LEAD          RW     0            [8:0] lead in cycles (learning)
   0x020        GAIN_SHIFT    RW     0            [4:0] gain shift (learning)
   0x024        NODE_LIMIT    RW     0x7FFFFF     [22:0] node limit (learning)
   0x028        CONV_THRESH   RW     0            [31:0] convergence threshold (learning)
   0x02C        RESIDUAL      RO     0            [31:0] largest window sum magnitude of a ramp
   0x030        RESID_INFO    RO     0            [3:0] profile of RESIDUAL, [31] RESIDUAL written
   0x034        IRQ_STATUS    W1C    0            interrupt status (7)
   0x038        IRQ_EN        RW     0            interrupt enables (7)
   0x040        LEARN_COUNT   WC     0            learned ramps retired
   0x044        SKIP_COUNT    WC     0            skipped ramps
   0x048        MISS_COUNT    WC     0            windows closed without a sample
   0x04C        NSAT_COUNT    WC     0            clamped node updates
   0x050        FSAT_COUNT    WC     0            saturated output words
   0x054        TAG_COUNT     WC     0            tag errors
   0x080+4q     SEG_SHIFT[q]  RW     4            [3:0] SEG_SHIFT of profile q, 4 to 12 (shadowed)
   0x1000+4a    TABLE[a]      RW     0            node k of profile q at a = 64q + k, [23:0] stored
   ============ ============= ====== ============ ===================================================

The counters are 32 bits wide and saturate. An event in the same cycle as a
counter's clear is counted after the clear, so the counter reads 1. Offsets
0x080 to 0x0BC and 0x1000 to 0x1FFC are mapped in both builds.

6.3 Table Clear
---------------

After reset, and after an accepted CLEAR, the table writes zero to every word,
one word a cycle, for NUM_PROFILES x 64 cycles. The post-reset clear starts in
the first cycle with ``i_rst_n`` high, and a commanded clear in the cycle
after the ``o_pready`` cycle of the CLEAR write. CLEAR_BUSY is set in every
cycle of the clear. A ramp whose start update arrives while a clear runs is
not applied, whatever the mode. An APPLY or LEARN setting written before the
clear ends therefore takes effect at the first ramp that starts after it.

7 Interrupts
============

Each event sets its bit in IRQ_STATUS. ``o_irq`` is high in exactly the cycles
in which a bit of IRQ_STATUS AND IRQ_EN is set. Writing a one clears a bit, and
an event in the same cycle as the clear sets it again. The sources are listed
in the following table with the cycle from which each status bit and its
counter read the event. There u is the cycle of the input update concerned, t
the closing cycle of the window (5.2) and r the retire cycle (5.4).

.. table:: Interrupt sources

   === ============= ======================================== =============
   Bit Name          Event                                    Visible from
   === ============= ======================================== =============
   0   CONVERGED     A retired ramp's RESIDUAL <= CONV_THRESH r + 1
   1   NODE_SAT      A node update clamped                    t + 9
   2   FCW_SAT       An output word saturated                 u + 6
   3   MISSING       A window closed without a sample         t + 9
   4   SKIPPED       A ramp skipped by the in-flight limit    u + 6
   5   TAG_ERROR     A tag error (3.2)                        u + 6
   === ============= ======================================== =============

8 Errors and Ordering
=====================

The error cases and their outcome are listed in the following table.

.. table:: Errors

   ============================================= =============================================
   Case                                          Outcome
   ============================================= =============================================
   Refused APB transfer (6.1)                    PSLVERR, no effect
   Start update with a profile >= NUM_PROFILES   Ramp passes unchanged, not learned, TAG_ERROR
   Ramp update that continues no open ramp       Passes unchanged, TAG_ERROR
   Ramp longer than 63 x L                       c holds n_63, no window past node 63
   Output word outside [0, 2^32 - 1]             Saturated, FCW_SAT, sample at it not used
   In-flight limit reached at a ramp start       Ramp applied, not learned, SKIPPED
   Window closed without a sample                Node unchanged, MISSING
   Node update outside +-NODE_LIMIT              Clamped, NODE_SAT
   ============================================= =============================================

Requests that meet on one resource resolve as listed in the following table.

.. table:: Ordering

   ============================================== ===============================================
   Meeting                                        Outcome
   ============================================== ===============================================
   Setting written during a ramp                  Takes effect at the next ramp start
   APB table write and a playback read of a node  Order free, the ramp uses the old or new value
   APB table read and a learning write            Order free, the read returns the old or new value
   Learning write and a playback read of a node   Exact, by the visibility cycle of 5.3
   Two ramps of one profile in flight             Each writes its own update, the last one stands
   Playback, learning, clear and APB on the table Playback first, then learning, clear and APB;
                                                  APB waits at most 16 cycles
   Event and its IRQ_STATUS clear in one cycle    Bit stays set
   Event and its counter clear in one cycle       Counter reads 1
   ============================================== ===============================================

9 Reset
=======

From the first clock edge with ``i_rst_n`` low, every output is low or zero,
and ``o_pready`` is low.
After reset every register has its reset value, no ramp is open, nothing is
in flight and the table is cleared (6.3). A reset during a ramp ends it: the
first update after reset is handled as in section 3.2, so a continuation is a
tag error. The first register access after reset is served with the usual two
wait states, and a table access during the post-reset clear is refused.

10 Testbench PLL Model
======================

The convergence and integration testbenches close the learning loop through a
model of a fractional-N PLL. The model takes ``o_fcw`` as its commanded word,
steps once per 40 MHz reference period (every 15 cycles) and reports its
frequency error on ``i_err`` and ``i_err_valid``. It is a sampled type-II loop
behind a modulator with a static nonlinearity and a slope-dependent error, so
every ramp has a start transient, a bend and a slope offset to calibrate.

One FCW unit is f_ref / 2^20 at a synthesizer near 19 GHz, whose output is
multiplied by four into the 76 GHz to 81 GHz band. A unit is therefore
152.6 Hz at the antenna, and the 16-bit error range covers +-5.0 MHz.

10.1 Equations
--------------

Reference edge n falls in cycle tau_n = tau_0 + 15n, and x_n is the word in
effect in that cycle. The modulator passes the word through a pipeline of D
reference periods and adds its errors, and the loop integrates the difference
between the modulator's frequency v and its own output frequency f:

* v_n = x_(n-D) + A sin(2 pi (x_(n-D) mod P) / P) + G (x_(n-D) - x_(n-D-1))
* phi_n = phi_(n-1) + v_(n-1) - f_(n-1)
* I_n = I_(n-1) + K_I phi_n
* f_n = I_n + K_P phi_n
* m_n = sat16(round(f_n - x_n + w_n))

The first term of v is a periodic INL of the modulator, and the second the
error of a skew between its two modulation paths, which is proportional to the
slope. The phase phi counts in FCW units times reference periods, and w_n is
Gaussian measurement noise. The error m_n is presented on ``i_err`` in cycle
tau_n + MEAS_LAT, so it is the error against the word in effect at its
measurement instant, as section 5.1 expects. The loop starts locked, with
f = I = v and phi = 0, whenever the testbench asserts its lock input.

For a small K_I the loop is the continuous type-II loop with natural frequency
omega_n = sqrt(K_I) / T_ref and damping K_P / (2 sqrt(K_I)). The gains of the
three presets were solved for the -3 dB bandwidth of the sampled loop itself.

10.2 Parameters
---------------

The model's parameters are listed in the following table.

.. table:: PLL model parameters

   ========= ================= ==========================================================
   Parameter Value             Meaning
   ========= ================= ==========================================================
   T_ref     15 cycles         Reference period, 25 ns
   D         2                 Modulator pipeline in reference periods
   A         1966 units        INL amplitude, 300 kHz
   P         2^19 units        INL period, 80 MHz
   G         0.8               Path skew of 20 ns over T_ref
   sigma     0 or 655 units    RMS of w, 0 or 100 kHz
   MEAS_LAT  1 to 255 cycles   Reporting latency, per test (10.4)
   ========= ================= ==========================================================

The loop presets are listed in the following table with the figures of the
model alone, with A and G set to zero. The delay is that of a tone at an
eighth of the bandwidth from the word in effect to the output. It includes
the (D + 1) T_ref + T_ref / 2 of the sampled path, about 55 cycles.

.. table:: Loop presets

   ========= ======== ========= =========== ========== ========= =============
   Bandwidth K_P      K_I       omega_n/2pi Overshoot  Peaking   Delay at f/8
   ========= ======== ========= =========== ========== ========= =============
   300 kHz   0.031769 0.0005048 143 kHz     20.9 %     2.1 dB    91 cycles
   1 MHz     0.10133  0.0051351 456 kHz     21.3 %     2.1 dB    51 cycles
   2 MHz     0.19032  0.018117  857 kHz     21.8 %     2.2 dB    42 cycles
   ========= ======== ========= =========== ========== ========= =============

10.3 Figure of Merit
--------------------

The nominal frequency of a ramp in cycle x of its output span is the straight
line through the tick centres of its nominal words,
START + SLOPE / 2^16 x (x - s - 4 - 1.5) / 4, with START and SLOPE as the
sequencer defines them. The error of a ramp is the rms of f_n minus the
nominal frequency over the measurement instants from s + 4 + LEAD to the end
of the ramp's output span, short of position 63 x L + L/2. These are the
instants whose window instant lies in a window of the ramp itself, so they
form its calibrated span. The figure uses the model's f_n, without noise or
saturation.

The baseline is the error of the last ramp of a profile played before LEARN
is written. The target is an error at least 20 dB below the baseline at the
64th learned ramp of each profile. With noise, the same must hold after every
100 learned ramps up to 1,000, with NSAT_COUNT at zero and NODE_SAT never set.

10.4 Test Settings
------------------

Every test plays two profiles alternately, an up chirp and a down chirp over
about the same band, so that the return between them stays within the loop's
range. The settings of each loop bandwidth are listed in the following table.
NODE_LIMIT is 0x18000 in every test.

.. table:: Settings per bandwidth

   ========= ======== ==== ========== ========= ============== ============= ============
   Bandwidth MEAS_LAT LEAD GAIN_SHIFT SEG_SHIFT Rates (MHz/us) STEPS         Idle (ticks)
   ========= ======== ==== ========== ========= ============== ============= ============
   300 kHz   32       180  4          5, 5      +3, -2         900, 1350     64, 80
   1 MHz     40       90   4          4, 5      +8, -10        600, 480      40, 32
   2 MHz     25       80   4          4, 4      +18, -14       500, 643      40, 32
   ========= ======== ==== ========== ========= ============== ============= ============

The noise test uses the 1 MHz settings with a sigma of 100 kHz. The
integration tests use the 1 MHz settings behind the sequencer, with IDLE of 1
and 2 ticks, or 1 tick for both profiles.

LEAD must exceed the model's pure delay of about 55 cycles, by well under the
node spacing of 4 x L cycles. With 16-update segments a LEAD of 110 cycles
already makes the 2 MHz loop diverge. The idle between two ramps
is kept either at one or two ticks or longer than LEAD, because an idle just
short of LEAD gives the last window of a ramp a single sample of the next
ramp's start, and that node then drifts.
