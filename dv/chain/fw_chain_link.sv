// ============================================================================
// fw_chain_link.sv : device clocks, cascade PHYs and hop wires
// ============================================================================

`timescale 1ps / 1fs

module fw_chain_link
  import fw_pkg::*;
  import fw_chain_pkg::*;
#(
  parameter int NUM_DEV = 8
) (
  output wire  [NUM_DEV-1:0]              o_clk,
  input  logic [NUM_DEV-1:0]              i_dn_level,
  input  logic [NUM_DEV-1:0][ CODE_W-1:0] i_dn_code,
  input  logic [NUM_DEV-1:0]              i_up_echo_en,
  input  logic [NUM_DEV-1:0]              i_fs_strobe,
  input  logic [NUM_DEV-1:0][ CODE_W-1:0] i_fs_code,
  output wire  [NUM_DEV-1:0][THERM_W-1:0] o_up_therm,
  output wire  [NUM_DEV-1:0][THERM_W-1:0] o_dn_therm
);

  // ==========================================================================
  // Chain setup
  // ==========================================================================

  localparam real START_PS = 10000.0;

  // Declaration initializers, so a test may configure the link at time 0
  int     devices = 0;
  bit     running = 1'b0;
  real    jitter_ps = JITTER_PS;
  real    phase_ps              [NUM_DEV] = '{default: 0.0};
  real    forward_ps            [NUM_DEV] = '{default: 1000.0};
  real    asymmetry_ps          [NUM_DEV] = '{default: 0.0};
  fw_hop  hops                  [NUM_DEV];

  // Frame-start instants in ps and strobe edges, one entry per strobe
  real    fs_instants           [NUM_DEV]                      [$];
  longint fs_edges              [NUM_DEV]                      [$];
  int     fs_long               [NUM_DEV] = '{default: 0};

  function automatic void set_phase(int device, real phase);
    phase_ps[device] = phase;
  endfunction

  function automatic void set_hop(int hop, real forward, real asymmetry);
    forward_ps[hop]   = forward;
    asymmetry_ps[hop] = asymmetry;
  endfunction

  function automatic void set_jitter(real rms_ps);
    jitter_ps = rms_ps;
  endfunction

  // New delays for a running hop. Edges already on the wire keep their
  // arrival times, so it is called while the hop is quiet.
  function automatic void change_hop(int hop, real forward, real asymmetry);
    forward_ps[hop]         = forward;
    asymmetry_ps[hop]       = asymmetry;
    hops[hop].forward_ps    = forward;
    hops[hop].return_ps     = forward + asymmetry;
    hops[hop].down.delay_ps = forward;
    hops[hop].echo.delay_ps = forward + asymmetry;
    fw_chain_set_hop(hop, forward, asymmetry);
  endfunction

  // Holds the down wire of a hop high at the downstream pin from now on, or
  // lets it follow the upstream device again
  function automatic void set_stuck(int hop, bit stuck);
    hops[hop].down.stick($realtime, stuck);
  endfunction

  // Hop k runs from device k down to device k + 1
  function automatic void start(int count, int seed);
    devices = count;
    fw_chain_reset(count);
    for (int device = 0; device < count; device++) begin
      fw_chain_set_clock(device, START_PS + phase_ps[device]);
      if (device < count - 1) begin
        fw_chain_set_hop(device, forward_ps[device], asymmetry_ps[device]);
        hops[device] = new(
            forward_ps[device],
            asymmetry_ps[device],
            jitter_ps,
            longint'(seed) * 64'd1000003 + longint'(device)
        );
      end
    end
    running = 1'b1;
  endfunction

  // Edge of cycle number index of a device
  function automatic real edge_time(int device, longint index);
    return START_PS + phase_ps[device] + real'(index) * CYCLE_PS;
  endfunction

  // Cycle number of the device edge nearest to an instant
  function automatic longint edge_at(int device, real at_ps);
    return longint'($floor((at_ps - START_PS - phase_ps[device]) / CYCLE_PS + 0.5));
  endfunction

  // ==========================================================================
  // Per-device clock and PHY
  // ==========================================================================

  for (genvar device = 0; device < NUM_DEV; device++) begin : g_dev
    logic                 clk;
    longint               edge_index;
    real                  edge_ps;
    bit                   strobe_last = 1'b0;
    logic   [THERM_W-1:0] up_vector = '0;
    logic   [THERM_W-1:0] dn_vector = '0;

    assign o_clk[device]      = clk;
    assign o_up_therm[device] = up_vector;
    assign o_dn_therm[device] = dn_vector;

    initial begin
      clk        = 1'b0;
      edge_index = -1;
      edge_ps    = 0.0;
      wait (running);
      if (device < devices) begin
        forever begin
          /* verilator lint_off ZERODLY */
          #(edge_time(device, edge_index + 1) - $realtime);
          /* verilator lint_on ZERODLY */
          edge_index++;
          edge_ps = edge_time(device, edge_index);
          clk = 1'b1;
          #(CYCLE_PS / 2.0);
          clk = 1'b0;
        end
      end
    end

    // Sampler vectors for the cycle that starts at this edge
    always @(posedge clk) begin
      if (device > 0) begin
        up_vector <= hops[device-1].down.sample(edge_ps);
      end
      if (device < devices - 1) begin
        hops[device].loop_advance(edge_ps - 10.0);
        dn_vector <= hops[device].echo.sample(edge_ps);
      end
    end

    // Launch, loopback enable and frame start, read once the flops settled
    always @(posedge clk) begin
      real edge_seen;
      edge_seen = edge_ps;
      #1;
      if (device < devices - 1) begin
        hops[device].launch(edge_seen, i_dn_level[device], int'(i_dn_code[device]));
      end
      if (device > 0) begin
        hops[device-1].set_enable(edge_seen, i_up_echo_en[device]);
      end
      if (i_fs_strobe[device]) begin
        fs_instants[device].push_back(edge_seen + real'(i_fs_code[device]) * CODE_PS);
        fs_edges[device].push_back(edge_index);
        if (strobe_last) fs_long[device]++;
      end
      strobe_last = i_fs_strobe[device];
      if (device < devices - 1 && edge_index % 1024 == 0) begin
        hops[device].prune(edge_seen - HISTORY_PS);
      end
    end
  end

endmodule
