=====================================
Flatworm-RCS Interface Specification
=====================================

1 Block Description
===================

Flatworm-RCS is a chirp sequencer and cascade timing core for FMCW radar
transceivers. This specification describes release 1.0, which the ID register
reports. It sits between an APB4 configuration bus and the analog front
end, and decides when each chirp starts, which frequency control word (FCW) the
PLL modulator receives at every update, which transmitters fire with which
phase, when the ADC samples, and which analog domains are powered. In a chain
of up to eight devices it aligns the frame start of every device with that of
the master.

The block has one clock, ``i_clk``, at 600 MHz, and one synchronous active-low
reset, ``i_rst_n``. One cycle is T = 1666.7 ps. Every port is synchronous to
``i_clk`` except ``i_trigger`` and ``i_pwr_ack``, which are synchronized
inside the block. The PHY delivers its sampler vectors synchronous to
``i_clk``.

1.1 Builds
----------

Two builds are parameter sets of one top level, ``fw_rcs_top``. They are
listed in the following table.

.. table:: Build parameters

   ============== ===== ===== =============================================
   Parameter      Large Small Meaning
   ============== ===== ===== =============================================
   NUM_TX         4     2     Transmitters
   MAX_DEV        8     2     Devices in a chain
   NUM_PROFILES   16    4     Ramp profiles
   TABLE_DEPTH    512   64    Chirp table entries
   TS_DEPTH       16    8     Timestamp FIFO entries
   ============== ===== ===== =============================================

Register offsets are the same in both builds. A field or register that a
build lacks reads as zero, and writes to it are ignored without an error.

1.2 Time Units
--------------

The modulator is updated every fourth cycle. Four cycles form a tick, and
chirp-level durations (idle, ramp, burst idle, frame period) are programmed in
ticks. Event offsets inside a chirp (ADC start, transmitter and receiver lead
and lag) are programmed in cycles.

The frame timer FT is a 32-bit count of cycles. It is 0 in the cycle in which
``o_fs_strobe`` is high for the frame and increases by one every cycle. Every
time in this document written as "at FT = x" names the cycle in which the
frame timer equals x modulo 2^32. A registered output that "is high for FT in
[a, b)" is high in the cycles with FT = a to b - 1 and low in the cycle with
FT = b.

2 Ports
=======

The ports of ``fw_rcs_top`` are listed in the following table. Outputs are
driven from flops.

.. table:: Top-level ports

   ================ ====== ============== ==========================================================
   Port             Dir    Width          Description
   ================ ====== ============== ==========================================================
   i_clk            in     1              Clock, 600 MHz
   i_rst_n          in     1              Synchronous reset, active low
   i_psel           in     1              APB select
   i_penable        in     1              APB enable
   i_pwrite         in     1              APB write
   i_paddr          in     13             APB byte address
   i_pwdata         in     32             APB write data
   i_pstrb          in     4              APB write strobes
   i_pprot          in     3              APB protection, ignored
   o_prdata         out    32             APB read data, valid with o_pready on a read
   o_pready         out    1              APB ready
   o_pslverr        out    1              APB error, valid with o_pready
   o_irq            out    1              Interrupt, level, active high
   i_trigger        in     1              External frame trigger, asynchronous, rising edge (6.2)
   o_fcw            out    32             Frequency control word to the PLL modulator
   o_fcw_valid      out    1              One-cycle strobe, once per tick while a frame runs
   o_fcw_start      out    1              The update is the ramp start load at R(n) (7.1)
   o_fcw_ramp       out    1              The update lies on a ramp, R(n) to E(n) (7.1)
   o_fcw_profile    out    4              Profile index of the update's chirp (7.1)
   o_tx_en          out    NUM_TX         Transmitter (PA) enables
   o_tx_phase       out    NUM_TX x 6     Transmitter phase codes, 6 bits per transmitter
   o_rx_en          out    1              LNA enable
   o_adc_win        out    1              ADC sample window
   o_adc_sample     out    1              ADC sample strobe
   o_pwr_req        out    4              Domain power requests (PLL, TX, RX, ADC)
   i_pwr_ack        in     4              Domain power acknowledges, asynchronous
   o_deep_idle      out    1              Deep idle state
   o_dn_level       out    1              Down-wire level to the downstream device
   o_dn_code        out    6              Launch delay-line code for ``o_dn_level`` transitions
   i_dn_therm       in     8              Sampler vector of the echo wire from downstream
   i_up_therm       in     8              Sampler vector of the down wire from upstream
   o_up_echo_en     out    1              PHY loopback enable toward upstream
   o_fs_strobe      out    1              Local frame-start strobe
   o_fs_code        out    6              Frame-start delay-line code
   ================ ====== ============== ==========================================================

Bits of ``o_pwr_req`` and ``i_pwr_ack`` are indexed by domain: 0 PLL, 1 TX,
2 RX, 3 ADC. ``o_tx_phase`` is a packed array, transmitter t at bits
[6t+5:6t].

3 APB Interface
===============

3.1 Transfers
-------------

The slave follows APB4. A transfer has a setup cycle (``i_psel`` high,
``i_penable`` low) followed by access cycles (both high) until ``o_pready`` is
high. ``i_pprot`` is ignored. ``o_prdata`` and ``o_pslverr`` are valid only in
the cycle in which ``o_pready`` is high, and ``o_prdata`` is zero on writes.

Every access that is not a chirp table access, read or write, mapped or
not, has exactly two wait states: ``o_pready`` is high in the third access
cycle. A write takes effect at the
end of that cycle. A read returns the register's value in the first access
cycle, except where a register below says otherwise.

A chirp table access starts in the first access cycle in which the table is
not busy (5.4), and ``o_pready`` and the read data follow two cycles later.
An access to an idle table therefore has exactly two wait states, like a
register. The wait is bounded by 2 x TABLE_DEPTH + 8 cycles. The error verdict
of 3.2 is taken in the first access cycle, so a refused table write ends after
two wait states and does not wait for the clear or the mirror.

While ``i_rst_n`` is low ``o_pready`` is low from the first reset cycle,
because the ready flop is gated with the reset input.

3.2 Write Strobes and Errors
----------------------------

Register writes honour ``i_pstrb`` per byte. W1C bits clear only under
their own byte's strobe. Writes to WC registers and to TS_POP act whatever
the strobes, and the bits of CTRL and COMMIT need ``i_pstrb[0]``. Writes to
the chirp table need all four strobes, because the table RAM has no write
mask. ``o_pslverr`` is
raised, and the transfer has no effect, in the following cases:

* an address that is not in the register map (4), or not word-aligned;
* a write to a read-only register;
* a write to a shadowed register or to the chirp table while a commit is busy
  (5.2);
* a table write with any strobe low;
* a write to COMMIT while a commit is busy.

Addresses of profiles and table entries that exist only in the large build are
mapped in both builds, and read as zero and ignore writes in the small one.
Register bits not listed in section 4 read as zero, and so do the TX_MASK,
PH_INIT and PH_INC bits of transmitters that a build lacks. A chirp table word
is stored and read back in full.

4 Register Map
==============

Offsets are byte addresses. Access types are RW (read and write), RO (read
only), WO (write only, reads as zero), W1C (read, write one to clear) and WC
(read, any write clears). Registers marked S are shadowed: software writes and
reads the shadow copy, and the block uses the active copy (5.1).

4.1 Global Registers
--------------------

The global registers are listed in the following table.

