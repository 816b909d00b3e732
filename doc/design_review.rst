==========================
Flatworm-RCS Design Review
==========================

1 Findings
==========

The architecture plan was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues,
errors and resets in mid-operation, and a recomputation of its budgets. A
second pass over the plan added cases R-10 to R-15. A review of the code before
release 1.0 added cases C-1 to C-4, and a chain test that failed in the
Verilator build alone added C-5. A later check of the block at its ports
against the specification added C-6 to C-15, and a further check added
C-16 and C-17. The plan of the calibration engine was
reviewed in the same way (CR-1 to CR-5, section 2), as was the plan of the
interference mitigation block (IR-1 to IR-5, section 3) and its later change
to a bridged mask (GR-1 to GR-5, section 4). Each finding is listed in
the following table with the failing case, its severity, the fix now in the
design and the test or run that covers it. Test names are those of the
regression lists (bench, test).

.. table:: Review findings

   ===== ===================================================== ======== ============================================== ===============================
   ID    Failing case                                          Severity Fix                                            Covered by
   ===== ===================================================== ======== ============================================== ===============================
   R-1   TX0 alternates profiles with PH_INC 1 and 2. A        High     Phase formed as PH_INIT + (m mod 64) x PH_INC  top phases_alt
         running sum of increments gives phases 0, 2, 3, 5              with a 6 x 6 product truncated to 6 bits
         where the formula gives 0, 2, 2, 6
   R-2   PHI = 509/512 rounds to a code of 64, which wraps to  High     Start instant formed as one fixed-point value; csync csync_phi_edge,
         code 0 in the same strobe cycle, so the frame starts           strobe cycle and code taken from the rounded   chain chain_phi_edge
         1657 ps early                                                  value, so 64/64 is code 0 one cycle later
   R-3   A slave with code 20 loads TIME_LOAD with fraction    High     Load TIME_LOAD - 1 with fraction 64 - code for chain chain_time
         44 at its strobe edge, 20/64 cycle before the                  a nonzero code, TIME_LOAD with fraction 0 for
         frame-start instant, and reads one cycle ahead                 code 0
   R-4   A slave in deep idle has its symbol receiver gated,   High     The receive and frame-start path is never      chain chain_deep_idle
         loses the first FS edge and misses the frame                   gated; only probe and round logic is
   R-5   TX released between 2 us chirps and re-requested      High     Request rises WAKE_LAT + 4 cycles before use   top pwr_b2b_release
         exactly WAKE_LAT before use; the synchronized
         acknowledge arrives 2 cycles late and 1,000 TX
         enables are suppressed
   R-6   A register-only commit is swapped in at a short       High     A swap is taken only with the mirror idle      top mirror_swap
         frame while the mirror has copied 300 of 512 entries,
         so the frame plays stale entries
   R-7   COMMIT in cycle c, check reads profile 5, an APB      High     Shadowed writes refused with PSLVERR from      top commit_busy
         write to profile 5 in c + 1 is accepted and an                 COMMIT until swap or failure
         unchecked IDLE of 2 ticks goes active
   R-8   Jitter of 30 ps against a 208 ps bin makes a swept    High     Both edges of every probe timed (128 samples)  chain chain8_asym,
         reading flip between two bins (59 ps rms). With 64             and a paired sub-tap dither; worst case        chain chain8, chain4
         single-edge samples the 8-device worst case is 257             about 236 ps
         ps, over the 250 ps target
   R-9   Samples in eighths summed and shifted right by six    High     Samples in 1/512 cycle, mean rounded with ties csync csync_exact, csync_estimate, csync_wrap,
         give a truncated mean in 208 ps steps, losing up to            to even, PHI in 1/512, D in 1/1024             csync_ties
         26 ps per hop
   R-10  TX released with WAKE_LAT 300 and HOLD_MIN 50, and    High     A request rises only after the synchronized    top pwr_slow_ack
         re-requested while a slow controller still holds the           acknowledge has fallen; the release gap
         old acknowledge; TX counts as settled at once and              includes OFF_LAT
         the acknowledge falls mid-chirp
   R-11  Table writes made after a passing COMMIT reach the    High     Table writes refused with PSLVERR while        top commit_busy
         shadow bank before the swap, so the frame plays a              COMMIT_BUSY is set
         mix of two tables
   R-12  Position, FS_LATENCY and start sources committed      High     A swap is taken as soon as the check passes    top commit_idle
         after reset stay pending until a frame starts, so              when no frame runs or is pending
         the first frame uses reset values or never starts
   R-13  A chip whose transmitters skip two chirps sees its    High     A look-ahead cursor in the scheduler feeds the top pwr_skip_tx, pwr_skip_tx_hold
         next TX use only when it is 603 cycles too late to             power sequencer each domain's next use
         wake a 15 us domain
   R-14  FS_LATENCY 300 with a PLL WAKE_LAT of 6000 passes     High     Commit rule 8 requires FS_LATENCY to cover     top commit_idle, commit_rules,
         the check, and chirp 0 starts thousands of cycles              32 x POSITION + 80 + the longest WAKE_LAT      pwr_slow_ack
         before the PLL settles                                         + OFF_LAT + 3
   R-15  A return slope in 2^-16 units covers at most 19.7     Medium   Return slope in whole FCW units per tick       top b2b_1000, fcw_exact
         million codes in a 2 us idle, less than one normal
         ramp, so every chirp is late
   C-1   A slave's upstream wire sticks high. A pulse is       High     A pulse is a symbol error as soon as its width csync csync_stuck_up,
         judged only at its falling edge, so the slave never            passes the longest legal width while the wire  csync_stuck_echo,
         sees another symbol, never starts a frame and raises           is high, also for a wire high from reset; the  csync_stuck_end,
         no error                                                       wire is then ignored until it falls            csync_stuck_gap,
                                                                                                                       csync_stuck_reset,
                                                                                                                       chain chain_stuck,
                                                                                                                       chain_stuck_late
   C-2   A stuck echo and a failed round end in one cycle add  Medium   CSYNC_ERR_CNT adds the number of errors of the csync csync_error_pair
         one to CSYNC_ERR_CNT                                           cycle, saturating
   C-3   STATUS.DEEP_IDLE and PWR_STATUS.DEEP_IDLE can never   Low      The dead fields are removed; DEEP_IDLE_FLAG    top deep_idle
         read 1, because the APB access that reads them ends            (W1C) records every entry and DEEP_IDLE_CNT
         deep idle first                                                counts them
   C-4   Chain alignment was measured with +50 ps asymmetry    Medium   Chains with -50 ps on every hop and with       chain chain8_asym_neg,
         on every hop only, while the systematic error adds             random signs and magnitudes added, 10 seeds    chain8_asym_rand; make sweep
         up down the chain for either sign                              each, and a 100-seed sweep outside CI
   C-5   chain_reset_mid reads ID 0 on one or two devices      Medium   Bench only; the RTL serves the read in both    chain chain_reset_mid, every
         after the mid-round reset, in the Verilator build              simulators. The access task waits on the whole chain run in the regression
         only. Verilator keeps the device index that the                clock vector and tests its device's bit after  and in make coverage
         bench's access task reads in @(posedge clk[device])            waking, and requests are posted, results taken
         in one copy, shared by the four devices' concurrent            and reset raised at a falling edge, away from
         configurations, which then wake on another device's            the sampling edge
         clock and take a stale result
   C-6   A request accepted in the swap cycle plays the new    High     Every value captured at acceptance is taken    top swap_request_cycle, chain
         profiles but starts with the old FS_LATENCY, and a             from the active copy of the next cycle, and a  chain_swap_fs
         slave's swap in v + 4 changes a frame that is already          slave's accepted FS blocks the swap from v + 4
         pending
   C-7   START and STOP in one write on an idle block start a  Medium   A notice that meets the STOP of its own write  top start_stop_idle
         run that shows RUN_ACTIVE, STOP_PENDING and RUN_END            plays its frame outside any run
   C-8   A transmitter, LNA or ADC output stays high in the    High     The gate uses the settled state of the         top pwr_ack_drop
         first cycle in which its domain is not settled                 output's own cycle, which is known a cycle
                                                                        ahead (C-17)
   C-9   Assertions that compare with the previous cycle fire  Medium   Those checks skip the first cycle after a      top reset_short
         after a reset of exactly one cycle                             reset
   C-10  A run whose FRAME_COUNT is lowered between its frames High     Frame counts are compared at or above, and a   top count_lowered
         never ends, and its period timer keeps requesting              swap that sets FRAME_COUNT at or below the
                                                                        frames ended ends the run
   C-11  STOP or ABORT one cycle before the period timer's     High     The timer is disarmed by the command pulse     top stop_before_period
         request lets that request start a new periodic run             itself
   C-12  A swap that clears LAST during a master's round       High     A round keeps the settings that it started     chain chain_swap_last
         commits a delay from no probes                                 with, and a downstream side fails unless all
                                                                        64 probes were launched
   C-13  An FS requested in a round's end cycle or the cycle   High     The launch offsets follow the committed        chain chain_round_end_fs
         after is launched with the previous PHI and D                  estimates, and the FS launch is formed after
                                                                        acceptance
   C-14  A held round started after ABORT launches its ROUND   High     A held round waits until no FS launch is       chain chain_abort_round
         into the FS that ABORT leaves scheduled, and the two           scheduled or on the down wire
         pulses merge on the wire
   C-15  A frame-start request in the cycle after an ABORT     Medium   The request is accepted in the flush cycle,    top abort_then_trigger, chain
         that found a frame is dropped as an overrun                    and its FS takes the place of the aborted      chain_abort_fs,
                                                                        frame's FS if that has not yet risen           chain_abort_restart
   C-16  A request for rounds held while a swap sets ROUNDS    High     A held request is judged by the active copy of chain chain_round_zero
         to 0 starts 16 rounds when it is acted on, at the              its start cycle and dropped there unless the
         end of the running rounds or after an ABORT                    device is a master with ROUNDS not 0
   C-17  The first flop of the acknowledge synchronizer drives High     The acknowledge passes the synchronizer        top pwr_ack_drop, formal
         the gates of the TX, RX and ADC output registers, so           wrapper, and the settled state follows its     fw_pwr_domain
         it has less than a cycle to resolve                            second stage by one cycle. Requests rise one
                                                                        cycle earlier to keep the domain settled at
                                                                        FT = u - 1
   ===== ===================================================== ======== ============================================== ===============================

