// ============================================================================
// tb_csync.sv : cascade synchronizer unit testbench
// ============================================================================

`timescale 1ps / 1fs

module tb_csync
  import fw_pkg::*;
  import fw_chain_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int MAX_DEV      = 8,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512,
  parameter int TS_DEPTH     = 16
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam real    START_PS     = 10000.0;
  localparam longint RESET_CYCLES = 16;
  localparam longint FIRST_VECTOR = RESET_CYCLES - 1;
  localparam longint WATCHDOG     = 60000;
  localparam int     SLOTS        = 64;
  localparam longint ROUND_END    = 2112;
  localparam longint ROUND_PERIOD = 2176;
  localparam longint HOP          = longint'(HOP_CYCLES);
  localparam longint TX_LAT       = longint'(PHY_TX_LAT);
  localparam longint PROBE_WIDTH  = 2;
  localparam longint ROUND_WIDTH  = 4;
  localparam longint FS_WIDTH     = 6;
  localparam longint FRAME_CYCLES = 200;
  localparam longint ECHO_ON      = 12;
  localparam longint FS_LONGEST   = 3328;
  localparam int     RX_STUCK     = 3;
  localparam int     ERRORS_W     = fw_csync_pkg::ERROR_COUNT_W;
  // verilog_format: on

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        cen_round;
  csync_cfg_t                  cfg;
  logic                        start_req;
  logic                        frame_busy;
  logic                        frame_end;
  logic                        cmd_round;
  logic                        fs_notice;
  logic          [   FT_W-1:0] fs_lead;
  logic                        fs_pending;
  logic                        fs_strobe;
  logic          [ CODE_W-1:0] fs_code;
  logic                        dn_level;
  logic          [ CODE_W-1:0] dn_code;
  logic          [THERM_W-1:0] dn_therm = '0;
  logic          [THERM_W-1:0] up_therm = '0;
  logic                        up_echo_en;
  logic                        overrun;
  logic                        done;
  logic                        error;
  logic         [ERRORS_W-1:0] error_count;
  logic                        round_active;
  logic                        link_activity;
  csync_status_t               status;

  fw_csync #(
    .MAX_DEV(MAX_DEV)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cen_round    (cen_round),
    .i_cfg          (cfg),
    .i_cfg_next     (cfg),
    .i_start_req    (start_req),
    .i_frame_busy   (frame_busy),
    .i_flush        (1'b0),
    .i_frame_end    (frame_end),
    .i_cmd_round    (cmd_round),
    .o_fs_notice    (fs_notice),
    .o_fs_lead      (fs_lead),
    .o_fs_pending   (fs_pending),
    .o_fs_accepted  (),
    .o_fs_strobe    (fs_strobe),
    .o_fs_code      (fs_code),
    .o_dn_level     (dn_level),
    .o_dn_code      (dn_code),
    .i_dn_therm     (dn_therm),
    .i_up_therm     (up_therm),
    .o_up_echo_en   (up_echo_en),
    .o_overrun      (overrun),
    .o_done         (done),
    .o_error        (error),
    .o_error_count  (error_count),
    .o_round_active (round_active),
    .o_link_activity(link_activity),
    .o_status       (status)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  string  test_name;
  int     seed;
  fw_rng  rng;
  int     errors = 0;
  int     checks = 0;

  // Chain around the device: the master above, one device below
  bit     is_master;
  real    master_phase_ps;
  real    up_delay_ps;
  int     up_delay_est;
  real    dn_delay_ps;
  real    dn_asymmetry_ps;
  fw_hop  up_hop;
  fw_hop  dn_hop;
  bit     gate_clock;
  bit     echo_enable = 1'b0;

  longint cycle = -1;
  longint report_cycle = 0;

  function automatic real edge_time(longint index);
    return START_PS + real'(index) * CYCLE_PS;
  endfunction

  task automatic fail(string reason);
    $display("RESULT FAIL %s seed=%0d %s", test_name, seed, reason);
    $error("%s", reason);
    $finish;
  endtask

  function automatic void note_error(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", report_cycle, message);
  endfunction

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  // Edges are placed on absolute times, so the period never drifts
  initial begin
    clk = 1'b0;
    forever begin
      /* verilator lint_off ZERODLY */
      #(edge_time(cycle + 1) - $realtime);
      /* verilator lint_on ZERODLY */
      cycle = cycle + 1;
      clk   = 1'b1;
      #(CYCLE_PS / 2.0);
      clk = 1'b0;
    end
  end

  // Released at a falling edge, so it is first seen by edge RESET_CYCLES
  initial begin
    rst_n = 1'b0;
    repeat (int'(RESET_CYCLES)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail($sformatf("watchdog after %0d cycles", WATCHDOG));
  end

  // ==========================================================================
  // Upstream launches of the virtual master
  // ==========================================================================

  // The master grid numbers instants like the local cycles, so grid instant g
  // is the master edge PHI after local edge g
  function automatic real grid_time(real q_units);
    return START_PS + master_phase_ps + q_units * CODE_PS;
  endfunction

  function automatic void up_pulse(longint grid, int sweep, int rho, longint width);
    longint q;
    q = fw_chain_launch_q(grid, 0, up_delay_est, sweep, rho);
    up_hop.down.drive(grid_time(real'(q)), 1'b1);
    up_hop.down.drive(grid_time(real'(q)) + width * CYCLE_PS, 1'b0);
  endfunction

  typedef enum int {
    FAULT_NONE,
    FAULT_LOST,
    FAULT_DUPLICATE,
    FAULT_MALFORMED
  } fault_e;

  // A ROUND arriving at grid instant g and the 64 probes of its round
  function automatic void up_round(longint grid, fault_e fault, int fault_slot);
    up_pulse(grid, 0, 8, ROUND_WIDTH);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot == fault_slot && fault == FAULT_LOST) continue;
      up_pulse(grid + 32 * (longint'(slot) + 1), slot % 8, fw_chain_probe_rho(slot),
               (slot == fault_slot && fault == FAULT_MALFORMED) ? 64'd3 : PROBE_WIDTH);
      if (slot == fault_slot && fault == FAULT_DUPLICATE) begin
        up_pulse(grid + 32 * (longint'(slot) + 1) + 6, 0, 8, PROBE_WIDTH);
      end
    end
  endfunction

  function automatic void up_fs(longint grid);
    up_pulse(grid, 0, 8, FS_WIDTH);
  endfunction

  // ==========================================================================
  // Sampler vectors and the reference receiver
  // ==========================================================================

  // Reference state
  int     ref_phi = 0;
  int     ref_delay = 0;
  bit     ref_phi_valid = 1'b0;
  bit     ref_delay_valid = 1'b0;
  bit     ref_err_up = 1'b0;
  bit     ref_err_dn = 1'b0;
  bit     ref_in_round = 1'b0;
  longint ref_round_grid;
  longint ref_round_end;
  longint ref_watch_from;
  bit     gap_dn_error = 1'b0;
  longint ref_active_until = -1;
  int     ref_rounds_left = 0;
  longint ref_frame_end = -1;
  longint ref_pending_from = -1;
  longint ref_strobe_cycle = -1;
  int     ref_strobe_code = 0;
  int     ref_code_held = 0;

  // Expected events, indexed by cycle
  int     expect_error             [longint];
  int     expect_done              [longint];
  int     expect_activity          [longint];
  int     expect_notice            [longint];
  longint expect_lead              [longint];
  int     expect_overrun           [longint];
  longint expect_echo_on = -1;
  longint expect_echo_off = -1;
  longint echo_off_cycle = -1;
  longint echo_on_cycle = -1;
  longint master_next_round = -1;
  longint round_request_cycle = -1;
  longint frame_request_cycle = -1;
  bit     round_held = 1'b0;

  // Errors of one cycle add up
  function automatic void add_error(longint at_cycle);
    if (expect_error.exists(at_cycle)) expect_error[at_cycle]++;
    else expect_error[at_cycle] = 1;
  endfunction

  function automatic int expected_errors(longint at_cycle);
    return expect_error.exists(at_cycle) ? expect_error[at_cycle] : 0;
  endfunction

  // A pulse is stuck in the first vector d after its rising vector c, with n
  // ones, for which 512(d - c) + 64n > 3328, if bit 7 of that vector is still
  // 1. Its falling edge then makes nothing.
  bit     rx_high      [2] = '{1'b0, 1'b0};
  bit     rx_stuck     [2] = '{1'b0, 1'b0};
  longint rx_rise_cycle[2];
  int     rx_rise_ones [2];
  longint stuck_seen   [2] [$];

  function automatic longint stuck_cycle(longint rise_cycle, int ones);
    longint vector_cycle;
    vector_cycle = rise_cycle + 1;
    while (512 * (vector_cycle - rise_cycle) + 64 * longint'(ones) <= FS_LONGEST) vector_cycle++;
    return vector_cycle;
  endfunction

  // A wire high in the first vector after reset is timed as a rising edge in
  // that vector with every bit set. It makes no edge, so the receiver model
  // never reports it, and only the stuck limit can.
  function automatic void track_reset(int side, longint at_cycle, logic [THERM_W-1:0] vector);
    fw_chain_rx_reset(side);
    rx_high[side]       = vector[THERM_W-1];
    rx_stuck[side]      = 1'b0;
    rx_rise_cycle[side] = at_cycle;
    rx_rise_ones[side]  = THERM_W;
  endfunction

  function automatic int track_stuck(int side, longint at_cycle, logic [THERM_W-1:0] vector,
                                     int result);
    bit was_stuck;
    if (result == RX_RISE) begin
      rx_high[side]       = 1'b1;
      rx_stuck[side]      = 1'b0;
      rx_rise_cycle[side] = at_cycle;
      rx_rise_ones[side]  = $countones(vector);
      return result;
    end
    if (result == RX_PULSE) begin
      was_stuck      = rx_stuck[side];
      rx_high[side]  = 1'b0;
      rx_stuck[side] = 1'b0;
      return was_stuck ? RX_NONE : RX_PULSE;
    end
    if (rx_high[side] && !rx_stuck[side] && vector[THERM_W-1] &&
        at_cycle == stuck_cycle(rx_rise_cycle[side], rx_rise_ones[side])) begin
      rx_stuck[side] = 1'b1;
      stuck_seen[side].push_back(at_cycle);
      $display("stuck pulse on the %s wire: rising vector %0d with %0d ones, decided in %0d",
               (side == 0) ? "upstream" : "echo", rx_rise_cycle[side], rx_rise_ones[side],
               at_cycle);
      return RX_STUCK;
    end
    return result;
  endfunction

  // Expected launches on the down wire, in order
  typedef struct {
    longint rise_cycle;
    int     code;
    longint width;
    int     slot;
  } launch_t;

  launch_t expect_launches    [$];

  int      rounds_done = 0;
  int      rounds_aborted = 0;
  int      rounds_errored = 0;
  int      frames_started = 0;
  int      up_ties = 0;
  int      dn_ties = 0;
  int      code_ties = 0;
  int      odd_launches = 0;

  function automatic void expect_launch(longint grid, int sweep, int rho, longint width, int slot);
    launch_t launch;
    longint  q;
    if (cfg.last || cfg.role == ROLE_SINGLE) return;
    q                 = fw_chain_launch_q(grid, ref_phi, ref_delay, sweep, rho);
    launch.rise_cycle = (q >>> 6) - TX_LAT;
    launch.code       = int'(q & 63);
    launch.width      = width;
    launch.slot       = slot;
    expect_launches.push_back(launch);
    if (slot >= 0) fw_chain_dn_launch(slot, q);
  endfunction

  function automatic string launch_name(launch_t launch);
    if (launch.slot >= 0) return $sformatf("probe %0d", launch.slot);
    return (launch.width == FS_WIDTH) ? "FS" : "ROUND";
  endfunction

  // Round start at grid instant g, from the ROUND decode or the master
  // command. Events acted on from watch_from belong to the round.
  function automatic void begin_round(longint grid, longint round_rise, bit upstream_side,
                                      longint watch_from);
    ref_in_round   = 1'b1;
    ref_round_grid = grid;
    ref_round_end  = grid + ROUND_END;
    ref_watch_from = watch_from;
    echo_off_cycle = ref_round_end + HOP;
    if (upstream_side) fw_chain_up_begin(round_rise);
    fw_chain_dn_begin();

    // A zero-width pulse fails the side for an echo error of the gap
    if (gap_dn_error) fw_chain_dn_pulse(0, 0);
    gap_dn_error = 1'b0;
    expect_launch(grid + 32, 0, 8, ROUND_WIDTH, -1);
    if (!cfg.last && ((2 * ref_phi - ref_delay) % 4 + 4) % 4 == 1) odd_launches++;
    if (!cfg.last) echo_on_cycle = expect_launches[$].rise_cycle + ROUND_WIDTH + ECHO_ON;
    for (int slot = 0; slot < SLOTS; slot++) begin
      expect_launch(grid + 32 * (longint'(slot) + 2), slot % 8, fw_chain_probe_rho(slot),
                    PROBE_WIDTH, slot);
    end
  endfunction

  // Launches that would rise after the abort cycle never come
  function automatic void abort_round(longint abort_cycle);
    gap_dn_error = 1'b0;
    if (!ref_in_round) begin
      ref_rounds_left  = 0;
      ref_active_until = abort_cycle;
      rounds_aborted++;
      return;
    end
    ref_in_round    = 1'b0;
    ref_rounds_left = 0;
    expect_echo_off  = abort_cycle;
    echo_off_cycle   = abort_cycle;
    ref_active_until = abort_cycle;
    rounds_aborted++;
    while (expect_launches.size() > 0 && expect_launches[$].rise_cycle > abort_cycle &&
           expect_launches[$].width != FS_WIDTH) begin
      void'(expect_launches.pop_back());
    end
  endfunction

  function automatic void end_round();
    int phi;
    int delay;
    bit up_error;
    bit dn_error;
    up_error = 1'b0;
    dn_error = 1'b0;
    if (!is_master) begin
      up_error = fw_chain_up_end(phi) != 0;
      if (!up_error) begin
        ref_phi       = phi;
        ref_phi_valid = 1'b1;
        up_ties += fw_chain_up_tie_down();
      end
    end
    if (!cfg.last) begin
      dn_error = fw_chain_dn_end(delay) != 0;
      if (!dn_error) begin
        ref_delay       = delay;
        ref_delay_valid = 1'b1;
        dn_ties += fw_chain_dn_tie_down();
      end
    end
    ref_err_up       = up_error;
    ref_err_dn       = dn_error;
    ref_active_until = cycle;
    $display("round end at cycle %0d: ERR_UP %0d ERR_DN %0d, PHI %0d D %0d", cycle, up_error,
             dn_error, ref_phi, ref_delay);
    ref_in_round = 1'b0;
    expect_done[cycle] = 1;
    if (up_error || dn_error) begin
      add_error(cycle);
      rounds_errored++;
    end
    rounds_done++;
  endfunction

  // Frame start from an FS reading (slave) or a request (master)
  function automatic void frame_start(longint grid, longint notice_cycle);
    int     rounded;
    longint strobe;
    rounded = fw_chain_phi_code(ref_phi) + 64 * fw_chain_phi_carry(ref_phi);
    if (!is_master && ref_phi % 16 == 4) code_ties++;
    strobe  = grid + longint'(cfg.fs_latency) - HOP * longint'(cfg.position) + longint'(rounded) / 64;
    ref_strobe_cycle = strobe;
    ref_strobe_code = rounded % 64;
    ref_frame_end = strobe + FRAME_CYCLES;
    ref_pending_from = notice_cycle;
    expect_notice[notice_cycle] = 1;
    expect_lead[notice_cycle] = strobe - notice_cycle;
    expect_launch(grid + 32, 0, 8, FS_WIDTH, -1);
    frames_started++;
  endfunction

  function automatic bit frame_pending_or_running(longint at_cycle);
    return ref_pending_from >= 0 && at_cycle <= ref_frame_end;
  endfunction

  // The round takes the events acted on from its watch start through
  // g_R + 2111. On the master the cycles between two rounds of one request
  // belong to the next round.
  function automatic bit round_takes(longint acted);
    return ref_in_round && acted >= ref_watch_from && acted < ref_round_end;
  endfunction

  function automatic bit master_gap(longint acted);
    return is_master && ref_rounds_left > 0 && acted >= ref_round_end;
  endfunction

  function automatic bit has_downstream();
    return !cfg.last && cfg.role != ROLE_SINGLE;
  endfunction

  // Upstream vector of cycle c, as the receiver of 9.3 decodes it
  function automatic void reference_upstream(longint at_cycle, logic [THERM_W-1:0] vector);
    int     result;
    longint rise;
    longint fall;
    int     symbol;
    longint grid;
    if (is_master) return;
    result = track_stuck(0, at_cycle, vector, fw_chain_rx_vector(0, at_cycle, int'(vector)));
    if (result == RX_RISE) expect_activity[at_cycle+2] = 1;

    // A stuck pulse is reported at once, and in a round it fails the side
    if (result == RX_STUCK) begin
      add_error(at_cycle + 5);
      rise = fw_chain_rx_rise(0);
      if (round_takes(at_cycle + 3)) fw_chain_up_pulse(rise, rise + 4 * FS_LONGEST);
      return;
    end
    if (result != RX_PULSE) return;
    rise   = fw_chain_rx_rise(0);
    fall   = fw_chain_rx_fall(0);
    symbol = fw_chain_symbol(fall - rise);

    if (symbol == SYM_FS) begin
      if (frame_pending_or_running(at_cycle + 3)) begin
        expect_overrun[at_cycle+5] = 1;
        add_error(at_cycle + 5);
      end else begin
        if (ref_in_round && at_cycle + 3 < ref_round_end) abort_round(at_cycle + 3);
        grid = fw_chain_snap(rise, ref_phi);
        frame_start(grid, at_cycle + 5);
      end
    end else if (round_takes(at_cycle + 3)) begin
      fw_chain_up_pulse(rise, fall);
    end else if (symbol == SYM_ROUND) begin
      if (frame_pending_or_running(at_cycle + 3)) begin
        add_error(at_cycle + 5);
      end else begin
        grid = fw_chain_snap(rise, ref_phi);
        expect_echo_on = at_cycle + 4;
        begin_round(grid, rise, 1'b1, at_cycle + 5);
        expect_echo_off = ref_round_end;
      end
    end else if (symbol == SYM_ERROR) begin
      add_error(at_cycle + 5);
    end
  endfunction

  // Echo pulses wait for the cycle in which the device acts on them, three
  // cycles after their vector, because the master's round can start in
  // between
  typedef struct {
    longint acted;
    bit     stuck;
    longint rise;
    longint fall;
  } echo_pulse_t;

  echo_pulse_t echo_pulses[$];

  function automatic void reference_echo(longint at_cycle, logic [THERM_W-1:0] vector);
    int          result;
    echo_pulse_t pulse;
    result = track_stuck(1, at_cycle, vector, fw_chain_rx_vector(1, at_cycle, int'(vector)));
    if (result != RX_STUCK && result != RX_PULSE) return;
    pulse.acted = at_cycle + 3;
    pulse.stuck = result == RX_STUCK;
    pulse.rise  = fw_chain_rx_rise(1);
    pulse.fall  = pulse.stuck ? pulse.rise + 4 * FS_LONGEST : fw_chain_rx_fall(1);
    echo_pulses.push_back(pulse);
  endfunction

  // The echo wire is judged only in a round on a device with a downstream
  // side, and a stuck pulse there is an error at once
  function automatic void act_on_echo(longint at_cycle);
    echo_pulse_t pulse;
    while (echo_pulses.size() > 0 && echo_pulses[0].acted <= at_cycle) begin
      pulse = echo_pulses.pop_front();
      if (!has_downstream()) continue;
      if (round_takes(pulse.acted)) begin
        fw_chain_dn_pulse(pulse.rise, pulse.fall);
      end else if (master_gap(pulse.acted)) begin
        gap_dn_error = 1'b1;
      end else begin
        continue;
      end
      if (pulse.stuck) add_error(pulse.acted + 2);
    end
  endfunction

  // Stuck-high windows at the sampler, in ps
  real up_stuck_from = 0.0;
  real up_stuck_until = 0.0;
  real echo_stuck_from = 0.0;
  real echo_stuck_until = 0.0;

  function automatic logic [THERM_W-1:0] stick(logic [THERM_W-1:0] vector, real edge_ps,
                                               real from_ps, real until_ps);
    real sample_ps;
    for (int bit_index = 0; bit_index < THERM_W; bit_index++) begin
      sample_ps = edge_ps - real'(PHY_RX_LAT) * CYCLE_PS + real'(bit_index) * BIN_PS;
      if (sample_ps >= from_ps && sample_ps < until_ps) vector[bit_index] = 1'b1;
    end
    return vector;
  endfunction

  // Sampler time at which a wire must stick so that its rising edge is read
  // in the vector of the given cycle with the given number of ones
  function automatic real stuck_start(longint rise_cycle, int ones);
    return edge_time(rise_cycle) - real'(PHY_RX_LAT) * CYCLE_PS + (real'(7 - ones) + 0.5) * BIN_PS;
  endfunction

  // One process keeps the order: check the cycle that ended, then present
  // the vectors of the new cycle and advance the reference
  always @(posedge clk) begin
    logic [THERM_W-1:0] up_vector;
    logic [THERM_W-1:0] dn_vector;
    check_outputs(cycle - 1);

    // The device below enables its loopback once the ROUND has passed and
    // keeps it until its own round ends, 32 cycles after this one
    if (cycle == echo_off_cycle) echo_enable <= 1'b0;
    if (cycle == echo_on_cycle) echo_enable <= 1'b1;
    if (!ref_in_round && expect_launches.size() > 0 && expect_launches[0].width == FS_WIDTH &&
        cycle >= expect_launches[0].rise_cycle - 1) begin
      echo_enable <= 1'b0;
    end

    // A round request waits until no frame is pending or running and no
    // round runs, then the master starts its rounds back to back
    if (is_master && cfg.role != ROLE_SINGLE && round_request_cycle == cycle) round_held = 1'b1;
    if (is_master && cfg.role != ROLE_SINGLE && cfg.auto_round && ref_pending_from >= 0 &&
        cycle == ref_frame_end) begin
      round_held = 1'b1;
    end
    if (is_master && round_held && !frame_pending_or_running(
            cycle
        ) && !ref_in_round && ref_rounds_left == 0 && frame_request_cycle != cycle) begin
      round_held        = 1'b0;
      ref_rounds_left   = int'(cfg.rounds);
      master_next_round = cycle;
    end
    if (is_master && ref_rounds_left > 0 && !ref_in_round && cycle == master_next_round) begin
      begin_round(cycle + 32, 0, 1'b0,
                  (ref_rounds_left == int'(cfg.rounds)) ? cycle + 2 : ref_round_end);
      ref_rounds_left--;
      master_next_round = cycle + ROUND_PERIOD;
    end

    up_vector = stick(up_hop.down.sample(edge_time(cycle)), edge_time(cycle), up_stuck_from,
                      up_stuck_until);
    dn_hop.loop_advance(edge_time(cycle) - 10.0);
    dn_vector = stick(dn_hop.echo.sample(edge_time(cycle)), edge_time(cycle), echo_stuck_from,
                      echo_stuck_until);
    up_therm <= up_vector;
    dn_therm <= dn_vector;
    if (cycle == FIRST_VECTOR) begin
      track_reset(0, cycle, up_vector);
      track_reset(1, cycle, dn_vector);
    end
    if (cycle >= FIRST_VECTOR) begin
      reference_upstream(cycle, up_vector);
      reference_echo(cycle, dn_vector);
      act_on_echo(cycle);
      if (ref_in_round && cycle == ref_round_end) end_round();
    end
    if (cycle % 1024 == 0) begin
      up_hop.prune(edge_time(cycle) - HISTORY_PS);
      dn_hop.prune(edge_time(cycle) - HISTORY_PS);
    end
  end

  // ==========================================================================
  // Downstream device: loopback enable and launch capture
  // ==========================================================================

  longint launch_rise = -1;
  int     launch_code = 0;
  bit     level_last = 1'b0;

  // Echo faults, applied to the probe of one slot in one round
  fault_e echo_fault = FAULT_NONE;
  int     echo_fault_slot = 0;
  int     echo_fault_round = 0;
  bit     echo_drop = 1'b0;

  // A second echo PROBE follows the true one by four cycles, which stays in
  // the slot's echo window only while the round trip is short
  function automatic void echo_duplicate(longint at_cycle, int code);
    real arrival_ps;
    arrival_ps = edge_time(at_cycle) + PHY_TX_LAT * CYCLE_PS + code * CODE_PS + dn_hop.forward_ps +
        PHY_LOOP_PS + 4.0 * CYCLE_PS;
    dn_hop.echo.drive(arrival_ps, 1'b1);
    dn_hop.echo.drive(arrival_ps + real'(PROBE_WIDTH) * CYCLE_PS, 1'b0);
  endfunction

  // Outputs of cycle c are read once the flops of edge c settled
  always @(posedge clk) begin
    longint  at_cycle;
    launch_t expected;
    at_cycle = cycle;
    #1;
    report_cycle = at_cycle;

    // A lost echo is made by keeping the probe off the down wire
    if (rst_n && dn_level && !level_last) begin
      echo_drop = 1'b0;
      if (echo_fault != FAULT_NONE && rounds_done == echo_fault_round &&
          expect_launches.size() > 0 && expect_launches[0].slot == echo_fault_slot) begin
        if (echo_fault == FAULT_LOST) echo_drop = 1'b1;
        else echo_duplicate(at_cycle, int'(dn_code));
      end
    end
    dn_hop.launch(edge_time(at_cycle), dn_level && !echo_drop, int'(dn_code));
    dn_hop.set_enable(edge_time(at_cycle), echo_enable);

    if (rst_n && dn_level && !level_last) begin
      launch_rise = at_cycle;
      launch_code = int'(dn_code);
      if (cfg.last) note_error("LAST device drives the down wire");
    end
    if (rst_n && dn_level && level_last && int'(dn_code) != launch_code) begin
      note_error("launch code changed during a pulse");
    end
    if (rst_n && !dn_level && level_last) begin
      if (expect_launches.size() == 0) begin
        note_error($sformatf(
                   "unexpected launch at cycle %0d code %0d width %0d",
                   launch_rise,
                   launch_code,
                   at_cycle - launch_rise
                   ));
      end else begin
        expected = expect_launches.pop_front();
        checks++;
        if (expected.rise_cycle != launch_rise || expected.code != launch_code ||
            expected.width != at_cycle - launch_rise) begin
          note_error($sformatf(
                     {
                       "launch %s: rise %0d code %0d width %0d, expected rise %0d ",
                       "code %0d width %0d"
                     },
                     launch_name(
                         expected
                     ),
                     launch_rise,
                     launch_code,
                     at_cycle - launch_rise,
                     expected.rise_cycle,
                     expected.code,
                     expected.width
                     ));
        end
      end
    end
    level_last = dn_level;
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================

  longint last_strobe = -1;
  int     strobes = 0;
  int     errors_counted = 0;
  longint error_cycles[$];
  int     counted_at  [longint];

  // Outputs of the cycle that just ended, against the reference state
  task automatic check_outputs(longint at_cycle);
    report_cycle = at_cycle;
    if (rst_n && at_cycle > RESET_CYCLES) begin
      checks++;

      // Event pulses
      if (error != (expected_errors(at_cycle) != 0) ||
          int'(error_count) != expected_errors(at_cycle)) begin
        note_error($sformatf("o_error %0d count %0d, expected %0d errors", error, error_count,
                             expected_errors(at_cycle)));
      end
      if (error_count != 0) begin
        errors_counted += int'(error_count);
        error_cycles.push_back(at_cycle);
        counted_at[at_cycle] = int'(error_count);
        $display("cycle %0d: %0d cascade errors", at_cycle, error_count);
      end
      if (done != expect_done.exists(at_cycle)) begin
        note_error($sformatf("o_done %0d, expected %0d", done, expect_done.exists(at_cycle)));
      end
      if (overrun != expect_overrun.exists(at_cycle)) begin
        note_error($sformatf("o_overrun %0d, expected %0d", overrun, expect_overrun.exists(at_cycle)
                   ));
      end
      if (link_activity != expect_activity.exists(at_cycle)) begin
        note_error(
            $sformatf(
            "o_link_activity %0d, expected %0d", link_activity, expect_activity.exists(at_cycle)));
      end

      // Frame-start notice and strobe
      if (fs_notice != expect_notice.exists(at_cycle)) begin
        note_error($sformatf(
                   "o_fs_notice %0d, expected %0d", fs_notice, expect_notice.exists(at_cycle)));
      end else if (fs_notice && fs_lead != FT_W'(expect_lead[at_cycle])) begin
        note_error($sformatf("o_fs_lead %0d, expected %0d", fs_lead, expect_lead[at_cycle]));
      end
      if (fs_notice && !fs_pending) note_error("o_fs_pending low with the notice");
      if (fs_strobe != (at_cycle == ref_strobe_cycle)) begin
        note_error($sformatf("o_fs_strobe %0d, expected at cycle %0d", fs_strobe, ref_strobe_cycle
                   ));
      end
      if (fs_strobe) begin
        strobes++;
        if (int'(fs_code) != ref_strobe_code) begin
          note_error($sformatf("o_fs_code %0d, expected %0d", fs_code, ref_strobe_code));
        end
        ref_code_held = ref_strobe_code;
      end
      if (ref_strobe_cycle >= 0 && at_cycle > ref_strobe_cycle && int'(fs_code) != ref_code_held) begin
        note_error("o_fs_code changed after the strobe");
      end
      if (fs_pending && !(ref_pending_from >= 0 && at_cycle >= ref_pending_from &&
                          at_cycle <= ref_strobe_cycle)) begin
        note_error("o_fs_pending outside a pending frame");
      end

      // Round window
      if (!is_master && expect_echo_on >= 0) begin
        if (at_cycle >= expect_echo_on && at_cycle < expect_echo_off && !up_echo_en &&
            ref_in_round) begin
          note_error("o_up_echo_en low in the round");
        end
        if ((at_cycle < expect_echo_on || at_cycle > expect_echo_off) && up_echo_en) begin
          note_error("o_up_echo_en high outside the round");
        end
        if (at_cycle == expect_echo_on - 1 && up_echo_en) note_error("o_up_echo_en early");
      end
      if (ref_in_round && at_cycle >= ref_round_grid - 31 && !round_active &&
          (is_master || at_cycle >= expect_echo_on)) begin
        note_error("o_round_active low in the round");
      end
      if (!ref_in_round && ref_rounds_left == 0 && round_active && at_cycle > ref_active_until &&
          ref_active_until >= 0) begin
        note_error("o_round_active high after the rounds ended");
      end

      // Status: estimates change only at the round end
      if (status.phi_valid != ((cfg.role == ROLE_MASTER) || ref_phi_valid) ||
          status.delay_valid != ref_delay_valid ||
          status.phi != PHI_W'(ref_phi) ||
          (!cfg.last && status.delay != DELAY_W'(ref_delay))) begin
        note_error($sformatf(
                   "status PHI %0d/%0d D %0d/%0d, expected PHI %0d/%0d D %0d/%0d",
                   status.phi,
                   status.phi_valid,
                   status.delay,
                   status.delay_valid,
                   ref_phi,
                   (cfg.role == ROLE_MASTER) || ref_phi_valid,
                   ref_delay,
                   ref_delay_valid
                   ));
      end
      if (status.err_up != ref_err_up || status.err_dn != ref_err_dn) begin
        note_error($sformatf(
                   "status ERR_UP %0d ERR_DN %0d, expected %0d %0d",
                   status.err_up,
                   status.err_dn,
                   ref_err_up,
                   ref_err_dn
                   ));
      end
    end
  endtask

  // Frame emulation: busy from the cycle after the notice through FE
  always @(posedge clk) begin
    frame_busy <= rst_n && ref_pending_from >= 0 && cycle > ref_pending_from &&
                  cycle <= ref_frame_end;
    frame_end <= rst_n && cycle == ref_frame_end;
  end

  // Round clock enable: open during reset, otherwise from 16 cycles after
  // o_round_active rises until it falls when the test gates it
  localparam longint CEN_DELAY = 16;

  longint active_since = -1;

  always @(posedge clk) begin
    if (!round_active) active_since = -1;
    else if (active_since < 0) active_since = cycle;
    cen_round <= !gate_clock || !rst_n || (active_since >= 0 && cycle >= active_since + CEN_DELAY);
  end

  // ==========================================================================
  // Master commands
  // ==========================================================================

  // Requests are announced at the falling edge before their cycle, so the
  // reference sees them in the cycle the device does
  task automatic request_frame();
    longint request;
    @(negedge clk);
    request             = cycle + 1;
    frame_request_cycle = request;
    @(posedge clk);
    start_req <= 1'b1;
    if (frame_pending_or_running(request)) begin
      expect_overrun[request+1] = 1;
    end else begin
      if (ref_in_round || ref_rounds_left > 0) abort_round(request);
      round_held = 1'b0;
      frame_start(request + 32, request + 1);
      ref_strobe_code = 0;
    end
    @(posedge clk);
    start_req <= 1'b0;
  endtask

  task automatic request_rounds();
    @(negedge clk);
    round_request_cycle = cycle + 1;
    @(posedge clk);
    cmd_round <= 1'b1;
    @(posedge clk);
    cmd_round <= 1'b0;
  endtask

  task automatic wait_rounds();
    while (round_held || ref_rounds_left > 0 || ref_in_round) @(posedge clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // The role and the chain are chosen before reset ends, as the register
  // file would hold them
  task automatic wait_reset();
    wait (rst_n);
    wait_cycles(8);
  endtask

  task automatic slave_rounds(int count, fault_e fault, int fault_slot);
    longint grid;
    grid = cycle + 40;
    for (int round = 0; round < count; round++) begin
      up_round(grid, (round == count - 1) ? fault : FAULT_NONE, fault_slot);
      while (cycle < grid + ROUND_END + 40) @(posedge clk);
      grid += ROUND_PERIOD;
    end
  endtask

  task automatic slave_frame();
    longint grid;
    grid = cycle + 40;
    up_fs(grid);
    while (cycle < grid + longint'(cfg.fs_latency) + FRAME_CYCLES + 40) @(posedge clk);
  endtask

  task automatic setup(bit master, real phi_units);
    is_master       = master;
    master_phase_ps = phi_units * CYCLE_PS / 512.0;
    up_delay_ps     = rng.uniform_range(500.0, 6000.0);
    up_delay_est    = int'(up_delay_ps * 1024.0 / CYCLE_PS);
    dn_delay_ps     = rng.uniform_range(500.0, 6000.0);
    dn_asymmetry_ps = rng.uniform_range(-50.0, 50.0);
    cfg             = '0;
    cfg.role        = master ? ROLE_MASTER : ROLE_SLAVE;
    cfg.position    = master ? 3'd0 : 3'd1;
    cfg.last        = 1'b0;
    cfg.rounds      = 4'd1;
    cfg.fs_latency  = 16'd160;
  endtask

  task automatic build_hops(real jitter_ps);
    up_hop = new(up_delay_ps, 0.0, jitter_ps, longint'(seed) * 64'd7919 + 1);
    dn_hop = new(dn_delay_ps, dn_asymmetry_ps, jitter_ps, longint'(seed) * 64'd7919 + 2);
    $display("PHI %.2f/512, upstream hop %.1f ps, downstream hop %.1f ps %.1f ps",
             master_phase_ps * 512.0 / CYCLE_PS, up_delay_ps, dn_delay_ps, dn_asymmetry_ps);
  endtask

  function automatic int wrap_units(int amount);
    if (amount > 256) return amount - 512;
    if (amount < -256) return amount + 512;
    return amount;
  endfunction

  // 508 to 511 round up into the next cycle, 0 to 3 stay in the cycle
  function automatic bit in_edge_band(int phi, int target);
    return (target >= 256) ? (phi >= 508 && phi <= 511) : (phi >= 0 && phi <= 3);
  endfunction

  // Every stuck pulse of a side has its error five cycles after its vector
  task automatic check_stuck(int side, int count);
    bit found;
    if (stuck_seen[side].size() != count) begin
      note_error($sformatf("%0d stuck pulses on side %0d, expected %0d", stuck_seen[side].size(),
                           side, count));
    end
    foreach (stuck_seen[side][index]) begin
      found = 1'b0;
      foreach (error_cycles[error_index]) begin
        if (error_cycles[error_index] == stuck_seen[side][index] + 5) found = 1'b1;
      end
      if (!found) begin
        note_error($sformatf("no error for the stuck pulse decided in %0d",
                             stuck_seen[side][index]));
      end
    end
  endtask

  // A quiet point of a probe slot, between the slot's upstream probe and
  // the echo of the probe launched for it, in sampler time
  function automatic real quiet_time(longint grid, int slot);
    return edge_time(grid + 32 * longint'(slot) + 14) + rng.uniform_range(0.0, 6.0 * CYCLE_PS);
  endfunction

  // Sampler time of bit 7 of the vector of a cycle
  function automatic real last_bit_time(longint vector_cycle);
    return edge_time(vector_cycle) - real'(PHY_RX_LAT) * CYCLE_PS + real'(THERM_W - 1) * BIN_PS;
  endfunction

  // Errors counted in one cycle, and the total
  function automatic void expect_counted(longint at_cycle, int count);
    int seen;
    seen = counted_at.exists(at_cycle) ? counted_at[at_cycle] : 0;
    if (seen != count) begin
      note_error($sformatf("%0d errors in cycle %0d, expected %0d", seen, at_cycle, count));
    end
  endfunction

  function automatic void expect_totals(int rounds, int failed, int counted);
    if (rounds_done != rounds || rounds_errored != failed || errors_counted != counted) begin
      note_error($sformatf("%0d rounds, %0d failed, %0d errors, expected %0d, %0d and %0d",
                           rounds_done, rounds_errored, errors_counted, rounds, failed, counted));
    end
  endfunction

  function automatic real stuck_length(int shortest, int longest);
    return real'(rng.range(shortest, longest)) * CYCLE_PS + rng.uniform_range(0.0, CYCLE_PS);
  endfunction

  task automatic run_test();
    real phi_units;
    case (test_name)

      // Exact sequences without jitter, then with jitter
      "csync_exact", "csync_estimate": begin
        setup(1'b0, rng.uniform_range(16.0, 496.0));
        build_hops(test_name == "csync_exact" ? 0.0 : JITTER_PS);
        wait_reset();
        slave_rounds(3, FAULT_NONE, 0);
        slave_frame();
      end

      // Readings on both sides of a clock edge, upstream and echo
      "csync_wrap": begin
        setup(1'b0, rng.uniform_range(-2.0, 2.0));
        if (master_phase_ps < 0.0) master_phase_ps += CYCLE_PS;
        dn_delay_ps = (rng.range(1, 6) * CYCLE_PS - PHY_LOOP_PS +
                       rng.uniform_range(-BIN_PS, BIN_PS)) / 2.0;
        if (dn_delay_ps < 500.0) dn_delay_ps += CYCLE_PS / 2.0;
        dn_asymmetry_ps = 0.0;
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_NONE, 0);
        slave_frame();
      end

      // Round faults keep the previous estimate
      "csync_lost_probe": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_LOST, rng.range(0, SLOTS - 1));
        slave_frame();
      end
      "csync_dup_probe": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_DUPLICATE, rng.range(0, SLOTS - 1));
        slave_frame();
      end

      // Echo faults on the downstream side keep the previous D, on a master
      // for even seeds and on a slave for odd ones
      "csync_lost_echo", "csync_dup_echo": begin
        bit master;
        master = seed % 2 == 0;
        setup(master, master ? 0.0 : rng.uniform_range(0.0, 512.0));
        if (test_name == "csync_dup_echo") dn_delay_ps = rng.uniform_range(500.0, 2500.0);
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        echo_fault       = (test_name == "csync_lost_echo") ? FAULT_LOST : FAULT_DUPLICATE;
        echo_fault_slot  = rng.range(0, SLOTS - 1);
        echo_fault_round = 1;
        wait_reset();
        if (master) begin
          wait_cycles(20);
          request_rounds();
          wait_rounds();
          wait_cycles(40);
          request_frame();
          while (cycle <= ref_frame_end + 4) @(posedge clk);
        end else begin
          slave_rounds(2, FAULT_NONE, 0);
          slave_frame();
        end
        if (rounds_done != 2 || rounds_errored != 1) begin
          note_error($sformatf(
                     "%0d rounds, %0d with errors, expected 2 and 1", rounds_done, rounds_errored));
        end
        if (!ref_delay_valid) note_error("no D kept from the first round");
      end
      "csync_malformed": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_MALFORMED, rng.range(0, SLOTS - 1));
        up_pulse(cycle + 40, 0, 8, 3);
        wait_cycles(100);
        slave_frame();
      end

      // A pulse far too long for any symbol, whose width wraps onto a ROUND
      // in a short width counter
      "csync_long_pulse": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(1, FAULT_NONE, 0);
        up_pulse(cycle + 40, 0, 8, 36);
        wait_cycles(200);
        slave_rounds(1, FAULT_NONE, 0);
        slave_frame();
      end

      // Upstream wire stuck high outside a round: one error, then the wire
      // is ignored until it falls, and a round and a frame follow
      "csync_stuck_up": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(1, FAULT_NONE, 0);
        up_stuck_from  = edge_time(cycle + 20) + rng.uniform_range(0.0, CYCLE_PS);
        up_stuck_until = up_stuck_from + stuck_length(10, 400);
        while (edge_time(cycle) < up_stuck_until + 40.0 * CYCLE_PS) @(posedge clk);
        check_stuck(0, 1);
        slave_rounds(1, FAULT_NONE, 0);
        slave_frame();
        if (rounds_done != 2 || rounds_errored != 0) begin
          note_error($sformatf("%0d rounds, %0d with errors, expected 2 and 0", rounds_done,
                               rounds_errored));
        end
        if (frames_started != 1) note_error("no frame started after the wire fell");
        if (errors_counted != 1) note_error($sformatf("%0d errors, expected 1", errors_counted));
      end

      // Echo wire stuck high in the first of two rounds, on a master for even
      // seeds and on a slave for odd ones: the stuck error at once and the
      // failed round at its end, then a clean round and a frame
      "csync_stuck_echo": begin
        bit     master;
        longint grid;
        master = seed % 2 == 0;
        setup(master, master ? 0.0 : rng.uniform_range(0.0, 512.0));
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        wait_reset();
        if (master) begin
          wait_cycles(20);
          request_rounds();
          while (!ref_in_round) @(posedge clk);
          grid = ref_round_grid;
        end else begin
          grid = cycle + 40;
          up_round(grid, FAULT_NONE, 0);
        end
        echo_stuck_from  = quiet_time(grid, rng.range(3, 55));
        echo_stuck_until = echo_stuck_from + stuck_length(10, 300);
        if (master) begin
          wait_rounds();
          wait_cycles(40);
          request_frame();
          while (cycle <= ref_frame_end + 4) @(posedge clk);
        end else begin
          while (cycle < grid + ROUND_END + 40) @(posedge clk);
          up_round(grid + ROUND_PERIOD, FAULT_NONE, 0);
          while (cycle < grid + ROUND_PERIOD + ROUND_END + 40) @(posedge clk);
          slave_frame();
        end
        check_stuck(1, 1);
        if (rounds_done != 2 || rounds_errored != 1) begin
          note_error($sformatf("%0d rounds, %0d with errors, expected 2 and 1", rounds_done,
                               rounds_errored));
        end
        if (errors_counted != 2) begin
          note_error($sformatf("%0d errors, expected the stuck pulse and the failed round",
                               errors_counted));
        end
        if (!ref_delay_valid || ref_err_dn) note_error("no clean round after the stuck echo");
        if (frames_started != 1) note_error("no frame after the stuck echo");
      end

      // Errors that meet in one cycle: a master's stuck echo with its failed
      // round end (seed mod 3 = 0), a slave's stuck upstream and echo wires in
      // the middle of a round (1), and both with the failed round end (2)
      "csync_error_pair": begin
        int     variant;
        int     up_ones;
        int     echo_ones;
        int     most;
        longint grid;
        longint decide;
        variant = seed % 3;
        setup(variant == 0, (variant == 0) ? 0.0 : rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        up_ones   = rng.range(1, THERM_W);
        echo_ones = rng.range(1, THERM_W);
        if (variant == 0) begin
          wait_cycles(20);
          request_rounds();
          while (!ref_in_round) @(posedge clk);
          decide           = ref_round_end - 5;
          echo_stuck_from  = stuck_start(decide - (stuck_cycle(0, echo_ones)), echo_ones);
          echo_stuck_until = echo_stuck_from + stuck_length(10, 40);
          wait_rounds();
          wait_cycles(200);
          request_rounds();
          wait_rounds();
          wait_cycles(40);
          request_frame();
          while (cycle <= ref_frame_end + 4) @(posedge clk);
        end else begin
          slave_rounds(1, FAULT_NONE, 0);
          grid = cycle + 40;
          up_round(grid, FAULT_NONE, 0);
          if (variant == 1) begin
            decide = grid + 32 * longint'(rng.range(4, 50)) + 24;
          end else begin
            while (!ref_in_round) @(posedge clk);
            decide = ref_round_end - 5;
          end
          up_stuck_from    = stuck_start(decide - stuck_cycle(0, up_ones), up_ones);
          up_stuck_until   = up_stuck_from + stuck_length(10, 40);
          echo_stuck_from  = stuck_start(decide - stuck_cycle(0, echo_ones), echo_ones);
          echo_stuck_until = echo_stuck_from + stuck_length(10, 40);
          while (cycle < grid + ROUND_END + 40) @(posedge clk);
          slave_rounds(1, FAULT_NONE, 0);
          slave_frame();
        end
        most = counted_at.exists(decide + 5) ? counted_at[decide+5] : 0;
        if (most != ((variant == 2) ? 3 : 2)) begin
          note_error($sformatf("%0d errors in cycle %0d, expected %0d", most, decide + 5,
                               (variant == 2) ? 3 : 2));
        end
        if (variant != 0) check_stuck(0, 1);
        check_stuck(1, 1);
        if (stuck_seen[1][0] != decide || (variant != 0 && stuck_seen[0][0] != decide)) begin
          note_error("stuck pulses not decided in the planned vector");
        end
        if (rounds_errored != 1 || frames_started != 1) begin
          note_error($sformatf("%0d rounds with errors and %0d frames, expected 1 and 1",
                               rounds_errored, frames_started));
        end
        if (errors_counted != ((variant == 0) ? 2 : 3)) begin
          note_error($sformatf("%0d errors counted", errors_counted));
        end
      end

      // A stuck pulse acted on in cycle g_R + 2110, 2111 or 2112 of a round,
      // for seeds 1 to 3 in turn. The first two fail the round, the last is
      // outside it. Upstream wire of a slave for seeds 1 to 3, echo wire of a
      // master for 4 to 6.
      "csync_stuck_end": begin
        int     offset;
        bit     echo_side;
        int     ones;
        longint grid;
        longint acted;
        real    from_ps;
        real    until_ps;
        bit     side_failed;
        offset    = int'(ROUND_END) - 2 + (seed - 1) % 3;
        echo_side = ((seed - 1) / 3) % 2 == 1;
        setup(echo_side, echo_side ? 0.0 : rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        if (echo_side) begin
          wait_cycles(20);
          request_rounds();
        end else begin
          slave_rounds(1, FAULT_NONE, 0);
          up_round(cycle + 40, FAULT_NONE, 0);
        end
        while (!ref_in_round) @(posedge clk);
        grid     = ref_round_grid;
        acted    = grid + longint'(offset);
        ones     = rng.range(1, THERM_W);
        from_ps  = stuck_start(acted - 3 - stuck_cycle(0, ones), ones);
        until_ps = from_ps + stuck_length(10, 40);
        $display("stuck pulse to be acted on in cycle g_R + %0d = %0d", offset, acted);
        if (echo_side) begin
          echo_stuck_from  = from_ps;
          echo_stuck_until = until_ps;
          wait_rounds();
          side_failed = ref_err_dn;
          wait_cycles(40);
          request_frame();
          while (cycle <= ref_frame_end + 4) @(posedge clk);
        end else begin
          up_stuck_from  = from_ps;
          up_stuck_until = until_ps;
          while (cycle < grid + ROUND_END + 60) @(posedge clk);
          side_failed = ref_err_up;
          slave_rounds(1, FAULT_NONE, 0);
          slave_frame();
        end
        if (stuck_seen[echo_side].size() != 1 || stuck_seen[echo_side][0] != acted - 3) begin
          note_error("stuck pulse not decided in the planned vector");
        end
        case (offset)
          ROUND_END - 2: expect_counted(grid + ROUND_END, 2);
          ROUND_END - 1: begin
            expect_counted(grid + ROUND_END, 1);
            expect_counted(grid + ROUND_END + 1, 1);
          end
          default: expect_counted(grid + ROUND_END + 2, echo_side ? 0 : 1);
        endcase
        if (side_failed != (offset < ROUND_END)) begin
          note_error($sformatf("round error flag of the side %0d, expected %0d", side_failed,
                               offset < ROUND_END));
        end
        if (offset < ROUND_END) expect_totals(echo_side ? 1 : 3, 1, 2);
        else expect_totals(echo_side ? 1 : 3, 0, echo_side ? 0 : 1);
      end

      // Master with two rounds back to back and a stuck echo pulse acted on
      // in the 64 cycles between them: the error counts at once and the
      // second round fails. Seeds 1 and 2 take the first and the last cycle
      // of the gap.
      "csync_stuck_gap": begin
        int     gap;
        int     ones;
        longint grid;
        longint acted;
        setup(1'b1, 0.0);
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        request_rounds();
        while (!ref_in_round) @(posedge clk);
        case (seed)
          1:       gap = 0;
          2:       gap = int'(ROUND_PERIOD - ROUND_END) - 1;
          default: gap = rng.range(1, int'(ROUND_PERIOD - ROUND_END) - 2);
        endcase
        grid             = ref_round_grid;
        acted            = grid + ROUND_END + longint'(gap);
        ones             = rng.range(1, THERM_W);
        echo_stuck_from  = stuck_start(acted - 3 - stuck_cycle(0, ones), ones);
        echo_stuck_until = echo_stuck_from + stuck_length(10, 20);
        $display("stuck echo pulse to be acted on in cycle %0d, %0d cycles after the round end",
                 acted, gap);
        wait_rounds();
        wait_cycles(40);
        request_frame();
        while (cycle <= ref_frame_end + 4) @(posedge clk);
        check_stuck(1, 1);
        expect_counted(acted + 2, 1);
        expect_counted(grid + ROUND_END, 0);
        expect_counted(grid + ROUND_PERIOD + ROUND_END, 1);
        expect_totals(2, 1, 2);
        if (!ref_err_dn || !ref_delay_valid) note_error("the second round did not fail alone");
      end

      // Upstream wire high from before reset, timed as a rising edge with
      // every bit set in the first vector after reset. It stays high for long
      // (seed mod 4 = 1), through bit 7 of vector + 6 (2, stuck), through bit
      // 7 of vector + 5 (3, not stuck) or for a few cycles (0). A round and a
      // frame follow.
      "csync_stuck_reset": begin
        bit     stuck;
        longint limit;
        real    margin_ps;
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        limit         = FIRST_VECTOR + 6;
        margin_ps        = rng.uniform_range(1.0, CYCLE_PS - 1.0);
        up_stuck_from = 0.0;
        case (seed % 4)
          1:       up_stuck_until = last_bit_time(limit) + stuck_length(1, 400);
          2:       up_stuck_until = last_bit_time(limit) + margin_ps;
          3:       up_stuck_until = last_bit_time(limit - 1) + margin_ps;
          default: up_stuck_until = edge_time(FIRST_VECTOR) + 3.0 * margin_ps;
        endcase
        stuck = (seed % 4 == 1) || (seed % 4 == 2);
        wait_reset();
        while (edge_time(cycle) < up_stuck_until + 40.0 * CYCLE_PS) @(posedge clk);
        if (stuck) begin
          check_stuck(0, 1);
          if (stuck_seen[0][0] != limit) note_error("stuck pulse not decided in vector + 6");
        end else begin
          check_stuck(0, 0);
        end
        if (errors_counted != int'(stuck)) begin
          note_error($sformatf("%0d errors after reset, expected %0d", errors_counted, stuck));
        end
        slave_rounds(1, FAULT_NONE, 0);
        slave_frame();
        expect_totals(1, 0, int'(stuck));
        if (frames_started != 1) note_error("no frame after the wire fell");
      end

      // FS in the middle of a round aborts it
      "csync_fs_round": begin
        longint grid;
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(1, FAULT_NONE, 0);
        grid = cycle + 40;
        up_round(grid, FAULT_NONE, 0);
        up_fs(grid + 32 * rng.range(4, 60) + 16);
        while (cycle < grid + ROUND_END + longint'(cfg.fs_latency) + FRAME_CYCLES) @(posedge clk);
        if (rounds_aborted != 1) note_error("round was not aborted by the FS");
        slave_frame();
      end

      // PHI just below a whole cycle rounds into the next cycle. The virtual
      // master is moved until the estimate lands in the band, because the
      // estimate can sit a few units off the true phase.
      "csync_phi_edge": begin
        int target;
        target = (seed % 2 == 0) ? 510 : 1;
        setup(1'b0, real'(target) + 0.5);
        build_hops(JITTER_PS);
        wait_reset();
        for (int attempt = 0; attempt < 6; attempt++) begin
          slave_rounds(1, FAULT_NONE, 0);
          if (in_edge_band(ref_phi, target)) break;
          master_phase_ps += real'(wrap_units(target - ref_phi)) * CYCLE_PS / 512.0;
          if (master_phase_ps < 0.0) master_phase_ps += CYCLE_PS;
          if (master_phase_ps >= CYCLE_PS) master_phase_ps -= CYCLE_PS;
        end
        if (!in_edge_band(ref_phi, target)) begin
          note_error($sformatf("PHI %0d missed the band around %0d", ref_phi, target));
        end
        slave_frame();
        slave_frame();
      end

      // Ties that round to even differ from rounding up only when the upper
      // neighbour is odd, and the probe dither differs from odd offsets alone
      // only when 2 x PHI - D = 1 mod 4. The virtual master is moved onto
      // PHI = 16m + 4 between rounds, and the rounds go on until a round has
      // met each case on each side.
      "csync_ties": begin
        int target;
        target = 16 * rng.range(1, 30) + 4;
        setup(1'b0, real'(target));
        build_hops(JITTER_PS);
        wait_reset();
        for (int attempt = 0; attempt < 48; attempt++) begin
          slave_rounds(1, FAULT_NONE, 0);
          if (up_ties > 0 && dn_ties > 0 && odd_launches > 0 && ref_phi % 16 == 4) break;
          master_phase_ps += real'(wrap_units(target - ref_phi)) * CYCLE_PS / 512.0;
          if (master_phase_ps < 0.0) master_phase_ps += CYCLE_PS;
          if (master_phase_ps >= CYCLE_PS) master_phase_ps -= CYCLE_PS;
        end
        slave_frame();
        $display("%0d rounds, ties rounded down: %0d upstream, %0d downstream, %0d code",
                 rounds_done, up_ties, dn_ties, code_ties);
        $display("%0d rounds launched with 2 x PHI - D = 1 mod 4", odd_launches);
        if (up_ties == 0 || dn_ties == 0 || odd_launches == 0 || code_ties == 0) begin
          note_error("not every tie and launch case was met");
        end
      end

      // Round clock gated outside rounds
      "csync_gated": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        gate_clock = 1'b1;
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_NONE, 0);
        slave_frame();
      end

      // Master: requests, overrun, rounds and FS launches
      "csync_master": begin
        setup(1'b1, 0.0);
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        request_rounds();
        wait_rounds();
        wait_cycles(40);
        request_frame();
        wait_cycles(10);
        request_frame();
        while (cycle <= ref_frame_end + 4) @(posedge clk);
        request_frame();
        while (cycle <= ref_frame_end + 4) @(posedge clk);
        if (rounds_done != 2) note_error($sformatf("%0d rounds done, expected 2", rounds_done));
      end

      // A single device starts frames, ignores rounds and the upstream wire
      "csync_single": begin
        setup(1'b1, 0.0);
        cfg.role = ROLE_SINGLE;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        request_rounds();
        up_round(cycle + 40, FAULT_NONE, 0);
        wait_cycles(300);
        request_frame();
        while (cycle <= ref_frame_end + 4) @(posedge clk);
        if (rounds_done != 0) note_error("a single device ran a round");
      end

      // LAST devices launch nothing but keep the round timing
      "csync_last": begin
        setup(1'b0, rng.uniform_range(0.0, 512.0));
        cfg.last = 1'b1;
        build_hops(JITTER_PS);
        wait_reset();
        slave_rounds(2, FAULT_NONE, 0);
        slave_frame();
      end
      "csync_master_last": begin
        setup(1'b1, 0.0);
        cfg.last   = 1'b1;
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        request_rounds();
        wait_rounds();
        wait_cycles(40);
        request_frame();
        while (cycle <= ref_frame_end + 4) @(posedge clk);
        if (rounds_done != 2) note_error($sformatf("%0d rounds done, expected 2", rounds_done));
      end

      // Rounds after every frame end
      "csync_auto_round": begin
        setup(1'b1, 0.0);
        cfg.auto_round = 1'b1;
        cfg.rounds     = 4'd1;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        for (int frame = 0; frame < 2; frame++) begin
          request_frame();
          while (cycle <= ref_frame_end + 4) @(posedge clk);
          wait_rounds();
          wait_cycles(40);
        end
        if (rounds_done != 2) note_error($sformatf("%0d rounds done, expected 2", rounds_done));
      end

      // Master: rounds held by a frame, and a held request dropped by an FS
      "csync_master_hold": begin
        setup(1'b1, 0.0);
        cfg.rounds = 4'd2;
        build_hops(JITTER_PS);
        wait_reset();
        wait_cycles(20);
        request_frame();
        wait_cycles(10);
        request_rounds();
        wait_rounds();
        if (rounds_done != 2) note_error("rounds held by a frame did not run");
        wait_cycles(40);
        request_rounds();
        wait_cycles(rng.range(100, 2000));
        request_rounds();
        wait_cycles(rng.range(100, 1000));
        request_frame();
        while (cycle <= ref_frame_end + ROUND_PERIOD) @(posedge clk);
        if (rounds_aborted != 1) note_error("the frame request did not abort the round");
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "csync_estimate";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng        = new(longint'(seed));
    gate_clock = 1'b0;
    start_req  = 1'b0;
    cmd_round  = 1'b0;
    frame_busy = 1'b0;
    frame_end  = 1'b0;
    cen_round  = 1'b1;
    run_test();
    wait_cycles(64);

    if (expect_launches.size() != 0) begin
      note_error($sformatf(
                 "%0d launches missing, next %s at cycle %0d",
                 expect_launches.size(),
                 launch_name(
                     expect_launches[0]
                 ),
                 expect_launches[0].rise_cycle
                 ));
    end
    if (strobes != frames_started) begin
      note_error($sformatf("%0d strobes for %0d frames", strobes, frames_started));
    end
    $display("%0d checks, rounds %0d (%0d with errors, %0d aborted), frames %0d, PHI %0d D %0d",
             checks, rounds_done, rounds_errored, rounds_aborted, frames_started, ref_phi,
             ref_delay);
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
