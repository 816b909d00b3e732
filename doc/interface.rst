=====================================
Flatworm-RCS Interface Specification
=====================================

1 Block Description
===================

Flatworm-RCS is a chirp sequencer and cascade timing core for FMCW radar
transceivers. It sits between an APB4 configuration bus and the analog front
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
   i_trigger        in     1              External frame trigger, asynchronous, rising edge
   o_fcw            out    32             Frequency control word to the PLL modulator
   o_fcw_valid      out    1              One-cycle strobe, once per tick while a frame runs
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

Every register access, read or write, has exactly two wait states:
``o_pready`` is high in the third access cycle. A write takes effect at the
end of that cycle. A read returns the register's value in the first access
cycle, except where a register below says otherwise.

A chirp table access has at least two wait states and has more while the
table is cleared after reset or mirrored after a swap (5.4). The wait is
bounded by 2 x TABLE_DEPTH + 8 cycles.

3.2 Write Strobes and Errors
----------------------------

Register writes honour ``i_pstrb`` per byte. Writes to the chirp table need
all four strobes, because the table RAM has no write mask. ``o_pslverr`` is
raised, and the transfer has no effect, in the following cases:

* an address that is not in the register map (4), or not word-aligned;
* a write to a read-only register;
* a write to a shadowed register or to the chirp table while a commit is busy
  (5.2);
* a table write with any strobe low;
* a write to COMMIT while a commit is busy.

Addresses of profiles and table entries that exist only in the large build are
mapped in both builds, and read as zero and ignore writes in the small one.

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
   0x000  ID               RO         [31:16] 0x4657, [15:8] version 0x01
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
   0x044  FRAME_COUNT      RW     S   Frames per run, 0 is unlimited
   0x048  FRAME_PERIOD     RW     S   Frame period in ticks, 0 is not periodic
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
   0x0B8  TS_STATUS        RO         [4:0] level, [8] overflow (sticky, cleared with
                                      IRQ_STATUS bit 10)
   0x0BC  TS_TIME_LO       RO         Head entry time [31:0]
   0x0C0  TS_TIME_HI       RO         Head entry time [63:32]
   0x0C4  TS_INFO          RO         Head entry information (10.3)
   0x0C8  TS_POP           WO         Any write removes the head entry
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
   3   STOP_PENDING   STOP was given and the run has not ended
   4   COMMIT_BUSY    A commit check or a swap is pending (5.2)
   5   SWAP_PENDING   The check passed and the swap waits (5.3)
   6   TABLE_BUSY     The table clear or mirror runs (5.4)
   7   DEEP_IDLE      Deep idle (8.6)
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
are served as usual. The check finishes within NUM_PROFILES + 16 cycles.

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
   8    FS_LATENCY    0        FS_LATENCY >= 32 x POSITION + 64 + max over domains of
                               (WAKE_LAT + 3)
   9    PERIOD        0        FRAME_PERIOD = 0 or 4 x FRAME_PERIOD > 32 + FS_LATENCY
   10   ADC_DIV       0        ADC_DIV >= 1
   ==== ============= ======== ===============================================================

Rules are checked profile by profile (rules 1 to 4 for profile 0, then
profile 1, and so on), then sub-frame by sub-frame (rules 5 and 6), then rules
7 to 10. The recorded rule is the first failure in that order.

5.3 Swap
--------

The swap takes place in the first cycle in which a swap is pending, no frame
is running or pending (6.1) and the table is not busy (5.4). The frame-start
request and the swap are ordered as follows. A request accepted in the same
cycle as the swap plays the new configuration. A request accepted while the
check runs or the swap is pending makes the swap wait for the end of that
frame, so a frame never sees a new value and never plays a half-copied bank.
In the cycle of the swap CFG_APPLIED is raised and COMMIT_BUSY is cleared.
Cascade, power and time-base settings take effect at the swap too, so a
commit made while no frame runs applies at once.

5.4 Chirp Table Banks
---------------------

The chirp table has two banks. APB reads and writes reach the shadow bank,
and the scheduler reads the active bank. A swap flips the banks, and the
mirror engine then copies every entry of the new active bank into the new
shadow bank, so software always edits the table it last committed. The
scheduler has priority on the active bank. While the mirror runs, TABLE_BUSY
is set and APB table accesses wait.

