// =============================================================================
// btp_peak_energy.sv : peak decision, scale, calibration LUT, energy writes
// =============================================================================

module btp_peak_energy
  import btp_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          btp_timing_if.unit   timing,
          btp_cfg_if.peak      cfg,
          btp_fir_if.sink      results,
          btp_energy_if.source energies,
          btp_mem_if.slave     lut_access
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PORTS = ENERGY_PORTS;
  localparam int unsigned CH_W = $clog2(NUM_CHANNELS);
  localparam int unsigned BANK_W = $clog2(LUT_BANKS);
  localparam int unsigned BANK_CH = NUM_CHANNELS / LUT_BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_CH);
  localparam int unsigned BANK_WORDS = BANK_CH << LUT_WORD_ADDR_W;
  localparam int unsigned WORD_W = ROW_W + LUT_WORD_ADDR_W;
  localparam int unsigned MAG_W = FIR_W - 1;
  localparam int unsigned PEAK_ROW_W = 2 * FIR_W + 1;
  localparam int unsigned ODD_ENGINES = NUM_ENGINES % 2;

  // Pipeline stages after the results cycle
  localparam int unsigned STAGE_DECIDE = 0;
  localparam int unsigned STAGE_ADDRESS = 1;
  localparam int unsigned STAGE_LOOKUP = 2;
  localparam int unsigned STAGE_OUTPUT = 3;

  // ---------------------------------------------------------------------------
  // Completion tables
  // ---------------------------------------------------------------------------
  // A channel completes in the schedule cycle of its job 2c+1 and leaves on
  // port (engine of that job) / 2.
  typedef logic [SCHED_CYCLES-1:0][PORTS-1:0] port_map_t;
  typedef logic [SCHED_CYCLES-1:0][PORTS-1:0][CH_W-1:0] channel_map_t;
  typedef logic [PORTS-1:0][NUM_CHANNELS-1:0] port_channels_t;

  function automatic port_map_t completion_map();
    port_map_t map = '0;
    for (int unsigned job = 1; job < JOBS; job += HALVES) begin
      map[job_sched(job)][job_engine(job)/2] = 1'b1;
    end
    return map;
  endfunction

  function automatic channel_map_t channel_map();
    channel_map_t map = '0;
    for (int unsigned job = 1; job < JOBS; job += HALVES) begin
      map[job_sched(job)][job_engine(job)/2] = CH_W'(job / HALVES);
    end
    return map;
  endfunction

  function automatic port_channels_t port_channels();
    port_channels_t map = '0;
    for (int unsigned job = 1; job < JOBS; job += HALVES) begin
      map[job_engine(job)/2][job/HALVES] = 1'b1;
    end
    return map;
  endfunction

  // Arithmetic shift by SCALE, saturated to the spy width
  function automatic logic [SPY_W-1:0] spy_value(input logic [FIR_W-1:0] value,
                                                 input logic [SCALE_W-1:0] scale);
    logic [FIR_W-1:0] shifted;
    shifted = $signed(value) >>> scale;
    if (shifted[FIR_W-1:SPY_W-1] == '0 || shifted[FIR_W-1:SPY_W-1] == '1) begin
      return shifted[SPY_W-1:0];
    end
    return shifted[FIR_W-1] ? {1'b1, {(SPY_W - 1) {1'b0}}} : {1'b0, {(SPY_W - 1) {1'b1}}};
  endfunction

  localparam port_map_t COMPLETES = completion_map();
  localparam channel_map_t PORT_CHANNEL = channel_map();
  localparam port_channels_t PORT_CHANNELS = port_channels();

  // ---------------------------------------------------------------------------
  // Crossing tags
  // ---------------------------------------------------------------------------
  logic [  PEAK_PIPE-1:0]              active_q;
  logic [  PEAK_PIPE-1:0][SCHED_W-1:0] sched_q;
  logic [  PEAK_PIPE-1:0][ SLOT_W-1:0] slot_q;
  logic [STAGE_ADDRESS:0]              relock_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      sched_q  <= '0;
      slot_q   <= '0;
      relock_q <= '0;
    end else begin
      active_q[STAGE_DECIDE] <= results.active;
      sched_q[STAGE_DECIDE]  <= results.sched;
      slot_q[STAGE_DECIDE]   <= results.slot;
      relock_q[STAGE_DECIDE] <= timing.relock;
      for (int unsigned stage = STAGE_ADDRESS; stage < PEAK_PIPE; stage++) begin
        active_q[stage] <= active_q[stage-1];
        sched_q[stage]  <= sched_q[stage-1];
        slot_q[stage]   <= slot_q[stage-1];
      end
      relock_q[STAGE_ADDRESS] <= relock_q[STAGE_DECIDE];
    end
  end

  // Channel completions of the results cycle, the next cycle and each stage
  function automatic logic [PORTS-1:0] completions(logic active, logic [SCHED_W-1:0] sched);
    logic [PORTS-1:0] ports = '0;
    for (int unsigned cycle = 0; cycle < SCHED_CYCLES; cycle++) begin
      if (active && (sched == SCHED_W'(cycle))) begin
        ports = COMPLETES[cycle];
      end
    end
    return ports;
  endfunction

  logic [    PORTS-1:0]            complete;
  logic [    PORTS-1:0]            next_complete;
  logic [PEAK_PIPE-1:0][PORTS-1:0] complete_q;
  logic [PEAK_PIPE-1:0][PORTS-1:0] stage_complete;

  assign complete      = completions(results.active, results.sched);
  assign next_complete = completions(results.next_active, results.next_sched);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else begin
      complete_q[STAGE_DECIDE] <= complete;
      for (int unsigned stage = STAGE_ADDRESS; stage < PEAK_PIPE; stage++) begin
        complete_q[stage] <= complete_q[stage-1];
      end
    end
  end

  // Channel of every port in every stage
  logic [PEAK_PIPE-1:0][PORTS-1:0][CH_W-1:0] stage_channel;

  always_comb begin
    stage_channel = '0;
    for (int unsigned stage = 0; stage < PEAK_PIPE; stage++) begin
      for (int unsigned sched = 0; sched < SCHED_CYCLES; sched++) begin
        if (sched_q[stage] == SCHED_W'(sched)) begin
          stage_channel[stage] = PORT_CHANNEL[sched];
        end
      end
    end
  end

  assign stage_complete = complete_q;

  // ---------------------------------------------------------------------------
  // Held first half
  // ---------------------------------------------------------------------------
  // With an odd engine count, job 2c of some channels runs on the last
  // engine one schedule cycle before job 2c+1, so it is kept here.
  if (ODD_ENGINES != 0) begin : g_hold
    localparam int unsigned LAST_ENGINE = NUM_ENGINES - 1;

    logic             hold_clk;
    logic [FIR_W-1:0] value_q;
    logic             sat_q;

    btp_clock_gate u_gate (
        .clk      (clk),
        .enable   (results.active && !results.sched[0] && results.valid[LAST_ENGINE]),
        .gated_clk(hold_clk)
    );

    always_ff @(posedge hold_clk) begin
      value_q <= results.value[LAST_ENGINE];
      sat_q   <= results.sat[LAST_ENGINE];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port pipeline
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0]                 address_enabled;
  logic [PORTS-1:0][LUT_ADDR_W-1:0] address_entry;
  logic [PORTS-1:0]                 port_warm;
  logic [PORTS-1:0]                 port_read;
  logic [PORTS-1:0]                 port_used_next;
  logic [PORTS-1:0]                 port_busy;
  logic [PORTS-1:0]                 port_used;
  logic [PORTS-1:0][ LUT_SEL_W-1:0] lookup_byte;
  logic [PORTS-1:0][  ENERGY_W-1:0] lookup_data;
  logic [PORTS-1:0][  CH_IDX_W-1:0] output_channel;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int unsigned LOW = 2 * port;
    localparam int unsigned HIGH = 2 * port + 1;

    // -------------------------------------------------------------------------
    // Result selection
    // -------------------------------------------------------------------------
    logic [FIR_W-1:0] first_value;
    logic             first_sat;
    logic [FIR_W-1:0] second_value;
    logic             second_sat;
    logic             second_valid;

    if (ODD_ENGINES == 0) begin : g_pair
      assign first_value  = results.value[LOW];
      assign first_sat    = results.sat[LOW];
      assign second_value = results.value[HIGH];
      assign second_sat   = results.sat[HIGH];
      assign second_valid = results.valid[HIGH];
    end else begin : g_split
      // In odd schedule cycles the odd job sits on the lower engine
      logic             odd_sched;
      logic [FIR_W-1:0] early_value;
      logic             early_sat;

      assign odd_sched = results.sched[0];

      if (port == 0) begin : g_held
        assign early_value = g_hold.value_q;
        assign early_sat   = g_hold.sat_q;
      end else begin : g_engine
        assign early_value = results.value[LOW-1];
        assign early_sat   = results.sat[LOW-1];
      end

      if (HIGH < NUM_ENGINES) begin : g_high
        assign second_value = odd_sched ? results.value[LOW] : results.value[HIGH];
        assign second_sat   = odd_sched ? results.sat[LOW] : results.sat[HIGH];
        assign second_valid = odd_sched ? results.valid[LOW] : results.valid[HIGH];
      end else begin : g_low
        assign second_value = results.value[LOW];
        assign second_sat   = results.sat[LOW];
        assign second_valid = results.valid[LOW];
      end

      assign first_value = odd_sched ? early_value : results.value[LOW];
      assign first_sat   = odd_sched ? early_sat : results.sat[LOW];
    end

    // -------------------------------------------------------------------------
    // Peak buffer
    // -------------------------------------------------------------------------
    // One row per schedule cycle holds f[2n-2], f[2n-1] and the flag of
    // f[2n-1] for the channel that completes on this port in that cycle.
    logic [PEAK_ROW_W-1:0] row_read;
    logic [     FIR_W-1:0] prev_early;
    logic [     FIR_W-1:0] prev_late;
    logic                  prev_late_sat;

    // The row gates see a clock edge only in the cycles of a write
    logic                  buffer_clk;

    btp_clock_gate u_buffer_gate (
        .clk      (clk),
        .enable   (complete[port] && second_valid),
        .gated_clk(buffer_clk)
    );

    btp_regfile #(
        .DEPTH(SCHED_CYCLES),
        .WIDTH(PEAK_ROW_W)
    ) u_buffer (
        .clk       (buffer_clk),
        .write_en  (complete[port] && second_valid),
        .write_addr(results.sched),
        .write_data({first_value, second_value, second_sat}),
        .read_addr (results.next_sched),
        .read_data (row_read)
    );

    // A row not written since reset reads as zero outputs without flags, so
    // the first decision and USED never depend on unreset flops.
    logic [SCHED_CYCLES-1:0] row_written_q;
    logic                    row_written;

    always_comb begin
      row_written = 1'b0;
      for (int unsigned sched = 0; sched < SCHED_CYCLES; sched++) begin
        if (results.next_sched == SCHED_W'(sched)) begin
          row_written = row_written_q[sched];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_written_q <= '0;
      end else begin
        for (int unsigned sched = 0; sched < SCHED_CYCLES; sched++) begin
          if (complete[port] && second_valid && (results.sched == SCHED_W'(sched))) begin
            row_written_q[sched] <= 1'b1;
          end
        end
      end
    end

    assign {prev_early, prev_late, prev_late_sat} = row_written ? row_read : '0;

    // -------------------------------------------------------------------------
    // Peak decision
    // -------------------------------------------------------------------------
    // The row of the next completion and its rise test are taken one cycle
    // ahead, from the tags of the next results, so that the buffer read is
    // out of the decision path. The schedule cycle never repeats in
    // consecutive cycles, so that row is not being written meanwhile.
    logic             early_rises;
    logic             ahead_clk;
    logic             ahead_rises_q;
    logic [FIR_W-1:0] ahead_late_q;
    logic             ahead_late_sat_q;
    logic             early_holds;
    logic             late_holds;
    logic             fire_early;
    logic             fire_late;

    assign early_rises = $signed(prev_late) > $signed(prev_early);

    btp_clock_gate u_ahead_gate (
        .clk      (clk),
        .enable   (next_complete[port]),
        .gated_clk(ahead_clk)
    );

    always_ff @(posedge ahead_clk) begin
      ahead_rises_q    <= early_rises;
      ahead_late_q     <= prev_late;
      ahead_late_sat_q <= prev_late_sat;
    end

    assign early_holds = $signed(ahead_late_q) >= $signed(first_value);
    assign late_holds  = $signed(first_value) >= $signed(second_value);
    assign fire_early  = ahead_rises_q && early_holds;
    assign fire_late   = !early_holds && late_holds;

    logic             decide_flag_clk;
    logic             decide_value_clk;
    logic             decide_enabled_q;
    logic             decide_fire_early_q;
    logic             decide_fire_late_q;
    logic             decide_sat_early_q;
    logic             decide_sat_late_q;
    logic [FIR_W-1:0] decide_value_q;

    btp_clock_gate u_decide_flag_gate (
        .clk      (clk),
        .enable   (complete[port]),
        .gated_clk(decide_flag_clk)
    );

    btp_clock_gate u_decide_value_gate (
        .clk      (clk),
        .enable   (complete[port] && second_valid && (fire_early || fire_late)),
        .gated_clk(decide_value_clk)
    );

    always_ff @(posedge decide_flag_clk) begin
      decide_enabled_q    <= second_valid;
      decide_fire_early_q <= fire_early;
      decide_fire_late_q  <= fire_late;
      decide_sat_early_q  <= ahead_late_sat_q;
      decide_sat_late_q   <= first_sat;
    end

    always_ff @(posedge decide_value_clk) begin
      decide_value_q <= fire_early ? ahead_late_q : first_value;
    end

    // Spy outputs f[2n] and f[2n+1]
    logic             decide_spy_clk;
    logic [FIR_W-1:0] decide_even_q;
    logic [FIR_W-1:0] decide_odd_q;

    btp_clock_gate u_decide_spy_gate (
        .clk      (clk),
        .enable   (complete[port] && second_valid),
        .gated_clk(decide_spy_clk)
    );

    always_ff @(posedge decide_spy_clk) begin
      decide_even_q <= first_value;
      decide_odd_q  <= second_value;
    end

    // -------------------------------------------------------------------------
    // Clip, scale and saturate
    // -------------------------------------------------------------------------
    logic [   SCALE_W-1:0] scale;
    logic [     MAG_W-1:0] magnitude;
    logic [     MAG_W-1:0] shifted;
    logic [LUT_ADDR_W-1:0] entry;
    logic                  decide_fires;

    always_comb begin
      scale = '0;
      for (int unsigned sched = 0; sched < SCHED_CYCLES; sched++) begin
        if (COMPLETES[sched][port] && (sched_q[STAGE_DECIDE] == SCHED_W'(sched))) begin
          scale = cfg.scale[PORT_CHANNEL[sched][port]];
        end
      end
    end

    assign magnitude = decide_value_q[FIR_W-1] ? '0 : decide_value_q[MAG_W-1:0];
    assign shifted = magnitude >> scale;
    assign entry     = (shifted[MAG_W-1:LUT_ADDR_W] != '0) ? LUT_ADDR_W'(LUT_MAX_ADDR)
                                                            : shifted[LUT_ADDR_W-1:0];

    assign decide_fires = decide_fire_early_q || decide_fire_late_q;

    logic                  address_flag_clk;
    logic                  address_entry_clk;
    logic                  address_enabled_q;
    logic                  address_fire_early_q;
    logic                  address_fire_late_q;
    logic                  address_sat_early_q;
    logic                  address_sat_late_q;
    logic [LUT_ADDR_W-1:0] address_entry_q;

    btp_clock_gate u_address_flag_gate (
        .clk      (clk),
        .enable   (stage_complete[STAGE_DECIDE][port]),
        .gated_clk(address_flag_clk)
    );

    btp_clock_gate u_address_entry_gate (
        .clk      (clk),
        .enable   (stage_complete[STAGE_DECIDE][port] && decide_enabled_q && decide_fires),
        .gated_clk(address_entry_clk)
    );

    always_ff @(posedge address_flag_clk) begin
      address_enabled_q    <= decide_enabled_q;
      address_fire_early_q <= decide_fire_early_q;
      address_fire_late_q  <= decide_fire_late_q;
      address_sat_early_q  <= decide_sat_early_q;
      address_sat_late_q   <= decide_sat_late_q;
    end

    always_ff @(posedge address_entry_clk) begin
      address_entry_q <= entry;
    end

    // Spy outputs scaled with the energy, zero for a masked channel
    logic [SPY_W-1:0] address_even_q;
    logic [SPY_W-1:0] address_odd_q;

    always_ff @(posedge address_flag_clk) begin
      address_even_q <= decide_enabled_q ? spy_value(decide_even_q, scale) : '0;
      address_odd_q  <= decide_enabled_q ? spy_value(decide_odd_q, scale) : '0;
    end

    // The flags hold their last values between completions
    assign address_enabled[port] = stage_complete[STAGE_ADDRESS][port] && address_enabled_q;
    assign address_entry[port]   = address_entry_q;

    // -------------------------------------------------------------------------
    // Saturation override and warm-up
    // -------------------------------------------------------------------------
    // USED is walked through outputs 2n-1 and 2n in order. A forced energy
    // needs no LUT read.
    logic entry_nonzero;
    logic warm;
    logic used;
    logic force_max;
    logic saturated;

    assign entry_nonzero = address_entry_q != '0;
    assign warm          = address_enabled[port] && port_busy[port];

    always_comb begin
      used      = port_used[port];
      force_max = 1'b0;
      if (!address_sat_early_q) begin
        used = 1'b0;
      end else if (address_fire_early_q && entry_nonzero && !used) begin
        force_max = 1'b1;
        used      = 1'b1;
      end
      if (!address_sat_late_q) begin
        used = 1'b0;
      end else if (address_fire_late_q && entry_nonzero && !used) begin
        force_max = 1'b1;
        used      = 1'b1;
      end
    end

    assign port_warm[port] = warm;
    assign saturated = address_enabled[port] && force_max && !warm;
    assign port_used_next[port] = address_enabled[port] && used;
    assign port_read[port]      = address_enabled[port] && !warm && !force_max && entry_nonzero
                                && (address_fire_early_q || address_fire_late_q);

    logic                 lookup_clk;
    logic                 lookup_warm_q;
    logic                 lookup_force_q;
    logic                 lookup_read_q;
    logic [LUT_SEL_W-1:0] lookup_byte_q;

    btp_clock_gate u_lookup_gate (
        .clk      (clk),
        .enable   (stage_complete[STAGE_ADDRESS][port]),
        .gated_clk(lookup_clk)
    );

    logic [SPY_W-1:0] lookup_even_q;
    logic [SPY_W-1:0] lookup_odd_q;

    always_ff @(posedge lookup_clk) begin
      lookup_warm_q  <= port_warm[port];
      lookup_force_q <= saturated;
      lookup_read_q  <= port_read[port];
      lookup_byte_q  <= address_entry_q[LUT_SEL_W-1:0];
      lookup_even_q  <= address_even_q;
      lookup_odd_q   <= address_odd_q;
    end

    assign lookup_byte[port] = lookup_byte_q;

    // -------------------------------------------------------------------------
    // Energy write
    // -------------------------------------------------------------------------
    logic [ENERGY_W-1:0] energy;
    logic                output_clk;
    logic [   SPY_W-1:0] output_even_q;
    logic [   SPY_W-1:0] output_odd_q;
    logic [CH_IDX_W-1:0] output_channel_q;
    logic [ENERGY_W-1:0] output_energy_q;
    logic                output_sat_q;
    logic                output_warm_q;
    logic                output_nonzero_q;

    always_comb begin
      energy = '0;
      if (lookup_force_q) begin
        energy = ENERGY_W'(ENERGY_SAT);
      end else if (lookup_read_q) begin
        energy = lookup_data[port];
      end
    end

    btp_clock_gate u_output_gate (
        .clk      (clk),
        .enable   (stage_complete[STAGE_LOOKUP][port]),
        .gated_clk(output_clk)
    );

    always_ff @(posedge output_clk) begin
      output_channel_q <= output_channel[port];
      output_energy_q  <= energy;
      output_sat_q     <= lookup_force_q;
      output_warm_q    <= lookup_warm_q;
      output_even_q    <= lookup_even_q;
      output_odd_q     <= lookup_odd_q;
      output_nonzero_q <= (energy != '0) || (lookup_even_q != '0) || (lookup_odd_q != '0);
    end

    assign energies.channel[port]  = output_channel_q;
    assign energies.energy[port]   = output_energy_q;
    assign energies.sat[port]      = output_sat_q;
    assign energies.warm[port]     = output_warm_q;
    assign energies.spy_even[port] = output_even_q;
    assign energies.spy_odd[port]  = output_odd_q;
    assign energies.nonzero[port]  = output_nonzero_q;
  end

  always_comb begin
    output_channel = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      output_channel[port][CH_W-1:0] = stage_channel[STAGE_LOOKUP][port];
    end
  end

  assign energies.active = active_q[STAGE_OUTPUT];
  assign energies.sched  = sched_q[STAGE_OUTPUT];
  assign energies.slot   = slot_q[STAGE_OUTPUT];
  assign energies.we     = stage_complete[STAGE_OUTPUT];

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  // A re-lock reloads every channel before the channels of the cycle it
  // arrives with are processed, so the re-locking crossing is a warm-up one.
  logic [NUM_CHANNELS-1:0]               used_q;
  logic [NUM_CHANNELS-1:0][WARMUP_W-1:0] warmup_q;
  logic [NUM_CHANNELS-1:0]               channel_hit;
  logic [NUM_CHANNELS-1:0]               channel_busy;
  logic [NUM_CHANNELS-1:0]               channel_used;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    localparam int unsigned SCHED = job_sched(HALVES * channel + 1);
    localparam int unsigned PORT = job_engine(HALVES * channel + 1) / 2;

    logic                used_now;
    logic [WARMUP_W-1:0] warmup_now;

    assign used_now = relock_q[STAGE_ADDRESS] ? 1'b0 : used_q[channel];
    assign warmup_now = relock_q[STAGE_ADDRESS] ? WARMUP_W'(WARMUP_XINGS) : warmup_q[channel];

    assign channel_hit[channel]  = stage_complete[STAGE_ADDRESS][PORT]
                                 && (sched_q[STAGE_ADDRESS] == SCHED_W'(SCHED));
    assign channel_busy[channel] = channel_hit[channel] && (warmup_now != '0);
    assign channel_used[channel] = channel_hit[channel] && used_now;

    // The state changes only at the channel's completion or a re-lock
    logic state_clk;

    btp_clock_gate u_state_gate (
        .clk      (clk),
        .enable   (!rst_n || channel_hit[channel] || relock_q[STAGE_ADDRESS]),
        .gated_clk(state_clk)
    );

    logic                state_used_q;
    logic [WARMUP_W-1:0] state_warmup_q;

    always_ff @(posedge state_clk) begin
      if (!rst_n) begin
        state_used_q   <= 1'b0;
        state_warmup_q <= WARMUP_W'(WARMUP_XINGS);
      end else if (channel_hit[channel]) begin
        state_used_q <= port_used_next[PORT];
        if (!address_enabled[PORT]) begin
          state_warmup_q <= WARMUP_W'(WARMUP_XINGS);
        end else if (port_warm[PORT]) begin
          state_warmup_q <= warmup_now - 1'b1;
        end else begin
          state_warmup_q <= warmup_now;
        end
      end else begin
        state_used_q   <= used_now;
        state_warmup_q <= warmup_now;
      end
    end

    assign used_q[channel]   = state_used_q;
    assign warmup_q[channel] = state_warmup_q;
  end

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_busy[port] = |(channel_busy & PORT_CHANNELS[port]);
      port_used[port] = |(channel_used & PORT_CHANNELS[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // Chain reads per bank
  // ---------------------------------------------------------------------------
  // The channels of one cycle are consecutive, so no two share a bank. A
  // read fetches the word of four entries that holds the entry.
  logic [LUT_BANKS-1:0]             chain_read;
  logic [LUT_BANKS-1:0][WORD_W-1:0] chain_word;

  always_comb begin
    chain_read = '0;
    chain_word = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned bank = 0; bank < LUT_BANKS; bank++) begin
        if (port_read[port]
            && (stage_channel[STAGE_ADDRESS][port][BANK_W-1:0] == BANK_W'(bank))) begin
          chain_read[bank] = 1'b1;
          chain_word[bank] = chain_word[bank]
                           | {stage_channel[STAGE_ADDRESS][port][CH_W-1:BANK_W],
                              address_entry[port][LUT_ADDR_W-1:LUT_SEL_W]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // The request is held by the master until the cycle after ack, so the
  // ack cycle itself must not start a second access.
  logic [     CH_W-1:0] access_channel;
  logic [   BANK_W-1:0] access_bank;
  logic [   WORD_W-1:0] access_word;
  logic                 access_start;
  logic [LUT_BANKS-1:0] access_grant;
  logic                 access_done_q;
  logic [   BANK_W-1:0] access_bank_q;
  logic                 access_bank_clk;

  assign access_channel = lut_access.addr[LUT_WORD_ADDR_W+:CH_W];

  // The control unit rejects channels beyond the build, so the upper channel
  // bits of the small build are always zero.
  if (CH_W < CH_IDX_W) begin : g_unused_channel_bits
    logic unused_channel_bits;
    assign unused_channel_bits = ^lut_access.addr[LUT_MEM_ADDR_W-1:LUT_WORD_ADDR_W+CH_W];
  end
  assign access_bank  = access_channel[BANK_W-1:0];
  assign access_word  = {access_channel[CH_W-1:BANK_W], lut_access.addr[LUT_WORD_ADDR_W-1:0]};
  assign access_start = rst_n && lut_access.req && !access_done_q;

  always_comb begin
    for (int unsigned bank = 0; bank < LUT_BANKS; bank++) begin
      access_grant[bank] = access_start && (access_bank == BANK_W'(bank)) && !chain_read[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_done_q <= 1'b0;
    end else begin
      access_done_q <= |access_grant;
    end
  end

  btp_clock_gate u_access_gate (
      .clk      (clk),
      .enable   (|access_grant),
      .gated_clk(access_bank_clk)
  );

  always_ff @(posedge access_bank_clk) begin
    access_bank_q <= access_bank;
  end

  // ---------------------------------------------------------------------------
  // Calibration LUT banks
  // ---------------------------------------------------------------------------
  // An APB write carries all four entries of a word, so it needs no read
  // before the write.
  logic [LUT_BANKS-1:0][LUT_WORD_ENTRIES-1:0][ENERGY_W-1:0] bank_data;

  for (genvar bank = 0; bank < LUT_BANKS; bank++) begin : g_bank
    btp_sram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(LUT_WORD_W)
    ) u_lut (
        .clk       (clk),
        .chip_en   (chain_read[bank] || access_grant[bank]),
        .write_en  (access_grant[bank] && lut_access.write),
        .addr      (chain_read[bank] ? chain_word[bank] : access_word),
        .write_data(lut_access.wdata),
        .read_data (bank_data[bank])
    );
  end

  assign lut_access.ack   = access_done_q;
  assign lut_access.error = 1'b0;
  assign lut_access.rdata = bank_data[access_bank_q];

  // Read data of each port, the entry's byte of its bank's word
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      lookup_data[port] =
          bank_data[stage_channel[STAGE_LOOKUP][port][BANK_W-1:0]][lookup_byte[port]];
    end
  end

endmodule