2 Calibration Engine
====================

The plan of the ramp-linearity calibration engine was reviewed before its
design by working concrete cases and a numerical model of the learning rule
with a type-II loop. Each finding is listed in the following table with the
fix now in the engine's specification and the test that covers it.

.. table:: Calibration engine findings

   ===== ===================================================== ======== ============================================== ===============================
   ID    Failing case                                          Severity Fix                                            Covered by
   ===== ===================================================== ======== ============================================== ===============================
   CR-1  Profile 1 with an idle of one tick starts at the      High     The sequencer marks every ramp start with      rlc rlc_b2b_profiles,
         word where profile 0 ended. A start found from a               ``o_fcw_start``, and the engine opens a ramp   rlc_int rlc_int_b2b 
         gap sees both ramps as one profile-0 ramp, corrects            on the marker
         the second with profile 0's nodes and learns into
         them
   CR-2  With n_0 held at zero, the best fit over all nodes    High     n_0 is learned from the window [0, L/2), so    rlc_conv rlc_conv_300k,
         removes only 11 dB (2 MHz loop) and 19.5 dB (1 MHz)            the ramp's first word steps by n_0             rlc_conv_1m, rlc_conv_2m
         of the loop's start transient
   CR-3  A 300 kHz loop with 32 cycles of measurement latency  Medium   MEAS_LAT selects the correction added to the   rlc_conv rlc_conv_300k (LEAD
         and 100 cycles of lead. Adding c from the lead-                measured error, LEAD alone moves the window    of 100 or more), rlc
         shifted instant settles at 18.4 dB for every gain              position                                       rlc_meas_vs_lead
   CR-4  LEARN switched to APPLY mid-ramp, MEAS_LAT + LEAD     Medium   LEARN_BUSY stays set while a learned ramp is   rlc rlc_busy_refusal
         of 255 cycles. A table write at E(n) + 20 is                   in flight, and table writes and CLEAR are
         accepted, then ramp n's update overwrites it                   refused while it is set
   CR-5  One profile with 16-update ramps every 72 cycles and  Medium   Each update is written as clamp(played value   rlc rlc_stale_updates
         200 cycles of delay. Four ramps read node 1 before             - delta), with the played value taken from the
         the first update lands and each subtracts its delta,           node queue, so the last write stands
         which is unstable at a gain of 0.84
   ===== ===================================================== ======== ============================================== ===============================