After reset both banks are cleared to zero by the clear engine, which takes
TABLE_DEPTH cycles. TABLE_BUSY is set and table accesses wait during the
clear. Register accesses are served at once after reset.

6 Frame Sequencing
==================

6.1 Runs and Frames
-------------------

A frame-start request comes from software (CTRL.START with SRC_SW), from a
rising edge of ``i_trigger`` (with SRC_TRIG), from the period timer, or on a
slave from an FS symbol (9). A request is accepted when no frame is running
or pending. Otherwise it is dropped, OVERRUN_COUNT is incremented and
TRIG_OVERRUN is raised. A request from a disabled source is ignored. On a
slave only FS symbols start frames, and software and trigger requests are
ignored.

A frame is pending from the cycle after its request is accepted until FT = 0,
and running from FT = 0 until its end at FT = FE (6.4), inclusive.
A request in the cycle after FE is accepted.

A run starts with a request accepted while no run is active, and is active
until FRAME_COUNT frames of it have ended (FRAME_COUNT = 0 never ends it),
or it is ended by STOP or ABORT. FRAME_STATUS counts the frames that ended in
the current run and holds its value after the run. RUN_END is raised when a
run ends.

6.2 Frame-Start Latency
-----------------------

On a single device and on the master, the frame of a request accepted in
cycle r starts at FT = 0 in cycle r + 32 + FS_LATENCY, where the 32 cycles are
the guard of one probe slot (9.4). The request cycle r is:

* for CTRL.START, the cycle after the ``o_pready`` cycle of the CTRL write;
* for ``i_trigger``, three cycles after the first cycle in which the pin is
  high after being low, for a pin driven synchronously to ``i_clk``;
* for the period timer, the cycle with PT = 4 x FRAME_PERIOD - (32 +
  FS_LATENCY) (6.5).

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
4 x FRAME_PERIOD cycles apart. If that request is dropped because the frame
is still running, PT keeps counting modulo 4 x FRAME_PERIOD and requests
again one period later. Only a single device or the master has a
period timer. The period timer stops when the run ends or has
started FRAME_COUNT frames.

6.6 STOP and ABORT
------------------

STOP ends the run at the end of the running or pending frame, or at once if
neither exists. ABORT ends the run at once. A pending frame is cancelled and a
running frame stops: from the second cycle after the command cycle
``o_tx_en``, ``o_rx_en``, ``o_adc_win`` and ``o_adc_sample`` are low,
``o_fcw_valid`` stays low and ``o_fcw`` holds its value. An aborted frame
raises no FRAME_END.

7 Ramp Synthesizer
==================

7.1 Frequency Word
------------------

``o_fcw_valid`` is high for one cycle at every FT = 4t with 0 <= 4t <= E(N - 1)
of a frame, and ``o_fcw`` then carries W(t), the upper 32 bits of the 48-bit
accumulator value A(t). Between frames ``o_fcw`` holds the last word. After
reset ``o_fcw`` is zero.

For tick t inside chirp n (from the end of chirp n - 1 to E(n)), A(t) is:

* for chirp 0 of a frame, A(t) = START x 2^16 for 0 <= 4t <= R(0);
* at 4t = R(n), A(t) = START x 2^16 (the ramp start load);
* for R(n) < 4t <= E(n), A(t) = A(t - 1) + SLOPE, where SLOPE is sign
  extended to 48 bits and the sum is modulo 2^48;
* for E(n - 1) < 4t < R(n) (the return), A(t) steps from A(t - 1) toward
  START x 2^16 by RET_SLOPE x 2^16 and is clamped exactly on it. Values are
  compared as unsigned 48-bit numbers.

The word at the ramp end is therefore START + SLOPE x STEPS / 2^16 exactly, as
a 48-bit sum, with no drift from chirp to chirp.

7.2 Return Timing
-----------------

