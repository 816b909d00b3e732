// ============================================================================
// tb_chain.sv : cascade chain testbench of complete devices
// ============================================================================

`timescale 1ps / 1fs

module tb_chain
  import fw_pkg::*;
  import fw_chain_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int MAX_DEV      = 8,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512,
  parameter int TS_DEPTH     = 16,
  parameter int NUM_DEV      = MAX_DEV
);

  // ==========================================================================
  // Limits
  // ==========================================================================

  // verilog_format: off
  localparam string       BUILD             = (TABLE_DEPTH == 64) ? "small" : "large";
  localparam real         TARGET_PS         = 250.0;
  localparam int          WATCHDOG          = 400000;
  localparam int          POLL_LIMIT        = 20000;
  localparam int          RESET_CYCLES      = 16;
  localparam logic [63:0] TIME_LOAD         = 64'h0000_0001_0010_0000;

  // Estimate limits in 1/512 cycle (PHI) and 1/1024 cycle (D). With jitter the
  // sampler bins no longer cancel over the sweep, and one round leaves about
  // 2.5/512 rms on PHI per hop, adding up down the chain. The limit is 3.5
  // sigma of that, so a bias of a few units per hop still shows deep in a chain.
  localparam real         PHI_SIGMA_HOP     = 2.5;
  localparam real         PHI_SIGMAS        = 3.5;
  localparam real         DELAY_TOLERANCE   = 12.0;
  // verilog_format: on

  // ==========================================================================
  // Devices and link
  // ==========================================================================

  wire  [NUM_DEV-1:0]              clk;
  logic [NUM_DEV-1:0]              rst_n;
  logic [NUM_DEV-1:0]              dn_level;
  logic [NUM_DEV-1:0][ CODE_W-1:0] dn_code;
  logic [NUM_DEV-1:0][THERM_W-1:0] dn_therm;
  logic [NUM_DEV-1:0][THERM_W-1:0] up_therm;
  logic [NUM_DEV-1:0]              up_echo_en;
  logic [NUM_DEV-1:0]              fs_strobe;
  logic [NUM_DEV-1:0][ CODE_W-1:0] fs_code;

  fw_chain_link #(
    .NUM_DEV(NUM_DEV)
  ) u_link (
    .o_clk       (clk),
    .i_dn_level  (dn_level),
    .i_dn_code   (dn_code),
    .i_up_echo_en(up_echo_en),
    .i_fs_strobe (fs_strobe),
    .i_fs_code   (fs_code),
    .o_up_therm  (up_therm),
    .o_dn_therm  (dn_therm)
  );

  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
  } apb_request_t;

  apb_request_t                  apb_queue        [NUM_DEV]                 [$];
  int unsigned                   apb_posted       [NUM_DEV] = '{default: 0};
  int unsigned                   apb_finished     [NUM_DEV] = '{default: 0};
  logic         [APB_DATA_W-1:0] apb_rdata        [NUM_DEV];
  bit                            apb_error        [NUM_DEV];
  longint                        apb_edge         [NUM_DEV];
  int                            apb_timeouts = 0;
  int                            idle_entries     [NUM_DEV] = '{default: 0};
  bit                            reset_request = 1'b0;
  logic         [   NUM_DEV-1:0] irq_pins;
  logic         [   NUM_DEV-1:0] trigger = '0;

  // Pulses on each device's down wire and in its upstream sampler vectors,
  // in the device's own cycles
  typedef struct {
    longint rise;
    longint fall;
    int     code;
    bit     held;
  } dn_pulse_t;

  typedef struct {
    longint rise_cycle;
    longint fall_cycle;
    longint rise_reading;
    longint fall_reading;
  } up_pulse_t;

  dn_pulse_t                     dn_pulses        [NUM_DEV]                 [$];
  up_pulse_t                     up_pulses        [NUM_DEV]                 [$];
  logic         [     FCW_W-1:0] frame_words      [NUM_DEV]                 [$];
  int                            frame_updates    [NUM_DEV]                 [$];
  longint                        irq_rises        [NUM_DEV]                 [$];

  for (genvar device = 0; device < NUM_DEV; device++) begin : g_dev
    logic                                  psel;
    logic                                  penable;
    logic                                  pwrite;
    logic [   APB_ADDR_W-1:0]              paddr;
    logic [   APB_DATA_W-1:0]              pwdata;
    logic [              3:0]              pstrb;
    logic [   APB_DATA_W-1:0]              prdata;
    logic                                  pready;
    logic                                  pslverr;
    logic                                  irq;
    logic [        FCW_W-1:0]              fcw;
    logic                                  fcw_valid;
    logic                                  fcw_start;
    logic                                  fcw_ramp;
    logic [PROFILE_IDX_W-1:0]              fcw_profile;
    logic [       NUM_TX-1:0]              tx_en;
    logic [       NUM_TX-1:0][PHASE_W-1:0] tx_phase;
    logic                                  rx_en;
    logic                                  adc_win;
    logic                                  adc_sample;
    logic [  NUM_DOMAINS-1:0]              pwr_req;
    logic                                  deep_idle;
    logic                                  idle_seen = 1'b0;

    fw_rcs_top #(
      .NUM_TX      (NUM_TX),
      .MAX_DEV     (MAX_DEV),
      .NUM_PROFILES(NUM_PROFILES),
      .TABLE_DEPTH (TABLE_DEPTH),
      .TS_DEPTH    (TS_DEPTH)
    ) u_dev (
      .i_clk        (clk[device]),
      .i_rst_n      (rst_n[device]),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_trigger    (trigger[device]),
      .o_fcw        (fcw),
      .o_fcw_valid  (fcw_valid),
      .o_fcw_start  (fcw_start),
      .o_fcw_ramp   (fcw_ramp),
      .o_fcw_profile(fcw_profile),
      .o_tx_en      (tx_en),
      .o_tx_phase   (tx_phase),
      .o_rx_en      (rx_en),
      .o_adc_win    (adc_win),
      .o_adc_sample (adc_sample),
      .o_pwr_req    (pwr_req),
      .i_pwr_ack    (pwr_req),
      .o_deep_idle  (deep_idle),
      .o_dn_level   (dn_level[device]),
      .o_dn_code    (dn_code[device]),
      .i_dn_therm   (dn_therm[device]),
      .i_up_therm   (up_therm[device]),
      .o_up_echo_en (up_echo_en[device]),
      .o_fs_strobe  (fs_strobe[device]),
      .o_fs_code    (fs_code[device])
    );

    assign irq_pins[device] = irq;

    always @(posedge clk[device]) begin
      if (rst_n[device] && deep_idle && !idle_seen) idle_entries[device]++;
      idle_seen <= deep_idle;
    end

    // Wire pulses, frame words and interrupt edges, read once the flops settled
    dn_pulse_t dn_open;
    up_pulse_t up_open;
    bit        up_open_valid = 1'b0;
    bit        level_seen = 1'b0;
    bit        up_seen = 1'b1;
    bit        irq_seen = 1'b0;
    longint    monitor_cycle;
    int        monitor_frame;

    always @(posedge clk[device]) begin
      #1;
      monitor_cycle = u_link.g_dev[device].edge_index;

      if (dn_level[device] && !level_seen) begin
        dn_open.rise = monitor_cycle;
        dn_open.code = int'(dn_code[device]);
        dn_open.held = 1'b1;
      end else if (level_seen) begin
        if (int'(dn_code[device]) != dn_open.code) dn_open.held = 1'b0;
        if (!dn_level[device]) begin
          dn_open.fall = monitor_cycle;
          dn_pulses[device].push_back(dn_open);
        end
      end
      level_seen = dn_level[device];

      if (device > 0) begin
        if (up_therm[device][THERM_W-1] && !up_seen) begin
          up_open.rise_cycle   = monitor_cycle;
          up_open.rise_reading = fw_chain_edge_reading(monitor_cycle, int'(up_therm[device]), 1);
          up_open_valid        = 1'b1;
        end else if (!up_therm[device][THERM_W-1] && up_seen && up_open_valid) begin
          up_open.fall_cycle   = monitor_cycle;
          up_open.fall_reading = fw_chain_edge_reading(monitor_cycle, int'(up_therm[device]), 0);
          up_pulses[device].push_back(up_open);
          up_open_valid        = 1'b0;
        end
        up_seen = up_therm[device][THERM_W-1];
      end

      if (fs_strobe[device]) begin
        frame_words[device].push_back(fcw);
        frame_updates[device].push_back(0);
      end
      monitor_frame = frame_updates[device].size() - 1;
      if (fcw_valid && monitor_frame >= 0) begin
        frame_updates[device][monitor_frame] = frame_updates[device][monitor_frame] + 1;
      end

      if (irq && !irq_seen) irq_rises[device].push_back(monitor_cycle);
      irq_seen = irq;
    end

    // Reset is released at start and after each request of the test, and
    // raised on each request, at a falling edge, away from the sampling edge
    initial begin
      rst_n[device] = 1'b0;
      wait (u_link.running);
      forever begin
        repeat (RESET_CYCLES) @(posedge clk[device]);
        @(negedge clk[device]);
        rst_n[device] = 1'b1;
        wait (reset_request);
        @(negedge clk[device]);
        rst_n[device] = 1'b0;
      end
    end

    // APB master, serving this device's queue
    initial begin
      apb_request_t request;
      int           wait_cycles;
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = '0;
      pwdata  = '0;
      pstrb   = '0;
      forever begin
        @(posedge clk[device]);
        if (rst_n[device] && apb_queue[device].size() > 0) begin
          request = apb_queue[device][0];
          psel    <= 1'b1;
          penable <= 1'b0;
          pwrite  <= request.write;
          paddr   <= request.addr;
          pwdata  <= request.write ? request.data : '0;
          pstrb   <= request.write ? 4'hF : 4'h0;
          @(posedge clk[device]);
          penable <= 1'b1;
          wait_cycles = 0;
          do begin
            @(posedge clk[device]);
            wait_cycles++;
          end while (!pready && wait_cycles < POLL_LIMIT);
          if (!pready) apb_timeouts++;
          apb_rdata[device] = prdata;
          apb_error[device] = pslverr;
          apb_edge[device]  = u_link.g_dev[device].edge_index;
          psel    <= 1'b0;
          penable <= 1'b0;
          void'(apb_queue[device].pop_front());
          apb_finished[device]++;
        end
      end
    end
  end

  // ==========================================================================
  // Run state and reporting
  // ==========================================================================

  string test_name;
  int    seed;
  int    devices;
  int    frames;
  int    fs_latency;
  int    rounds;
  bit    periodic;
  int    frame_period;
  bit    full_frame;
  bit    deep_idle_test;
  bit    stuck_test;
  bit    stuck_late;
  bit    reset_mid_test;
  bit    timestamps;
  int    errors = 0;
  real   worst_ps = 0.0;
  real   residual_moment = 0.0;
  real   residual_weight = 0.0;
  int    phi_read       [NUM_DEV] = '{default: 0};
  int    delay_read     [NUM_DEV] = '{default: 0};
  int    csync_errors   [NUM_DEV] = '{default: 0};
  int    starts_expected[NUM_DEV] = '{default: 0};
  bit    unsettled      [NUM_DEV] = '{default: 1'b0};
  bit    directed;
  fw_rng rng;

  task automatic fail(string reason);
    errors++;
    $display("RESULT FAIL %s seed=%0d %s", test_name, seed, reason);
    $error("%s", reason);
    $finish;
  endtask

  function automatic void note_error(string message);
    errors++;
    $display("ERROR %s", message);
  endfunction

  // Cycle watchdog on the master clock
  initial begin
    wait (u_link.running);
    repeat (WATCHDOG) @(posedge clk[0]);
    fail($sformatf("watchdog after %0d master cycles", WATCHDOG));
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  // Next falling edge of a device's clock. The event control names the whole
  // clock vector and no automatic variable: Verilator keeps an automatic
  // variable that an event control reads in one static copy per call site,
  // shared by every process that runs that call at the same time, so
  // @(posedge clk[device]) in the access task woke each device's access on
  // the clock of the device whose access had started last.
  task automatic wait_clock_fall(int device);
    logic level;
    do begin
      level = clk[device];
      @(clk);
    end while (!(level === 1'b1 && clk[device] === 1'b0));
  endtask

  // The request is posted and the result taken while the device's clock is
  // low, half a cycle from the edge at which its APB master reads the queue
  // and writes the result, so neither side depends on the order of the
  // processes at that edge
  task automatic apb_access(int device, bit write, logic [APB_ADDR_W-1:0] addr,
                            logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata);
    apb_request_t request;
    int unsigned  ticket;
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    if (clk[device] !== 1'b0) wait_clock_fall(device);
    apb_queue[device].push_back(request);
    apb_posted[device]++;
    ticket = apb_posted[device];
    do wait_clock_fall(device); while (apb_finished[device] < ticket);
    rdata = apb_rdata[device];
    if (apb_error[device]) begin
      note_error($sformatf(
                 "device %0d: PSLVERR on %s 0x%03h", device, write ? "write" : "read", addr));
    end
  endtask

  task automatic reg_write(int device, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    apb_access(device, 1'b1, addr, data, unused);
  endtask

  task automatic reg_read(int device, logic [APB_ADDR_W-1:0] addr,
                          output logic [APB_DATA_W-1:0] data);
    apb_access(device, 1'b0, addr, '0, data);
  endtask

  task automatic poll_clear(int device, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] mask,
                            string what);
    logic [APB_DATA_W-1:0] value;
    int                    tries;
    tries = 0;
    do begin
      reg_read(device, addr, value);
      tries++;
    end while ((value & mask) != 0 && tries < POLL_LIMIT);
    if ((value & mask) != 0) fail($sformatf("device %0d: %s never cleared", device, what));
  endtask

  // ==========================================================================
  // Chain geometry per test
  // ==========================================================================

  function automatic real phase_for_phi(real master_phase, real phi_units);
    real phase;
    phase = master_phase - phi_units * CYCLE_PS / 512.0;
    while (phase < 0.0) phase += CYCLE_PS;
    while (phase >= CYCLE_PS) phase -= CYCLE_PS;
    return phase;
  endfunction

  task automatic plan_chain();
    real master_phase;
    real delay;
    real asymmetry;
    int  whole;
    devices        = 2;
    frames         = 3;
    periodic       = 1'b0;
    full_frame     = 1'b0;
    deep_idle_test = 1'b0;
    stuck_test     = 1'b0;
    stuck_late     = 1'b0;
    reset_mid_test = 1'b0;
    directed       = 1'b0;
    timestamps     = $test$plusargs("TIMESTAMPS");

    case (test_name)
      "chain2":           devices = 2;
      "chain4":           devices = 4;
      "chain8":           devices = 8;
      "chain8_asym":      devices = 8;
      "chain8_asym_neg":  devices = 8;
      "chain8_asym_rand": devices = 8;
      "chain8_sym":       devices = 8;
      "chain_wrap":       devices = 3;
      "chain_phi_edge":   devices = 4;
      "chain_top4": begin
        devices    = 4;
        periodic   = 1'b1;
        full_frame = 1'b1;
      end
      "chain_time": begin
        devices    = 4;
        timestamps = 1'b1;
      end
      "chain_deep_idle": begin
        devices        = 3;
        periodic       = 1'b1;
        deep_idle_test = 1'b1;
      end
      "chain_stuck": begin
        devices    = 4;
        stuck_test = 1'b1;
      end
      "chain_stuck_late": begin
        devices    = 4;
        stuck_test = 1'b1;
        stuck_late = 1'b1;
      end
      "chain_reset_mid": begin
        devices        = 4;
        reset_mid_test = 1'b1;
      end
      "chain_swap_fs", "chain_swap_last", "chain_abort_round", "chain_abort_fs",
          "chain_abort_restart", "chain_round_zero": begin
        devices  = 2;
        directed = 1'b1;
      end
      "chain_round_end_fs": begin
        devices  = (NUM_DEV >= 4) ? 4 : NUM_DEV;
        directed = 1'b1;
      end
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    if (devices > NUM_DEV) begin
      fail($sformatf("test needs %0d devices, build has %0d", devices, NUM_DEV));
    end

    // Random geometry first, directed tests override parts of it
    for (int device = 0; device < devices; device++) begin
      u_link.set_phase(device, rng.uniform_range(0.0, CYCLE_PS));
      u_link.set_hop(device, rng.uniform_range(500.0, 6000.0), rng.uniform_range(-50.0, 50.0));
    end
    master_phase = u_link.phase_ps[0];

    case (test_name)
      "chain8_asym": begin
        for (int hop = 0; hop < devices - 1; hop++)
        u_link.set_hop(hop, u_link.forward_ps[hop], 50.0);
      end

      "chain8_asym_neg": begin
        for (int hop = 0; hop < devices - 1; hop++)
        u_link.set_hop(hop, u_link.forward_ps[hop], -50.0);
      end

      "chain8_sym": begin
        for (int hop = 0; hop < devices - 1; hop++)
        u_link.set_hop(hop, u_link.forward_ps[hop], 0.0);
      end

      "chain8_asym_rand": begin
        for (int hop = 0; hop < devices - 1; hop++) begin
          asymmetry = rng.uniform_range(0.0, 50.0);
          if (rng.range(0, 1) == 0) asymmetry = -asymmetry;
          u_link.set_hop(hop, u_link.forward_ps[hop], asymmetry);
        end
      end

      // Loop delay (2d + asymmetry + PHY_LOOP) within one sampler bin of a
      // whole cycle on every hop, and cold down-wire arrivals likewise
      "chain_wrap": begin
        for (int hop = 0; hop < devices - 1; hop++) begin
          whole = rng.range(1, 7);
          delay = (whole * CYCLE_PS - PHY_LOOP_PS + rng.uniform_range(-BIN_PS, BIN_PS)) / 2.0;
          if (delay < 500.0) delay += CYCLE_PS / 2.0;
          u_link.set_hop(hop, delay, 0.0);
          u_link.set_phase(hop + 1, phase_for_phi(
                           u_link.phase_ps[hop],
                           512.0 - (delay * 512.0 / CYCLE_PS) + rng.uniform_range(
                               -64.0, 64.0)
                           ));
        end
      end

      // PHI just below a whole cycle and just above zero
      // Symmetric hops keep the estimates near the true phases, which are
      // aimed at the middle of each band
      "chain_phi_edge": begin
        for (int hop = 0; hop < devices - 1; hop++)
        u_link.set_hop(hop, u_link.forward_ps[hop], 0.0);
        u_link.set_phase(1, phase_for_phi(master_phase, rng.uniform_range(509.0, 510.5)));
        u_link.set_phase(2, phase_for_phi(master_phase, rng.uniform_range(1.0, 2.5)));
        u_link.set_phase(3, phase_for_phi(master_phase, rng.uniform_range(509.0, 510.5)));
      end
      default: ;
    endcase

    // The directed tests place symbols on given cycles, which needs edges
    // without jitter. Hops stay a cycle short of the longest, so that one
    // can be made a cycle longer.
    if (directed) begin
      frames = 0;
      u_link.set_jitter(0.0);
      for (int hop = 0; hop < devices - 1; hop++)
      u_link.set_hop(hop, rng.uniform_range(500.0, 4000.0), u_link.asymmetry_ps[hop]);
    end
    foreach (starts_expected[device]) starts_expected[device] = frames;

    fs_latency   = HOP_CYCLES * devices + 96;
    rounds       = devices;
    frame_period = (fs_latency + 32 + 512) / TICK_CYCLES;
  endtask

  // ==========================================================================
  // Device configuration
  // ==========================================================================

  task automatic configure_device(int device);
    role_e                  role;
    logic  [APB_DATA_W-1:0] value;
    if (devices == 1) role = ROLE_SINGLE;
    else if (device == 0) role = ROLE_MASTER;
    else role = ROLE_SLAVE;

    reg_read(device, REG_ID, value);
    if (value[31:16] != ID_MAGIC)
      note_error($sformatf("device %0d: ID reads 0x%08h", device, value));

    value        = '0;
    value[1:0]   = role;
    value[6:4]   = POSITION_W'(device);
    value[8]     = (device == devices - 1);
    value[15:12] = 4'(rounds);
    reg_write(device, REG_CSYNC_CFG, value);
    reg_write(device, REG_FS_LATENCY, 32'(fs_latency));

    // One short chirp: IDLE 1 tick, STEPS 16 ticks
    reg_write(device, REG_PROFILE_BASE + APB_ADDR_W'(PRF_TIMING), {16'd16, 16'd1});

    if (full_frame) begin
      reg_write(device, REG_TX_TIMING, {4'd0, 12'd2, 4'd0, 12'd2});
      reg_write(device, REG_RX_TIMING, {4'd0, 12'd1, 4'd0, 12'd1});
      reg_write(device, REG_PROFILE_BASE + APB_ADDR_W'(PRF_TIMING), {16'd16, 16'd4});
      reg_write(device, REG_PROFILE_BASE + APB_ADDR_W'(PRF_ADC), {16'd8, 16'd8});
      reg_write(device, REG_PROFILE_BASE + APB_ADDR_W'(PRF_TX), 32'hF);
      reg_write(device, REG_PWR_LAT_PLL, {16'd16, 16'd8});
      reg_write(device, REG_PWR_LAT_TX, {16'd16, 16'd8});
      reg_write(device, REG_PWR_LAT_RX, {16'd16, 16'd8});
      reg_write(device, REG_PWR_LAT_ADC, {16'd16, 16'd8});
      reg_write(device, REG_SF_BASE + APB_ADDR_W'(SF_RANGE), {16'd2, 16'd0});
      reg_write(device, REG_TABLE_BASE, 32'h0000_0010);
      reg_write(device, REG_TABLE_BASE + 4, 32'h0000_0020);
    end

    if (periodic && device == 0) begin
      reg_write(device, REG_FRAME_PERIOD, 32'(frame_period));
      reg_write(device, REG_FRAME_COUNT, 32'(frames));
    end
    if (timestamps) begin
      reg_write(device, REG_TIME_LOAD_LO, TIME_LOAD[31:0]);
      reg_write(device, REG_TIME_LOAD_HI, TIME_LOAD[63:32]);
      reg_write(device, REG_TS_CFG, 32'h5);
    end
    if (deep_idle_test && device != 0) begin
      reg_write(device, REG_PWR_IDLE, {1'b1, 7'd0, 24'd64});
    end
    if (stuck_test) reg_write(device, REG_IRQ_EN, 32'h1 << IRQ_CSYNC_ERROR);

    commit(device);
  endtask

  task automatic commit(int device);
    logic [APB_DATA_W-1:0] value;
    reg_write(device, REG_COMMIT, 32'h1);
    poll_clear(device, REG_STATUS, 32'h1 << 4, "COMMIT_BUSY");
    reg_read(device, REG_CFG_ERR, value);
    if (value[31]) begin
      note_error($sformatf(
                 "device %0d: commit failed, rule %0d index %0d", device, value[3:0], value[11:8]));
    end
  endtask

  task automatic configure_chain();
    for (int device = 0; device < devices; device++) begin
      fork
        automatic int index = device;
        configure_device(index);
      join_none
    end
    wait fork;
  endtask

  // ==========================================================================
  // Measurement rounds
  // ==========================================================================

  // Each hop launches D early, so an asymmetric hop moves everything below it
  // by half its asymmetry, and the error adds up down the chain
  function automatic real expected_offset_ps(int device);
    real offset;
    offset = 0.0;
    for (int hop = 0; hop < device; hop++) offset -= u_link.asymmetry_ps[hop] / 2.0;
    return offset;
  endfunction

  function automatic real wrap_phi(real phi_units);
    while (phi_units > 256.0) phi_units -= 512.0;
    while (phi_units < -256.0) phi_units += 512.0;
    return phi_units;
  endfunction

  task automatic run_rounds();
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    wait_rounds();
    check_estimates();
  endtask

  // The request is withdrawn once every device is in reset, before the first
  // one is released. Devices outside the chain have no clock and stay in reset.
  task automatic reset_chain();
    logic [NUM_DEV-1:0] used;
    used          = (NUM_DEV'(1) << devices) - NUM_DEV'(1);
    reset_request = 1'b1;
    do @(posedge clk[0]); while ((rst_n & used) != '0);
    reset_request = 1'b0;
    do @(posedge clk[0]); while ((rst_n & used) != used);
  endtask

  // The APB queues are idle here, so no transfer is cut by the reset
  task automatic reset_in_rounds();
    int delay;
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    delay = rng.range(16, rounds * fw_csync_pkg::ROUND_PERIOD);
    $display("reset %0d cycles into the rounds", delay);
    repeat (delay) @(posedge clk[0]);
    reset_chain();
    configure_chain();
  endtask

  // The master is high until its last round ends, by which time every
  // slave is in its last round
  task automatic wait_rounds();
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, 32'h1 << 8, "ROUND_ACTIVE");
    end
  endtask

  task automatic check_estimates();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] phi;
    logic [APB_DATA_W-1:0] delay;
    real                   phi_expected;
    real                   phi_error;
    real                   phi_limit;
    real                   delay_expected;

    for (int device = 0; device < devices; device++) begin
      reg_read(device, REG_CSYNC_STATUS, status);
      reg_read(device, REG_CSYNC_PHI, phi);
      reg_read(device, REG_CSYNC_DELAY, delay);
      phi_read[device] = int'(phi[PHI_W-1:0]);
      delay_read[device] = int'(delay[DELAY_W-1:0]);
      phi_expected     = fw_chain_ideal_phi(device) + expected_offset_ps(device) * 512.0 / CYCLE_PS;
      phi_error        = wrap_phi(real'(phi[PHI_W-1:0]) - phi_expected);
      phi_limit        = PHI_SIGMAS * PHI_SIGMA_HOP * $sqrt(real'(device > 0 ? device : 1));
      delay_expected   = (device < devices - 1) ? fw_chain_loop_delay(device) : 0.0;
      $display(
          "device %0d: status 0x%02h PHI %0d (expected %.1f, true %.1f) D %0d (expected %.1f, true %.1f)",
          device, status[4:0], phi[PHI_W-1:0], phi_expected, fw_chain_ideal_phi(device),
          delay[DELAY_W-1:0], delay_expected, (device < devices - 1) ? fw_chain_ideal_delay(device
          ) : 0.0);

      if (!status[0]) note_error($sformatf("device %0d: PHI_VALID low", device));
      if (status[1] != (device < devices - 1)) begin
        note_error($sformatf("device %0d: DELAY_VALID %0d", device, status[1]));
      end
      if (status[4:3] != 0) note_error($sformatf("device %0d: ERR_UP/ERR_DN set", device));
      if (phi_error > phi_limit || phi_error < -phi_limit) begin
        note_error($sformatf(
                   "device %0d: PHI %0d is %.1f/512 from %.1f",
                   device,
                   phi[PHI_W-1:0],
                   phi_error,
                   phi_expected
                   ));
      end
      if (device < devices - 1 &&
          (real'(delay[DELAY_W-1:0]) - delay_expected > DELAY_TOLERANCE ||
           delay_expected - real'(delay[DELAY_W-1:0]) > DELAY_TOLERANCE)) begin
        note_error($sformatf(
                   "device %0d: D %0d, expected %.1f", device, delay[DELAY_W-1:0], delay_expected));
      end
    end
  endtask

  // ==========================================================================
  // Stuck down wire
  // ==========================================================================

  // Edge index of the first cycle of a device in which up_echo_en is low
  // again after being high. The output is read in the middle of each cycle,
  // and the cycle's edge is half a cycle before.
  task automatic wait_echo_fall(int device, output longint low_edge);
    do wait_clock_fall(device); while (!up_echo_en[device]);
    do wait_clock_fall(device); while (up_echo_en[device]);
    low_edge = u_link.edge_at(device, $realtime - CYCLE_PS / 2.0);
  endtask

  task automatic wait_until_ps(real at_ps);
    if (at_ps > $realtime) #(at_ps - $realtime);
  endtask

  // A read whose first access cycle is a given edge of the device. The
  // request is posted in the middle of the cycle before the setup cycle,
  // so the device's queue must be empty.
  task automatic read_at(int device, logic [APB_ADDR_W-1:0] addr, longint access_edge,
                         output logic [APB_DATA_W-1:0] data);
    wait_until_ps(u_link.edge_time(device, access_edge - 2) + CYCLE_PS / 2.0);
    if (apb_queue[device].size() != 0) note_error($sformatf("device %0d: APB busy", device));
    reg_read(device, addr, data);
    if (apb_edge[device] - 3 != access_edge) begin
      note_error($sformatf(
                 "device %0d: read of 0x%03h had its first access cycle at edge %0d, not %0d",
                 device,
                 addr,
                 apb_edge[device] - 3,
                 access_edge
                 ));
    end
  endtask

  task automatic expect_error_count(int device, string when);
    logic [APB_DATA_W-1:0] value;
    reg_read(device, REG_CSYNC_ERR_CNT, value);
    if (value != 32'(csync_errors[device])) begin
      note_error($sformatf(
                 "device %0d: CSYNC_ERR_CNT %0d %s, expected %0d",
                 device,
                 value,
                 when,
                 csync_errors[device]
                 ));
    end
  endtask

  task automatic expect_round_errors(int device, logic [1:0] flags, string when);
    logic [APB_DATA_W-1:0] status;
    reg_read(device, REG_CSYNC_STATUS, status);
    if (status[4:3] != flags) begin
      note_error($sformatf(
                 "device %0d: ERR_DN/ERR_UP %02b %s, expected %02b", device, status[4:3], when, flags
                 ));
    end
  endtask

  // The down wire of a hop sticks high in each of the first two of the four
  // rounds that follow in a settled chain. In round 0 it sticks in the
  // middle of the round, so the device below counts the stuck pulse on its
  // upstream wire and the device above counts it on its echo wire, and both
  // fail the round. In round 1 the upstream stuck error of a slave below a
  // slave is aimed at its round end, so two errors meet in one cycle. In
  // chain_stuck_late it comes one cycle later, acted on in the last cycle of
  // the round, which still fails the round. The last two rounds must then
  // be clean on every device.
  task automatic run_stuck_rounds();
    int                    above;
    int                    below;
    int                    late_above;
    int                    late_below;
    int                    start_cycles;
    int                    stuck_cycles;
    longint                round_end;
    longint                rise_vector;
    logic                  irq_before;
    logic                  irq_after;
    logic [APB_DATA_W-1:0] count;

    above        = rng.range(0, devices - 2);
    below        = above + 1;
    late_above   = rng.range(1, devices - 2);
    late_below   = late_above + 1;
    start_cycles = rng.range(400, 1200);
    stuck_cycles = rng.range(100, 500);
    $display("round 0: hop %0d stuck %0d master cycles after CTRL.ROUND, for %0d cycles", above,
             start_cycles, stuck_cycles);
    $display("round 1: hop %0d stuck at the round end of device %0d", late_above, late_below);

    // Stuck in the middle of round 0
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    repeat (start_cycles) @(posedge clk[0]);
    u_link.set_stuck(above, 1'b1);
    repeat (40) @(posedge clk[0]);
    csync_errors[below]++;
    csync_errors[above]++;
    expect_error_count(below, "while the upstream wire is stuck");
    expect_error_count(above, "while the echo wire is stuck");
    repeat (stuck_cycles - 40) @(posedge clk[0]);
    u_link.set_stuck(above, 1'b0);

    wait_echo_fall(late_below, round_end);
    round_end--;
    repeat (100) @(posedge clk[0]);
    csync_errors[below]++;
    csync_errors[above]++;
    expect_round_errors(below, 2'b01, "after round 0");
    expect_round_errors(above, 2'b10, "after round 0");
    expect_error_count(below, "after round 0");
    expect_error_count(above, "after round 0");

    // Round 1 ends 2176 cycles later. A rising edge in the vector of cycle
    // round_end - 11, with five or more ones, is judged stuck in cycle
    // round_end - 5 and counts in the round-end cycle, together with the
    // failed round. The edge is placed in the middle of the window that
    // gives five to eight ones. With CSYNC_ERROR cleared, o_irq must rise
    // in the cycle after the round end, and a read in that cycle must
    // already hold both errors, or only the failed round when late.
    reg_write(late_below, REG_IRQ_STATUS, 32'h1 << IRQ_CSYNC_ERROR);
    round_end  += 2176;
    rise_vector = stuck_late ? round_end - 10 : round_end - 11;
    $display("device %0d: round 1 ends in cycle %0d, stuck edge in the vector of cycle %0d",
             late_below, round_end, rise_vector);
    wait_until_ps(u_link.edge_time(late_below, rise_vector) - PHY_RX_LAT * CYCLE_PS + BIN_PS);
    u_link.set_stuck(late_above, 1'b1);
    csync_errors[late_below] += stuck_late ? 1 : 2;
    fork
      begin
        wait_until_ps(u_link.edge_time(late_below, round_end) + CYCLE_PS / 2.0);
        irq_before = irq_pins[late_below];
        wait_until_ps(u_link.edge_time(late_below, round_end + 1) + CYCLE_PS / 2.0);
        irq_after = irq_pins[late_below];
      end
      read_at(late_below, REG_CSYNC_ERR_CNT, round_end + 1, count);
    join
    if (irq_before || !irq_after) begin
      note_error($sformatf(
                 "device %0d: o_irq %0b in the round-end cycle and %0b after it, expected 0 and 1",
                 late_below,
                 irq_before,
                 irq_after
                 ));
    end
    if (count != 32'(csync_errors[late_below])) begin
      note_error($sformatf(
                 "device %0d: CSYNC_ERR_CNT %0d in the cycle after the round end, expected %0d",
                 late_below,
                 count,
                 csync_errors[late_below]
                 ));
    end

    // The echo of the stuck wire reaches the slave above after its own
    // round end, so it counts nothing there
    wait_until_ps(u_link.edge_time(late_below, round_end + 20));
    u_link.set_stuck(late_above, 1'b0);
    if (stuck_late) csync_errors[late_below]++;
    expect_round_errors(late_below, 2'b01, "after round 1");
    expect_round_errors(late_above, 2'b00, "after round 1");
    expect_error_count(late_below, "after round 1");
    expect_error_count(late_above, "after round 1");

    wait_rounds();
    check_estimates();
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================

  // Strobe edge and code from the device's own PHI for the master instant
  task automatic predict_strobe(int device, real master_ps, output longint strobe_edge,
                                output int code);
    longint base_edge;
    longint best_edge;
    real    best_distance;
    real    distance;
    int     rounded;
    base_edge     = longint'($floor((master_ps - u_link.edge_time(device, 0)) / CYCLE_PS));
    best_edge     = base_edge;
    best_distance = 1.0e30;
    for (longint edge_index = base_edge - 1; edge_index <= base_edge + 1; edge_index++) begin
      distance = u_link.edge_time(device, edge_index) + phi_read[device] * CYCLE_PS / 512.0 -
          master_ps;
      if (distance < 0.0) distance = -distance;
      if (distance < best_distance) begin
        best_distance = distance;
        best_edge     = edge_index;
      end
    end
    rounded     = fw_chain_phi_code(phi_read[device]) + 64 * fw_chain_phi_carry(phi_read[device]);
    strobe_edge = best_edge + longint'(rounded) / 64;
    code        = rounded % 64;
  endtask

  task automatic check_frame(int frame, longint master_edge_expected);
    real    master_ps;
    real    offset_ps;
    real    instant_ps;
    real    magnitude;
    longint strobe_edge;
    longint expected_edge;
    int     code;
    int     expected_code;

    master_ps = u_link.fs_instants[0][frame];
    if (u_link.fs_edges[0][frame] != master_edge_expected) begin
      note_error($sformatf(
                 "frame %0d: master strobe at edge %0d, expected %0d",
                 frame,
                 u_link.fs_edges[0][frame],
                 master_edge_expected
                 ));
    end
    if (master_ps != u_link.edge_time(0, u_link.fs_edges[0][frame])) begin
      note_error($sformatf("frame %0d: master frame-start code is not 0", frame));
    end

    for (int device = 1; device < devices; device++) begin
      instant_ps  = u_link.fs_instants[device][frame];
      strobe_edge = u_link.fs_edges[device][frame];
      code        = int'((instant_ps - u_link.edge_time(device, strobe_edge)) / CODE_PS);
      offset_ps   = instant_ps - fw_chain_fs_target(device, master_ps);
      magnitude   = (offset_ps < 0.0) ? -offset_ps : offset_ps;
      if (!unsettled[device] && magnitude > worst_ps) worst_ps = magnitude;
      if (frame == 0) begin
        residual_moment += real'(device) * (offset_ps - expected_offset_ps(device));
        residual_weight += real'(device * device);
      end
      predict_strobe(device, master_ps, expected_edge, expected_code);
      $display(
          "frame %0d device %0d: start %.1f ps (expected %.1f), edge %0d code %0d (ideal %0d %0d)",
          frame, device, offset_ps, expected_offset_ps(device), strobe_edge, code,
          fw_chain_fs_edge(device, master_ps), fw_chain_fs_code(device, master_ps));

      if (!unsettled[device] && magnitude > TARGET_PS) begin
        note_error($sformatf(
                   "frame %0d device %0d: start %.1f ps from the master", frame, device, offset_ps
                   ));
      end
      if (strobe_edge != expected_edge || code != expected_code) begin
        note_error($sformatf(
                   {
                     "frame %0d device %0d: strobe at edge %0d code %0d, PHI %0d ",
                     "gives edge %0d code %0d"
                   },
                   frame,
                   device,
                   strobe_edge,
                   code,
                   phi_read[device],
                   expected_edge,
                   expected_code
                   ));
      end
    end
  endtask

  task automatic wait_strobes(int count);
    int waited;
    waited = 0;
    for (int device = 0; device < devices; device++) begin
      while (u_link.fs_instants[device].size() < count && waited < 8 * fs_latency + 4096) begin
        @(posedge clk[0]);
        waited++;
      end
      if (u_link.fs_instants[device].size() < count) begin
        fail($sformatf("device %0d: no frame start for frame %0d", device, count - 1));
      end
    end
  endtask

  task automatic run_frames();
    longint expected_edge;
    for (int frame = 0; frame < frames; frame++) begin
      if (!periodic || frame == 0) begin
        reg_write(0, REG_CTRL, 32'h1 << CTRL_START);
        expected_edge = apb_edge[0] + longint'(HOP_CYCLES) + longint'(fs_latency);
      end else begin
        expected_edge = u_link.fs_edges[0][frame-1] + TICK_CYCLES * frame_period;
      end
      wait_strobes(frame + 1);
      check_frame(frame, expected_edge);
      for (int device = 0; device < devices; device++) begin
        poll_clear(device, REG_STATUS, periodic ? 32'h4 : 32'h7, "frame activity");
      end
      if (timestamps && frame == 0) begin
        for (int device = 0; device < devices; device++) begin
          reg_write(device, REG_TS_CFG, 32'h1);
          reg_write(device, REG_COMMIT, 32'h1);
          poll_clear(device, REG_STATUS, 32'h1 << 4, "COMMIT_BUSY");
        end
      end
    end
  endtask

  // ==========================================================================
  // Frame-start timestamps
  // ==========================================================================

  // Frame 0 aligns every time base to TIME_LOAD at its own start instant.
  // Later frames run unaligned, so each device's timestamp plus its code
  // must differ from the master's exactly as its start instants do.
  task automatic compare_timestamps();
    logic   [APB_DATA_W-1:0] low;
    logic   [APB_DATA_W-1:0] high;
    logic   [APB_DATA_W-1:0] info;
    longint                  stamp          [NUM_DEV][$];
    longint                  instant_units;
    longint                  expected_units;
    longint                  offset_units;
    real                     drift_ps;

    for (int device = 0; device < devices; device++) begin
      for (int frame = 0; frame < frames; frame++) begin
        reg_read(device, REG_TS_TIME_LO, low);
        reg_read(device, REG_TS_TIME_HI, high);
        reg_read(device, REG_TS_INFO, info);
        reg_write(device, REG_TS_POP, 32'h0);
        if (info[7:6] != 2'd0)
          note_error($sformatf("device %0d: timestamp type %0d", device, info[7:6]));
        stamp[device].push_back(longint'({high, low}) * 64 + longint'(info[5:0]) + longint'(code_of(
                                device, frame)));
      end
    end

    for (int device = 0; device < devices; device++) begin
      if (stamp[device][0] != longint'(TIME_LOAD) * 64) begin
        note_error($sformatf(
                   "device %0d: aligned frame start reads %0d/64, expected %0d/64",
                   device,
                   stamp[device][0],
                   longint'(TIME_LOAD) * 64
                   ));
      end
      for (int frame = 1; frame < frames; frame++) begin
        offset_units = stamp[device][frame] - stamp[0][frame];
        drift_ps       = (u_link.fs_instants[device][frame] - u_link.fs_instants[device][0]) -
                         (u_link.fs_instants[0][frame] - u_link.fs_instants[0][0]);
        expected_units = longint'($floor(drift_ps / CODE_PS + 0.5));
        instant_units = offset_units;
        $display("frame %0d device %0d: timestamp %0d/64 cycle from the master", frame, device,
                 instant_units);
        if (offset_units != expected_units) begin
          note_error($sformatf(
                     "frame %0d device %0d: timestamp %0d/64 from the master, expected %0d/64",
                     frame,
                     device,
                     offset_units,
                     expected_units
                     ));
        end
        if (real'(offset_units) * CODE_PS > TARGET_PS || real'(offset_units) * CODE_PS < -TARGET_PS) begin
          note_error($sformatf(
                     "frame %0d device %0d: timestamp %.1f ps from the master",
                     frame,
                     device,
                     real'(offset_units) * CODE_PS
                     ));
        end
      end
    end
  endtask

  function automatic int code_of(int device, int frame);
    real offset;
    offset = u_link.fs_instants[device][frame] -
        u_link.edge_time(device, u_link.fs_edges[device][frame]);
    return int'($floor(offset / CODE_PS + 0.5));
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  // verilog_format: off
  localparam int     FS_WIDTH     = 6;
  localparam int     ROUND_WIDTH  = 4;
  localparam int     PROBE_WIDTH  = 2;
  localparam int     PROBES       = 64;
  localparam int     SLOT_CYCLES  = 32;
  localparam longint ROUND_END    = 2112;
  localparam int     LAUNCH_RHO   = 8;
  localparam int     STATUS_BUSY  = 32'h107;
  // verilog_format: on

  function automatic longint cycle_now(int device);
    return longint'($floor(($realtime - u_link.edge_time(device, 0)) / CYCLE_PS));
  endfunction

  // Middle of a cycle of a device
  task automatic wait_cycle(int device, longint cycle);
    wait_until_ps(u_link.edge_time(device, cycle) + CYCLE_PS / 2.0);
  endtask

  // A write whose command cycle, the cycle after its PREADY cycle, is a
  // given edge of the device. It is posted in the second half of the cycle
  // before the setup cycle, so the device's queue must be empty.
  task automatic write_at(int device, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                          longint command_edge);
    if (u_link.edge_time(device, command_edge - 5) + CYCLE_PS / 2.0 < $realtime) begin
      fail($sformatf("device %0d: write of 0x%03h planned for cycle %0d is too late", device, addr,
                     command_edge));
    end
    wait_until_ps(u_link.edge_time(device, command_edge - 5) + 0.75 * CYCLE_PS);
    if (apb_queue[device].size() != 0) note_error($sformatf("device %0d: APB busy", device));
    reg_write(device, addr, data);
    if (apb_edge[device] != command_edge) begin
      note_error($sformatf(
                 "device %0d: write of 0x%03h had its command cycle at edge %0d, not %0d",
                 device,
                 addr,
                 apb_edge[device],
                 command_edge
                 ));
    end
  endtask

  // The pin rises a quarter cycle after the edge that starts the cycle, so
  // the request cycle is three cycles later
  task automatic pulse_trigger(int device, longint cycle);
    wait_until_ps(u_link.edge_time(device, cycle) + CYCLE_PS / 4.0);
    trigger[device] = 1'b1;
    wait_until_ps(u_link.edge_time(device, cycle + 8) + CYCLE_PS / 4.0);
    trigger[device] = 1'b0;
  endtask

  task automatic read_estimates();
    logic [APB_DATA_W-1:0] value;
    for (int device = 0; device < devices; device++) begin
      reg_read(device, REG_CSYNC_PHI, value);
      phi_read[device] = int'(value[PHI_W-1:0]);
      reg_read(device, REG_CSYNC_DELAY, value);
      delay_read[device] = int'(value[DELAY_W-1:0]);
    end
  endtask

  // Interrupts and the cascade and overrun counts, so that each case is
  // judged on its own
  task automatic clear_events();
    for (int device = 0; device < devices; device++) begin
      reg_write(device, REG_IRQ_STATUS, '1);
      reg_write(device, REG_CSYNC_ERR_CNT, '0);
      reg_write(device, REG_OVERRUN_COUNT, '0);
      csync_errors[device] = 0;
    end
  endtask

  function automatic logic [APB_DATA_W-1:0] csync_word(int device, bit last, int round_count);
    logic [APB_DATA_W-1:0] value;
    value             = '0;
    value[1:0]        = (device == 0) ? ROLE_MASTER : ROLE_SLAVE;
    value[6:4]        = POSITION_W'(device);
    value[CSYNC_LAST] = last;
    value[15:12]      = 4'(round_count);
    return value;
  endfunction

  // Launch value in 1/64 cycle of the device's local time
  function automatic longint launch_value(dn_pulse_t pulse);
    return 64 * (pulse.rise + PHY_TX_LAT) + longint'(pulse.code);
  endfunction

  function automatic int launch_cycle(longint q);
    return int'(q / 64 - PHY_TX_LAT);
  endfunction

  // First pulse of a given width at or after an index, -1 if none
  function automatic int find_launch(int device, int first, int width);
    for (int index = first; index < dn_pulses[device].size(); index++) begin
      if (dn_pulses[device][index].fall - dn_pulses[device][index].rise == width) return index;
    end
    return -1;
  endfunction

  function automatic int find_arrival(int device, int first, int symbol);
    for (int index = first; index < up_pulses[device].size(); index++) begin
      if (fw_chain_symbol(up_pulses[device][index].fall_reading -
                          up_pulses[device][index].rise_reading) == symbol)
        return index;
    end
    return -1;
  endfunction

  task automatic check_launch(int device, int index, int width, longint expected_q, string what);
    dn_pulse_t pulse;
    if (index < 0 || index >= dn_pulses[device].size()) begin
      note_error($sformatf("device %0d: no %s on the down wire", device, what));
      return;
    end
    pulse = dn_pulses[device][index];
    if (pulse.fall - pulse.rise != width || !pulse.held) begin
      note_error($sformatf(
                 "device %0d: %s from cycle %0d is %0d cycles wide, code held %0b, expected %0d",
                 device,
                 what,
                 pulse.rise,
                 pulse.fall - pulse.rise,
                 pulse.held,
                 width
                 ));
    end
    if (launch_value(pulse) != expected_q) begin
      note_error($sformatf(
                 "device %0d: %s rises in cycle %0d code %0d, expected cycle %0d code %0d",
                 device,
                 what,
                 pulse.rise,
                 pulse.code,
                 launch_cycle(expected_q),
                 expected_q % 64
                 ));
    end
  endtask

  // ROUND and probes of a round of the master that starts in cycle s, with D
  task automatic check_round_launches(int first, longint start, int delay, string what);
    longint grid;
    check_launch(0, first,
                 ROUND_WIDTH,
                 fw_chain_launch_q(start + FS_GUARD + HOP_CYCLES, 0, delay, 0, LAUNCH_RHO),
                 {what, " ROUND"});
    if (dn_pulses[0].size() < first + 1 + PROBES) begin
      note_error($sformatf(
                 "device 0: %s launched %0d of its %0d probes",
                 what,
                 dn_pulses[0].size() - first - 1,
                 PROBES
                 ));
    end
    for (int slot = 0; slot < PROBES && first + 1 + slot < dn_pulses[0].size(); slot++) begin
      grid = start + FS_GUARD + SLOT_CYCLES * (slot + 2);
      check_launch(0, first + 1 + slot,
                   PROBE_WIDTH,
                   fw_chain_launch_q(grid, 0, delay, slot % 8, fw_chain_probe_rho(slot)),
                   $sformatf("%s probe %0d", what, slot));
    end
  endtask

  // The FS of a master request through the chain with the estimates last
  // read: the launch value of every device, and at every slave the reading
  // of the rising edge, the vector of the falling edge and the grid instant
  longint planned_q      [NUM_DEV];
  longint planned_reading[NUM_DEV];
  longint planned_fall   [NUM_DEV];
  longint planned_grid   [NUM_DEV];

  task automatic plan_fs(longint request);
    real rise_ps;
    planned_q[0] = fw_chain_launch_q(request + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0,
                                     LAUNCH_RHO);
    for (int device = 1; device < devices; device++) begin
      rise_ps                 = fw_chain_arrival_ps(device - 1, planned_q[device-1]);
      planned_reading[device] = fw_chain_reading_at(device, rise_ps);
      planned_fall[device]    = fw_chain_vector_cycle(device, rise_ps + FS_WIDTH * CYCLE_PS);
      planned_grid[device]    = fw_chain_snap(planned_reading[device], phi_read[device]);
      planned_q[device]       = fw_chain_launch_q(planned_grid[device] + HOP_CYCLES,
                                                  phi_read[device], delay_read[device], 0,
                                                  LAUNCH_RHO);
    end
  endtask

  task automatic check_planned_arrival(int device, int index, string what);
    if (index < 0) begin
      note_error($sformatf("device %0d: %s never arrived", device, what));
    end else if (up_pulses[device][index].fall_cycle != planned_fall[device] ||
                 up_pulses[device][index].rise_reading != planned_reading[device]) begin
      fail($sformatf(
           "device %0d: %s fell in the vector of cycle %0d reading %0d, planned %0d reading %0d",
           device,
           what,
           up_pulses[device][index].fall_cycle,
           up_pulses[device][index].rise_reading,
           planned_fall[device],
           planned_reading[device]
           ));
    end
  endtask

  task automatic check_strobe(int device, int index, longint cycle, int code, string what);
    if (u_link.fs_edges[device].size() <= index) begin
      note_error($sformatf("device %0d: no frame start for %s", device, what));
    end else if (u_link.fs_edges[device][index] != cycle || code_of(device, index) != code) begin
      note_error($sformatf(
                 "device %0d: %s strobe in cycle %0d code %0d, expected cycle %0d code %0d",
                 device,
                 what,
                 u_link.fs_edges[device][index],
                 code_of(device, index),
                 cycle,
                 code
                 ));
    end
  endtask

  task automatic expect_register(int device, logic [APB_ADDR_W-1:0] addr,
                                 logic [APB_DATA_W-1:0] mask, logic [APB_DATA_W-1:0] expected,
                                 string what);
    logic [APB_DATA_W-1:0] value;
    reg_read(device, addr, value);
    if ((value & mask) != (expected & mask)) begin
      note_error($sformatf(
                 "device %0d: %s reads 0x%0h under mask 0x%0h, expected 0x%0h",
                 device,
                 what,
                 value & mask,
                 mask,
                 expected & mask
                 ));
    end
  endtask

  // ==========================================================================
  // Swap around a slave's FS
  // ==========================================================================

  // verilog_format: off
  localparam int                    SWAP_LATENCY_OLD = 200;
  localparam int                    SWAP_LATENCY_NEW = 260;
  localparam logic [APB_DATA_W-1:0] SWAP_WORD_OLD    = 32'h1000_0000;
  localparam logic [APB_DATA_W-1:0] SWAP_WORD_NEW    = 32'h2000_0000;
  localparam int                    SWAP_STEPS_OLD   = 16;
  localparam int                    SWAP_STEPS_NEW   = 24;
  // verilog_format: on

  task automatic write_swap_copy(bit new_copy);
    reg_write(1, REG_FS_LATENCY, 32'(new_copy ? SWAP_LATENCY_NEW : SWAP_LATENCY_OLD));
    reg_write(1, REG_PROFILE_BASE + APB_ADDR_W'(PRF_START), new_copy ? SWAP_WORD_NEW :
              SWAP_WORD_OLD);
    reg_write(1, REG_PROFILE_BASE + APB_ADDR_W'(PRF_TIMING),
              {16'(new_copy ? SWAP_STEPS_NEW : SWAP_STEPS_OLD), 16'd1});
  endtask

  // The slave acts on the FS in v + 3, v being the cycle of the vector that
  // holds its falling edge. Its commit is placed so that the swap, when
  // nothing holds it, falls in v + offset.
  task automatic swap_case(int offset);
    longint                request;
    longint                swap_cycle;
    longint                strobe_cycle;
    longint                frame_end;
    bit                    plays_new;
    int                    latency;
    int                    steps;
    logic [APB_DATA_W-1:0] word;
    int                    master_starts;
    int                    slave_starts;
    int                    first_arrival;
    int                    first_irq;

    poll_clear(1, REG_STATUS, 32'h1 << 6, "TABLE_BUSY");
    write_swap_copy(1'b1);
    read_estimates();
    master_starts = u_link.fs_edges[0].size();
    slave_starts  = u_link.fs_edges[1].size();
    first_arrival = up_pulses[1].size();
    first_irq     = irq_rises[1].size();

    reg_write(0, REG_CTRL, 32'h1 << CTRL_START);
    request = apb_edge[0];
    plan_fs(request);
    write_at(1, REG_COMMIT, 32'h1, planned_fall[1] + offset - NUM_PROFILES - 5);

    plays_new    = (offset <= 3);
    latency      = plays_new ? SWAP_LATENCY_NEW : SWAP_LATENCY_OLD;
    steps        = plays_new ? SWAP_STEPS_NEW : SWAP_STEPS_OLD;
    word         = plays_new ? SWAP_WORD_NEW : SWAP_WORD_OLD;
    strobe_cycle = fw_chain_strobe_cycle(planned_grid[1], latency, 1, phi_read[1]);
    frame_end    = strobe_cycle + TICK_CYCLES * (1 + steps);
    swap_cycle   = plays_new ? planned_fall[1] + offset : frame_end + 1;
    $display("swap in v + %0d: FS falls in the vector of cycle %0d, grid %0d, %s copy expected",
             offset, planned_fall[1], planned_grid[1], plays_new ? "new" : "old");

    wait_cycle(1, frame_end + 16);
    poll_clear(1, REG_STATUS, 32'h1 << 4, "COMMIT_BUSY");
    poll_clear(1, REG_STATUS, 32'h7, "frame activity");
    poll_clear(0, REG_STATUS, 32'h7, "frame activity");
    starts_expected[0]++;
    starts_expected[1]++;

    check_planned_arrival(1, find_arrival(1, first_arrival, SYM_FS), "FS");
    check_strobe(0, master_starts, request + FS_GUARD + fs_latency, 0, "master frame");
    check_strobe(1, slave_starts, strobe_cycle, fw_chain_phi_code(phi_read[1]),
                 $sformatf("frame with the swap in v + %0d", offset));
    if (frame_words[1].size() > slave_starts) begin
      if (frame_words[1][slave_starts] != word ||
          frame_updates[1][slave_starts] != steps + 2) begin
        note_error($sformatf(
                   "device 1: swap in v + %0d played start word 0x%08h in %0d updates, expected 0x%08h in %0d",
                   offset,
                   frame_words[1][slave_starts],
                   frame_updates[1][slave_starts],
                   word,
                   steps + 2
                   ));
      end
    end
    if (irq_rises[1].size() <= first_irq) begin
      note_error($sformatf("device 1: no swap for the commit of v + %0d", offset));
    end else if (irq_rises[1][first_irq] != swap_cycle + 1) begin
      note_error($sformatf(
                 "device 1: swap of v + %0d raised CFG_APPLIED in cycle %0d, expected %0d",
                 offset,
                 irq_rises[1][first_irq] - 1,
                 swap_cycle
                 ));
    end

    reg_write(1, REG_IRQ_STATUS, 32'h1 << IRQ_CFG_APPLIED);
    write_swap_copy(1'b0);
    commit(1);
    reg_write(1, REG_IRQ_STATUS, 32'h1 << IRQ_CFG_APPLIED);
  endtask

  task automatic run_swap_fs();
    run_rounds();
    write_swap_copy(1'b0);
    reg_write(1, REG_IRQ_EN, 32'h1 << IRQ_CFG_APPLIED);
    commit(1);
    reg_write(1, REG_IRQ_STATUS, 32'h1 << IRQ_CFG_APPLIED);
    for (int offset = 2; offset <= 5; offset++) swap_case(offset);
  endtask

  // ==========================================================================
  // LAST changed by a swap during a round
  // ==========================================================================

  // The swap is placed 300 to 1300 cycles into a round of the master. The
  // round keeps the cascade settings it started with.
  task automatic swap_last_case(bit last_before, int delay);
    longint start;
    longint swap_cycle;
    int     first_launch;
    int     first_irq;

    clear_events();
    reg_write(0, REG_CSYNC_CFG, csync_word(0, !last_before, 1));
    first_launch = dn_pulses[0].size();
    first_irq    = irq_rises[0].size();
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    start      = apb_edge[0];
    swap_cycle = start + delay;
    write_at(0, REG_COMMIT, 32'h1, swap_cycle - NUM_PROFILES - 5);
    $display("round from cycle %0d with LAST %0d, swap to LAST %0d in cycle %0d", start,
             last_before, !last_before, swap_cycle);
    wait_cycle(0, start + FS_GUARD + ROUND_END + 2 * HOP_CYCLES + 16);
    wait_rounds();

    if (irq_rises[0].size() <= first_irq || irq_rises[0][first_irq] != swap_cycle + 1) begin
      note_error($sformatf("device 0: no swap in cycle %0d of the round", swap_cycle));
    end
    if (last_before) begin
      if (dn_pulses[0].size() != first_launch) begin
        note_error($sformatf(
                   "device 0: %0d pulses launched by a round that started with LAST",
                   dn_pulses[0].size() - first_launch
                   ));
      end
    end else begin
      if (dn_pulses[0].size() != first_launch + 1 + PROBES) begin
        note_error($sformatf(
                   "device 0: %0d pulses launched by the round, expected %0d",
                   dn_pulses[0].size() - first_launch,
                   1 + PROBES
                   ));
      end
      check_round_launches(first_launch, start, delay_read[0], "round");
    end
  endtask

  task automatic run_swap_last();
    logic [APB_DATA_W-1:0] value;
    int                    delay_before;

    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b1, 1));
    reg_write(0, REG_IRQ_EN, 32'h1 << IRQ_CFG_APPLIED);
    commit(0);
    read_estimates();
    delay_before = delay_read[0];

    // LAST 1 to 0: nothing measured, nothing committed
    swap_last_case(1'b1, rng.range(300, 1300));
    expect_register(0, REG_CSYNC_STATUS, 32'h1E, 32'h00, "CSYNC_STATUS after a round with LAST");
    expect_register(0, REG_CSYNC_DELAY, '1, 32'(delay_before), "CSYNC_DELAY after a round with LAST");
    expect_register(0, REG_IRQ_RAW, (32'h1 << IRQ_CSYNC_DONE) | (32'h1 << IRQ_CSYNC_ERROR),
                    32'h1 << IRQ_CSYNC_DONE, "IRQ_RAW after a round with LAST");
    expect_error_count(0, "after a round with LAST");
    expect_error_count(1, "after a round with LAST on the master");

    // LAST 0 to 1: the round completes with its downstream side
    swap_last_case(1'b0, rng.range(300, 1300));
    expect_register(0, REG_CSYNC_STATUS, 32'h1C, 32'h00, "CSYNC_STATUS after a round without LAST");
    expect_register(0, REG_IRQ_RAW, (32'h1 << IRQ_CSYNC_DONE) | (32'h1 << IRQ_CSYNC_ERROR),
                    32'h1 << IRQ_CSYNC_DONE, "IRQ_RAW after a round without LAST");
    expect_register(1, REG_CSYNC_STATUS, 32'h1D, 32'h01, "slave CSYNC_STATUS after the round");
    reg_read(0, REG_CSYNC_DELAY, value);
    if (real'(value[DELAY_W-1:0]) - fw_chain_loop_delay(0) > DELAY_TOLERANCE ||
        fw_chain_loop_delay(0) - real'(value[DELAY_W-1:0]) > DELAY_TOLERANCE) begin
      note_error($sformatf(
                 "device 0: D %0d, expected %.1f", value[DELAY_W-1:0], fw_chain_loop_delay(0)));
    end
    expect_error_count(0, "after a round without LAST");
    expect_error_count(1, "after a round without LAST on the master");
  endtask

  // ==========================================================================
  // Frame start in the cycle of a round end
  // ==========================================================================

  // The hop below the master changes by a whole cycle, so its round commits
  // a D about 1024 away while the PHI of the device below stays right. The
  // frame-start request comes offset cycles after the round end.
  task automatic master_round_end_case(int offset, real change_ps);
    longint start;
    longint request;
    int     delay_before;
    int     first_launch;
    int     frame;

    read_estimates();
    delay_before = delay_read[0];
    u_link.change_hop(0, u_link.forward_ps[0] + change_ps, u_link.asymmetry_ps[0]);
    first_launch = dn_pulses[0].size();
    frame        = u_link.fs_edges[0].size();

    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    start   = apb_edge[0];
    request = start + FS_GUARD + ROUND_END + offset;
    write_at(0, REG_CTRL, 32'h1 << CTRL_START, request);
    wait_strobes(frame + 1);
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, STATUS_BUSY, "frame and round activity");
      starts_expected[device]++;
    end
    check_estimates();
    $display("request in g_R + %0d: D %0d before the round, %0d after it", ROUND_END + offset,
             delay_before, delay_read[0]);
    if (delay_read[0] - delay_before < 512 && delay_before - delay_read[0] < 512) begin
      fail("the hop change moved D by less than half a cycle");
    end

    check_launch(0, first_launch,
                 ROUND_WIDTH,
                 fw_chain_launch_q(start + FS_GUARD + HOP_CYCLES, 0, delay_before, 0, LAUNCH_RHO),
                 "ROUND");
    check_launch(0, find_launch(0, first_launch + 1, FS_WIDTH),
                 FS_WIDTH,
                 fw_chain_launch_q(request + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO),
                 $sformatf("FS requested in g_R + %0d", ROUND_END + offset));
    check_frame(frame, request + FS_GUARD + fs_latency);
  endtask

  // Slave 2 acts on the FS after cycles after its round end, with a PHI and
  // a D that the round has just changed. A round with hop 1 a quarter cycle
  // longer (or shorter) first leaves its PHI 128 off. In the next round hop 2
  // is a cycle longer (or shorter), so its D moves by 1024 as its PHI comes
  // back. Device 3 measures against launches of the PHI that is 128 off, so
  // its own start is a quarter cycle off until the next round, and it is
  // checked against its PHI alone.
  task automatic slave_round_end_case(int after, real sign);
    longint start;
    longint request;
    longint round_end     [NUM_DEV];
    int     phi_before    [NUM_DEV];
    int     delay_before  [NUM_DEV];
    int     first_arrival [NUM_DEV];
    int     first_launch  [NUM_DEV];
    int     index;
    int     frame;
    longint grid;
    bit     late_on_one;

    u_link.change_hop(1, u_link.forward_ps[1] + sign * CYCLE_PS / 4.0, u_link.asymmetry_ps[1]);
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    wait_cycle(0, apb_edge[0] + FS_GUARD + ROUND_END);
    wait_rounds();
    read_estimates();
    for (int device = 0; device < devices; device++) begin
      phi_before[device]    = phi_read[device];
      delay_before[device]  = delay_read[device];
      first_arrival[device] = up_pulses[device].size();
      first_launch[device]  = dn_pulses[device].size();
    end
    frame = u_link.fs_edges[0].size();

    u_link.change_hop(2, u_link.forward_ps[2] + sign * CYCLE_PS, u_link.asymmetry_ps[2]);
    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    start = apb_edge[0];
    wait_cycle(0, start + 8 * HOP_CYCLES);
    for (int device = 1; device < devices; device++) begin
      index = find_arrival(device, first_arrival[device], SYM_ROUND);
      if (index != first_arrival[device]) fail($sformatf("device %0d: no ROUND", device));
      round_end[device] = fw_chain_snap(up_pulses[device][index].rise_reading, phi_read[device]) +
          ROUND_END;
    end

    plan_fs(start + ROUND_END);
    request = start + ROUND_END + (round_end[2] + after - 3 - planned_fall[2]);
    plan_fs(request);
    if (planned_fall[2] + 3 != round_end[2] + after) fail("FS of device 2 not placed as planned");
    late_on_one = (planned_fall[1] + 3 >= round_end[1]);
    if (late_on_one) csync_errors[1]++;
    $display("FS request in cycle %0d: device 1 acts on it in cycle %0d, round end %0d", request,
             planned_fall[1] + 3, round_end[1]);
    $display("FS request in cycle %0d: device 2 acts on it in cycle %0d, round end %0d", request,
             planned_fall[2] + 3, round_end[2]);
    write_at(0, REG_CTRL, 32'h1 << CTRL_START, request);
    wait_strobes(frame + 1);
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, STATUS_BUSY, "frame and round activity");
      starts_expected[device]++;
    end
    read_estimates();
    for (int device = 1; device < devices; device++) begin
      $display("device %0d: PHI %0d to %0d, D %0d to %0d", device, phi_before[device],
               phi_read[device], delay_before[device], delay_read[device]);
    end
    if (sign * wrap_phi(real'(phi_read[2] - phi_before[2])) > -64.0 ||
        sign * real'(delay_read[2] - delay_before[2]) < 512.0) begin
      fail("the hop changes did not move PHI and D of device 2 as planned");
    end

    for (int device = 1; device < 3; device++) begin
      index = find_arrival(device, first_arrival[device], SYM_FS);
      check_planned_arrival(device, index, "FS");
    end
    check_launch(0, find_launch(0, first_launch[0], FS_WIDTH),
                 FS_WIDTH,
                 fw_chain_launch_q(request + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO),
                 "FS");
    for (int device = 1; device < devices - 1; device++) begin
      index = find_arrival(device, first_arrival[device], SYM_FS);
      if (index >= 0) begin
        grid = fw_chain_snap(up_pulses[device][index].rise_reading, phi_read[device]);
        check_launch(device, find_launch(device, first_launch[device], FS_WIDTH),
                     FS_WIDTH,
                     fw_chain_launch_q(grid + HOP_CYCLES, phi_read[device], delay_read[device], 0,
                                       LAUNCH_RHO),
                     "forwarded FS");
      end
    end

    expect_round_errors(1, {1'b0, late_on_one}, "after the round cut by the FS");
    expect_round_errors(2, 2'b00, "after the round");
    for (int device = 0; device < devices; device++) expect_error_count(device, "after the round");
    unsettled[3] = 1'b1;
    check_frame(frame, request + FS_GUARD + fs_latency);
    unsettled[3] = 1'b0;
  endtask

  task automatic run_round_end_fs();
    run_rounds();
    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b0, 1));
    commit(0);
    master_round_end_case(0, CYCLE_PS);
    master_round_end_case(1, -CYCLE_PS);
    master_round_end_case(2 + rng.range(0, 30), CYCLE_PS);
    if (devices >= 4) begin
      slave_round_end_case(0, 1.0);
      slave_round_end_case(2, -1.0);
    end
  endtask

  // ==========================================================================
  // ROUND and ABORT after a frame-start request
  // ==========================================================================

  // The trigger's request in cycle r schedules the FS, and ROUND | ABORT
  // comes in r + offset. The slave is given ABORT once it has taken the FS,
  // as in a chain ABORT reaches every device, so that the held round finds
  // it idle. Without ABORT the round is held until the end of the frame.
  task automatic abort_round_case(int offset, bit abort);
    longint trigger_cycle;
    longint request;
    longint start;
    longint fs_q;
    longint round_q;
    longint slave_fall;
    longint fs_left;
    real    rise_ps;
    int     first_launch;
    int     first_arrival;
    int     symbols_ok;
    int     master_starts;
    int     slave_starts;
    int     symbol;
    string  what;

    read_estimates();
    clear_events();
    what          = $sformatf("%s in r + %0d", abort ? "ROUND | ABORT" : "ROUND", offset);
    first_launch  = dn_pulses[0].size();
    first_arrival = up_pulses[1].size();
    master_starts = u_link.fs_edges[0].size();
    slave_starts  = u_link.fs_edges[1].size();

    trigger_cycle = cycle_now(0) + 16;
    request       = trigger_cycle + 3;
    fork
      begin
        automatic longint pin_cycle = trigger_cycle;
        pulse_trigger(0, pin_cycle);
      end
    join_none
    write_at(0, REG_CTRL, (32'h1 << CTRL_ROUND) | (32'(abort) << CTRL_ABORT), request + offset);
    fs_q    = fw_chain_launch_q(request + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO);
    rise_ps = fw_chain_arrival_ps(0, fs_q);
    slave_fall = fw_chain_vector_cycle(1, rise_ps + FS_WIDTH * CYCLE_PS);
    if (abort) write_at(1, REG_CTRL, 32'h1 << CTRL_ABORT, slave_fall + 4);
    $display("request in cycle %0d, %s, slave ABORT %s", request, what,
             abort ? $sformatf("in cycle %0d", slave_fall + 4) : "not given");
    wait_cycle(0, request + 2 * ROUND_END + 2 * HOP_CYCLES);
    wait_rounds();
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, 32'h7, "frame activity");
    end

    // Master's down wire
    for (int index = first_launch; index < dn_pulses[0].size(); index++) begin
      if (index < first_launch + 3 || index == dn_pulses[0].size() - 1) begin
        $display("device 0: pulse %0d from cycle %0d, %0d cycles, code %0d", index - first_launch,
                 dn_pulses[0][index].rise, dn_pulses[0][index].fall - dn_pulses[0][index].rise,
                 dn_pulses[0][index].code);
      end
    end
    check_launch(0, first_launch, FS_WIDTH, fs_q, {"FS before ", what});
    if (dn_pulses[0].size() != first_launch + 2 + PROBES) begin
      note_error($sformatf(
                 "device 0: %0d pulses after the request, expected FS, ROUND and %0d probes",
                 dn_pulses[0].size() - first_launch,
                 PROBES
                 ));
    end else begin
      fs_left = dn_pulses[0][first_launch].fall;
      round_q = launch_value(dn_pulses[0][first_launch+1]);
      start   = -1;
      for (longint cycle = request; cycle < request + 1024; cycle++) begin
        if (fw_chain_launch_q(cycle + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO) ==
            round_q)
          start = cycle;
      end
      if (start < 0) begin
        note_error($sformatf("device 0: ROUND launch value %0d belongs to no round start", round_q));
      end else begin
        $display("held round starts in cycle %0d, the FS leaves the output in cycle %0d", start,
                 fs_left);
        if (start < fs_left) begin
          note_error($sformatf(
                     "device 0: held round started in cycle %0d, before the FS left the wire in cycle %0d",
                     start,
                     fs_left
                     ));
        end
        if (!abort && start != request + FS_GUARD + fs_latency + TICK_CYCLES * 17 + 1) begin
          note_error($sformatf(
                     "device 0: held round started in cycle %0d, expected the cycle after the frame end",
                     start
                     ));
        end
        check_round_launches(first_launch + 1, start, delay_read[0], "held round");
      end
    end

    // What the slave saw
    symbols_ok = 0;
    for (int index = first_arrival; index < up_pulses[1].size(); index++) begin
      symbol = fw_chain_symbol(up_pulses[1][index].fall_reading - up_pulses[1][index].rise_reading);
      if (symbol == (index == first_arrival ? SYM_FS : index == first_arrival + 1 ? SYM_ROUND :
                     SYM_PROBE))
        symbols_ok++;
    end
    if (up_pulses[1].size() != first_arrival + 2 + PROBES || symbols_ok != 2 + PROBES) begin
      note_error($sformatf(
                 "device 1: %0d pulses, %0d of them the FS, ROUND and probes expected",
                 up_pulses[1].size() - first_arrival,
                 symbols_ok
                 ));
    end

    if (abort) begin
      if (u_link.fs_edges[0].size() != master_starts || u_link.fs_edges[1].size() != slave_starts)
        note_error({"frame start after ", what});
    end else begin
      for (int device = 0; device < devices; device++) starts_expected[device]++;
      check_frame(master_starts, request + FS_GUARD + fs_latency);
    end
    expect_register(0, REG_CSYNC_STATUS, 32'h1E, 32'h02, {"CSYNC_STATUS after ", what});
    expect_register(1, REG_CSYNC_STATUS, 32'h1D, 32'h01, {"slave CSYNC_STATUS after ", what});
    for (int device = 0; device < devices; device++) begin
      expect_register(device, REG_IRQ_RAW, (32'h1 << IRQ_CSYNC_DONE) | (32'h1 << IRQ_CSYNC_ERROR),
                      32'h1 << IRQ_CSYNC_DONE, {"IRQ_RAW after ", what});
      expect_error_count(device, {"after ", what});
    end
    check_estimates();
  endtask

  task automatic run_abort_round();
    run_rounds();
    reg_write(0, REG_FRAME_CFG, 32'h3);
    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b0, 1));
    commit(0);
    abort_round_case(1, 1'b0);
    for (int offset = 1; offset <= 4; offset++) abort_round_case(offset, 1'b1);
  endtask

  // ==========================================================================
  // FS on a slave in the cycles after its own ABORT
  // ==========================================================================

  // verilog_format: off
  localparam int ABORT_LATENCY = 1200;
  localparam int ABORT_STEPS   = 2000;
  // verilog_format: on

  // A first FS gives the slave a long frame. The master's second FS is
  // acted on by the slave in x + after, x being the command cycle of the
  // slave's ABORT, while the first frame is pending or running.
  task automatic abort_fs_case(bit running, int after);
    longint                first_request;
    longint                second_request;
    longint                first_strobe;
    longint                first_end;
    longint                second_strobe;
    longint                abort_edge;
    longint                acted;
    int                    code;
    int                    master_starts;
    int                    slave_starts;
    int                    first_arrival;
    logic [APB_DATA_W-1:0] value;
    string                 what;

    read_estimates();
    clear_events();
    what          = $sformatf("FS in x + %0d with a %s frame", after, running ? "running" : "pending");
    master_starts = u_link.fs_edges[0].size();
    slave_starts  = u_link.fs_edges[1].size();

    reg_write(0, REG_CTRL, 32'h1 << CTRL_START);
    first_request = apb_edge[0];
    plan_fs(first_request);
    first_strobe   = fw_chain_strobe_cycle(planned_grid[1], ABORT_LATENCY, 1, phi_read[1]);
    first_end      = first_strobe + TICK_CYCLES * (1 + ABORT_STEPS);
    code           = fw_chain_phi_code(phi_read[1]);
    second_request = first_request + (running ? ABORT_LATENCY + 200 : 300);

    write_at(0, REG_CTRL, 32'h1 << CTRL_START, second_request);
    first_arrival = up_pulses[1].size();
    plan_fs(second_request);
    acted         = planned_fall[1] + 3;
    abort_edge    = acted - after;
    second_strobe = fw_chain_strobe_cycle(planned_grid[1], ABORT_LATENCY, 1, phi_read[1]);
    if (running ? (abort_edge <= first_strobe || abort_edge >= first_end) :
        (abort_edge + 1 >= first_strobe)) begin
      fail($sformatf("ABORT in cycle %0d misses the first frame, strobe %0d end %0d", abort_edge,
                     first_strobe, first_end));
    end
    $display("%s: ABORT in cycle %0d, FS acted on in cycle %0d", what, abort_edge, acted);
    write_at(1, REG_CTRL, 32'h1 << CTRL_ABORT, abort_edge);
    read_at(1, REG_STATUS, acted + 8, value);
    if (value[2:0] != 3'b011) begin
      note_error($sformatf("device 1: STATUS 0x%02h after the %s, expected a pending frame of a run",
                           value[7:0], what));
    end

    wait_cycle(1, second_strobe + TICK_CYCLES * (1 + ABORT_STEPS) + 16);
    poll_clear(1, REG_STATUS, 32'h7, "frame activity");
    poll_clear(0, REG_STATUS, 32'h7, "frame activity");
    starts_expected[0] += 2;
    starts_expected[1] += running ? 2 : 1;

    check_planned_arrival(1, find_arrival(1, first_arrival, SYM_FS), "second FS");
    check_strobe(0, master_starts, first_request + FS_GUARD + fs_latency, 0, "first master frame");
    check_strobe(0, master_starts + 1, second_request + FS_GUARD + fs_latency, 0,
                 "second master frame");
    if (running) begin
      check_strobe(1, slave_starts, first_strobe, code, "running frame");
      slave_starts++;
    end
    check_strobe(1, slave_starts, second_strobe, code, what);
    if (u_link.fs_edges[1].size() != slave_starts + 1) begin
      note_error($sformatf("device 1: %0d frame starts after the %s",
                           u_link.fs_edges[1].size() - slave_starts, what));
    end
    expect_register(1, REG_OVERRUN_COUNT, '1, 32'h0, {"OVERRUN_COUNT after the ", what});
    expect_register(1, REG_IRQ_RAW, (32'h1 << IRQ_TRIG_OVERRUN) | (32'h1 << IRQ_CSYNC_ERROR), 32'h0,
                    {"IRQ_RAW after the ", what});
    expect_register(1, REG_FRAME_STATUS, '1, 32'h1, {"FRAME_STATUS after the ", what});
    expect_error_count(1, {"after the ", what});
  endtask

  task automatic run_abort_fs();
    run_rounds();
    reg_write(1, REG_FS_LATENCY, 32'(ABORT_LATENCY));
    reg_write(1, REG_PROFILE_BASE + APB_ADDR_W'(PRF_TIMING), {16'(ABORT_STEPS), 16'd1});
    commit(1);
    abort_fs_case(1'b0, 1);
    abort_fs_case(1'b1, 1);
    abort_fs_case(1'b0, 2);
  endtask

  // ==========================================================================
  // New request on the master after ABORT
  // ==========================================================================

  // verilog_format: off
  localparam int WRITE_GAP    = 8;
  localparam int FRAME_CYCLES = TICK_CYCLES * 17;
  // verilog_format: on

  // Cycles from a master request to the rise of its FS on the down wire
  function automatic int fs_lead();
    return launch_cycle(fw_chain_launch_q(FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO));
  endfunction

  // The master accepts a request in r, is given ABORT in x = r + abort_after
  // and accepts a new request in a = x + request_after (none for 0). APB
  // writes cannot land a cycle apart, so the request next to the ABORT comes
  // from the trigger. The slave is given ABORT once it has acted on an FS of
  // the aborted frame (in that very cycle when early), and when late in the
  // cycle before it acts on the new FS, or at FT = -2 of the aborted frame
  // without one. With no FS to drop, the early slave ABORT falls in the
  // master's ABORT cycle.
  task automatic restart_case(int abort_after, int request_after, bit slave_late);
    longint                first_request;
    longint                abort_edge;
    longint                second_request;
    longint                slave_abort;
    longint                first_rise;
    longint                first_acted;
    longint                first_strobe;
    longint                second_acted;
    longint                second_strobe;
    longint                launch_q       [$];
    longint                arrival_reading[$];
    longint                arrival_fall   [$];
    longint                gap;
    bit                    restart;
    bit                    kept;
    bit                    first_trigger;
    bit                    second_trigger;
    int                    code;
    int                    first_launch;
    int                    first_arrival;
    int                    master_starts;
    int                    slave_starts;
    int                    launches;
    int                    arrivals;
    int                    symbol;
    up_pulse_t             arrival;
    dn_pulse_t             pulse;
    string                 what;

    read_estimates();
    clear_events();
    restart        = request_after > 0;
    first_trigger  = abort_after < WRITE_GAP;
    second_trigger = restart && request_after < WRITE_GAP;
    if (first_trigger && second_trigger) begin
      fail($sformatf("ABORT in r + %0d and request in x + %0d need two triggers", abort_after,
                     request_after));
    end
    first_launch   = dn_pulses[0].size();
    first_arrival  = up_pulses[1].size();
    master_starts  = u_link.fs_edges[0].size();
    slave_starts   = u_link.fs_edges[1].size();
    first_request  = cycle_now(0) + 24;
    abort_edge     = first_request + abort_after;
    second_request = abort_edge + request_after;
    code           = fw_chain_phi_code(phi_read[1]);

    // Planned launches and arrivals
    plan_fs(first_request);
    first_rise   = launch_cycle(planned_q[0]);
    first_acted  = planned_fall[1] + 3;
    first_strobe = fw_chain_strobe_cycle(planned_grid[1], fs_latency, 1, phi_read[1]);
    kept         = !restart || fw_chain_fs_kept(first_rise, second_request) != 0;
    if (kept) begin
      launch_q.push_back(planned_q[0]);
      arrival_reading.push_back(planned_reading[1]);
      arrival_fall.push_back(planned_fall[1]);
    end
    second_acted  = 0;
    second_strobe = 0;
    if (restart) begin
      plan_fs(second_request);
      second_acted  = planned_fall[1] + 3;
      second_strobe = fw_chain_strobe_cycle(planned_grid[1], fs_latency, 1, phi_read[1]);
      launch_q.push_back(planned_q[0]);
      arrival_reading.push_back(planned_reading[1]);
      arrival_fall.push_back(planned_fall[1]);
    end

    // Slave ABORT
    if (kept && !slave_late) slave_abort = first_acted;
    else if (kept) slave_abort = restart ? second_acted - 1 : first_strobe - 2;
    else if (slave_late) slave_abort = second_acted - 1;
    else slave_abort = u_link.edge_at(1, u_link.edge_time(0, abort_edge));
    if (kept && slave_abort > first_strobe - 2) slave_abort = first_strobe - 2;
    if ((kept && slave_abort < first_acted) || (restart && slave_abort >= second_acted)) begin
      fail($sformatf("slave ABORT in cycle %0d cannot drop the first FS and take the second",
                     slave_abort));
    end

    what = restart ? $sformatf("ABORT in r + %0d, request in x + %0d", abort_after, request_after) :
        $sformatf("ABORT in r + %0d alone", abort_after);
    $display("%s: r %0d (%s), x %0d, a %0d (%s)", what, first_request,
             first_trigger ? "trigger" : "START", abort_edge, second_request,
             restart ? (second_trigger ? "trigger" : "START") : "none");
    if (kept) begin
      $display("first FS rises in %0d, slave acts on it in %0d, slave ABORT in %0d (%s)",
               first_rise, first_acted, slave_abort, slave_late ? "late" : "early");
    end else begin
      $display("first FS dropped, planned for cycle %0d, slave ABORT in %0d (%s)", first_rise,
               slave_abort, slave_late ? "late" : "early");
    end

    // Stimulus on both devices
    fork
      begin
        if (first_trigger) pulse_trigger(0, first_request - 3);
        if (second_trigger) pulse_trigger(0, second_request - 3);
      end
      begin
        logic [APB_DATA_W-1:0] status;
        if (!first_trigger) write_at(0, REG_CTRL, 32'h1 << CTRL_START, first_request);
        write_at(0, REG_CTRL, 32'h1 << CTRL_ABORT, abort_edge);
        if (restart && !second_trigger) begin
          write_at(0, REG_CTRL, 32'h1 << CTRL_START, second_request);
        end
        if (restart) begin
          read_at(0, REG_STATUS, second_request + 6, status);
          if (status[2:0] != 3'b011) begin
            note_error($sformatf("device 0: STATUS 0x%02h after the request of the %s", status[7:0],
                                 what));
          end
        end
      end
      begin
        logic [APB_DATA_W-1:0] status;
        write_at(1, REG_CTRL, 32'h1 << CTRL_ABORT, slave_abort);
        if (kept && slave_abort == first_acted && (!restart || second_acted > slave_abort + 16))
        begin
          read_at(1, REG_STATUS, slave_abort + 6, status);
          if (status[2:0] != 3'b000) begin
            note_error($sformatf("device 1: STATUS 0x%02h after an FS in its ABORT cycle, %s",
                                 status[7:0], what));
          end
        end else if (restart && slave_abort + 1 == second_acted) begin
          read_at(1, REG_STATUS, slave_abort + 6, status);
          if (status[2:0] != 3'b011) begin
            note_error($sformatf("device 1: STATUS 0x%02h after an FS in x + 1, %s", status[7:0],
                                 what));
          end
        end
      end
    join

    wait_cycle(0, (restart ? second_request : first_request) + FS_GUARD + fs_latency +
               FRAME_CYCLES + 64);
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, 32'h7, "frame activity");
    end

    // Master's down wire
    launches = dn_pulses[0].size() - first_launch;
    for (int index = first_launch; index < dn_pulses[0].size(); index++) begin
      $display("device 0: pulse %0d from cycle %0d, %0d cycles, code %0d", index - first_launch,
               dn_pulses[0][index].rise, dn_pulses[0][index].fall - dn_pulses[0][index].rise,
               dn_pulses[0][index].code);
    end
    if (launches != launch_q.size()) begin
      note_error($sformatf("device 0: %0d FS launches after the %s, expected %0d", launches, what,
                           launch_q.size()));
    end else begin
      foreach (launch_q[index]) begin
        check_launch(0, first_launch + index, FS_WIDTH, launch_q[index],
                     $sformatf("FS %0d of the %s", index, what));
      end
    end
    for (int index = first_launch + 1; index < dn_pulses[0].size(); index++) begin
      pulse = dn_pulses[0][index-1];
      gap   = launch_value(dn_pulses[0][index]) - (64 * (pulse.fall + PHY_TX_LAT) + pulse.code);
      if (gap <= 0) begin
        note_error($sformatf("device 0: pulse from cycle %0d touches the one before, %s",
                             dn_pulses[0][index].rise, what));
      end
    end

    // Slave's upstream wire
    arrivals = up_pulses[1].size() - first_arrival;
    if (arrivals != arrival_fall.size()) begin
      note_error($sformatf("device 1: %0d pulses after the %s, expected %0d FS", arrivals, what,
                           arrival_fall.size()));
    end
    for (int index = 0; index < arrivals; index++) begin
      arrival = up_pulses[1][first_arrival+index];
      symbol  = fw_chain_symbol(arrival.fall_reading - arrival.rise_reading);
      if (symbol != SYM_FS) begin
        note_error($sformatf("device 1: pulse %0d of the %s is symbol %0d, width %0d", index, what,
                             symbol, arrival.fall_reading - arrival.rise_reading));
      end
      if (index < arrival_fall.size() &&
          (arrival.fall_cycle != arrival_fall[index] ||
           arrival.rise_reading != arrival_reading[index])) begin
        note_error($sformatf(
                   "device 1: FS %0d of the %s fell in cycle %0d reading %0d, planned %0d reading %0d",
                   index, what, arrival.fall_cycle, arrival.rise_reading, arrival_fall[index],
                   arrival_reading[index]));
      end
    end

    // Frame starts
    if (u_link.fs_edges[0].size() != master_starts + int'(restart) ||
        u_link.fs_edges[1].size() != slave_starts + int'(restart)) begin
      note_error($sformatf("%0d master and %0d slave frame starts after the %s",
                           u_link.fs_edges[0].size() - master_starts,
                           u_link.fs_edges[1].size() - slave_starts, what));
    end else if (restart) begin
      for (int device = 0; device < devices; device++) starts_expected[device]++;
      check_frame(master_starts, second_request + FS_GUARD + fs_latency);
      check_strobe(1, slave_starts, second_strobe, code, {"frame of the ", what});
    end

    // Status and counts
    for (int device = 0; device < devices; device++) begin
      expect_register(device, REG_OVERRUN_COUNT, '1, 32'h0, {"OVERRUN_COUNT after the ", what});
      expect_register(device, REG_IRQ_RAW,
                      (32'h1 << IRQ_TRIG_OVERRUN) | (32'h1 << IRQ_CSYNC_ERROR), 32'h0,
                      {"IRQ_RAW after the ", what});
      if (restart) begin
        expect_register(device, REG_FRAME_STATUS, '1, 32'h1, {"FRAME_STATUS after the ", what});
      end
      expect_error_count(device, {"after the ", what});
    end
  endtask

  task automatic run_abort_restart();
    int lead;
    int boundary;
    run_rounds();
    reg_write(0, REG_FRAME_CFG, 32'h3);
    commit(0);
    read_estimates();
    lead     = fs_lead();
    boundary = lead - 3;
    $display("master FS rises %0d cycles after its request, kept for a request from r + %0d", lead,
             boundary);

    // Far ahead of the launch
    restart_case(1, WRITE_GAP, 1'b0);
    restart_case(WRITE_GAP, 1, 1'b1);

    // Around the kept limit
    for (int step = -3; step <= 3; step++) begin
      restart_case(boundary + step - 1, 1, (step & 1) != 0);
    end
    restart_case(WRITE_GAP, boundary - 1 - WRITE_GAP, 1'b1);
    restart_case(WRITE_GAP, boundary - WRITE_GAP, 1'b0);

    // ABORT during and after the first FS
    restart_case(lead + 2, 1, 1'b1);
    restart_case(lead + 8, 1, 1'b0);
    restart_case(lead + 8, WRITE_GAP + rng.range(0, 16), 1'b1);

    // ABORT without a new request
    restart_case(WRITE_GAP, 0, 1'b0);
    restart_case(WRITE_GAP, 0, 1'b1);
  endtask

  // ==========================================================================
  // Held round request met by ROUNDS = 0
  // ==========================================================================

  // verilog_format: off
  localparam int     HELD_AFTER    = 500;
  localparam longint WATCH_CYCLES  = 3 * fw_csync_pkg::ROUND_PERIOD;
  localparam int     ROUND_EVENTS  = (32'h1 << IRQ_CSYNC_DONE) | (32'h1 << IRQ_CFG_APPLIED);
  // verilog_format: on

  // Expected round starts, ROUND_ACTIVE intervals and events of a case
  longint expected_starts[$];
  longint active_from    [$];
  longint active_until   [$];
  longint expected_events[$];
  longint unjudged_cycle;

  // ROUND_ACTIVE reads and events seen
  longint active_cycles  [$];
  bit     active_levels  [$];
  int     done_events;
  int     applied_events;

  function automatic longint round_end(longint start, int round);
    return start + FS_GUARD + ROUND_END + fw_csync_pkg::ROUND_PERIOD * round;
  endfunction

  task automatic expect_rounds(longint start, int count);
    for (int round = 0; round < count; round++) begin
      expected_starts.push_back(start + fw_csync_pkg::ROUND_PERIOD * round);
      expected_events.push_back(round_end(start, round));
    end
    if (count > 0) begin
      active_from.push_back(start + 1);
      active_until.push_back(round_end(start, count - 1));
    end
  endtask

  task automatic start_watch();
    expected_starts.delete();
    active_from.delete();
    active_until.delete();
    expected_events.delete();
    active_cycles.delete();
    active_levels.delete();
    unjudged_cycle = -1;
    done_events    = 0;
    applied_events = 0;
  endtask

  // Reads STATUS and IRQ_RAW of the master until shortly before a cycle. The
  // events found are cleared at once, so the next one raises o_irq again.
  task automatic watch_master(longint end_cycle);
    logic   [APB_DATA_W-1:0] value;
    logic   [APB_DATA_W-1:0] events;
    longint                  last_start;
    last_start = end_cycle - 18;
    while (cycle_now(0) < last_start) begin
      reg_read(0, REG_STATUS, value);
      active_cycles.push_back(apb_edge[0] - 3);
      active_levels.push_back(value[8]);
      reg_read(0, REG_IRQ_RAW, value);
      events = value & ROUND_EVENTS;
      if (events != 0) begin
        done_events += int'(events[IRQ_CSYNC_DONE]);
        applied_events += int'(events[IRQ_CFG_APPLIED]);
        reg_write(0, REG_IRQ_STATUS, events);
      end
    end
  endtask

  task automatic sample_active_at(longint cycle);
    logic [APB_DATA_W-1:0] value;
    watch_master(cycle);
    read_at(0, REG_STATUS, cycle, value);
    active_cycles.push_back(cycle);
    active_levels.push_back(value[8]);
  endtask

  function automatic bit active_expected(longint cycle);
    foreach (active_from[index]) begin
      if (cycle >= active_from[index] && cycle < active_until[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rounds, ROUND_ACTIVE and events of the master since the case began
  task automatic check_watch(int first_launch, int first_irq, int other_pulses, string what);
    int     round_pulses;
    int     pulses;
    int     wrong;
    int     first_wrong;
    longint unexpected;
    longint rise_expected;
    int     rises;
    bit     level;
    string  label;

    // ROUND pulses and probes on the down wire
    round_pulses = 0;
    unexpected   = -1;
    for (int index = first_launch; index < dn_pulses[0].size(); index++) begin
      if (dn_pulses[0][index].fall - dn_pulses[0][index].rise == ROUND_WIDTH) begin
        round_pulses++;
        if (round_pulses > expected_starts.size() && unexpected < 0) begin
          unexpected = dn_pulses[0][index].rise;
        end
      end
    end
    pulses = dn_pulses[0].size() - first_launch;
    $display("device 0: %0d ROUND pulses and %0d pulses in all %s", round_pulses, pulses, what);
    if (round_pulses != expected_starts.size()) begin
      note_error($sformatf(
                 "device 0: %0d ROUND pulses %s, expected %0d, the first extra one rises in cycle %0d",
                 round_pulses,
                 what,
                 expected_starts.size(),
                 unexpected
                 ));
    end else if (pulses != other_pulses + expected_starts.size() * (1 + PROBES)) begin
      note_error($sformatf(
                 "device 0: %0d pulses %s, expected %0d",
                 pulses,
                 what,
                 other_pulses + expected_starts.size() * (1 + PROBES)
                 ));
    end else begin
      foreach (expected_starts[round]) begin
        label = $sformatf("round %0d %s", round, what);
        check_round_launches(first_launch + other_pulses + round * (1 + PROBES),
                             expected_starts[round], delay_read[0], label);
      end
    end

    // ROUND_ACTIVE
    wrong       = 0;
    first_wrong = -1;
    foreach (active_cycles[index]) begin
      level = active_expected(active_cycles[index]);
      if (active_cycles[index] != unjudged_cycle && active_levels[index] != level) begin
        if (wrong == 0) first_wrong = index;
        wrong++;
      end
    end
    if (wrong != 0) begin
      note_error($sformatf(
                 "device 0: ROUND_ACTIVE %0d in cycle %0d %s, expected %0d, %0d of %0d reads wrong",
                 active_levels[first_wrong],
                 active_cycles[first_wrong],
                 what,
                 !active_levels[first_wrong],
                 wrong,
                 active_cycles.size()
                 ));
    end

    // CSYNC_DONE and CFG_APPLIED, each raising o_irq in the cycle after it
    expected_events.sort();
    rises = irq_rises[0].size() - first_irq;
    for (int index = 0; index < rises || index < expected_events.size(); index++) begin
      if (index >= rises) begin
        note_error($sformatf(
                   "device 0: no o_irq rise in cycle %0d %s, %0d rises in all",
                   expected_events[index] + 1,
                   what,
                   rises
                   ));
        break;
      end
      if (index >= expected_events.size()) begin
        note_error($sformatf(
                   "device 0: o_irq rise %0d in cycle %0d %s, expected %0d rises",
                   index,
                   irq_rises[0][first_irq+index],
                   what,
                   expected_events.size()
                   ));
        break;
      end
      rise_expected = expected_events[index] + 1;
      if (irq_rises[0][first_irq+index] != rise_expected) begin
        note_error($sformatf(
                   "device 0: o_irq rise %0d in cycle %0d %s, expected cycle %0d",
                   index,
                   irq_rises[0][first_irq+index],
                   what,
                   rise_expected
                   ));
        break;
      end
    end
    if (done_events != expected_events.size() - 1 || applied_events != 1) begin
      note_error($sformatf(
                 "device 0: %0d CSYNC_DONE and %0d CFG_APPLIED events %s, expected %0d and 1",
                 done_events,
                 applied_events,
                 what,
                 expected_events.size() - 1
                 ));
    end
  endtask

  // Rounds that a failed case left running are waited out, so that every
  // case starts from an idle master with its own ROUNDS
  task automatic settle_case(int rounds_now);
    wait_rounds();
    for (int device = 0; device < devices; device++) begin
      poll_clear(device, REG_STATUS, 32'h7, "frame activity");
    end
    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b0, rounds_now));
    commit(0);
    poll_clear(0, REG_STATUS, 32'h1 << 6, "TABLE_BUSY");
    read_estimates();
    clear_events();
  endtask

  // Two rounds from s0, a second ROUND about 500 cycles later, held by
  // them, and a swap in the first round that sets ROUNDS to 0 or keeps 2.
  // The held request is acted on at the end of the second round.
  task automatic held_round_case(bit keep);
    longint first_start;
    longint held_request;
    longint swap_cycle;
    longint held_start;
    longint last_end;
    int     first_launch;
    int     first_irq;
    string  what;

    settle_case(2);
    start_watch();
    what         = keep ? "with ROUNDS kept at 2" : "with ROUNDS swapped to 0";
    first_launch = dn_pulses[0].size();
    first_irq    = irq_rises[0].size();

    reg_write(0, REG_CTRL, 32'h1 << CTRL_ROUND);
    first_start  = apb_edge[0];
    held_request = first_start + HELD_AFTER + rng.range(0, 31);
    swap_cycle   = first_start + rng.range(700, 1600);
    held_start   = round_end(first_start, 1);
    write_at(0, REG_CTRL, 32'h1 << CTRL_ROUND, held_request);
    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b0, keep ? 2 : 0));
    write_at(0, REG_COMMIT, 32'h1, swap_cycle - NUM_PROFILES - 5);
    $display("rounds from cycle %0d, ROUND held from cycle %0d, swap %s in cycle %0d", first_start,
             held_request, what, swap_cycle);

    expect_rounds(first_start, 2);
    expected_events.push_back(swap_cycle);
    // The cycle that ends the second round and acts on the held request is
    // left unjudged, as ROUND_ACTIVE falls and rises again around it
    if (keep) begin
      expect_rounds(held_start, 2);
      unjudged_cycle = held_start;
    end
    last_end = keep ? round_end(held_start, 1) : held_start;

    sample_active_at(held_start - 6);
    if (keep) begin
      sample_active_at(held_start + 1);
      sample_active_at(last_end - 6);
    end
    sample_active_at(last_end);
    watch_master(last_end + WATCH_CYCLES);
    check_watch(first_launch, first_irq, 0, {"for rounds held ", what});
    for (int device = 0; device < devices; device++) begin
      expect_error_count(device, {"after rounds held ", what});
    end
  endtask

  // START and ROUND | ABORT just after a COMMIT that sets ROUNDS to 0. The
  // swap waits for the aborted frame and lands before the held request is
  // acted on, once the FS that ABORT leaves scheduled has left the wire.
  task automatic abort_held_case(int rounds_before);
    longint commit_edge;
    longint request;
    longint abort_edge;
    longint swap_cycle;
    longint fs_q;
    longint fs_left;
    longint slave_fall;
    int     first_launch;
    int     first_irq;
    int     master_starts;
    int     slave_starts;
    string  what;

    reg_write(0, REG_FRAME_CFG, 32'h1);
    settle_case(rounds_before);
    start_watch();
    what          = $sformatf("after ROUND | ABORT with ROUNDS %0d swapped to 0", rounds_before);
    first_launch  = dn_pulses[0].size();
    first_irq     = irq_rises[0].size();
    master_starts = u_link.fs_edges[0].size();
    slave_starts  = u_link.fs_edges[1].size();

    reg_write(0, REG_CSYNC_CFG, csync_word(0, 1'b0, 0));
    reg_write(0, REG_COMMIT, 32'h1);
    commit_edge = apb_edge[0];
    reg_write(0, REG_CTRL, 32'h1 << CTRL_START);
    request = apb_edge[0];
    reg_write(0, REG_CTRL, (32'h1 << CTRL_ROUND) | (32'h1 << CTRL_ABORT));
    abort_edge = apb_edge[0];
    if (request >= commit_edge + NUM_PROFILES + 5) begin
      fail($sformatf(
           "START in cycle %0d came after the verdict of the COMMIT of cycle %0d",
           request,
           commit_edge
           ));
    end

    swap_cycle = commit_edge + NUM_PROFILES + 5;
    if (swap_cycle < abort_edge + 2) swap_cycle = abort_edge + 2;
    fs_q = fw_chain_launch_q(request + FS_GUARD + HOP_CYCLES, 0, delay_read[0], 0, LAUNCH_RHO);
    fs_left = launch_cycle(fs_q) + FS_WIDTH;
    slave_fall = fw_chain_vector_cycle(1, fw_chain_arrival_ps(0, fs_q) + FS_WIDTH * CYCLE_PS);
    expected_events.push_back(swap_cycle);
    $display(
        "COMMIT in cycle %0d, START in %0d, ROUND | ABORT in %0d, swap in %0d, FS off the wire in %0d",
        commit_edge, request, abort_edge, swap_cycle, fs_left);

    fork
      write_at(1, REG_CTRL, 32'h1 << CTRL_ABORT, slave_fall + 4);
      watch_master(fs_left + WATCH_CYCLES);
    join

    check_launch(0, first_launch, FS_WIDTH, fs_q, {"FS ", what});
    check_watch(first_launch, first_irq, 1, what);
    master_starts = u_link.fs_edges[0].size() - master_starts;
    slave_starts  = u_link.fs_edges[1].size() - slave_starts;
    if (master_starts != 0 || slave_starts != 0) begin
      note_error($sformatf(
                 "%0d master and %0d slave frame starts %s, expected none",
                 master_starts,
                 slave_starts,
                 what
                 ));
    end
    for (int device = 0; device < devices; device++) expect_error_count(device, what);
  endtask

  task automatic run_round_zero();
    run_rounds();
    reg_write(0, REG_IRQ_EN, ROUND_EVENTS);
    held_round_case(1'b1);
    held_round_case(1'b0);
    abort_held_case(rng.range(1, 3));
    wait_rounds();
  endtask

  // ==========================================================================
  // Final checks
  // ==========================================================================

  task automatic check_counters();
    logic [APB_DATA_W-1:0] value;
    for (int device = 0; device < devices; device++) begin
      reg_read(device, REG_CSYNC_ERR_CNT, value);
      if (value != 32'(csync_errors[device])) begin
        note_error($sformatf(
                   "device %0d: CSYNC_ERR_CNT %0d, expected %0d", device, value, csync_errors[device]
                   ));
      end
      reg_read(device, REG_IRQ_RAW, value);
      if (value[IRQ_CSYNC_ERROR] != (csync_errors[device] != 0)) begin
        note_error($sformatf("device %0d: IRQ_RAW.CSYNC_ERROR %0d", device, value[IRQ_CSYNC_ERROR]));
      end
      if (stuck_test && irq_pins[device] != (csync_errors[device] != 0)) begin
        note_error($sformatf(
                   "device %0d: o_irq %0d with CSYNC_ERROR enabled", device, irq_pins[device]));
      end
      reg_read(device, REG_OVERRUN_COUNT, value);
      if (value != 0) note_error($sformatf("device %0d: OVERRUN_COUNT %0d", device, value));
      reg_read(device, REG_LATE_COUNT, value);
      if (value != 0) note_error($sformatf("device %0d: LATE_COUNT %0d", device, value));
      reg_read(device, REG_DEEP_IDLE_FLAG, value);
      if (value != 32'(idle_entries[device] != 0)) begin
        note_error($sformatf(
                   "device %0d: DEEP_IDLE_FLAG %0d after %0d entries",
                   device,
                   value,
                   idle_entries[device]
                   ));
      end
      reg_read(device, REG_DEEP_IDLE_CNT, value);
      if (value != 32'(idle_entries[device])) begin
        note_error($sformatf(
                   "device %0d: DEEP_IDLE_CNT %0d after %0d entries",
                   device,
                   value,
                   idle_entries[device]
                   ));
      end
      if (u_link.fs_instants[device].size() != starts_expected[device]) begin
        note_error($sformatf(
                   "device %0d: %0d frame starts for %0d frames",
                   device,
                   u_link.fs_instants[device].size(),
                   starts_expected[device]
                   ));
      end
      if (u_link.fs_long[device] != 0) begin
        note_error($sformatf("device %0d: frame-start strobe longer than one cycle", device));
      end
    end
    if (apb_timeouts != 0) note_error("APB transfer without PREADY");
    if (deep_idle_test) begin
      for (int device = 1; device < devices; device++) begin
        $display("device %0d: entered deep idle %0d times", device, idle_entries[device]);
        if (idle_entries[device] < frames - 1) begin
          note_error($sformatf("device %0d: no deep idle between frames", device));
        end
      end
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "chain2";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(longint'(seed));

    plan_chain();
    for (int device = 0; device < devices; device++) begin
      if (device < devices - 1) begin
        $display("device %0d: phase %.1f ps, hop below %.1f ps, asymmetry %.1f ps", device,
                 u_link.phase_ps[device], u_link.forward_ps[device], u_link.asymmetry_ps[device]);
      end else begin
        $display("device %0d: phase %.1f ps", device, u_link.phase_ps[device]);
      end
    end
    u_link.start(devices, seed);
    for (int device = 0; device < devices; device++) wait (rst_n[device]);

    configure_chain();
    case (test_name)
      "chain_swap_fs":       run_swap_fs();
      "chain_swap_last":     run_swap_last();
      "chain_round_end_fs":  run_round_end_fs();
      "chain_abort_round":   run_abort_round();
      "chain_abort_fs":      run_abort_fs();
      "chain_abort_restart": run_abort_restart();
      "chain_round_zero":    run_round_zero();
      default: begin
        if (reset_mid_test) reset_in_rounds();
        run_rounds();
        if (stuck_test) run_stuck_rounds();
        run_frames();
        if (timestamps) compare_timestamps();
        else $display("frame-start timestamps not compared (enable with +TIMESTAMPS)");
      end
    endcase
    check_counters();

    // Residual per hop beyond the asymmetry, fitted through the master. One
    // run is far too noisy to judge it, but the sweep averages it over seeds.
    $display("METRIC chain_worst_ps=%.1f hop_residual_ps=%.3f devices=%0d build=%s", worst_ps,
             (residual_weight > 0.0) ? residual_moment / residual_weight : 0.0, devices, BUILD);
    if (errors != 0) fail($sformatf("%0d errors, worst %.1f ps", errors, worst_ps));
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
