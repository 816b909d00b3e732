// ============================================================================
// fw_chain_pkg.sv : cascade PHY constants, noise source and wire models
// ============================================================================

`timescale 1ps / 1fs

package fw_chain_pkg;

  // ==========================================================================
  // PHY constants (times in ps)
  // ==========================================================================

  // verilog_format: off
  localparam real CYCLE_PS     = 1.0e6 / 600.0;
  localparam int  PHY_TX_LAT   = 2;
  localparam int  PHY_RX_LAT   = 2;
  localparam real PHY_LOOP_PS  = CYCLE_PS * 128.0 / 512.0;
  localparam real BIN_PS       = CYCLE_PS / 8.0;
  localparam real CODE_PS      = CYCLE_PS / 64.0;
  localparam real JITTER_PS    = 30.0;
  localparam int  THERM_BITS   = 8;
  localparam real HISTORY_PS   = 200.0 * CYCLE_PS;
  // verilog_format: on

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void fw_chain_reset(input int devices);
  import "DPI-C" function void fw_chain_set_clock(
    input int  device,
    input real phase_ps
  );
  import "DPI-C" function void fw_chain_set_hop(
    input int  hop,
    input real forward_ps,
    input real asymmetry_ps
  );
  import "DPI-C" function real fw_chain_ideal_phi(input int device);
  import "DPI-C" function real fw_chain_ideal_delay(input int hop);
  import "DPI-C" function real fw_chain_loop_delay(input int hop);
  import "DPI-C" function real fw_chain_fs_target(
    input int  device,
    input real master_start_ps
  );
  import "DPI-C" function longint fw_chain_fs_edge(
    input int  device,
    input real instant_ps
  );
  import "DPI-C" function int fw_chain_fs_code(
    input int  device,
    input real instant_ps
  );
  import "DPI-C" function real fw_chain_arrival_ps(
    input int     hop,
    input longint q
  );
  import "DPI-C" function longint fw_chain_vector_cycle(
    input int  device,
    input real at_ps
  );
  import "DPI-C" function longint fw_chain_reading_at(
    input int  device,
    input real at_ps
  );

  // verilog_format: off
  localparam int RX_NONE   = 0;
  localparam int RX_RISE   = 1;
  localparam int RX_PULSE  = 2;
  localparam int SYM_ERROR = 0;
  localparam int SYM_PROBE = 1;
  localparam int SYM_ROUND = 2;
  localparam int SYM_FS    = 3;
  // verilog_format: on

  import "DPI-C" function longint fw_chain_edge_reading(
    input longint cycle,
    input int therm,
    input int rising
  );
  import "DPI-C" function void fw_chain_rx_reset(input int side);
  import "DPI-C" function int fw_chain_rx_vector(
    input int side,
    input longint cycle,
    input int therm
  );
  import "DPI-C" function longint fw_chain_rx_rise(input int side);
  import "DPI-C" function longint fw_chain_rx_fall(input int side);
  import "DPI-C" function int fw_chain_symbol(input longint width);
  import "DPI-C" function longint fw_chain_launch_q(
    input longint grid,
    input int phi,
    input int delay,
    input int sweep,
    input int rho
  );
  import "DPI-C" function int fw_chain_probe_rho(input int slot);
  import "DPI-C" function longint fw_chain_snap(
    input longint reading,
    input int phi
  );
  import "DPI-C" function int fw_chain_phi_code(input int phi);
  import "DPI-C" function int fw_chain_phi_carry(input int phi);
  import "DPI-C" function longint fw_chain_strobe_cycle(
    input longint grid,
    input int latency,
    input int position,
    input int phi
  );
  import "DPI-C" function int fw_chain_fs_kept(
    input longint first_rise,
    input longint request
  );
  import "DPI-C" function void fw_chain_up_begin(input longint round_rise);
  import "DPI-C" function void fw_chain_up_pulse(
    input longint rise,
    input longint fall
  );
  import "DPI-C" function int fw_chain_up_end(output int phi);
  import "DPI-C" function void fw_chain_dn_begin();
  import "DPI-C" function void fw_chain_dn_launch(
    input int slot,
    input longint q
  );
  import "DPI-C" function void fw_chain_dn_pulse(
    input longint rise,
    input longint fall
  );
  import "DPI-C" function int fw_chain_dn_end(output int delay);
  import "DPI-C" function int fw_chain_up_tie_down();
  import "DPI-C" function int fw_chain_dn_tie_down();

  // ==========================================================================
  // Noise source
  // ==========================================================================

  // xorshift64* with a splitmix64 seed scramble, so streams of adjacent seeds
  // do not start correlated
  class fw_rng;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(longint unsigned seed);
      longint unsigned mixed;
      mixed = seed + 64'h9E37_79B9_7F4A_7C15;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      state = (mixed == 0) ? 64'h1 : mixed;
      have_spare = 1'b0;
      spare = 0.0;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Uniform in [0, 1)
    function real uniform();
      longint unsigned bits;
      bits = next() >> 11;
      return real'(bits) / 9007199254740992.0;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (longint'(high) - longint'(low) + 1));
    endfunction

    function real uniform_range(real low, real high);
      return low + (high - low) * uniform();
    endfunction

    // Box-Muller, both values of a pair are used
    function real gauss();
      real u1;
      real u2;
      real radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      u1 = 1.0 - uniform();
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * 3.14159265358979323846 * u2);
      have_spare = 1'b1;
      return radius * $cos(2.0 * 3.14159265358979323846 * u2);
    endfunction
  endclass

  // ==========================================================================
  // Wire: level transitions as seen at the far-end pin
  // ==========================================================================

  class fw_wire;
    real   delay_ps;
    real   jitter_ps;
    fw_rng rng;
    bit    base_level;
    real   times[$];
    bit    levels[$];
    int    drives;
    real   stuck_times[$];
    bit    stuck_levels[$];

    function new(real delay_ps, real jitter_ps, longint unsigned seed);
      this.delay_ps  = delay_ps;
      this.jitter_ps = jitter_ps;
      rng            = new(seed);
      base_level     = 1'b0;
      drives         = 0;
    endfunction

    // A level change at the near-end pin, kept sorted at the far end because
    // jitter can swap two edges that are closer than a few sigma
    function void drive(real near_ps, bit level);
      real far_ps;
      int  slot;
      far_ps = near_ps + delay_ps + jitter_ps * rng.gauss();
      slot   = times.size();
      while (slot > 0 && times[slot-1] > far_ps) slot--;
      times.insert(slot, far_ps);
      levels.insert(slot, level);
      drives++;
    endfunction

    // A stuck wire reads high whatever the near end drives
    function void stick(real far_ps, bit stuck);
      stuck_times.push_back(far_ps);
      stuck_levels.push_back(stuck);
    endfunction

    function bit stuck_at(real at_ps);
      for (int index = stuck_times.size() - 1; index >= 0; index--) begin
        if (stuck_times[index] <= at_ps) return stuck_levels[index];
      end
      return 1'b0;
    endfunction

    function bit level_at(real at_ps);
      if (stuck_at(at_ps)) return 1'b1;
      for (int index = times.size() - 1; index >= 0; index--) begin
        if (times[index] <= at_ps) return levels[index];
      end
      return base_level;
    endfunction

    // Vector presented in the cycle that starts at edge_ps
    function logic [THERM_BITS-1:0] sample (real edge_ps);
      logic [THERM_BITS-1:0] vector;
      real                   first_ps;
      first_ps = edge_ps - PHY_RX_LAT * CYCLE_PS;
      for (int bit_index = 0; bit_index < THERM_BITS; bit_index++) begin
        vector[bit_index] = level_at(first_ps + bit_index * BIN_PS);
      end
      return vector;
    endfunction

    function void prune(real before_ps);
      while (times.size() > 1 && times[1] < before_ps) begin
        base_level = levels[0];
        void'(times.pop_front());
        void'(levels.pop_front());
      end
    endfunction
  endclass

  // ==========================================================================
  // Hop: down wire, loopback at the downstream pin, echo wire
  // ==========================================================================

  class fw_hop;
    fw_wire down;
    fw_wire echo;
    real    forward_ps;
    real    return_ps;
    real    enable_times [$];
    bit     enable_levels[$];
    bit     enable_level;
    bit     loop_enable;
    bit     loop_down;
    bit     loop_stuck;
    bit     loop_output;
    bit     launch_level;
    int     down_cursor;
    int     stuck_cursor;

    function new(real forward_ps, real asymmetry_ps, real jitter_ps, longint unsigned seed);
      this.forward_ps = forward_ps;
      return_ps       = forward_ps + asymmetry_ps;
      down            = new(forward_ps, jitter_ps, seed);
      echo            = new(return_ps, jitter_ps, seed ^ 64'h5DEE_CE66_D1CE_0001);
      enable_level    = 1'b0;
      loop_enable     = 1'b0;
      loop_down       = 1'b0;
      loop_stuck      = 1'b0;
      loop_output     = 1'b0;
      launch_level    = 1'b0;
      down_cursor     = 0;
      stuck_cursor    = 0;
    endfunction

    // Upstream launch through the delay line
    function void launch(real edge_ps, bit level, int code);
      if (level != launch_level) begin
        down.drive(edge_ps + PHY_TX_LAT * CYCLE_PS + code * CODE_PS, level);
        launch_level = level;
      end
    endfunction

    // Downstream loopback enable, effective from the clock edge
    function void set_enable(real edge_ps, bit level);
      if (level != enable_level) begin
        enable_times.push_back(edge_ps);
        enable_levels.push_back(level);
        enable_level = level;
      end
    endfunction

    // Walk the step functions in time order up to until_ps and send every
    // change of (enable AND down-pin level) back on the echo wire
    function void loop_advance(real until_ps);
      real next_down;
      real next_stuck;
      real next_enable;
      real at_ps;
      bit  output_level;
      forever begin
        next_down   = (down_cursor < down.times.size()) ? down.times[down_cursor] : 1.0e30;
        next_stuck  = (stuck_cursor < down.stuck_times.size()) ?
            down.stuck_times[stuck_cursor] : 1.0e30;
        next_enable = (enable_times.size() > 0) ? enable_times[0] : 1.0e30;
        at_ps       = next_down;
        if (next_stuck < at_ps) at_ps = next_stuck;
        if (next_enable < at_ps) at_ps = next_enable;
        if (at_ps > until_ps) break;
        if (next_down == at_ps) begin
          loop_down = down.levels[down_cursor];
          down_cursor++;
        end else if (next_stuck == at_ps) begin
          loop_stuck = down.stuck_levels[stuck_cursor];
          stuck_cursor++;
        end else begin
          loop_enable = enable_levels.pop_front();
          void'(enable_times.pop_front());
        end
        output_level = loop_enable & (loop_down | loop_stuck);
        if (output_level != loop_output) begin
          echo.drive(at_ps + PHY_LOOP_PS, output_level);
          loop_output = output_level;
        end
      end
    endfunction

    // Keep entries the loopback has not consumed yet
    function void prune(real before_ps);
      while (down_cursor > 1 && down.times[1] < before_ps) begin
        down.base_level = down.levels[0];
        void'(down.times.pop_front());
        void'(down.levels.pop_front());
        down_cursor--;
      end
      echo.prune(before_ps);
    endfunction
  endclass

endpackage
