# Flatworm-RCS

Flatworm-RCS is a chirp sequencer and cascade timing core for FMCW imaging
radar transceivers, release 1.0. It sits between an APB4 configuration bus and
the analog front end of one transceiver, and decides when every chirp starts,
which frequency word the PLL modulator receives at each update, which
transmitters fire with which phase, when the ADC samples and which analog
domains are powered. In a chain of up to eight devices it aligns the frame
start of every device with that of the master.

The repository also holds a companion block, the ramp-linearity calibration
engine `fw_rlc_top`. It sits on the modulator path behind the sequencer, or
behind any generator that tags its ramps the same way, and predistorts the
slope of every ramp segment from the frequency error that the PLL measures.
It has its own registers, interrupt, specification and tests, and is used
alone or with the sequencer.

The second companion block, the receive interference mitigation block
`fw_rim_top`, sits on the receive sample stream between the ADCs and the
range processing. It finds the bursts that other FMCW radars leave in every
receive channel, replaces the affected samples by zero with a raised-cosine
taper at the edges, and reports per chirp how much was lost. It needs
neither of the other blocks.

All three blocks run on one 600 MHz clock. The sequencer is specified in
`doc/interface.rst`, the engine in `doc/calibration.rst` and the interference
block in `doc/interference.rst`. The review of the plans and of the code is
kept in `doc/design_review.rst`, and the test plan is in
`doc/verification.rst`.

## Block Diagram

```
            APB4                i_trigger     upstream link       downstream link
              |                     |        (i_up_therm,          (o_dn_level/code,
              |                     |         o_up_echo_en)         i_dn_therm)
     +--------v---------+           |              |                    |
     | fw_cfg           |  active   |       +------v--------------------v----+  o_fs_strobe
     | registers,       |  config   |       | fw_csync                       |--------------->
     | shadow/active,   |---------->|       | symbols, rounds, PHI and D,    |  o_fs_code
     | chirp table x 2, |           +------>| frame-start instant            |
     | commit, irq      |<--- status        +---------------+----------------+
     +--+-----------+---+                                   | notice (lead)
        | table     ^                                       v
     +--v-----------+---+   descriptors    +-----------+  o_fcw, o_fcw_valid, tag
     | fw_sched         |----------------->| fw_ramp   |------------------------->
     | frames, bursts,  |        |         +-----------+
     | resolver,        |        +-------->| fw_txrx   |--> o_tx_en, o_tx_phase,
     | look-ahead       |                  +-----------+    o_rx_en, o_adc_win, o_adc_sample
     | cursor, timers   |-- wake stream -->| fw_pwr    |--> o_pwr_req / i_pwr_ack,
     +--------+---------+                  +-----------+    clock enables, o_deep_idle
              | frame and chirp events
     +--------v---------+
     | fw_tbase         |  64-bit time with 6-bit fraction, timestamp FIFO
     +------------------+
```

The engine is shown below.

```
  i_fcw, i_fcw_valid,            +------------------+  o_fcw, o_fcw_valid
  i_fcw_start, i_fcw_ramp, ----->| fw_rlc_play      |---------------------->
  i_fcw_profile                  | ramp tracking,   |
                                 | node prefetch,   |<----+
          APB4                   | exact correction,|     | node reads
            |                    | FCW add, satur.  |     |
   +--------v---------+ shadow   +--------+---------+  +--+---------------+
   | fw_rlc_regs      |--------->         | words,     | fw_rlc_table     |
   | registers, IRQ,  |   table access    | nodes      | node RAM behind  |
   | counters         |------------------------------->| fw_ram_sp,       |
   +--------^---------+           +-------v---------+  | arbiter, clear,  |
            |  events, residual   | fw_rlc_learn    |  | write buffer     |
            +---------------------| replay, windows,|->+------------------+
                                  | 40-bit sums,    |  node updates
   i_err, i_err_valid ----------->| update, retire  |
                                  +-----------------+
```

The interference block is shown below.

