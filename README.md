# Flatworm-RCS

Flatworm-RCS is a chirp sequencer and cascade timing core for FMCW imaging
radar transceivers. It sits between an APB4 configuration bus and the analog
front end of one transceiver, and decides when every chirp starts, which
frequency word the PLL modulator receives at each update, which transmitters
fire with which phase, when the ADC samples and which analog domains are
powered. In a chain of up to eight devices it aligns the frame start of every
device with that of the master.

The block runs on one 600 MHz clock. The interface, registers and timing are
specified in `doc/interface.rst`, the review of the architecture is kept in
`doc/design_review.rst`, and the test plan is in `doc/verification.rst`.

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
     +--v-----------+---+   descriptors    +-----------+  o_fcw, o_fcw_valid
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

## Builds

The two builds are parameter sets of `fw_rcs_top`, listed below.

| Parameter    | Large | Small |
|--------------|-------|-------|
| NUM_TX       | 4     | 2     |
| MAX_DEV      | 8     | 2     |
| NUM_PROFILES | 16    | 4     |
| TABLE_DEPTH  | 512   | 64    |
| TS_DEPTH     | 16    | 8     |

## Repository

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | SystemVerilog RTL, file list `rtl/rcs.f`, wrappers in `rtl/lib/` |
| `sw/`       | Register header `fw_rcs_regs.h` |
| `dv/`       | Testbenches, C reference model, test lists, mutants, regression runner |
| `doc/`      | Interface specification, design review, test plan |
| `syn/`      | Timing constraints and layout settings |
| `lint/`     | Lint waivers, each with its reason |
| `tools/`    | Tool bindings: the make include, synthesis script and tool notes |

The tool of each step and its version are given in `tools/README.rst`.

## Build and Test

The test command is `bash .ci/run`, which runs the CI steps below and ends
with a line `N passed, N failed`.

| Command        | Step | In CI |
|----------------|------|-------|
| `make lint`    | Verilator `-Wall` and slang on both builds | yes |
| `make test`    | Top-level, cascade synchronizer and chain regressions on both builds, with the formal properties bound into the top-level runs | yes |
| `make elab`    | Elaboration check: no unintended latch, loop, undriven or multiply driven net | yes |
| `make mutants` | 30 one-line RTL mutants (deliberate test bugs, applied to copies), each against its test | yes |
| `make formal`  | SymbiYosys proofs by k-induction at small sizes | yes |
| `make coverage`| Line and branch coverage of the RTL in Verilator over all three regressions, and the test plan's cover points | yes |
| `make idle`    | Share of flops that toggle per cycle in deep idle, both builds | yes |
| `make synth`   | Synthesis of the large build at the ASAP7 slow corner | no |
| `make pnr`     | Synthesis, layout at the slow and fast corners, equivalence of the routed netlist, gate-level test, both builds | no |

## Measured Results

The results below were measured on the current RTL. Each names the make
target that produced it.

| Target | Requirement | Measured | Make target |
|--------|-------------|----------|-------------|
| Back-to-back chirps, 1,000 chirps, 2 us idle, profile change on every chirp | 0 late events | 0 late events in both builds, also with every domain released between chirps | `make test` (b2b_1000, pwr_b2b_release) |
| Chain alignment, every device against the master | within 250 ps | worst 206 ps over 10 seeds of an 8-device chain with +50 ps asymmetry on every hop, worst 82 ps over 10 seeds of random 8-device chains | `make test` (chain8_asym, chain8) |
| Deep idle, flops toggling per cycle | under 2% | 0.061% of 19,800 flop bits (large), 0.052% of 23,136 (small) | `make idle` |
| Wake requests earlier than the latency requires | at most 16 cycles | 0 cycles | `make test` (pwr_* tests) |
| Routed timing at 600 MHz, large build | no negative slack | setup +123.5 ps (WC), +399.8 ps (BC); hold +42.0 ps (WC), +12.7 ps (BC) | `make pnr` |
| Routed timing at 600 MHz, small build | no negative slack | setup +135.8 ps (WC), +372.1 ps (BC); hold +48.4 ps (WC), +17.1 ps (BC) | `make pnr` |
| Routing | every net routed, no DRC violation | all nets routed, 0 router DRC violations, both builds | `make pnr` |
| Equivalence of the routed netlist | proved | equivalent, both builds | `make pnr` |
| RTL line and branch coverage over all three regressions | 90% each | 99.1% of lines, 98.9% of branches, all 18 cover points hit | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) | every one killed, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| Formal proofs at small sizes | proved | 5 of 5 proved by k-induction | `make formal` |
| Synthesis, large build | | 71,751 cells, 18,250 flops, 4 RAM macros | `make synth` |
| Layout, large build | | 82,193 cells, 12,870 um2 of cells in a 29,711 um2 core | `make pnr` |

Both builds are laid out whole from one `syn/config.mk` and one
`syn/constraints.sdc`, because each routes in about three minutes.

## Known Issues

| Issue | Reason |
|-------|--------|
| The synthesis summary shows a worst setup slack of -52.9 ps (TNS -404 ps) for the large build, in the power sequencer's request times, the ramp and the frame-start forward time | The summary uses ideal clocks and fan-out wire estimates before repair, while synthesis sizes against its own layout estimate, which it reports as met, and trades spare time for area. Two rounds of RTL fixes took the worst path from -136 ps. The routed design meets timing at both corners (`make pnr`). |
| Hold margin at the fast corner is 17.1 ps (small) and 12.7 ps (large) | Positive, but thin. |
| STATUS.DEEP_IDLE and PWR_STATUS.DEEP_IDLE always read 0 over APB | The APB select that starts the read ends deep idle first. `o_deep_idle` shows the state. |
| A down wire stuck high gives no symbol error until it falls | A pulse is judged at its falling edge. |
| Two cascade errors in one cycle count once in CSYNC_ERR_CNT | The counter adds one per cycle. |
| ABORT on a master does not recall an FS symbol already scheduled for launch | Slaves then start that frame, so ABORT is given to every device of a chain. |
| The gate-level run is zero-delay, with one test | No timing-annotated simulation is run. |