.. table:: Global registers

   ====== ================ ====== === ===================================================
   Offset Name             Access S   Description
   ====== ================ ====== === ===================================================
   0x000  ID               RO         [31:16] 0x4657, [15:8] major 1, [7:0] minor 0
   0x004  BUILD            RO         [3:0] NUM_TX, [7:4] MAX_DEV, [15:8] NUM_PROFILES,
                                      [31:16] TABLE_DEPTH
   0x008  CTRL             WO         Commands (4.2)
   0x00C  STATUS           RO         State flags (4.2)
   0x010  COMMIT           WO         Bit 0 set starts a commit (5.2)
   0x014  CFG_ERR          RO         [3:0] failing rule, [11:8] index, [31] failed
   0x018  IRQ_RAW          RO         Latched interrupt events (11)
   0x01C  IRQ_EN           RW         Interrupt enables
   0x020  IRQ_STATUS       W1C        IRQ_RAW AND IRQ_EN, a one clears the IRQ_RAW bit
   0x024  LATE_COUNT       WC         Late events, saturating at 2^32 - 1
   0x028  LATE_CAUSE       W1C        Sticky late causes (8.4)
   0x02C  OVERRUN_COUNT    WC         Dropped frame-start requests, saturating
   0x030  FRAME_STATUS     RO         Frames ended in the current or last run
   0x040  FRAME_CFG        RW     S   [0] SRC_SW, [1] SRC_TRIG, [5:4] LAST_SUBFRAME
   0x044  FRAME_COUNT      RW     S   [31:0] frames per run, 0 is unlimited
   0x048  FRAME_PERIOD     RW     S   [31:0] frame period in ticks, 0 is not periodic
   0x050  TX_TIMING        RW     S   [11:0] TX_LEAD, [27:16] TX_LAG, in cycles
   0x054  RX_TIMING        RW     S   [11:0] RX_LEAD, [27:16] RX_LAG, in cycles
   0x058  ADC_CFG          RW     S   [7:0] ADC_DIV, cycles between samples
   0x060  CSYNC_CFG        RW     S   [1:0] ROLE, [6:4] POSITION, [8] LAST,
                                      [9] AUTO_ROUND, [15:12] ROUNDS
   0x064  FS_LATENCY       RW     S   [15:0] frame-start latency in cycles
   0x068  CSYNC_STATUS     RO         (9.7)
   0x06C  CSYNC_PHI        RO         [8:0] PHI in 1/512 cycle
   0x070  CSYNC_DELAY      RO         [15:0] D in 1/1024 cycle
   0x074  CSYNC_ERR_CNT    WC         Cascade errors, saturating
   0x080  PWR_LAT_PLL      RW     S   [15:0] WAKE_LAT, [31:16] OFF_LAT, in cycles
   0x084  PWR_LAT_TX       RW     S   Same for TX
   0x088  PWR_LAT_RX       RW     S   Same for RX
   0x08C  PWR_LAT_ADC      RW     S   Same for ADC
   0x090  PWR_HOLD         RW     S   [15:0] HOLD_MIN, [31:16] ACK_TIMEOUT, in cycles
   0x094  PWR_IDLE         RW     S   [23:0] DEEP_IDLE_MIN in cycles, [31] DEEP_IDLE_EN
   0x098  PWR_FORCE        RW     S   [3:0] keep the domain requested
   0x09C  PWR_STATUS       RO         (8.5)
   0x0A0  TIME_LO          RO         Time [31:0], latches TIME_HI and TIME_FRAC
   0x0A4  TIME_HI          RO         Latched time [63:32]
   0x0A8  TIME_FRAC        RO         [5:0] latched fraction in 1/64 cycle
   0x0AC  TIME_LOAD_LO     RW     S   Alignment value [31:0]
   0x0B0  TIME_LOAD_HI     RW     S   Alignment value [63:32]
   0x0B4  TS_CFG           RW     S   [0] TS_FRAME_EN, [1] TS_CHIRP_EN, [2] TIME_ALIGN,
                                      [12:8] TS_LEVEL
   0x0B8  TS_STATUS        RO         [4:0] level, [8] overflow, which is IRQ_RAW
                                      bit 10 (TS_OVERFLOW), set and cleared with it
   0x0BC  TS_TIME_LO       RO         Head entry time [31:0]
   0x0C0  TS_TIME_HI       RO         Head entry time [63:32]
   0x0C4  TS_INFO          RO         Head entry information (10.3)
   0x0C8  TS_POP           WO         Any write removes the head entry
   0x0D0  DEEP_IDLE_FLAG   W1C        [0] ENTERED, set at every deep-idle entry (8.6)
   0x0D4  DEEP_IDLE_CNT    WC         Deep-idle entries, saturating (8.6)
   ====== ================ ====== === ===================================================

The reset values of the shadowed registers are listed in the following table.
Every field not listed resets to zero. The reset configuration passes the
commit check.

.. table:: Reset values

   ================ ==================================================
   Register         Reset value
   ================ ==================================================
   FRAME_CFG        SRC_SW 1, SRC_TRIG 0, LAST_SUBFRAME 0
   FRAME_COUNT      1
   ADC_CFG          ADC_DIV 1
   CSYNC_CFG        ROLE single, POSITION 0, LAST 1, ROUNDS 1
   FS_LATENCY       128
   PWR_HOLD         HOLD_MIN 0, ACK_TIMEOUT 0xFFFF
   PWR_IDLE         DEEP_IDLE_MIN 256, DEEP_IDLE_EN 0
   Profile TIMING   IDLE 16, STEPS 16
   SF_RANGE         START 0, LEN 1
   SF_REPEAT        LOOPS 1, BURSTS 1
   IRQ_EN           0
   ================ ==================================================

4.2 Commands and Status
-----------------------

CTRL bits are commands, acted on in the cycle after the ``o_pready`` cycle of
the write. Several bits may be set in one write. They are listed in the
following table.

.. table:: CTRL bits

   === ======= ===============================================================
   Bit Name    Action
   === ======= ===============================================================
   0   START   Software frame-start request, if FRAME_CFG.SRC_SW is set
   1   STOP    End the run after the running or pending frame (6.6)
   2   ABORT   End the run at once (6.6)
   3   ROUND   Start ROUNDS measurement rounds, on the master only (9.5)
   === ======= ===============================================================

The STATUS bits are listed in the following table.

.. table:: STATUS bits

   === ============== =========================================================
   Bit Name           Meaning
   === ============== =========================================================
   0   RUN_ACTIVE     A run is active (6.1)
   1   FRAME_PENDING  A frame-start request was accepted and FT = 0 is ahead
   2   FRAME_ACTIVE   A frame is running (6.1)
   3   STOP_PENDING   STOP was given and the run has not ended, 1 from the
                      second cycle after the command cycle (6.6)
   4   COMMIT_BUSY    A commit check or a swap is pending (5.2)
   5   SWAP_PENDING   The check passed and the swap waits (5.3)
   6   TABLE_BUSY     The table clear or mirror runs (5.4)
   8   ROUND_ACTIVE   A cascade measurement round runs
   === ============== =========================================================

4.3 Sub-Frame Registers
-----------------------

Sub-frame s (0 to 3) has three shadowed registers at 0x100 + 16 x s. Offset
0x10C + 16 x s is unmapped. The registers are listed in the following table.

.. table:: Sub-frame registers

   ====== ============= =================================================
   Offset Name          Fields
   ====== ============= =================================================
   +0x0   SF_RANGE      [15:0] START table index, [31:16] LEN entries
   +0x4   SF_REPEAT     [15:0] LOOPS per burst, [31:16] BURSTS
   +0x8   SF_BURST_IDLE [31:0] idle after every burst, in ticks
   ====== ============= =================================================

4.4 Profile Registers
---------------------

Profile p (0 to 15) has eight shadowed registers at 0x400 + 32 x p. They are
listed in the following table.

.. table:: Profile registers

   ====== ============= =================================================================
   Offset Name          Fields
   ====== ============= =================================================================
   +0x00  PRF_START     [31:0] start word of the ramp (FCW)
   +0x04  PRF_SLOPE     [31:0] signed slope per tick, in 2^-16 FCW units
   +0x08  PRF_TIMING    [15:0] IDLE in ticks, [31:16] STEPS (ramp length) in ticks
   +0x0C  PRF_ADC       [15:0] ADC_START in cycles after the ramp start,
                        [31:16] ADC_COUNT samples (0: no ADC window)
   +0x10  PRF_RET_SLOPE [31:0] unsigned return slope per tick, in whole FCW units
   +0x14  PRF_TX        [3:0] TX_MASK
   +0x18  PRF_PH_INIT   PH_INIT of transmitter t at [8t+5:8t]
   +0x1C  PRF_PH_INC    PH_INC of transmitter t at [8t+5:8t]
   ====== ============= =================================================================

4.5 Chirp Table
---------------

Entry i (0 to TABLE_DEPTH - 1) is the word at 0x800 + 4 x i. It is not
shadowed register by register. Instead the table has an active and a shadow
bank (5.4). The entry fields are listed in the following table.

.. table:: Chirp table entry

   ======= ======== ================================================================
   Bits    Name     Meaning
   ======= ======== ================================================================
   [3:0]   PROFILE  Profile index; bits at and above log2(NUM_PROFILES) are ignored
   [7:4]   TX_EN    Transmitter enables, ANDed with the profile's TX_MASK
   [11:8]  BPM      Binary phase bit per transmitter, adds 32 to the phase code
   [31:12] reserved Stored and read back as written, no effect
   ======= ======== ================================================================

5 Configuration, Commit and Swap
================================

5.1 Shadow and Active Copies
----------------------------

Every register marked S, every profile and every sub-frame register exists
twice. APB writes and reads reach the shadow copy. All units use only the
active copy, which changes only at a swap. A swap copies every shadow register
into the active copy in one cycle and flips the chirp table banks.

5.2 Commit
----------

A write of COMMIT with bit 0 set starts the commit check over the shadow copy.
COMMIT_BUSY is set from the cycle after the write's ``o_pready`` cycle until
the swap is done or the check fails. While it is set, every write to a
shadowed register and every chirp table write ends with ``o_pslverr`` and has
no effect, and so does a write to COMMIT. Table reads and all other registers
are served as usual.

With P the ``o_pready`` cycle of the COMMIT write, the check's verdict is
visible from cycle P + NUM_PROFILES + 6 (CFG_ERR, CFG_ERROR, SWAP_PENDING).
The earliest swap takes place in that cycle, and the new active copy is used
from the next one. COMMIT_BUSY stays set through the swap cycle. CFG_ERR is
cleared when a passing check finishes.

The check applies the rules in the following table, in rule order, to every
profile and every sub-frame up to LAST_SUBFRAME. The first failing rule and its
index are recorded in CFG_ERR, the active copy is left unchanged, CFG_ERROR is
raised and COMMIT_BUSY is cleared. If every rule passes, a swap is pending
(SWAP_PENDING).