```
  i_smp_valid, first,   +----------------+ vectors +-----------------+ flags  +-------------------+
  last, i_smp_data ---->| fw_rim_in      |-------->| fw_rim_detect   |------->| fw_rim_store      |
                        | tag checks,    |         | high-pass, level|        | flag history,     |
                        | store slots,   |         | blocks, thresh- |        | ready rule, drain,|
                        | settings copies|         | old, clip, vote |        | 128-vector RAM    |
                        +----------------+         +-----------------+        | (fw_ram_2p)       |
                           ^     | samples to the RAM                         +----+---------+----+
                   shadow, |     +-------------------------------------------->    | launch  | samples
                   APPLY   |                                                  +----v------+  |
          APB4    +--------+-------+                                          |fw_rim_mask|  |
          ------->| fw_rim_regs    |<-- levels, report, tag errors            |PRE OR,    |  |
   o_irq <--------| registers,     |                                          |POST run,  |  |
                  | counters, irq  |                                          |taper dist.|  |
                  +----------------+                                          +----+------+  |
                                                                                   |         |
   o_smp_valid, first, last, data, mask,   +-------------------------------+      |         |
   o_rpt_valid, masked, bursts, heavy, <---| fw_rim_out                    |<-----+---------+
   tag_error                               | weights, taper multiply, zero |
                                           +-------------------------------+
```

## Features

- APB4 slave with a 13-bit address, two fixed wait states and a registered
  read path. Every programmable value is shadowed and swapped in one cycle,
  after a commit check of ten rules, at a frame boundary or at once when no
  frame runs.
- 16 ramp profiles and a 512-entry chirp table in two RAM banks with a mirror
  engine and a post-reset clear (4 and 64 in the small build).
- Frames of up to four sub-frames of bursts of loops, started by software,
  an external trigger, a period timer or the cascade, with STOP, ABORT, frame
  counts and periodic runs.
- A pipelined resolver that prepares each chirp one ahead, and a second
  look-ahead cursor that tells the power sequencer each domain's next use.
- A ramp synthesizer with a 48-bit accumulator split into two registered
  24-bit halves, bit-exact end words, and a clamped fast return.
- Four transmitters (two in the small build) with per-chirp phase codes for
  Doppler-division MIMO and binary phase coding, the ADC window and sample
  strobe, and PA and LNA lead and lag.
- A cascade synchronizer that times both edges of 64 swept and dithered probes
  per round on the PHY's 8-phase sampler, estimates the clock phase and hop
  delay to 1/512 and 1/1024 cycle, and places every device's frame start with
  a 64-tap delay-line code.
- A power sequencer with request and acknowledge handshakes, programmed wake
  and power-down latencies and deep idle with unit clock gating.
- A 64-bit time base with a 6-bit fraction, aligned at frame starts, and a
  timestamp FIFO read over APB.
- A ramp tag on the modulator stream (start, ramp and profile of every
  update) for the calibration engine.

The calibration engine has the following features.

- 64 learned nodes per profile, 16 profiles (4 in the small build), in a node
  RAM with a post-reset clear, a CLEAR command and an APB table port that
  waits at most 16 cycles.
- A piecewise-linear correction that is reloaded exactly at every node, with
  a segment length of 2^4 to 2^12 updates per profile, added to the FCW with
  saturation after a fixed latency of four cycles in every mode (BYPASS,
  APPLY, LEARN).
- Learning from error samples at up to one per cycle, with the correction at
  the measurement instant replayed bit-exactly MEAS_LAT cycles behind the
  playback and a separate LEAD that gives the update its phase lead.
- 40-bit window sums, node updates with rounding, gain shift and clamp,
  written from the value each ramp played, so several ramps of one profile in
  flight never stack stale updates.
- Mode and per-profile settings shadowed to the next ramp start, learning
  settings locked while learning is busy, a residual and convergence flag,
  six interrupt sources and saturating counters.

The interference block has the following features.

- One vector of NUM_RX 16-bit samples a cycle at the most, with no
  backpressure, back-to-back chirps and the same latency in every mode
  (BYPASS, DETECT, SUPPRESS): a vector leaves 14 cycles after the vector 112
  places later in its chirp arrives, or 14 cycles after its chirp closes.
- First- or second-order high-pass magnitude per channel against a threshold
  from a block mean of 2^3 to 2^10 clean samples, carried from chirp to chirp
  or restarted, with a product factor, a floor, a clip test and a joint vote
  over the enabled channels; a starved channel recovers its level by itself.
