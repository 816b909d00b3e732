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

Both blocks run on one 600 MHz clock. The sequencer is specified in
`doc/interface.rst` and the engine in `doc/calibration.rst`. The review of
both plans and of the code is kept in `doc/design_review.rst`, and the test
plan is in `doc/verification.rst`.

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

## Repository

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | Sequencer RTL with file list `rtl/rcs.f`, engine RTL in `rtl/rlc/` with file list `rtl/rlc.f`, wrappers in `rtl/lib/` |
| `sw/`       | Register headers `fw_rcs_regs.h` and `fw_rlc_regs.h` |
| `dv/`       | Testbenches, C reference models, PLL model, test lists, mutants, regression runner |
| `doc/`      | Specifications of both blocks, design review, test plan |
| `formal/`   | SymbiYosys proofs and their property files |
| `syn/`      | Timing constraints and layout settings |
| `lint/`     | Lint waivers, each with its reason |
| `tools/`    | Tool bindings: the make include, synthesis script and tool notes |

The tool of each step and its version are given in `tools/README.rst`.

## Build and Test

The test command is `bash .ci/run`, which runs the CI steps below and ends
with a line `N passed, N failed`. Each step covers both blocks.

| Command        | Step | In CI |
|----------------|------|-------|
| `make lint`    | Verilator `-Wall` and slang on both builds of each block | yes |
| `make test`    | The sequencer's top-level, cascade synchronizer and chain regressions, and the engine's main, convergence and integration regressions, on both builds, with the proved properties bound into the runs | yes |
| `make elab`    | Elaboration check of both builds of each block: no unintended latch, loop, undriven or multiply driven net | yes |
| `make mutants` | 30 one-line RTL mutants of each block (deliberate test bugs, applied to copies), each against its test | yes |
| `make formal`  | SymbiYosys proofs by k-induction at small sizes | yes |
| `make coverage`| Line and branch coverage of each block's RTL in Verilator over its own benches, and the test plan's cover points | yes |
| `make idle`    | Share of flops that toggle per cycle in the sequencer's deep idle, both builds | yes |
| `make sweep`   | 100 seeds each of the chain tests nearest the 250 ps target | no |
| `make synth`   | Synthesis of the large build of each block at the ASAP7 slow corner | no |
| `make pnr`     | Synthesis, layout at the slow and fast corners, equivalence of the routed netlist, gate-level tests, both builds of each block | no |

## Measured Results

The results below were measured on the current RTL. Each names the make
target that produced it. The sequencer's results come first.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| Back-to-back chirps, 1,000 chirps, 2 us idle, profile change on every chirp | 0 late events | 0 late events in both builds, also with every domain released between chirps | `make test` (b2b_1000, pwr_b2b_release) |
| Chain alignment, every device against the master | within 250 ps | worst 210.5 ps over 10 seeds with -50 ps asymmetry on every hop, 206.2 ps with +50 ps, 83.8 ps with random asymmetry, 82.1 ps over 10 random 8-device chains | `make test` (chain8_asym_neg, chain8_asym, chain8_asym_rand, chain8) |
| Chain alignment, 100 seeds each | within 250 ps | worst 241.7 ps (-50 ps on every hop), 206.2 ps (+50 ps), 31.4 ps (hop delays within one sampler bin of a whole cycle) | `make sweep` |
| Deep idle, flops toggling per cycle | under 2% | 0.060% of 19,856 flop bits (large), 0.052% of 23,192 (small) | `make idle` |
| Wake requests earlier than the latency requires | at most 16 cycles | 0 cycles | `make test` (pwr_* tests) |
| Routed timing at 600 MHz, large build | no negative slack | setup +146.5 ps (WC), +389.8 ps (BC); hold +46.0 ps (WC), +15.6 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +131.1 ps (WC), +431.6 ps (BC); hold +40.2 ps (WC), +15.2 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | equivalent, both builds | `make pnr` |
| Gate-level runs | pass | smoke test and reset from X pass on the synthesized and routed netlists, both builds | `make pnr` |
| RTL line and branch coverage | 90% each | 99.1% of lines, 98.8% of branches, all 18 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| Formal proofs at small sizes | proved | 5 of 5 proved by k-induction | `make formal` |
| Synthesis, large build | | 72,126 cells, 18,314 flops, 4 RAM macros | `make synth` |
| Layout, large build | | 82,138 cells, 12,887 um2 of cells in a 29,869 um2 core | `make pnr` |