.. table:: Commit rules

   ==== ============= ======== ===============================================================
   Rule Name          Index    Passes when
   ==== ============= ======== ===============================================================
   1    STEPS         profile  STEPS >= 16
   2    TX_IDLE       profile  4 x IDLE > TX_LEAD + TX_LAG
   3    RX_IDLE       profile  4 x IDLE > RX_LEAD + RX_LAG
   4    ADC_WINDOW    profile  ADC_START + ADC_COUNT x ADC_DIV <= 4 x STEPS
   5    SF_RANGE      sub-frm  LEN >= 1 and START + LEN <= TABLE_DEPTH
   6    SF_REPEAT     sub-frm  LOOPS >= 1 and BURSTS >= 1
   7    ROLE          0        ROLE is not 3, POSITION < MAX_DEV, POSITION = 0 for single
                               and master, POSITION >= 1 for a slave
   8    FS_LATENCY    0        FS_LATENCY >= 32 x POSITION + 80 + max over domains of
                               (WAKE_LAT + OFF_LAT + 3)
   9    PERIOD        0        FRAME_PERIOD = 0 or 4 x FRAME_PERIOD > 32 + FS_LATENCY
   10   ADC_DIV       0        ADC_DIV >= 1
   ==== ============= ======== ===============================================================

Rules are checked profile by profile (rules 1 to 4 for profile 0, then
profile 1, and so on), then sub-frame by sub-frame (rules 5 and 6), then rules
7 to 10. The recorded rule is the first failure in that order. Rules 1 to 4
apply to every profile 0 to NUM_PROFILES - 1, used or not, and rule 4 applies
even when ADC_COUNT is zero. Rule 8 keeps the frame-start notice at least
64 cycles plus the longest wake lead ahead of FT = 0 on every device, because a
slave's notice may come up to 16 cycles after its FS arrival (9.6). It also
covers OFF_LAT, because a domain released at the end of one frame may have to
power down completely before the next frame can wake it.

5.3 Swap
--------

The swap takes place in the first cycle in which a swap is pending, no frame
is running or pending (6.1) and the table is not busy (5.4). The frame-start
request and the swap are ordered as follows. A request accepted in the same
cycle as the swap plays the new configuration. A request accepted while the
check runs or the swap is pending makes the swap wait for the end of that
frame, so a frame never sees a new value and never plays a half-copied bank.
COMMIT_BUSY stays set through the swap cycle, so a write whose first access
cycle is the swap cycle is still refused, and it is clear from the next
cycle. The CFG_APPLIED event occurs in the swap cycle.
Cascade, power and time-base settings take effect at the swap too, so a
commit made while no frame runs applies at once. On a slave the FS is
accepted in cycle v + 3, in which the device acts on it (9.3), so a swap in
v + 3 plays the new configuration and a swap pending from v + 4 waits for the
end of the frame.

5.4 Chirp Table Banks
---------------------

The chirp table has two banks. APB reads and writes reach the shadow bank,
and the scheduler reads the active bank. A swap flips the banks, and the
mirror engine then copies every entry of the new active bank into the new
shadow bank, so software always edits the table it last committed. The
scheduler has priority on the active bank. While the mirror runs, TABLE_BUSY
is set and APB table accesses wait.

After reset both banks are cleared to zero by the clear engine, which takes
TABLE_DEPTH cycles from the first cycle after reset. TABLE_BUSY is set and
table accesses wait during the clear. Register accesses are served at once
after reset. The mirror takes TABLE_DEPTH + 1 cycles plus one cycle for every
scheduler read that it meets.

6 Frame Sequencing
==================

6.1 Runs and Frames
-------------------

A frame-start request comes from software (CTRL.START with SRC_SW), from a
rising edge of ``i_trigger`` (with SRC_TRIG), from the period timer, or on a
slave from an FS symbol (9). A request is accepted when no frame is running or
pending. Otherwise it is dropped, OVERRUN_COUNT is incremented and
TRIG_OVERRUN is raised. Requests of several sources in one cycle count as one
request, which starts one frame or, when dropped, adds one to OVERRUN_COUNT. A
request from a disabled source is ignored. On a slave only FS symbols start
frames, and software and trigger requests are ignored.

A frame is pending from the cycle after its request is accepted until FT = 0,
and running from FT = 0 until its end at FT = FE (6.4), inclusive.
A request in the cycle after FE is accepted.

A run starts with a request accepted while no run is active, and is active
until at least FRAME_COUNT frames of it have ended (FRAME_COUNT = 0 never ends
it), or it is ended by STOP or ABORT. A swap between the frames of an active
run that sets FRAME_COUNT (not 0) at or below the number of its frames that
have ended ends the run in the cycle after the swap. A request accepted in the
swap cycle belongs to the run and plays the new configuration as its last
frame. RUN_ACTIVE rises two cycles after the first
request is accepted and reads 0 from the FT = FE cycle of the run's last
frame. FRAME_STATUS counts a frame from its FT = FE cycle, holds its value
after the run and returns to 0 in the cycle in which RUN_ACTIVE rises.
RUN_END is raised when a run ends: at FT = FE of its last frame together with
FRAME_END, in the cycle after a swap that ends it, and two cycles after the
command cycle for ABORT and for a STOP that finds no frame running or pending.
A frame that plays outside any run (6.6) changes neither RUN_ACTIVE nor
FRAME_STATUS and raises no RUN_END.

6.2 Frame-Start Latency
-----------------------

On a single device and on the master, the frame of a request accepted in
cycle r starts at FT = 0 in cycle r + 32 + FS_LATENCY, where the 32 cycles are
the guard of one probe slot (9.4). The request cycle r is:

* for CTRL.START, the cycle after the ``o_pready`` cycle of the CTRL write;
* for ``i_trigger``, three cycles after the first cycle in which the pin is
  high after being low, for a pin driven synchronously to ``i_clk``, and three
  or four cycles after the cycle in which an asynchronous pin rises;
* for the period timer, the cycle with PT = 4 x FRAME_PERIOD - (32 +
  FS_LATENCY) (6.5).

``i_trigger`` must stay high for at least two cycles after a rising edge, and
low for at least two cycles before the next one.

On a slave at position k the frame starts at the master-grid instant
T0 + FS_LATENCY (9.6).

6.3 Chirp Order
---------------

A frame plays sub-frames 0 to LAST_SUBFRAME. A sub-frame plays BURSTS bursts,
a burst plays LOOPS loops, and a loop plays the table entries START to
START + LEN - 1 of its sub-frame in order. Chirps are numbered from 0 at the
start of each frame (the chirp index). A chirp is last of its burst when it
is the last entry of the last loop, last of its sub-frame when it is also in
the last burst, and last of the frame when it is also in sub-frame
LAST_SUBFRAME. For chirp n, m(n) is the number of chirps played since the start
of its sub-frame, modulo 64.

Each chirp takes its profile from its table entry. Every profile field named
below (IDLE, STEPS, START, SLOPE, RET_SLOPE, ADC_START, ADC_COUNT, TX_MASK,
PH_INIT, PH_INC) is that of the chirp's own profile.

6.4 Chirp Times
---------------

Chirp n has the start time S(n), the ramp start R(n) and the ramp end E(n),
all frame-timer values:

* S(0) = 0;
* R(n) = S(n) + 4 x IDLE;
* E(n) = R(n) + 4 x STEPS;
* S(n + 1) = E(n) + 4 x BURST_IDLE if chirp n is last of its burst, and
  S(n + 1) = E(n) otherwise, with the BURST_IDLE of chirp n's sub-frame.

The frame ends at FE = E(N - 1) + max(TX_LAG, RX_LAG) for the last chirp
N - 1. FRAME_START is raised at FT = 0 and FRAME_END at FT = FE.

6.5 Period Timer
----------------

When FRAME_PERIOD is not zero, the period timer PT counts cycles from 0 at
FT = 0 of each frame of a run. It issues a frame-start request at
PT = 4 x FRAME_PERIOD - (32 + FS_LATENCY), so that frames start exactly
4 x FRAME_PERIOD cycles apart. If that request is dropped because the frame is
still running, PT keeps counting modulo 4 x FRAME_PERIOD and requests again
one period later. Only a single device or the master has a period timer. The
period timer stops when the run ends, when FRAME_COUNT frames of the run have
reached FT = 0, or when STOP or ABORT is given. It issues no request after the
command cycle, and a request that it issues in the command cycle belongs to
the run that the command ends (6.6). A frame started by software or the
trigger during a periodic run restarts PT at its FT = 0. The period timer runs
only if FRAME_PERIOD was not zero at FT = 0 of the run's last frame. After a
swap between frames the request already scheduled keeps its cycle, and later
requests use the new FRAME_PERIOD and FS_LATENCY.

6.6 STOP and ABORT
------------------