- Masks that extend up to 63 samples before and 255 after each detection
  and bridge the hole between two detections up to 63 vectors apart, where
  an interfering sweep crosses zero frequency, formed for every vector
  directly from a 128-vector flag history, and a raised-cosine taper of 4, 8,
  16 or 32 samples at each masked run, from a generated weight table and a
  two-stage multiply.
- Default settings for each build, chosen on the scene of the specification:
  two votes of four channels with PRE and POST 3 and GAP 20 (large), one
  vote of two channels with PRE and POST 7 and GAP 40 (small).
- Tag checks that close a chirp at its last vector or at the next first,
  drop stray vectors and report both as tag errors.
- Settings in a shadow copy committed by APPLY, taking effect at a chirp
  start that counts 128 accepted vectors after the previous change, so the
  chirp a change lands on never depends on the input spacing.
- A chirp report with every chirp's last vector, saturating counters, three
  interrupt sources and per-channel level readback.

## Builds

The two builds of the sequencer are parameter sets of `fw_rcs_top`, listed
below.

| Parameter    | Large | Small |
|--------------|-------|-------|
| NUM_TX       | 4     | 2     |
| MAX_DEV      | 8     | 2     |
| NUM_PROFILES | 16    | 4     |
| TABLE_DEPTH  | 512   | 64    |
| TS_DEPTH     | 16    | 8     |

The two builds of the engine are parameter sets of `fw_rlc_top`: NUM_PROFILES
16 (large, 1,024 node words) and 4 (small, 256 node words).

The two builds of the interference block are parameter sets of `fw_rim_top`:
NUM_RX 4 (large, sample store in a 128 x 64 register-file macro) and 2
(small, 128 x 32 store in flops).

## Repository

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | Sequencer RTL with file list `rtl/rcs.f`, engine RTL in `rtl/rlc/` with file list `rtl/rlc.f`, interference block RTL in `rtl/rim/` with file list `rtl/rim.f` and the generator of its weight table, wrappers in `rtl/lib/` |
| `sw/`       | Register headers `fw_rcs_regs.h`, `fw_rlc_regs.h` and `fw_rim_regs.h` |
| `dv/`       | Testbenches, C reference models, PLL and scene models, test lists, mutants, regression runner |
| `doc/`      | Specifications of the three blocks, design review, test plan |
| `formal/`   | SymbiYosys proofs and their property files |
| `syn/`      | Timing constraints and layout settings |
| `lint/`     | Lint waivers, each with its reason, and the formatter settings |
| `tools/`    | Tool bindings: the make include, synthesis script and tool notes |

The tool of each step and its version are given in `tools/README.rst`.

## Build and Test

The test command is `bash .ci/run`, which runs the CI steps below and ends
with a line `N passed, N failed`. Each step covers every block.

| Command        | Step | In CI |
|----------------|------|-------|
| `make lint`    | Verilator `-Wall` and slang on both builds of each block, a check that the interference block's weight table matches its generator, and a check that every RTL file equals the formatter's output with the settings in `lint/format.flags` | yes |
| `make test`    | The sequencer's top-level, cascade synchronizer and chain regressions, the engine's main, convergence and integration regressions, the interference block's main, scene and integration regressions, and the unit benches of its registers, input and detection, store and mask, output and RAM wrapper, on both builds, with the proved properties bound into the runs and short runs of every bench from a random initial state | yes |
| `make elab`    | Elaboration check of both builds of each block: no unintended latch, loop, undriven or multiply driven net | yes |
| `make mutants` | 30 one-line RTL mutants of each block (deliberate test bugs, applied to copies), each against its test | yes |
| `make formal`  | SymbiYosys proofs by k-induction at small sizes | yes |
| `make coverage`| Line and branch coverage of each block's RTL in Verilator over its own benches, and the test plan's cover points | yes |
| `make idle`    | Share of flops that toggle per cycle in the sequencer's deep idle, both builds | yes |
| `make sweep`   | 100 seeds each of the chain tests nearest the 250 ps target | no |
| `make synth`   | Synthesis of the large build of each block at the ASAP7 slow corner | no |
| `make pnr`     | Synthesis, layout at the slow and fast corners, equivalence of the routed netlist, gate-level tests, both builds of each block | no |
| `make equiv-base` | Synthesis of every build, with its netlist proved equal to the current RTL and to the RTL of revision `EQUIV_BASE`, for changes that must keep behaviour | no |

## Measured Results