The calibration engine's results are listed below.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| o_fcw bit-exact at every update, node table after every ramp | equal to the model | 52 of 52 runs, BYPASS, APPLY and LEARN, both builds | `make test` (rlc bench) |
| Nominal error over the calibrated span, two profiles interleaved, within 64 learning ramps | at least 20 dB lower | 34.4 dB (300 kHz loop), 27.5 dB (1 MHz), 28.9 dB (2 MHz), worst profile of each run | `make test` (rlc_conv_300k, rlc_conv_1m, rlc_conv_2m) |
| 1,000 learning ramps with measurement noise | stay converged, no node saturates | 25.5 dB at the worst checkpoint, NSAT_COUNT 0 | `make test` (rlc_conv_noise) |
| Large sequencer driving the engine through its tag | 20 dB as above | 26.7 dB (idles of one and two ticks), 26.6 dB with one-tick idles between profiles | `make test` (rlc_int_conv, rlc_int_b2b) |
| RTL line and branch coverage | 90% each | 100% of 924 lines, 100% of 1,049 branches, all 29 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 23 of 30 killed, 5 proved equivalent, 2 waived with their reasons | `make mutants` |
| Formal proofs at small sizes | proved | 4 of 4 proved by k-induction (FIFO at depth 40, table bound, playback contract, learning node order) | `make formal` |
| Routed timing at 600 MHz, large build | no negative slack | setup +221.7 ps (WC), +449.3 ps (BC); hold +47.5 ps (WC), +11.7 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +201.7 ps (WC), +449.1 ps (BC); hold +40.8 ps (WC), +11.7 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | not proved: no answer after the 1,200 s budget, both builds (known issue) | `make pnr` |
| Gate-level runs | pass | smoke test and reset from X pass on the synthesized and routed netlists, both builds | `make pnr` |
| Synthesis, large build | | 26,037 cells, 6,373 flops, 4 RAM macros, worst setup slack +46.0 ps | `make synth` |
| Layout, large build | | 27,826 cells, 5,303 um2 of cells in a 12,756 um2 core | `make pnr` |

Every build of both blocks is laid out whole from one `syn/config.mk`; the
sequencer takes `syn/constraints.sdc` and the engine `syn/rlc_constraints.sdc`.
Each routes in a few minutes.

## Known Issues

| Issue | Reason |
|-------|--------|
| The sequencer's synthesis summary shows a worst setup slack of -46.6 ps (TNS -370.5 ps) for the large build, in the power sequencer's request times | The summary uses ideal clocks and fan-out wire estimates before repair, while synthesis sizes against its own layout estimate. Two rounds of RTL fixes took the worst path from -136 ps. The routed design meets timing at both corners (`make pnr`). |
| Hold margin at the fast corner is 11.7 ps to 15.6 ps in the four builds | Positive, but thin. |
| Chain alignment with -50 ps asymmetry on every hop reaches 241.7 ps in 100 seeds, 8.3 ps under the target | Its mean worst error is about 19 ps above that of the +50 ps chain, which points to a small bias per hop that has not been traced. |
| ABORT on a master does not recall an FS symbol already scheduled for launch | Slaves then start that frame, so ABORT is given to every device of a chain. |
| The gate-level runs are zero-delay, with one test each | No timing-annotated simulation is run. |
| The engine's node 0 settles near 39,000 FCW units in the convergence tests, past the 16-bit range of `i_err` | The error saturates at ramp starts, before the span the figure measures. The tests scale their sweep rates with the loop bandwidth to stay inside the range. |
| The engine's learning is stable only for LEAD a little above the PLL's pure delay (about 55 cycles in the model); LEAD 110 diverges with the 2 MHz loop | A property of the learning rule with the PLL model, documented in the engine's specification, section 10. The tests use settings inside the stable range. |
| The equivalence check of the engine's routed netlists gives no answer (exit 2) in both builds, so `make pnr` fails that step for them | Two attempts: the job as used for the sequencer, and the same job with the reset named. Each used the whole 1,200 s budget and left about 4,000 registers of the reference unrelated, most of them registers without a reset. The engine's gate-level smoke and reset-from-X runs pass on the routed netlists. |
| Five of the engine's mutants are excused as equivalent on proofs run once with eqy (`dv/mutants/equiv/prove`), which `make mutants` does not rerun | The proofs run from reset with SymbiYosys's PDR engine and take minutes each. Whether the team's equivalence checker can prove such RTL-to-RTL cases was not tried. Two further mutants, 6 and 10, are waived: both change a reset value that is loaded before it is read, but their proofs at the engine's top did not finish. |
| An engine table access always takes at least 4 wait states | Within the specification's 2 to 16, because the request is registered before the RAM. |
