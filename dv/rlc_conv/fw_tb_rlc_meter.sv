// ============================================================================
// fw_tb_rlc_meter.sv : ramp tracker and PLL frequency error meter
// ============================================================================

module fw_tb_rlc_meter
  import fw_tb_rlc_pkg::*;
(
    input     logic        i_clk,
    input     logic        i_rst_n,
    input     logic [31:0] i_fcw,
    input     logic        i_fcw_valid,
    input     logic        i_fcw_start,
    input     logic        i_fcw_ramp,
    input     logic [ 3:0] i_fcw_profile,
    input var real         i_freq,
    input     logic        i_freq_valid,
    input     logic        i_freq_clipped
);

  // ==========================================================================
  // Profiles and ramps
  // ==========================================================================

  localparam int PROFILES = 16;

  typedef struct {
    int     profile;
    longint start_cycle;
    longint last_cycle;
    int     updates;
    bit     open;
    bit     done;
    int     word_errors;
    int     samples;
    int     clipped;
    real    sum_sq;
    real    peak;
    real    rms;
  } ramp_s;

  int unsigned profile_start [PROFILES];
  int          profile_slope [PROFILES];
  int          profile_shift [PROFILES];
  int          lead;
  longint      cyc;
  ramp_s       ramps         [       $];
  int          done_count;
  int          tag_errors;
  int          first_pending;

  initial begin
    for (int q = 0; q < PROFILES; q++) begin
      profile_start[q] = 0;
      profile_slope[q] = 0;
      profile_shift[q] = 4;
    end
    lead          = 0;
    cyc           = -1;
    done_count    = 0;
    tag_errors    = 0;
    first_pending = 0;
  end

  function automatic void set_profile(input int q, input int unsigned start, input int slope,
                                      input int seg_shift);
    profile_start[q] = start;
    profile_slope[q] = slope;
    profile_shift[q] = seg_shift;
  endfunction

  function automatic void set_lead(input int cycles);
    lead = cycles;
  endfunction

  // Calibrated span of a ramp in cycles after its start update: window
  // instants in its own windows, measurement instants in its own span
  function automatic longint span_first();
    return longint'(OUT_LAT + lead);
  endfunction

  function automatic longint span_last(input ramp_s r);
    int covered;
    int length;
    length  = 1 << profile_shift[r.profile];
    covered = 63 * length + length / 2;
    if (r.updates < covered) covered = r.updates;
    return longint'(OUT_LAT + TICK_CYCLES * covered - 1);
  endfunction

  // ==========================================================================
  // Input stream
  // ==========================================================================

  function automatic void close_ramp();
    if (ramps.size() != 0 && ramps[$].open) ramps[$].open = 1'b0;
  endfunction

  function automatic void check_word(input int index);
    int          position;
    int unsigned expected;
    position = ramps[index].updates - 1;
    expected = ramp_word(profile_start[ramps[index].profile], profile_slope[ramps[index].profile],
                         position);
    if (i_fcw !== expected) ramps[index].word_errors++;
  endfunction

  function automatic void take_update();
    ramp_s r;
    if (i_fcw_start) begin
      close_ramp();
      r.profile     = int'(i_fcw_profile);
      r.start_cycle = cyc;
      r.last_cycle  = cyc;
      r.updates     = 1;
      r.open        = 1'b1;
      r.done        = 1'b0;
      r.word_errors = 0;
      r.samples     = 0;
      r.clipped     = 0;
      r.sum_sq      = 0.0;
      r.peak        = 0.0;
      r.rms         = 0.0;
      ramps.push_back(r);
      check_word(ramps.size() - 1);
    end else if (i_fcw_ramp && ramps.size() != 0 && ramps[$].open &&
                 cyc == ramps[$].last_cycle + TICK_CYCLES) begin
      ramps[$].updates++;
      ramps[$].last_cycle = cyc;
      check_word(ramps.size() - 1);
    end else begin
      if (i_fcw_ramp) tag_errors++;
      close_ramp();
    end
  endfunction

  // ==========================================================================
  // Frequency samples
  // ==========================================================================

  // A measurement is reported in the cycle after its instant
  function automatic void take_sample(input longint instant, input real freq, input bit clip);
    longint offset;
    real    error;
    for (int i = ramps.size() - 1; i >= first_pending && i >= 0; i--) begin
      offset = instant - ramps[i].start_cycle;
      if (offset < OUT_LAT) continue;
      if (((offset - OUT_LAT) >> 2) >= ramps[i].updates) break;
      if (offset >= span_first() && offset <= span_last(ramps[i])) begin
        error = freq - ramp_nominal(profile_start[ramps[i].profile],
                                    profile_slope[ramps[i].profile], offset - OUT_LAT);
        ramps[i].samples++;
        if (clip) ramps[i].clipped++;
        ramps[i].sum_sq += error * error;
        if ((error < 0.0 ? -error : error) > ramps[i].peak)
          ramps[i].peak = error < 0.0 ? -error : error;
      end
      break;
    end
  endfunction

  function automatic void finish_ramps();
    while (first_pending < ramps.size()) begin
      if (ramps[first_pending].open) break;
      if (cyc <= ramps[first_pending].start_cycle + OUT_LAT +
          TICK_CYCLES * ramps[first_pending].updates + 1)
        break;
      if (ramps[first_pending].samples != 0)
        ramps[first_pending].rms = $sqrt(
            ramps[first_pending].sum_sq / ramps[first_pending].samples
        );
      ramps[first_pending].done = 1'b1;
      first_pending++;
      done_count++;
    end
  endfunction

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      cyc = -1;
      close_ramp();
    end else begin
      cyc++;
      if (i_fcw_valid) take_update();
      else if (ramps.size() != 0 && ramps[$].open && cyc > ramps[$].last_cycle + TICK_CYCLES)
        close_ramp();
      if (i_freq_valid) take_sample(cyc - 1, i_freq, i_freq_clipped);
      finish_ramps();
    end
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  // Ramps of a profile in order. Learned ramps start after the cycle of the
  // LEARN write, and the baseline is the last ramp before it.
  function automatic void profile_ramps(input int profile, input longint learn_from,
                                        output int base, output int learned[$]);
    base = -1;
    learned.delete();
    for (int i = 0; i < ramps.size(); i++) begin
      if (!ramps[i].done || ramps[i].profile != profile) continue;
      if (ramps[i].start_cycle > learn_from) learned.push_back(i);
      else base = i;
    end
  endfunction

  // The drop must hold at the last learned ramp counted. A failure comes back
  // as its text.
  function automatic string judge(input string test, input string label, input int profile,
                                  input int ramps_needed, input longint learn_from,
                                  input real target_db);
    int  base;
    int  learned  [$];
    int  first;
    real base_rms;
    real rms;
    real drop;
    profile_ramps(profile, learn_from, base, learned);
    if (base < 0 || learned.size() < ramps_needed) begin
      return $sformatf(
          "%s profile %0d: %0d learned ramps measured, expected %0d",
          label,
          profile,
          learned.size(),
          ramps_needed
      );
    end
    base_rms = ramps[base].rms;
    rms      = ramps[learned[ramps_needed-1]].rms;
    drop     = to_db(rms / base_rms);
    first    = 0;
    for (int i = 0; i < ramps_needed && first == 0; i++)
    if (ramps[learned[i]].rms <= base_rms / 10.0) first = i + 1;
    $display(
        "METRIC %s %s profile=%0d base_khz=%.1f ramp_khz=%.2f drop_db=%.1f first_20db_ramp=%0d ramps=%0d peak_khz=%.1f clipped=%0d",
        test, label, profile, base_rms * UNIT_HZ / 1.0e3, rms * UNIT_HZ / 1.0e3, drop, first,
        ramps_needed, ramps[learned[ramps_needed-1]].peak * UNIT_HZ / 1.0e3,
        ramps[learned[ramps_needed-1]].clipped);
    if (drop > -target_db) begin
      return $sformatf(
          "%s profile %0d: learned ramp %0d at %.1f kHz rms, %.1f dB from %.1f kHz, expected -%.0f dB",
          label,
          profile,
          ramps_needed,
          rms * UNIT_HZ / 1.0e3,
          drop,
          base_rms * UNIT_HZ / 1.0e3,
          target_db
      );
    end
    return "";
  endfunction

  function automatic void report_progress(input int profile, input longint learn_from);
    int    base;
    int    learned[$];
    string text;
    profile_ramps(profile, learn_from, base, learned);
    if (base < 0) return;
    text = "";
    for (int i = 0; i < learned.size(); i++) begin
      if (i == 0 || i == 1 || i == 3 || i == 7 || i == 15 || i == 31 || i == 63 ||
          i == learned.size() - 1)
        text = {text, $sformatf(" %0d:%.1f", i + 1, ramps[learned[i]].rms * UNIT_HZ / 1.0e3)};
    end
    $display("profile %0d: base %.1f kHz, learned ramps (ramp:kHz)%s", profile,
             ramps[base].rms * UNIT_HZ / 1.0e3, text);
  endfunction

  function automatic string check_stream();
    if (tag_errors != 0) return $sformatf("%0d tag errors in the input stream", tag_errors);
    foreach (ramps[i]) begin
      if (ramps[i].word_errors != 0) begin
        return $sformatf(
            "ramp %0d of profile %0d: %0d input words off the nominal ramp",
            i,
            ramps[i].profile,
            ramps[i].word_errors
        );
      end
    end
    return "";
  endfunction

endmodule