The results below were measured on the current RTL, except the engine's and
the interference block's results of `make synth` and `make pnr`. These were
measured on their RTL before its widths were named and before it was
formatted. For each of the two changes, `make equiv-base` proved the
netlists of all six builds equal to the RTL before it, and the RTL of these
two blocks has not changed since. Each result names the make target that
produced it. The sequencer's results come first.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| Back-to-back chirps, 1,000 chirps, 2 us idle, profile change on every chirp | 0 late events | 0 late events in both builds, also with every domain released between chirps | `make test` (b2b_1000, pwr_b2b_release) |
| Chain alignment, every device against the master | within 250 ps | worst 205.8 ps over 10 seeds with -50 ps asymmetry on every hop, 211.7 ps with +50 ps, 83.8 ps with random asymmetry, 87.9 ps over 10 random 8-device chains | `make test` (chain8_asym_neg, chain8_asym, chain8_asym_rand, chain8) |
| Chain alignment, 100 seeds each | within 250 ps, no mean error beyond the asymmetry part | worst 215.6 ps (-50 ps on every hop), 215.7 ps (+50 ps), 31.4 ps (hop delays within one sampler bin of a whole cycle); mean residual per hop +0.08, -0.03 and -0.79 ps (standard errors 0.12, 0.14 and 0.50 ps) | `make sweep` |
| Deep idle, flops toggling per cycle | under 2% | 0.060% of 19,961 flop bits (large), 0.052% of 23,297 (small) | `make idle` |
| Wake requests earlier than the latency requires | at most 16 cycles | 0 cycles | `make test` (pwr_* tests) |
| Routed timing at 600 MHz, large build | no negative slack | setup +136.6 ps (WC), +387.5 ps (BC); hold +48.0 ps (WC), +15.0 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +121.5 ps (WC), +357.2 ps (BC); hold +42.2 ps (WC), +14.7 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | equivalent, both builds | `make pnr` |
| Equivalence with the RTL before its widths were named (revision baa208c) | proved | equivalent, all six builds of the three blocks, on the RTL of that time | `make equiv-base` |
| Equivalence with the RTL before it was formatted (revision dc13ff3) | proved | equivalent, all six builds of the three blocks, on the RTL of that time | `make equiv-base` |
| Gate-level runs | pass | smoke test and reset from X pass on the synthesized and routed netlists, both builds | `make pnr` |
| RTL line and branch coverage | 90% each | 99.4% of 1,962 lines, 99.3% of 2,289 branches, all 18 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| Formal proofs at small sizes | proved | 5 of 5 proved by k-induction | `make formal` |
| Synthesis, large build | | 72,281 cells, 18,407 flops, 4 RAM macros, worst setup slack -79.6 ps (known issue) | `make synth` |
| Layout, large build | | 83,997 cells, 13,086 um2 of cells in a 30,000 um2 core | `make pnr` |
| Runs from a random initial state, reset in mid-traffic included | pass | 41 of 41 runs of the sequencer's and the engine's benches, 13 of 13 of the interference bench and 10 of 10 of its unit benches, two-state values from a seed, no design fault found | `make test` (list lines marked random) |

The calibration engine's results are listed below.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| o_fcw bit-exact at every update, node table after every ramp | equal to the model | 52 of 52 runs, BYPASS, APPLY and LEARN, both builds | `make test` (rlc bench) |
| Nominal error over the calibrated span, two profiles interleaved, within 64 learning ramps | at least 20 dB lower | 34.4 dB (300 kHz loop), 27.5 dB (1 MHz), 28.9 dB (2 MHz), worst profile of each run | `make test` (rlc_conv_300k, rlc_conv_1m, rlc_conv_2m) |
| 1,000 learning ramps with measurement noise | stay converged, no node saturates | 25.5 dB at the worst checkpoint, NSAT_COUNT 0 | `make test` (rlc_conv_noise) |
| Large sequencer driving the engine through its tag | 20 dB as above | 26.7 dB (idles of one and two ticks), 26.6 dB with one-tick idles between profiles | `make test` (rlc_int_conv, rlc_int_b2b) |
| RTL line and branch coverage | 90% each | 100% of 996 lines, 100% of 1,132 branches, all 29 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 23 of 30 killed, 5 proved equivalent, 2 waived with their reasons | `make mutants` |
| Formal proofs at small sizes | proved | 4 of 4 proved by k-induction (FIFO at depth 40, table bound, playback contract, learning node order) | `make formal` |
| Routed timing at 600 MHz, large build | no negative slack | setup +196.4 ps (WC), +429.2 ps (BC); hold +49.2 ps (WC), +14.7 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +182.3 ps (WC), +415.7 ps (BC); hold +45.8 ps (WC), +12.9 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | equivalent, both builds | `make pnr` |
| Gate-level runs | pass | smoke test and reset from X pass on the synthesized and routed netlists, both builds | `make pnr` |
| Synthesis, large build | | 25,572 cells, 6,373 flops, 4 RAM macros, worst setup slack -19.1 ps (known issue) | `make synth` |
| Layout, large build | | 27,701 cells, 5,328 um2 of cells in a 12,756 um2 core | `make pnr` |