A return from the end word of chirp n - 1 to the start word of chirp n takes
ceil(|A(E(n - 1)/4) - START x 2^16| / (RET_SLOPE x 2^16)) ticks and must end
before R(n), that is within 4 x IDLE - 4 cycles plus any burst idle. If the
accumulator is not equal to START x 2^16 in the tick before R(n), the load
still takes place and a late event with cause RETURN is counted.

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
FT = E(n - 1) + TX_LAG. Rule 2 makes every transmitter low at that time, so a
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
and one late event is counted. An output is forced low from the cycle after
its domain stops being settled. The PLL is checked at FT = S(n): if it is not
settled in the cycle before, a late event with cause PLL is counted, and the
ramp still runs. No transmitter is ever enabled while its domain is not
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
one occurs, the frame is stopped as by ABORT, so no output is left on.

8.5 Power Domains
-----------------

The PLL, TX, RX and ADC domains each have a request ``o_pwr_req[d]``, an
acknowledge ``i_pwr_ack[d]`` and the programmed WAKE_LAT and OFF_LAT. The
power controller raises the acknowledge at most WAKE_LAT cycles after the
request rises and lowers it at most OFF_LAT cycles after the request falls.
The acknowledge passes a two-flop synchronizer. A domain is settled while its
request is high and its synchronized acknowledge has risen since the request
rose. A request is raised again only after the synchronized acknowledge has
gone low, so an acknowledge left over from the last release never counts.

The use window of a domain in chirp n is [S(n), E(n)) for the PLL, the
transmitter window for TX (when any transmitter is enabled), the LNA window
for RX and the ADC window for ADC. A request rises WAKE_LAT + 3 cycles before
the domain's first use, never more than 16 cycles earlier than that. When a
use ends, the domain is released if the next use starts more than WAKE_LAT +
OFF_LAT + HOLD_MIN + 3 cycles later, and is otherwise kept on. The next use is
known from a look-ahead cursor that walks the chirp sequence ahead of play, so
a domain that skips chirps is still woken in time. PWR_FORCE keeps a domain
requested.

If the acknowledge does not come within ACK_TIMEOUT cycles of the request, the
domain's error bit in PWR_STATUS is set and PWR_ERROR is raised, and the
domain's outputs are held off until the acknowledge comes.

PWR_STATUS holds [3:0] requests, [7:4] synchronized acknowledges, [11:8]
settled states, [15:12] sticky errors (cleared with IRQ_STATUS bit 8) and
[16] deep idle.

8.6 Deep Idle
-------------

With DEEP_IDLE_EN set, the block enters deep idle when no frame or round is
running or pending, every domain is released with its acknowledge low, and
the next known frame start is at least DEEP_IDLE_MIN cycles away. In deep idle
only the time base, the period timer, the wake detectors and the cascade
receive and frame-start path are clocked. Deep idle ends on an APB select,
a trigger edge, upstream link activity, or the period timer reaching
DEEP_IDLE_MIN cycles before its request. ``o_deep_idle`` is high in deep idle.

9 Cascade Synchronization
=========================

9.1 Chain
---------

All devices of a chain share the 40 MHz reference, so their clocks have one
frequency and fixed unknown phases. Device k (position k, master k = 0) drives
the down wire to device k + 1 through its PHY launch delay line and samples
the echo wire from device k + 1. Device k + 1 samples the down wire and, while
it asserts ``o_up_echo_en``, its PHY loops the down wire back onto the echo
wire. A device with CSYNC_CFG.LAST set has no downstream device.

9.2 PHY Timing
--------------

The PHY constants are listed in the following table.

.. table:: PHY constants

   ============== =========== ======================================================
   Constant       Value       Meaning
   ============== =========== ======================================================
   PHY_TX_LAT     2 cycles    ``o_dn_level`` change to the pin transition
   PHY_RX_LAT     2 cycles    Sample instant to the vector at the sampler port
   PHY_LOOP       128/512 T   Loopback delay from the down pin to the echo pin
   ============== =========== ======================================================

A change of ``o_dn_level`` that appears at the clock edge starting cycle c,
with ``o_dn_code`` = x in cycle c, reaches the pin at t(c) + PHY_TX_LAT x T +
x x T/64, where t(c) is that clock edge. Bit j of a sampler vector presented in
cycle c is the wire level at t(c) - PHY_RX_LAT x T + j x T/8, for j = 0 to 7.

