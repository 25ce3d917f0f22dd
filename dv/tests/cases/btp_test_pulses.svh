// =============================================================================
// btp_test_pulses.svh : crossing assignment of shaped calorimeter pulses
// =============================================================================

// Pulses come from btp_vectors.py pulses. Each is a CR-RC^4 pulse that peaks
// 8 ADC samples (two crossings) after it starts, with 1 LSB rms noise on the
// baseline. A pulse from collision crossing N on channel c peaks at ADC sample
// 4 * (N + A) + P, where A (0 to 7 crossings) and P (-0.5 to 3.5 samples) are
// the channel's arrival delay and sub-crossing phase, plus a jitter within
// 0.25 samples. The channel runs with DELAY = 7 - A, PHASE_SEL chosen so that
// one kept sample is within 0.75 samples of the peak, and the matched filter
// whose tap 3 meets that sample. The filter output of the peak sample is then
// output 2(N + 7) + 3 or 2(N + 7) + 4, which the peak rule places in crossing
// N + 9 for both phase selections.
//
// The right crossing of a pulse is therefore N + 9, found from the generator's
// peak time alone. A pulse is assigned when the frame of its right crossing
// carries a non-zero energy for its channel and the frames of the crossings on
// either side carry zero. Pulses are at least 10 crossings apart per channel.

// -----------------------------------------------------------------------------
// Vectors from btp_vectors.py pulses
// -----------------------------------------------------------------------------
localparam int PULSE_MAX_XINGS = 2048;
localparam int PULSE_MAX_SAMPLES = 1 << 18;
localparam int PULSE_MAX_PULSES = 8192;

logic [31:0] pulse_params[4];
logic [31:0] pulse_cfg[NUM_CHANNELS];
logic [COEF_W-1:0] pulse_coef[TAPS];
logic [ENERGY_W-1:0] pulse_lut[LUT_DEPTH];
logic [ADC_W-1:0] pulse_samples[PULSE_MAX_SAMPLES];
logic [63:0] pulse_list[PULSE_MAX_PULSES];
logic [ENERGY_W-1:0] pulse_energy[PULSE_MAX_XINGS*NUM_CHANNELS];
bit pulse_seen[PULSE_MAX_XINGS];