The interference block's results are listed below. The figures of merit are
defined in its specification, section 12, and measured with the default
settings of section 11.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| Output vectors, masks, tags and chirp reports bit-exact, each vector in the cycle of the ready rule | equal to the model | 121 of 121 runs in all three modes, 34 tests in each build, the bridge tests among them, and 13 runs from a random initial state | `make test` (rim bench) |
| Units alone: registers, input and detection, store and mask, output, RAM wrapper | equal to each bench's reference | 26 of 26 runs, both builds, random starts included | `make test` (rim_regs, rim_detect, rim_store, rim_out, rim_ram) |
| Detection of samples whose burst high-passed magnitude exceeds three times the clean rms, bursts at least 15 dB above it | at least 99% over 1,000 bursts | large build: 99.96% without tones (1,051 bursts), 99.79% with tones (1,096 bursts); small build: 99.91% (1,062 bursts) and 99.17% (1,017 bursts) | `make test` (rim_scene rim_detect) |
| False masking on chirps without bursts | at most 0.1% | 0.046% (large), 0.077% (small) without tones, 0 with tones | `make test` (rim_scene rim_false_mask) |
| Noise floor against the burst-free chirp through the same mask and taper | within 3 dB | worst 0.11 dB over 1,600 (large) and 0.00 dB over 800 (small) chirp channels | `make test` (rim_scene rim_suppress) |
| Tones against the same reference | within 0.5 dB | worst 0.01 dB over 7,000 (large) and 0.00 dB over 3,500 (small) tones | `make test` (rim_scene rim_suppress) |
| Tone loss where bursts cover at most 5% | at most 1.5 dB | worst 4.9 dB (large), 3.7 dB (small), mean 0.54 dB and 0.63 dB (known issue) | `make test` (rim_scene rim_suppress) |
| Tone loss of each tone alone through the same masks | no target | worst 1.7 dB (large), 2.1 dB (small), mean 0.57 dB and 0.64 dB | `make test` (rim_scene rim_suppress) |
| Control: floor without suppression | at least 10 dB higher | 33.0 dB (large), 33.0 dB (small) | `make test` (rim_scene rim_suppress) |
| Bridge: bursts left with a hole in their mask, with the default GAP and with GAP 0 | | 0 of 363 and 23 of 363, floor worst 0.03 dB and 15.6 dB (large); 0 of 338 and 2 of 338, 0.00 dB and 1.7 dB (small) | `make test` (rim_scene rim_bridge) |
| Bridge: pairs of bursts just under and at GAP apart | joined and kept apart | 20 of 20 joined, 0 of 20 joined, both builds | `make test` (rim_scene rim_gap_pair) |
| 1,000 back-to-back chirps at one vector a cycle | no vector lost, equal to the model | 510,812 vectors, none lost, bit-exact, both builds | `make test` (rim_scene rim_throughput) |
| Large sequencer's ADC window and strobe driving the block, profile change on every chirp | equal to the model | bit-exact and on the ready rule at ADC_DIV 1, 2 and 3 (55,296, 34,560 and 27,648 vectors) | `make test` (rim_int_div1, rim_int_div2, rim_int_div3) |
| Level lock after a step up of the signal with LEVEL_CARRY | ended by the STARVE rule | masked vectors per chirp 1,024, 14, then 0 (large) and 1,024, 18, then 0 (small) | `make test` (rim_scene rim_level_step) |
| RTL line and branch coverage | 90% each | 99.7% of 1,000 lines, 99.5% of 948 branches, all 53 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| Formal proofs at small sizes | proved | 2 of 2 proved by k-induction: the store's launch order, data, held count and drain bound at a 16-vector store, and at the top level (NUM_RX 2, DEPTH 16, DELAY 7, APPLY_GAP 32) nothing lost, duplicated or reordered, one output a cycle, the latency bound from the close, no vector processed with a replaced settings copy and no bridge past a chirp's end | `make formal` |
| Routed timing at 600 MHz, large build | no negative slack | setup +74.9 ps (WC), +348.6 ps (BC); hold +36.2 ps (WC), +11.5 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +214.8 ps (WC), +422.4 ps (BC); hold +41.4 ps (WC), +12.1 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | equivalent, both builds | `make pnr` |
| Gate-level runs | pass | smoke test and reset from X pass on the synthesized and routed netlists, both builds | `make pnr` |
| Synthesis, large build | | 32,011 cells, 6,497 flops, 1 register-file macro, worst setup slack +80.2 ps | `make synth` |
| Layout, large build | | 34,314 cells, 4,957 um2 of cells in an 11,804 um2 core | `make pnr` |