STOP ends the run at the end of the running or pending frame, or at once if
neither exists. ABORT ends the run at once. Both take effect one cycle after
the command cycle. A frame-start request accepted in the command cycle belongs
to the run that STOP or ABORT ends, so START and STOP in one write play one
frame and end the run, and START and ABORT in one write play nothing. Such a
request starts no run, so its frame plays outside any run: RUN_ACTIVE stays
low, FRAME_STATUS keeps its value and RUN_END is raised only if a run was
already active. A request accepted in the cycle after the command cycle starts
a new run. On a slave an FS counts as a request of the cycle in which the
device acts on it (9.3). A pending frame is cancelled
and a running frame stops: from the second cycle after the command cycle
``o_tx_en``, ``o_rx_en``, ``o_adc_win`` and ``o_adc_sample`` are low,
``o_fcw_valid`` stays low and ``o_fcw`` holds its value. In the cycle after
the command cycle the outputs show either the frame's values or the safe ones.
In that cycle the aborted frame may still write timestamps, count late events
and raise power requests, and a request accepted in it makes a pending swap
wait for the end of its frame (5.3), because a pending swap, the 16-cycle
deep-idle count (8.6) and a held request for rounds (9.4) act only from the
second cycle after the command cycle. An aborted frame raises no FRAME_END. A
cancelled pending frame pulses no ``o_fs_strobe``. An ABORT whose command
cycle is at FT = -1 lets the frame start (``o_fs_strobe``, FRAME_START) and
then stops it as a running frame. An ABORT whose command cycle is at
FT = FE - 1 lets the frame end normally at FE, with FRAME_END, FRAME_STATUS,
RUN_END and the rounds of AUTO_ROUND. On a master an FS symbol already
scheduled for launch is still sent, so in a chain ABORT is given to every
device. The one exception is an FS for which ``o_dn_level`` has not risen by
cycle a + 3, where a is the cycle in which a later request is accepted. The
FS of that request then takes its place.

7 Ramp Synthesizer
==================

7.1 Frequency Word
------------------

``o_fcw_valid`` is high for one cycle at every FT = 4t with 0 <= 4t <= E(N - 1)
of a frame, and ``o_fcw`` then carries W(t), the upper 32 bits of the 48-bit
accumulator value A(t), and holds it until the next tick. Between frames
``o_fcw`` holds the last word. After reset ``o_fcw`` is zero.

For tick t inside chirp n (from the end of chirp n - 1 to E(n)), A(t) is:

* for chirp 0 of a frame, A(t) = START x 2^16 for 0 <= 4t <= R(0);
* at 4t = R(n), A(t) = START x 2^16 (the ramp start load);
* for R(n) < 4t <= E(n), A(t) = A(t - 1) + SLOPE, where SLOPE is sign
  extended to 48 bits and the sum is modulo 2^48;
* for E(n - 1) < 4t < R(n) (the return), A(t) steps from A(t - 1) toward
  START x 2^16 by RET_SLOPE x 2^16 and is clamped exactly on it. Values are
  compared as unsigned 48-bit numbers, and a step that would pass the start
  word, including past 0 or 2^48, ends exactly on it.

The word at the ramp end is therefore START + SLOPE x STEPS / 2^16 exactly, as
a 48-bit sum, with no drift from chirp to chirp.

Every update carries a tag for the modulator path on ``o_fcw_start``,
``o_fcw_ramp`` and ``o_fcw_profile``. The tag is driven from flops in the same
cycle as ``o_fcw`` and is valid with ``o_fcw_valid``. Chirp n owns the updates
with E(n - 1) < 4t <= E(n), and chirp 0 those with 0 <= 4t <= E(0). The tag
of the update at FT = 4t of chirp n is listed in the following table.

.. table:: Update tag

   ============= ==========================================================
   Output        Value
   ============= ==========================================================
   o_fcw_start   1 when 4t = R(n), otherwise 0
   o_fcw_ramp    1 when R(n) <= 4t <= E(n), otherwise 0
   o_fcw_profile PROFILE of chirp n's table entry, with the bits at and
                 above log2(NUM_PROFILES) zero
   ============= ==========================================================

The update at FT = 0, the idle updates of chirp 0 and the return updates
therefore have ``o_fcw_start`` and ``o_fcw_ramp`` low. When chirp n is not
last of its burst and chirp n + 1 has IDLE = 1, R(n + 1) = E(n) + 4, so the
two ramps are tagged back to back and only ``o_fcw_start`` marks the second.
In every cycle without ``o_fcw_valid`` the three outputs hold their last
values, between frames and after STOP or ABORT as well.

7.2 Return Timing
-----------------

A return from the end word of chirp n - 1 to the start word of chirp n takes
ceil(Δ / (RET_SLOPE x 2^16)) ticks, where Δ is the distance between the
accumulator at E(n - 1) and START x 2^16. It must end before R(n), that is
within 4 x IDLE - 4 cycles plus any burst idle. Because RET_SLOPE is in whole
FCW units, a full-scale return fits into a 2 us idle. If the accumulator is
not equal to START x 2^16 in the tick before R(n), the load still takes place
and a late event with cause RETURN is counted at FT = R(n).

8 Transmit, Receive and Power
=============================

8.1 Transmitters
----------------

For chirp n the enabled transmitters are TX_EN of the table entry AND
TX_MASK, limited to NUM_TX. An enabled transmitter's ``o_tx_en`` is high for
FT in [R(n) - TX_LEAD, E(n) + TX_LAG).

The phase code of transmitter t for chirp n is

  PH(n, t) = (PH_INIT[t] + ((m(n) x PH_INC[t]) mod 64) + 32 x BPM[t]) mod 64

with PH_INIT and PH_INC from chirp n's profile and BPM from its table entry.
``o_tx_phase`` takes the codes of chirp 0 at FT = 0 and those of chirp n at
FT = E(n - 1) + TX_LAG, whether or not chirp n - 1 enabled a transmitter. Rule 2 makes every transmitter low at that time, so a
phase code changes only while its transmitter is disabled.

8.2 Receiver and ADC
--------------------

When ADC_COUNT is not zero, with A_ON = R(n) + ADC_START and
A_OFF = A_ON + ADC_COUNT x ADC_DIV:

* ``o_adc_win`` is high for FT in [A_ON, A_OFF);
* ``o_adc_sample`` is high at FT = A_ON + k x ADC_DIV for k = 0 to
  ADC_COUNT - 1 (continuously high while the window is open when ADC_DIV = 1);
* ``o_rx_en`` is high for FT in [A_ON - RX_LEAD, A_OFF + RX_LAG).

8.3 Domain Gating
-----------------

Every output is gated by its domain's settled state (8.5): TX for
``o_tx_en``, RX for ``o_rx_en``, and ADC for ``o_adc_win`` and
``o_adc_sample``. An output rises at its time only if its domain is settled
in the cycle before; otherwise it stays low for the whole window of that chirp
and one late event is counted at the rise time (one per chirp and domain, and
for TX only when the chirp enables a transmitter). An output is low in every
cycle in which its domain is not settled (PWR_STATUS.SETTLED of that cycle is
0), its rise cycle included, and stays low from then until the end of that
chirp's window. Only a rise suppressed because the domain was not settled in
the cycle before counts a late event. The PLL is checked at FT = S(n): if it
is not settled in the cycle before, a late event with cause PLL is counted,
and the ramp still runs. No transmitter is ever enabled while its domain is not
settled.

8.4 Late Events
---------------

Each late event increments LATE_COUNT by one, sets its cause in LATE_CAUSE
and raises LATE. Several late events in one cycle each count. The causes are
listed in the following table.

.. table:: Late causes

   === ========= ==============================================================
   Bit Cause     Event
   === ========= ==============================================================
   0   DESC      The next chirp was not resolved by its start
   1   RETURN    The return had not reached the start word at R(n)
   2   PLL       PLL not settled at S(n)
   3   TX        TX not settled at a transmitter rise
   4   RX        RX not settled at the LNA enable rise
   5   ADC       ADC not settled at the window open
   === ========= ==============================================================

A configuration that passes the commit check never has a DESC late event. If
descriptor n has not been accepted by the ramp and event units by
FT = S(n) - 2, the DESC event and a flush are raised at FT = S(n) - 1. Chirp
n does not start, no FRAME_END is raised, and the run ends as on ABORT, so no
output is left on.

8.5 Power Domains
-----------------

The PLL, TX, RX and ADC domains each have a request ``o_pwr_req[d]``, an
acknowledge ``i_pwr_ack[d]`` and the programmed WAKE_LAT and OFF_LAT. The
power controller raises the acknowledge at most WAKE_LAT cycles after the
request rises and lowers it at most OFF_LAT cycles after the request falls.
The acknowledge passes a two-flop synchronizer, so the synchronized
acknowledge in cycle c is the pin level at the end of cycle c - 2.

A domain is off, waking or settled. It is settled in a cycle in which its
request is high and its synchronized acknowledge was high in the cycle
before. The settled state thus follows the synchronized acknowledge by one
cycle, so that the output gates of 8.3 read only the second synchronizer
stage. A request rises only in the cycle after one in which the synchronized
acknowledge is low, so an acknowledge left over from the previous release is
never taken as settled. If the synchronized acknowledge falls in cycle c
while the request is high, the domain is not settled from cycle c + 1 until
the cycle after the acknowledge rises again.

The use windows of chirp n are listed in the following table. Times are
those of 6.4, 8.1 and 8.2.