task automatic test_pulses();
  localparam logic [19:0] ADDR_MASK0 = 20'h00030;
  localparam logic [19:0] ADDR_MASK1 = 20'h00034;
  localparam logic [19:0] ADDR_CH_CFG = 20'h01000;
  localparam logic [19:0] ADDR_COEF = 20'h02000;
  localparam int DRAIN_XINGS = 5;
  localparam int GRADED_CENTS = 1000;
  localparam real TARGET_PERCENT = 99.0;

  string dir;
  int xings;
  int pulses;
  int latency;
  longint unsigned base;
  int total;
  int assigned;
  real percent;

  // Vectors
  if (!$value$plusargs("vectors=%s", dir)) begin
    tb_error("pulses: no +vectors=DIR");
    return;
  end
  $readmemh({dir, "/pulse_params.hex"}, pulse_params);
  xings   = int'(pulse_params[0]);
  pulses  = int'(pulse_params[2]);
  latency = int'(pulse_params[3]);
  if (pulse_params[1] != NUM_CHANNELS || xings <= 0 || xings > PULSE_MAX_XINGS ||
      xings * int'(NUM_CHANNELS * SAMPLES_PER_CH) > PULSE_MAX_SAMPLES || pulses <= 0 ||
      pulses > PULSE_MAX_PULSES) begin
    tb_error($sformatf(
             "pulses: vectors (%0d channels, %0d crossings, %0d pulses) do not fit",
             pulse_params[1],
             xings,
             pulses
             ));
    return;
  end
  $readmemh({dir, "/pulse_cfg.hex"}, pulse_cfg);
  $readmemh({dir, "/pulse_coef.hex"}, pulse_coef);
  $readmemh({dir, "/pulse_lut.hex"}, pulse_lut);
  $readmemh({dir, "/pulse_samples.hex"}, pulse_samples, 0,
              xings * int'(NUM_CHANNELS * SAMPLES_PER_CH) - 1);
  $readmemh({dir, "/pulse_list.hex"}, pulse_list, 0, pulses - 1);
  if ($isunknown(
          pulse_samples[xings*int'(NUM_CHANNELS*SAMPLES_PER_CH)-1]
      ) || $isunknown(
          pulse_list[pulses-1]
      ) || $isunknown(
          pulse_lut[LUT_DEPTH-1]
      )) begin
    tb_error("pulses: vector files are short");
    return;
  end

  // Every channel enabled with the matched filter in bank 0
  for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
    apb.write_ok(ADDR_CH_CFG + 20'(4 * c), pulse_cfg[c]);
    for (int k = 0; k < int'(TAPS); k++) begin
      apb.write_ok(ADDR_COEF + 20'(32'h20 * c + 4 * k), 32'(pulse_coef[k]));
    end
    for (int e = 0; e < int'(LUT_DEPTH); e++) load_lut(c, e, pulse_lut[e]);
  end
  apb.write_ok(ADDR_MASK0, 32'h0);
  if (NUM_CHANNELS > 32) apb.write_ok(ADDR_MASK1, 32'h0);

  // Crossings from the lock on
  for (int n = 0; n < xings; n++) begin
    btp_xing_data_t x;
    for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
      for (int s = 0; s < int'(SAMPLES_PER_CH); s++) begin
        x.sample[c][s] = pulse_samples[(n*int'(NUM_CHANNELS)+c)*int'(SAMPLES_PER_CH)+s];
      end
    end
    adc.queue_crossing(x);
  end
  mon.keep_frames = 1'b1;
  mon.frames.delete();
  base = adc.crossings_sent;
  adc.start();
  while (adc.crossings_sent - base < longint'(xings + DRAIN_XINGS)) @(adc.xing_start);
  wait_cycles(int'(PHASES) * 2);

  // Energies of lane 0 by crossing number
  for (int n = 0; n < xings; n++) pulse_seen[n] = 1'b0;
  foreach (mon.frames[i]) begin
    btp_frame_t f;
    int n;
    f = mon.frames[i];
    n = int'(f.header[31:20]);
    if (f.lane != 0 || n >= xings) continue;
    if (pulse_seen[n]) tb_error($sformatf("pulses: second frame of crossing %0d", n));
    pulse_seen[n] = 1'b1;
    for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
      pulse_energy[n*int'(NUM_CHANNELS)+c] = f.energy[c];
    end
  end
  for (int n = 0; n < xings; n++) begin
    if (!pulse_seen[n]) tb_error($sformatf("pulses: no frame of crossing %0d", n));
  end

  // Pulse list: channel [63:56], right crossing [55:40], collision [39:24],
  // amplitude in hundredths of a count [23:0]
  total = 0;
  assigned = 0;
  for (int p = 0; p < pulses; p++) begin
    int channel;
    int right;
    int collision;
    int cents;
    logic [ENERGY_W-1:0] around[5];
    bit complete;
    channel   = int'(pulse_list[p][63:56]);
    right     = int'(pulse_list[p][55:40]);
    collision = int'(pulse_list[p][39:24]);
    cents     = int'(pulse_list[p][23:0]);
    if (right != collision + latency || right < 2 || right + 2 >= xings) begin
      tb_error($sformatf(
               "pulses: pulse %0d has right crossing %0d for collision %0d", p, right, collision));
      continue;
    end
    if (cents <= GRADED_CENTS) continue;
    total++;
    complete = 1'b1;
    for (int d = -2; d <= 2; d++) begin
      complete &= pulse_seen[right+d];
      around[d+2] = pulse_energy[(right+d)*int'(NUM_CHANNELS)+channel];
    end
    if (complete && around[2] != 0 && around[1] == 0 && around[3] == 0) begin
      assigned++;
    end else begin
      $display(
          "MISS channel %0d collision %0d right %0d amplitude %0d.%02d energies %0d %0d [%0d] %0d %0d",
          channel, collision, right, cents / 100, cents % 100, around[0], around[1], around[2],
          around[3], around[4]);
    end
  end

  percent = (total == 0) ? 0.0 : 100.0 * real'(assigned) / real'(total);
  $display("ACCURACY %0d %0d %0.2f", assigned, total, percent);
  if (total == 0) tb_error("pulses: no pulse above 10 counts");
  else if (percent < TARGET_PERCENT) begin
    tb_error(
        $sformatf(
        "pulses: %0.2f %% of pulses on the right crossing, target %0.1f %%", percent, TARGET_PERCENT
        ));
  end
endtask