3 Interference Mitigation Block
===============================

The plan of the receive interference mitigation block was reviewed before its
design by working concrete cases through it and recomputing its budgets and
targets. Each finding is listed in the following table with the fix now in
the block's specification and the test or run that covers it.

.. table:: Interference mitigation findings

   ===== ===================================================== ======== ============================================== ===============================
   ID    Failing case                                          Severity Fix                                            Covered by
   ===== ===================================================== ======== ============================================== ===============================
   IR-1  An idle output, then a 40-vector chirp at one vector  High     Each vector's mask and taper distance are      rim short_chirps,
         a cycle with PRE 30 and TAPER 32. A mask walker that           formed directly from the flag history: a POST  edge_bursts
         settles one vector a cycle lets vector 0 leave about           run counter, an OR over the next PRE flags and
         30 cycles after the close, against an OUT_LAT of at            a priority encoder over the next 32 flags,
         most 8                                                         stopped at the chirp boundary; OUT_LAT is 14
   IR-2  A change during a 1,000-vector chirp, then 5-vector   High     An APPLY write commits the shadow, and the     rim apply_dense, apply_random,
         chirps, and a second change during the first of them.          change takes effect at the first chirp start   apply_spacing, pending;
         With "wait until the previous change reached the               at least 128 accepted vectors after the        formal fw_rim_stream
         output" it lands on chirp 26 at one vector a cycle             previous one took effect; shadow and two
         and on chirp 13 at one vector in two cycles                    active copies
   IR-3  A centred 100-vector burst at 40 dB in a 1,000-vector High     The suppressed chirp is compared with the      rim_scene rim_suppress
         chirp. The 89 masked vectors carry 17.7% of the Hann           burst-free chirp through the same mask and
         window's sum, so every tone loses 1.7 dB, and a                taper; the 1.5 dB tone-loss limit applies to
         20-vector burst at 10 dB raises the unsuppressed               bursts covering at most 5%; suppression chirps
         floor by only 0.4 dB, so the control check fails               carry bursts of 30 dB or more
   IR-4  Small build, DIFF_ORDER 2. A 20 dB tone sets a level  High     Burst levels and the three-times criterion are rim_scene rim_detect,
         of about 18 sigma, so detecting a 15 dB burst needs            stated against the rms of the clean            rim_false_mask
         THR_MULT of 22 or less, which hits on 2.9% of vectors          high-passed signal, tones included, and the
         of a chirp without tones                                       specification gives the hit rate of the
                                                                        default settings on Gaussian noise
   IR-5  A 50-vector chirp whose last vector lacks the last    Medium   A chirp is closed by its last vector or by the rim tag_errors; formal
         tag, with the next first 20 cycles later. The drain            next first; ready times and the latency bound  fw_rim_store
         rule makes its vectors ready 12 cycles before the              count from the close, and an unclosed chirp is
         block can know the chirp ended, and an unclosed chirp          held until the next first or a reset
         makes a latency bound false
   ===== ===================================================== ======== ============================================== ===============================