.. table:: Use windows

   ====== ================================= ================================
   Domain Window                            Used when
   ====== ================================= ================================
   PLL    [S(n), E(n))                      Always
   TX     [R(n) - TX_LEAD, E(n) + TX_LAG)   Any transmitter is enabled
   RX     [A_ON - RX_LEAD, A_OFF + RX_LAG)  ADC_COUNT is not zero
   ADC    [A_ON, A_OFF)                     ADC_COUNT is not zero
   ====== ================================= ================================

The uses of a domain are joined into intervals. A use that starts less than
K = WAKE_LAT + OFF_LAT + HOLD_MIN + 7 cycles after the end of the previous
use of the same domain joins that use's interval, and the domain is kept on
through the gap. For an interval [u, e) the cycles are listed in the
following table, for a controller that acknowledges exactly WAKE_LAT cycles
after the request.

.. table:: Interval timing

   ============================== =================================
   Event                          Cycle
   ============================== =================================
   Request rises                  FT = u - WAKE_LAT - 4
   Synchronized acknowledge rises FT = u - 2
   Domain settled                 FT = u - 1
   Request falls (release)        FT = e
   Earliest next request          FT = e + OFF_LAT + 3
   ============================== =================================

The K rule makes the next request of a released domain rise no earlier than
FT = e + OFF_LAT + HOLD_MIN + 3, so it never waits for the acknowledge of a
controller that meets OFF_LAT, and the domain stays off for at least HOLD_MIN
cycles. A request is never high more than WAKE_LAT + 4 cycles before the
start of its interval, except under PWR_FORCE or while a domain is kept on
as described below. If the synchronized acknowledge is still high at the
rise time (a controller slower than OFF_LAT), the request rises one cycle
after it is first seen low, and the domain's outputs are suppressed and
reported late (8.3) until it settles.

The sequencer learns the uses from the scheduler's look-ahead cursor, which
walks the chirp sequence from the frame-start notice, ahead of play. The
cursor resolves chirp 0 within 32 cycles of the notice, and rule 8 makes the
notice come at least max(WAKE_LAT + OFF_LAT + 3) + 64 cycles before FT = 0 on
every device. The first requests of a frame therefore rise on time, even for
a domain that was released at the end of the previous frame. The cursor is held so that it runs
LOOK = max(WAKE_LAT + OFF_LAT) + HOLD_MIN + 23 cycles ahead of FT. Up to four
intervals per domain that have not yet started are stored. A use that finds
four stored intervals joins the last of them, so the domain is kept on
through that gap rather than miss a later wake.

A release at FT = e needs the cursor to have passed e + K. Near the frame
start with a large OFF_LAT or HOLD_MIN it may not have, and the domain is
then kept on and released in the first later cycle t in which no use is
known to start before t + K. A domain with nothing left in the frame is
released at the end of its last use.

PWR_FORCE bit d raises the request of domain d as soon as the synchronized
acknowledge is low and keeps it high while the bit is set. When the bit is
cleared, the domain is released in the first cycle in which it has no use
within K cycles.

On ABORT, and on a DESC late event, every domain that is not forced is
released and its stored intervals are dropped. The requests are low from the
second cycle after the command cycle, as the outputs in 6.6.

ACK_TIMEOUT is counted from the first cycle in which the request is high, or
from the cycle in which the synchronized acknowledge falls while the request
is high. If
the synchronized acknowledge is still low ACK_TIMEOUT cycles later, the
domain's error bit is set from the next cycle and PWR_ERROR is raised once.
The error bit stays set until the synchronized acknowledge rises or the
request falls. ACK_TIMEOUT = 0 turns the check off. The domain's outputs stay
off while it is not settled.

The PWR_STATUS fields are listed in the following table. Every field is live.

.. table:: PWR_STATUS

   ======= ========= ==============================================
   Bits    Name      Meaning
   ======= ========= ==============================================
   [3:0]   REQ       ``o_pwr_req``
   [7:4]   ACK       Synchronized acknowledges
   [11:8]  SETTLED   Settled domains
   [15:12] ERROR     Acknowledge missing past ACK_TIMEOUT
   ======= ========= ==============================================

8.6 Deep Idle
-------------

With DEEP_IDLE_EN set, the block enters deep idle when the following
conditions have held in each of 16 consecutive cycles:

* no frame is pending or running and no measurement round runs;
* every domain is off, with its synchronized acknowledge low and its
  PWR_FORCE bit clear;
* the period timer's next request is more than DEEP_IDLE_MIN + 1 cycles
  away, or no request is scheduled;
* no wake event (below) occurred.

A run may stay active in deep idle, so a periodic run sleeps between frames.
``o_deep_idle`` is high from the cycle after the sixteenth. The 16 cycles let
the units finish the work that follows a frame end, such as an automatic
round.

Deep idle ends on any of the following wake events:

* ``i_psel`` high;
* a rising edge of the synchronized ``i_trigger``, two cycles after the pin
  rises, whether or not SRC_TRIG is set;
* an edge seen by the upstream symbol receiver;
* a frame-start notice, a pending or running frame or a round;
* DEEP_IDLE_EN cleared or a PWR_FORCE bit set.

``o_deep_idle`` is low from the cycle after the wake event. The period timer
ends deep idle on its own, so that ``o_deep_idle`` is low from the cycle
DEEP_IDLE_MIN cycles before the timer's request (6.5). A DEEP_IDLE_MIN changed
by a swap is used from the second cycle after the swap, one cycle after the
rest of the active copy (5.2).

The clocking in deep idle is listed in the following table. The units keep
their state and every output holds its value.

.. table:: Deep idle clocking

   ================= ======================================== ========================================
   Unit              Clocked                                  Stopped
   ================= ======================================== ========================================
   Configuration     Everything, APB accesses are served
   Scheduler         FT, period timer, trigger edge,          Resolver and look-ahead cursor
                     frame-start notice
   Ramp, TX and RX                                            Everything
   Cascade           Upstream symbol receiver, FS decode      Probe and round logic
                     and forwarding, frame-start timing
   Time base         Everything
   Power sequencer   Everything
   ================= ======================================== ========================================

The upstream symbol receiver is never stopped, because a slave must time the
first edge of an FS that ends its deep idle. Outside deep idle every unit is
clocked. A frame becomes pending no earlier than the cycle after its request,
and every request source ends deep idle by then (the APB access for
CTRL.START, the synchronized trigger edge, the period timer DEEP_IDLE_MIN
cycles ahead, and the first edge of an FS on a slave). Every unit is
therefore clocked whenever a frame is pending or running or a round runs.

Because ``i_psel`` is a wake event, a register read never finds the block in
deep idle. Software sees the entries instead, in the registers listed in the
following table.

.. table:: Deep-idle record

   ============== ====== ====== =============================================
   Register       Bits   Access Content
   ============== ====== ====== =============================================
   DEEP_IDLE_FLAG [0]    W1C    ENTERED, set at every entry
   DEEP_IDLE_CNT  [31:0] WC     Count of entries, saturating at 2^32 - 1
   ============== ====== ====== =============================================

An entry is the first cycle in which ``o_deep_idle`` is high. ENTERED is set
and DEEP_IDLE_CNT is incremented from the cycle after the entry. A read of
either register ends deep idle like any other access and returns the value of
its first access cycle, so it already shows the entry that it ends. An entry
in the cycle of a clear is kept (12). That case cannot be provoked over APB,
because no entry follows a cycle with ``i_psel`` high. A clear therefore
removes every entry up to the write's setup cycle and none after it.

9 Cascade Synchronization
=========================

9.1 Chain
---------

All devices of a chain share the 40 MHz reference, so their clocks have one
frequency and fixed unknown phases. Device k (POSITION k, master k = 0)
drives the down wire to device k + 1 through its PHY launch delay line and
samples the echo wire from device k + 1. Device k + 1 samples the down wire
and, while it asserts ``o_up_echo_en``, its PHY loops the down wire back onto
the echo wire. The wires of one hop are listed in the following table.

.. table:: Hop wires

   ============ ============== ============== ====================================
   Wire         Driven by      Sampled by     Ports
   ============ ============== ============== ====================================
   Down wire    Device k       Device k + 1   ``o_dn_level``, ``o_dn_code`` on k,
                                              ``i_up_therm`` on k + 1
   Echo wire    PHY of k + 1   Device k       ``o_up_echo_en`` on k + 1,
                                              ``i_dn_therm`` on k
   ============ ============== ============== ====================================

CSYNC_CFG.ROLE selects what a device does on the link, as listed in the
following table. A device with CSYNC_CFG.LAST set has no downstream device.
Apart from the rest of a round that started with LAST clear (9.4), it never
drives ``o_dn_level`` (the output stays low), forwards no symbol, launches no
probe and keeps DELAY_VALID low. The commit check (rule 7)
requires POSITION 0 on a single device and on the master, and 1 to
MAX_DEV - 1 on a slave.

.. table:: Roles

   ====== ============================ =========================== ======================
   Role   Frame starts from            Upstream wire               Downstream wire
   ====== ============================ =========================== ======================
   Single Software, trigger, period    Ignored                     Idle (low)
   Master Software, trigger, period    Ignored                     FS, ROUND, probes
   Slave  FS symbols only              Symbols decoded, echo       FS, ROUND, probes
                                       enabled in rounds           forwarded (not LAST)
   ====== ============================ =========================== ======================