Every build of the three blocks is laid out whole from one `syn/config.mk`;
the sequencer takes `syn/constraints.sdc`, the engine
`syn/rlc_constraints.sdc` and the interference block
`syn/rim_constraints.sdc`. Each routes in a few minutes to a quarter of an
hour.

## Known Issues

| Issue | Reason |
|-------|--------|
| The synthesis summaries show a negative worst setup slack for the large builds of the sequencer, -79.6 ps (TNS -544 ps) in the slave's snap of an FS to the master grid, and of the engine, -19.1 ps | The summary uses ideal clocks and fan-out wire estimates before repair, while synthesis sizes against its own layout estimate, and the figure moves between runs with the thread count (on the sequencer's RTL before its port-level mends, the synthesis inside `make pnr` gave -46.6 ps where `make synth` gave -92.3 ps, and the interference block's store records gave -26.2 ps in one run and +57.1 ps in the next). Two rounds of RTL fixes took the sequencer's worst path from -136 ps. Every routed build meets timing at both corners (`make pnr`). |
| Hold margin at the fast corner is 11.5 ps to 15.0 ps in the six builds | Positive, but thin. |
| Chain alignment with 50 ps of asymmetry on every hop of an eight-device chain reaches 215.7 ps in 100 seeds, 34 ps under the target | 175 ps of it is the asymmetry part, which a round-trip measurement cannot see (interface specification, section 9.6). The rest is estimation noise, about 19 ps rms at device 7. |
| ABORT on a master does not recall an FS symbol already scheduled for launch, unless a later request is accepted before that FS rises (interface specification, section 6.6) | Slaves then start that frame, so ABORT is given to every device of a chain. The specification does not say in which cycle a slave must get its ABORT. |
| A swap that lowers ACK_TIMEOUT below the cycles that a request has already waited for its acknowledge, or turns the check on during such a wait, raises no PWR_ERROR for that wait | The count is compared for equality with the ACK_TIMEOUT in force, and the specification does not say which value counts for a wait that spans a swap. The reference model leaves such a wait unchecked, so no test covers it. A swap needs no frame to be pending or running, so the case needs PWR_FORCE or a request left waiting outside a frame. |
| A domain that stops being settled exactly in an output's rise cycle loses that output for the chirp with no late event | Only a rise suppressed because the domain was not settled in the cycle before counts a late event (interface specification, section 8.3). PWR_STATUS and, past ACK_TIMEOUT, PWR_ERROR show the loss. |
| A frame-start request in the swap cycle is judged by the source enables and role of the old copy, while its frame plays the new one | The request decision comes before the swap multiplexer. A frame accepted in the swap cycle that ends a run by a lowered FRAME_COUNT also leaves FRAME_STATUS one above that FRAME_COUNT. |
| Some top-level checks after ABORT are loose | The model raises RUN_END for a STOP that finds no frame in the command cycle, two cycles before the specification, within the scoreboard's tolerance of three cycles. The test of a request in the cycle after ABORT leaves the power timing unchecked, because the power model drops every interval from the second cycle after ABORT. The directed chain tests run with no link jitter. |
| chain_round_zero does not judge ROUND_ACTIVE in the cycle in which a held request starts rounds at the end of earlier ones | The specification makes ROUND_ACTIVE low in that round-end cycle and high from the next one (interface specification, section 9.4). The test reads it six cycles before and one cycle after. |
| The gate-level runs are zero-delay, with one test each | No timing-annotated simulation is run. |
| The engine's node 0 settles near 39,000 FCW units in the convergence tests, past the 16-bit range of `i_err` | The error saturates at ramp starts, before the span the figure measures. The tests scale their sweep rates with the loop bandwidth to stay inside the range. |
| The engine's learning is stable only for LEAD a little above the PLL's pure delay (about 55 cycles in the model); LEAD 110 diverges with the 2 MHz loop | A property of the learning rule with the PLL model, documented in the engine's specification, section 10. The tests use settings inside the stable range. |
| Five of the engine's mutants are excused as equivalent on proofs with eqy (`dv/mutants/equiv/prove`), which `make mutants` does not rerun | The proofs run from reset with SymbiYosys's PDR engine and take minutes each. All five were rerun and pass after the RTL was formatted. The team's equivalence checker refuses a word-level reference as its second design, so it cannot compare two RTL versions without synthesis between them. Two further mutants, 6 and 10, are waived: both change a reset value that is loaded before it is read, but their proofs at the engine's top did not finish. |
| An engine table access always takes at least 4 wait states | Within the specification's 2 to 16, because the request is registered before the RAM. |
| The interference block's tone loss where bursts cover at most 5% of a chirp is 4.9 dB (large) and 3.7 dB (small) at worst, against 1.5 dB | The 20 to 40 dB leakage line is zeroed with the masked samples and spreads into weak tones at low beat frequencies. Two attempts with the bridge: narrow windows lowered the mean loss from 0.8 to 0.54 dB and the loss of a tone alone from 2.5 to 1.7 dB (large), while the worst, which varies from 3.2 to 4.9 dB over six seeds, stayed; TAPER 32 lowered the worst to 3.3 dB on the list seed but raised the mean. A mask equal to each burst's own extent still loses 3.3 to 5.7 dB in a C model of the scene, so no setting meets the target with zeroing. The earlier default settings gave 3.8 dB (large) on the same seed. The rim_suppress run reports this figure against its target without failing on it, and every other judgement of the run (floor, tones, control, scene range, output vectors) fails it. |
| The interference block's small build meets its detection and false-masking targets with thin margins: 99.11% detection with tones and 0.086% false masking on its worst of ten seeds, and in rim_detect one burst channel of 1,920 with tones, 15 to 20 dB above the clean high-passed rms, has none of its strong samples masked | One vote of two channels with THR_MULT 44 is the only set found that meets both targets. With two votes no set did (98.33% with tones at 0.099% false masking at best). |
| The small build's GAP of 40 joins separate bursts up to 40 vectors apart | Its detection with tones needs it (98.96% at GAP 24, 99.11% at 40, worst of ten seeds), beyond the longest hole of 19 vectors inside one burst. |
| The rim_bridge test's check that GAP 0 leaves holes rests on 2 holed bursts in the small build | Its window of PRE + POST + 1 = 15 vectors closes most holes by itself, so another seed of the scene could leave none and fail the check with nothing wrong. |
| The interference stream proof runs at DELAY 7, so it covers the bridge only for gaps up to 8 | A look-ahead of the full 63 vectors does not fit a proof at this size. The rim bench's bridge tests check GAP up to 63 at full size. |
| Parameter and localparam declarations are not aligned in columns | The formatter never aligns them, and `make lint` takes its output as the layout of every RTL file. |
| The format step of `make lint` checks the RTL alone | The testbenches and the formal property files are not checked, and several of them turn the formatter off around tables of assertions and constants. |
| Assertions are written in two ways to stay on one line | The configuration unit and the interference block give their assertions a default clock and reset. The other units name long terms, or keep the previous cycle's value in a register of the assertion region in place of `$past` and `$stable`. The equivalence proofs do not cover assertions. These ran in the regressions and the coverage simulations, which pass. |
| The register-file macro's pins are taken as ren_in and wen_in active high and wmask_in bits of one writing | The platform's Liberty file does not state the polarity and it ships no simulation model, so the model in `dv/models` follows that reading. |