4 Gap Bridging
==============

The interference block's mask gained the GAP bridge and the level's hold-off
of max(POST, GAP) after its first release, because PRE and POST had to grow
to 12 to cover the hole that an interfering sweep leaves where it crosses
zero frequency. The change was reviewed in the same way, against the whole
design. Its findings are listed in the following table.

.. table:: Review findings of the gap bridge

   ===== ===================================================== ======== ============================================== ===============================
   ID    Failing case                                          Severity Fix                                            Covered by
   ===== ===================================================== ======== ============================================== ===============================
   GR-1  Two bursts of 25 and 26 vectors, 20 apart, near the   Medium   The default GAP is sized from the holes of the rim_scene rim_gap_pair
         chirp centre, with GAP 25. The bridge joins them,              bursts that the tone-loss figure covers, and
         and the mask grows by the clean stretch between them           a scene test places two bursts just under and
                                                                        just over GAP apart
   GR-2  One masked burst beside a 40 dB leakage line. Each    Medium   The target stands on the scene as defined.     rim_scene rim_suppress
         mask edge spreads the line into nearby tones,                  Tone loss is also reported for the tones
         whatever the mask length                                       alone through the same masks, which shows the
                                                                        shares of mask width and of line spread
   GR-3  PRE and POST cut to 2, with JOINT and a 15 dB burst.  High     PRE and POST are as wide as the detection      rim_scene rim_detect,
         Strong samples on the envelope ramps before the first          figure needs, and the lower false masking of   rim_false_mask
         and after the last joint detection go unmasked, and            the narrower windows pays for the threshold
         detection falls below 99%
   GR-4  POST 2, GAP 30. The samples in a burst's hole count   High     A vector is clean only when no detection lies  rim gap_clean, gap_random;
         as clean, raise the level, lengthen the hole and can           within the last max(POST, GAP) vectors of its  the model's hold-off
         push it past GAP                                               chirp. A bridged sample is masked, but it is
                                                                        no detection, so the level sees only the
                                                                        hold-off
   GR-5  GAP 63 with detections at 100 and 164. Whether 101    Medium   Sample n is bridged when detections at         rim gap_exact, gap_chirp_end,
         to 163 are bridged was ambiguous                               j1 < n < j2 of its chirp have j2 - j1 <= GAP   gap_short_chirp, gap_values
   ===== ===================================================== ======== ============================================== ===============================