A slave ignores ``i_start_req``. A single device ignores CTRL.ROUND, and a
single device and a master ignore ``i_up_therm`` (no link activity is
reported).

9.2 PHY Timing and Launches
---------------------------

The PHY constants are listed in the following table.

.. table:: PHY constants

   ============== =========== ======================================================
   Constant       Value       Meaning
   ============== =========== ======================================================
   PHY_TX_LAT     2 cycles    ``o_dn_level`` change to the pin transition
   PHY_RX_LAT     2 cycles    Sample instant to the vector at the sampler port
   PHY_LOOP       128/512 T   Loopback delay from the down pin to the echo pin
   HOP_CYCLES     32 cycles   Master-grid distance between neighbouring devices
   ============== =========== ======================================================

Times inside a device are counted in its own clock. The local time 512c + f
(in 1/512 cycle) names the instant t(c) + f x T/512, where t(c) is the clock
edge that starts cycle c.

A change of ``o_dn_level`` that appears at the clock edge starting cycle c,
with ``o_dn_code`` = x in cycle c, reaches the pin at t(c) + PHY_TX_LAT x T +
x x T/64, that is at local time 512(c + 2) + 8x. Bit j of a sampler vector
presented in cycle c is the wire level at t(c) - PHY_RX_LAT x T + j x T/8
(local time 512(c - 2) + 64j), for j = 0 to 7. The loopback is modelled
outside the block and adds PHY_LOOP to the echo path. It is closed from the
clock edge that starts the first cycle with ``o_up_echo_en`` high until the
edge that ends the last such cycle.

Every launch on the down wire is aimed at a master-grid instant at the
downstream device (9.5). A launch of device k for the master-grid instant g
(a local cycle number of device k, 9.5) with sweep s taps and rounding offset
rho is formed as the value

  V = 1024 x g + 2 x PHI - D + 16 x s + rho   (in 1/1024 cycle)

  Q = floor(V / 16)                           (in 1/64 cycle)

``o_dn_level`` rises in cycle floor(Q / 64) - PHY_TX_LAT with ``o_dn_code``
= Q mod 64, and falls with the same code exactly W cycles later, where W is
the symbol width. The code is held from the rise through the fall. ROUND and
FS launches use s = 0 and rho = 8, so Q is V rounded to the nearest 1/64
cycle. Probe launches use the sweep and dither of 9.4. Because the cycle and
the code are both taken from Q, a value that rounds up to a whole cycle
becomes code 0 in the next cycle. On the master PHI is 0.

9.3 Symbols
-----------

Symbols are high pulses whose width names them, as listed in the following
table. A width is accepted within half a cycle of nominal, limits included.

.. table:: Symbols

   ====== ============= ============== ==========================================
   Symbol Width         Accepted W     Use
   ====== ============= ============== ==========================================
   PROBE  2 cycles      768 to 1280    Probe slot of a round (9.4)
   ROUND  4 cycles      1792 to 2304   Start of a measurement round (9.4)
   FS     6 cycles      2816 to 3328   Frame start (9.6)
   ====== ============= ============== ==========================================

The upstream wire is specified for what an upstream device of this
specification sends, with its spacing, and for the faults handled in this
section and 9.5, and not for other input (for example an FS a few cycles after
a ROUND).

The receiver follows bit 7 of the sampler vectors. A rising edge lies in the
vector of cycle c when bit 7 of the vector of cycle c - 1 is 0 and bit 7 of
the vector of cycle c is 1. With n ones in that vector, its edge reading is

  E = 512(c - PHY_RX_LAT) + 64(8 - n) - 32   (local time in 1/512 cycle)

which is the centre of the sampler bin that holds the edge. A falling edge is
found the same way with bit 7 going from 1 to 0, and n is then the number of
zeros. Counting bits rather than searching for the transition keeps a
bubble from moving an edge by more than one bin. Activity inside one vector
that leaves bit 7 unchanged makes no edge. A pulse is the pair of a rising
edge and the next falling edge, and its width is W = E_fall - E_rise. A pulse
whose width is outside every range of the table is a symbol error.

The vector holding the falling edge of a pulse is presented in cycle v. The
device acts on the symbol in cycle v + 3, and pulses ``o_fs_notice`` and
``o_error`` for that symbol in cycle v + 5. On a slave ``o_link_activity`` is
high in cycle c + 2 for every rising edge in the vector of cycle c.

A pulse is judged before its falling edge once no falling edge could give an
accepted width. Let the vector holding the rising edge be presented in cycle
c with n ones, and let d be the first cycle after c with 512(d - c) + 64n >
3328, which is c + 6 for n >= 5 and c + 7 for n <= 4. A falling edge in the
vector of cycle d + 1 or later would give a width above 3328. If bit 7 of the
vector of cycle d is still 1, the pulse is a stuck pulse and a symbol error.
The device acts on it in cycle d + 3 and pulses ``o_error`` in cycle d + 5,
once. The receiver then ignores the wire until bit 7 returns to 0, so the
falling edge of a stuck pulse makes no symbol and no error, and the next
rising edge starts a new pulse. A pulse that falls in the vector of cycle d or
earlier is judged at its falling edge.

A wire that is high in the vector of the first cycle after reset (10.1),
cycle r, is taken as a pulse whose rising edge lies in that vector with n = 8,
so d = r + 6. It makes no link activity and no symbol when it falls. If bit 7
of the vector of cycle r + 6 is still 1, it is a stuck pulse as above, acted
on in cycle r + 9. A wire held high from power-up is therefore reported once
and then ignored until it falls.

On a slave a stuck pulse on the upstream wire raises CSYNC_ERROR whether or
not a round runs. A stuck pulse on the echo wire counts only on a device with
a downstream side, and only when a round takes it. A round takes the events
that the device acts on from the cycle after ROUND_ACTIVE rises (s + 2 on the
master, v + 5 of the ROUND on a slave, 9.4) through cycle g_R + 2111, the last
cycle before the round end. A stuck pulse that a round takes also fails its
side (9.5), so the round raises its own error in cycle g_R + 2112. The stuck
error itself comes in cycle d + 5, which is the round-end cycle when d + 3 =
g_R + 2110 and the cycle after it when d + 3 = g_R + 2111.

On the master the rounds of one request run back to back with ROUND_ACTIVE
high, and the 64 cycles from g_R + 2112 to R0(i + 1) - 1 between two of them
belong to the next round. A stuck echo pulse acted on there counts at once
and fails the next round, as does any other echo pulse there. After the last
round no round takes an echo pulse.

9.4 Rounds
----------

A measurement round sends 64 probes down every hop of the chain and measures
each hop in both directions. The master starts ROUNDS rounds back to back on
CTRL.ROUND and, with AUTO_ROUND set, after every frame end (FT = FE). A
request for rounds made while a frame is pending or running, or while rounds
run, is held and acted on in the first cycle s in which no frame is pending or
running, no frame-start request is accepted, no round runs and no FS launch is
scheduled or on the down wire. A request held over the last round of the
master is therefore acted on in its round-end cycle, s = g_R + 2112. After
the FS of a request accepted in cycle r, s is no earlier than the first cycle
in which ``o_dn_level`` is low again, r + 68 + floor((8 - D) / 1024), so the
ROUND rises at least 56 cycles after the FS falls. The rounds of a request
keep the ROLE, LAST and ROUNDS that the active copy held in cycle s, and a
round on a slave those of cycle v + 3 of its ROUND, so a swap while rounds
run changes none of them. A request is made only while the active copy
has ROLE master and ROUNDS not 0, and a held request is dropped in cycle s
if the active copy of that cycle has another ROLE or ROUNDS = 0, so ROUNDS =
0 starts no round. Round i (from 0) of the
master has the reference instant R0(i) = s + 32 + 2176 x i. A slave starts a
round when it decodes a ROUND while no round runs and no frame is pending or
running on it. Its reference instant g_R is the ROUND's arrival snapped to the
master grid as for an FS (9.6), and lies 32k cycles after R0(i) on device k. A
ROUND decoded on a slave while a frame is pending or running is ignored, is
not forwarded and raises CSYNC_ERROR.

The events of a round on device k are listed in the following table,
relative to g_R (R0(i) on the master). Probe j is numbered 0 to 63.

.. table:: Round timing

   ============================== ============================== ===================
   Event                          Master-grid instant            Wire
   ============================== ============================== ===================
   ROUND arrives (slave)          g_R                            Upstream
   ROUND launched (not LAST)      for g_R + 32 downstream        Downstream
   Upstream probe j arrives       B + 32(j + 1), see 9.5         Upstream
   Probe j launched (not LAST)    for g_R + 32(j + 2) + sweep    Downstream
   Round end, commit              g_R + 2112                     None
   Next ROUND arrives             g_R + 2176                     Upstream
   ============================== ============================== ===================