9.3 Symbols
-----------

Symbols on the down wire are high pulses whose width names them: PROBE is 2
cycles, ROUND 4 cycles and FS 6 cycles. The receiver takes each edge position
from the count of ones in the sampler vector, to one eighth of a cycle, and
accepts a width within half a cycle of nominal. Any other pulse is a symbol
error.

9.4 Rounds
----------

[The cascade synchronizer section is extended with the symbol, round and
estimate rules.]

9.5 Estimates
-------------

PHI is the phase of the master's clock edges in the device's own time, in
1/512 cycle, and is zero on the master. D is the delay of the downstream hop,
in 1/1024 cycle. Estimates are formed only from a complete round of 64 good
probes as the rounded mean (sum + 64) >> 7 of 128 edge samples, committed at
the end of the round, and used by the next round's launches and the next frame
start, never inside a running frame.

9.6 Frame Start in a Chain
--------------------------

The master launches FS for the master-grid instant T0 = r + 32, which reaches
device k at T0 + 32 x k. Every device starts its frame at T0 + FS_LATENCY on
the master grid. The start instant is one fixed-point value rounded to 1/64
cycle: ``o_fs_strobe`` is high in the cycle whose edge lies at or before the
instant, and ``o_fs_code`` gives the remainder in 1/64 cycle, so that the
frame starts at the strobe edge plus ``o_fs_code`` x T/64. A remainder that
rounds up to 64/64 becomes code 0 one cycle later. On a single device and on
the master ``o_fs_code`` is 0.

9.7 Status
----------

CSYNC_STATUS holds [0] PHI_VALID, [1] DELAY_VALID, [2] ROUND_ACTIVE, [3]
ERR_UP and [4] ERR_DN of the last round.

10 Time Base
============

10.1 Time
---------

The time is a 64-bit cycle count with a 6-bit fraction in 1/64 cycle. It
resets to zero and advances by one every cycle. Reading TIME_LO returns the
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
it. When a frame start and a chirp start fall in one cycle, the frame start is
written first. A timestamp that finds the FIFO full is dropped, the overflow
flag is set and TS_OVERFLOW is raised. TS_LEVEL is raised when the level
reaches TS_LEVEL (not zero).

11 Interrupts
=============

Each event sets its bit in IRQ_RAW. ``o_irq`` is high while any bit of IRQ_RAW
AND IRQ_EN is set. Writing a one to an IRQ_STATUS bit clears the IRQ_RAW bit;
an event in the same cycle as the clear sets it again. The sources are listed
in the following table.

.. table:: Interrupt sources

   === ============= ==========================================================
   Bit Name          Event
   === ============= ==========================================================
   0   FRAME_START   FT = 0 of a frame
   1   FRAME_END     FT = FE of a frame
   2   CFG_APPLIED   A swap took place
   3   CFG_ERROR     The commit check failed
   4   LATE          A late event (8.4)
   5   TRIG_OVERRUN  A frame-start request was dropped
   6   CSYNC_DONE    A measurement round ended
   7   CSYNC_ERROR   A symbol or probe error, or an FS while a frame runs
   8   PWR_ERROR     An acknowledge missed ACK_TIMEOUT
   9   TS_LEVEL      The timestamp FIFO reached TS_LEVEL
   10  TS_OVERFLOW   A timestamp was dropped
   11  RUN_END       A run ended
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
   Malformed FS, or FS while a frame runs                    FS ignored, CSYNC_ERROR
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
   FS and a measurement round                 Round aborted, partial sums dropped
   Frame start and chirp start timestamps     Frame start entry first
   TS_POP and a push in one cycle             Both take effect
   ========================================== ====================================================

13 Reset
========

While ``i_rst_n`` is low, ``o_pready`` is low, every enable, request and
strobe output is low, ``o_fcw`` is zero and the link inputs are ignored. After
reset every register has its reset value, the chirp table is cleared (5.4)
and the block is idle. The first register access after reset is served with
the usual two wait states, and a table access waits for the clear.