In probe slot j the probe is launched with sweep s = j mod 8 taps and
rounding offset rho (9.2). With i = floor(j / 8), rho is 2i + 1 for even i
and 2i for odd i, which gives the offsets 1, 2, 5, 6, 9, 10, 13 and 14. The
sweep steps the probe through the eight 1/64-cycle taps of one sampler bin,
and the offset dithers the rounding of the launch over eight sub-tap steps.
Every (s, i) pair is used exactly once in a round. Both edges of every
probe are timed, so a round gives 128 samples on each side of a device.

Over a round the launches average to the aimed instant 1024g + 2 x PHI - D
exactly when 2 x PHI - D is even. When it is odd, eight offsets cannot
average to it, and the mean launch lies 1/1024 cycle early for
(2 x PHI - D) mod 4 = 1 and 1/1024 cycle late for (2 x PHI - D) mod 4 = 3.
The error has zero mean over the hops of a chain. Note that odd offsets
alone (2i + 1 for every i) would put every odd value 1/1024 cycle late.

A slave asserts ``o_up_echo_en`` from cycle v + 4 after its ROUND (9.3). A
master with LAST set launches nothing but still runs the round timing and
raises CSYNC_DONE at every round end. ROUND_ACTIVE is high on the master from
s + 1, and on a slave from cycle v + 4. ``o_done``, and ``o_error`` for a
failed round, pulse in cycle g_R + 2112. ROUND_ACTIVE is low from the
round-end cycle (of the last round on the master), ``o_up_echo_en`` from the
cycle after it. Both are low from the cycle after the abort cycle (v + 3 of
the FS on a slave, r on the master). On the master a dropped request of cycle
r pulses the overrun in cycle r + 1.

A frame-start request accepted on the master, or an FS decoded on a slave,
aborts the round at once. Every device drops its partial sums, its error
flags, the rest of its rounds and any held request for rounds when it sees the
FS, commits nothing and raises neither CSYNC_DONE nor CSYNC_ERROR for the
aborted round. A probe pulse already on the wire completes. A frame-start
request accepted on the master, or an FS acted on by a slave, in the round-end
cycle g_R + 2112 lets that round commit and raise CSYNC_DONE, and only the
rounds after it are dropped. A ROUND given in the same CTRL write as an
accepted START is dropped with the held requests. The master's FS rises on the
down wire at least 54 cycles after the request, more than one probe slot after
the last probe it may have launched.

9.5 Estimates
-------------

PHI is the position of the master's clock edges in the device's own time:
every master clock edge lies PHI/512 cycle after a local clock edge. It is
kept in 1/512 cycle and is zero on the master. The master-grid instant g of
device k is the local time 512g + PHI. D is the one-way delay of the
downstream hop, from the down pin of device k to the sampler of device k + 1,
kept in 1/1024 cycle. A device launches every symbol D before the
master-grid instant at which it is to arrive (9.2), so with exact estimates
an FS or ROUND that the master launches for T0 + 32 reaches device k at
T0 + 32k. Each device numbers master-grid instants by its own cycles, so an
instant written T0 + x on device k is the one x cycles after T0.

The upstream side (slave only) forms PHI. Let B be floor(E/512) for the
rising edge reading E of the ROUND that started the round. The nominal
position of slot j is the local time N(j) = 512(B + 32(j + 1)). A PROBE
belongs to slot j when its rising edge reading lies in
[N(j) - 8192, N(j) + 8192). For the probe of slot j with readings E_rise and
E_fall the samples are

  s_rise = E_rise - N(j) - 8(j mod 8)

  s_fall = E_fall - 1024 - N(j) - 8(j mod 8)

as signed values in 1/512 cycle. Because they are measured from a fixed
slot position rather than wrapped into one cycle, readings that fall on both
sides of a clock edge average correctly. Then

  PHI = R(sum of the 128 samples) mod 512

where R(x) is x/128 rounded to the nearest integer, with a tie (x mod 128
= 64) going to the even integer. Every reading is the centre of a sampler
bin and the sweep uses every tap equally often, so the samples of a round
always add up to a multiple of 64 on either side. A tie therefore occurs in
about half the rounds, and rounding it up would put every hop 1/2048 cycle
late on average.

The downstream side (master and slave, not LAST) forms D. The probe of slot j
is launched at local time 8Q(j) (9.2). An echo PROBE belongs to slot j when
its rising edge reading E' satisfies 0 <= E' - 8Q(j) < 6144, that is
within 12 cycles of the launch. Its samples are

  t_rise = E'_rise - 8Q(j) - 128

  t_fall = E'_fall - 1024 - 8Q(j) - 128

and D = R(sum of the 128 samples), with a negative result taken as 0. The
samples are in 1/512 cycle and D is kept in 1/1024 cycle, so D is (mean
round trip - PHY_LOOP) / 2 and the halving is exact. The echo window bounds
D below 6144.

A side fails the round on any of the following, and sets its error flag:

* a slot without a PROBE (missing pulse);
* a second PROBE in one slot (duplicate pulse);
* a symbol error, or a ROUND, on that side's wire during the round;
* for the upstream side, a pulse outside every slot window during the round;
* for the downstream side, an echo pulse that belongs to no slot.

At the round end each side that has no error commits its estimate, and its
valid flag (PHI_VALID, DELAY_VALID) is set. A side with an error keeps its
previous estimate and valid flag. The error flags of the round are copied to
ERR_UP and ERR_DN, and if either is set CSYNC_ERROR is raised once. The new
estimates are visible in the cycle of the round end, g_R + 2112, and are used
by the launches of the next round and by the next frame start. Since a round
never overlaps a frame (9.4, 9.6), the estimates never change inside a
running frame. After reset PHI and D are 0 and both flags are clear. The
estimates are kept across a swap.

A cold chain settles in one round per device, because device k + 1 measures
against the launches of device k. A chain of N devices needs ROUNDS >= N.

9.6 Frame Start in a Chain
--------------------------

On a single device and on the master, a frame-start request accepted in
cycle r gives the reference instant T0 = r + 32. The block pulses
``o_fs_notice`` in cycle r + 1 with ``o_fs_lead`` = 32 + FS_LATENCY - 1,
``o_fs_strobe`` is high in cycle T0 + FS_LATENCY and ``o_fs_code`` is 0. The
32-cycle guard of one probe slot lets the last probe and its echo clear the
link. A master without LAST launches FS for the master-grid instant T0 + 32
at device 1.

A slave at POSITION k decodes the FS that reaches it at the master-grid
instant g_A = T0 + 32k. From the rising edge reading E of the FS it takes

  g_A = floor((E - PHI + 256) / 512)

which is the master-grid instant nearest to the reading. Without LAST it
forwards FS for the instant g_A + 32 at device k + 1. The local frame start
is the instant 512(g_A + FS_LATENCY - 32k) + PHI, rounded to 1/64 cycle. Let
p be PHI/8 rounded to the nearest integer, from 0 to 64, with a tie (PHI mod
8 = 4) going to the even integer. Then:

* ``o_fs_strobe`` is high in cycle S = g_A + FS_LATENCY - 32k + floor(p / 64);
* ``o_fs_code`` = p mod 64 in that cycle.

The frame therefore starts at the strobe edge plus ``o_fs_code`` x T/64 on
every device, at the master-grid instant T0 + FS_LATENCY. A fraction that
rounds up to 64/64 becomes code 0 one cycle later and is never code 0 in the
same cycle. ``o_fs_code`` holds its value until the next strobe. The slave
pulses ``o_fs_notice`` in cycle n = v + 5 (9.3), with ``o_fs_lead`` = S - n,
and ``o_fs_pending`` is high in cycle n. The notice comes at most 16 cycles
after g_A, so the lead on a slave is at least FS_LATENCY - 32k - 16.

An FS decoded on a slave while a frame is pending or running is ignored and
not forwarded. It pulses ``o_overrun`` (OVERRUN_COUNT, TRIG_OVERRUN) and
``o_error`` (CSYNC_ERROR). A malformed pulse outside a round is ignored and
raises CSYNC_ERROR. A PROBE outside a round is ignored without an error.

With the chain conditions of the chain model (hop delays of 0.5 ns to 6 ns,
30 ps rms jitter on every edge, up to 50 ps forward-to-return asymmetry),
after ROUNDS >= N rounds every device starts its frame within 250 ps of the
master. The frame-start error of device k has the parts listed in the
following table, where a_h is the return delay minus the forward delay of
hop h.

.. table:: Frame-start error of device k

   ============= ==================================== ====================================
   Part          Size                                 Cause
   ============= ==================================== ====================================
   Asymmetry     -(a_0 + ... + a_(k-1)) / 2           D is the mean of the two directions
                                                      of a hop, not its forward delay
   Hop noise     about 7 ps rms per hop above k,      Jitter and sampler bins in the last
                 adding to 18 ps rms at k = 7         round of every hop above k
   Code          within 1/128 cycle (13 ps),          1/64-cycle step of ``o_fs_code``
                 7.5 ps rms
   ============= ==================================== ====================================

The asymmetry part is inherent in a round-trip measurement. Each hop
launches a_h/2 early for positive and late for negative asymmetry, and every
device below it inherits the shift. With 50 ps on every hop of an
eight-device chain it is 175 ps at device 7. The rounding of PHI, D, the
probe launches and the code has no mean error (9.4 to 9.6), so the other
parts have zero mean and the error is the same for either sign of the
asymmetry, mirrored about zero.

9.7 Status
----------

The cascade status registers are listed in the following table.

.. table:: Cascade status

   ============= ======== ===============================================================
   Register      Bits     Content
   ============= ======== ===============================================================
   CSYNC_STATUS  [0]      PHI_VALID, 1 on the master, 0 on a single device
                 [1]      DELAY_VALID, 0 on a single device and with LAST set
                 [2]      ROUND_ACTIVE (9.4)
                 [3]      ERR_UP, upstream error in the last completed round
                 [4]      ERR_DN, downstream error in the last completed round
   CSYNC_PHI     [8:0]    PHI in 1/512 cycle, 0 on a single device and on the master
   CSYNC_DELAY   [15:0]   D in 1/1024 cycle
   CSYNC_ERR_CNT [31:0]   Count of cascade errors, saturating
   ============= ======== ===============================================================

CSYNC_DONE is raised at the end of every round that was not aborted.
``o_error`` pulses for a round that ended with ERR_UP or ERR_DN, for a
malformed pulse outside a round, for a stuck pulse (9.3), and for an FS or
ROUND rejected because a frame is pending or running. Errors in one cycle give
one pulse and one CSYNC_ERROR event, and CSYNC_ERR_CNT adds the number of
them. Up to three can meet in a cycle: an error of the upstream wire (a
rejected FS or ROUND, a malformed or stuck pulse), a stuck echo pulse and a
failed round end.

9.8 Clocking and Deep Idle
--------------------------

The upstream symbol receiver, the FS decode, the frame-start timing, the
launch stage and FS forwarding run on ``i_clk`` and are never gated, so a
slave in deep idle sees the first edge of an FS. The round logic (slot
timing, probe launches, the echo receiver, the sums and the estimates) runs
on a clock gated by ``i_cen_round``. The gate is held open during reset. A
ROUND that reaches a slave in deep idle raises ``o_link_activity`` at its
rising edge and ``o_round_active`` in cycle v + 4. ``i_cen_round`` must be
high from 16 cycles after ``o_round_active`` rises until it falls.

10 Time Base
============

10.1 Time
---------

The time is a 64-bit cycle count with a 6-bit fraction in 1/64 cycle. It is
zero in the first cycle after reset and advances by one every cycle. Reading TIME_LO returns the
time's low word in the first access cycle and latches the high word and the
fraction of that cycle into TIME_HI and TIME_FRAC.

10.2 Alignment
--------------

With TIME_ALIGN set, the time is aligned at every frame start so that it
equals TIME_LOAD at the frame-start instant. The instant lies ``o_fs_code`` /
64 of a cycle after the strobe edge, so in the strobe cycle the time is
TIME_LOAD with fraction 0 when the code is 0, and TIME_LOAD - 1 with fraction
64 - code otherwise. It advances by one every cycle from there, so all devices
of a chain read the master's time.

10.3 Timestamps
---------------

With TS_FRAME_EN set a timestamp is written at FT = 0 of every frame, and with
TS_CHIRP_EN set at FT = S(n) of every chirp. A timestamp holds the time of
that cycle and an information word laid out in the following table.

.. table:: TS_INFO

   ======= ============ =======================================================
   Bits    Name         Meaning
   ======= ============ =======================================================
   [5:0]   FRAC         Fraction of the time
   [7:6]   TYPE         0 frame start, 1 chirp start
   [15:8]  FRAME        Frame number in the run, modulo 256
   [31:16] CHIRP        Chirp index, modulo 65536 (0 for a frame start)
   ======= ============ =======================================================

Timestamps enter a FIFO of TS_DEPTH entries. TS_TIME_LO, TS_TIME_HI and
TS_INFO show the oldest entry (zero when empty), and a write to TS_POP removes
it. An entry written in cycle c is visible from cycle c + 1. The frame start
and the start of chirp 0 fall in one cycle. With both enables set, the frame
start entry is written in that cycle and the chirp entry one cycle later,
with the time of the frame-start cycle, and its full check is made in the
later cycle. With TS_CHIRP_EN alone, the chirp 0 entry is written in the
frame-start cycle. FRAME is 0 for the first frame of a run and for a frame
that plays outside any run (6.6). A pop in the cycle
of a push into a full FIFO frees the slot, and the push is kept. A pop of an
empty FIFO in the cycle of a push removes nothing and does not count as a pop
for TS_LEVEL. A timestamp that finds the FIFO full is dropped, the overflow
flag is set and TS_OVERFLOW is raised. TS_LEVEL is raised by a push without a
pop that brings the level to TS_LEVEL (not zero). A write to TS_POP removes
the head entry in the cycle after the write's ``o_pready`` cycle.

11 Interrupts
=============

Each event sets its bit in IRQ_RAW from the cycle after the event.
``o_irq`` is high in exactly the cycles in which a bit of IRQ_RAW AND IRQ_EN
is set. Writing a one to an IRQ_STATUS bit clears the IRQ_RAW bit, and an
event in the same cycle as the clear sets it again. The sources and the cycle
of each event are listed in the following table, with P the ``o_pready``
cycle of the write that caused it.

.. table:: Interrupt sources

   === ============= ==========================================================
   Bit Name          Event
   === ============= ==========================================================
   0   FRAME_START   FT = 0 of a frame
   1   FRAME_END     FT = FE of a frame
   2   CFG_APPLIED   The swap cycle
   3   CFG_ERROR     The failing check's verdict, cycle P + NUM_PROFILES + 5
   4   LATE          A late event (8.4)
   5   TRIG_OVERRUN  The cycle after the dropped request
   6   CSYNC_DONE    The round end (9.4)
   7   CSYNC_ERROR   A cascade error (9.7)
   8   PWR_ERROR     The first cycle with the domain's error bit set (8.5)
   9   TS_LEVEL      The cycle after the push that brought the level to TS_LEVEL
   10  TS_OVERFLOW   The cycle after the dropped push
   11  RUN_END       A run ended (6.1)
   === ============= ==========================================================

12 Errors and Ordering
======================

The error cases and their outcome are listed in the following table.

.. table:: Errors

   ========================================================= ==========================================
   Case                                                      Outcome
   ========================================================= ==========================================
   Unmapped or unaligned address, write to a read-only reg.  PSLVERR, no effect
   Shadowed register or table write while COMMIT_BUSY        PSLVERR, no effect
   COMMIT write while COMMIT_BUSY                            PSLVERR, no effect
   Table write with a strobe low                             PSLVERR, no effect
   Commit check fails                                        Active copy unchanged, CFG_ERR, CFG_ERROR
   Frame-start request while a frame runs or is pending      Dropped, OVERRUN_COUNT, TRIG_OVERRUN
   Descriptor not ready, return not done, domain not settled Event suppressed or forced safe, LATE
   Acknowledge missing past ACK_TIMEOUT                      PWR_ERROR, domain outputs held off
   Lost, duplicated or malformed probe                       Round estimate discarded, CSYNC_ERROR
   Malformed FS                                              FS ignored, CSYNC_ERROR
   Link wire still high past the longest symbol              Wire ignored until it falls, CSYNC_ERROR
   FS while a frame runs or is pending                       FS ignored and not forwarded, CSYNC_ERROR,
                                                             OVERRUN_COUNT, TRIG_OVERRUN
   Timestamp FIFO full                                       Newest entry dropped, TS_OVERFLOW
   ========================================================= ==========================================

Requests that meet on one resource resolve as listed in the following table.

.. table:: Ordering

   ========================================== ====================================================
   Meeting                                    Outcome
   ========================================== ====================================================
   APB table access and scheduler read        Different banks, no conflict
   Mirror and scheduler on the active bank    Scheduler first, the mirror waits
   Mirror or clear and APB table access       APB waits (PREADY low) until the engine is done
   COMMIT and a shadow or table write         Write after COMMIT refused until swap or failure
   Swap and frame-start request in one cycle  Swap first, the frame plays the new configuration
   Frame-start request and a running frame    Request dropped
   Event and its IRQ_STATUS clear in a cycle  Bit stays set
   Event and its counter clear in a cycle     Counter holds the count of that cycle's events
   Event and its W1C flag clear in a cycle    Flag stays set (LATE_CAUSE, DEEP_IDLE_FLAG)
   FS and a measurement round                 Round aborted, partial sums dropped
   Frame start and chirp start timestamps     Frame start entry first
   TS_POP and a push in one cycle             Both take effect, except on an empty FIFO (10.3)
   ========================================== ====================================================

13 Reset
========

From the first clock edge with ``i_rst_n`` low, every enable, request and
strobe output is low, ``o_fcw``, ``o_fcw_start``, ``o_fcw_ramp``,
``o_fcw_profile``, ``o_tx_phase``, ``o_dn_code`` and ``o_fs_code`` are zero
and the link inputs are ignored. ``o_pready`` is low from the first reset
cycle (3.1). After reset every register has its reset value, the chirp table
is cleared (5.4) and the block is idle. The first register access after reset
is served with the usual two wait states, and a table access waits for the
clear.
