// =============================================================================
// btp_test_numpy.svh : energies against the NumPy chain model
// =============================================================================

// -----------------------------------------------------------------------------
// Vectors from btp_vectors.py chain
// -----------------------------------------------------------------------------
localparam int NUMPY_MAX_XINGS = 512;

logic [31:0] numpy_params[4];
logic [31:0] numpy_cfg[NUM_CHANNELS];
logic [0:0] numpy_mask[NUM_CHANNELS];
logic [COEF_W-1:0] numpy_coef[BANKS*NUM_CHANNELS*TAPS];
logic [ENERGY_W-1:0] numpy_lut[NUM_CHANNELS*LUT_DEPTH];
logic [ADC_W-1:0] numpy_samples[NUMPY_MAX_XINGS*NUM_CHANNELS*SAMPLES_PER_CH];
logic [11:0] numpy_expect[NUMPY_MAX_XINGS*NUM_CHANNELS];

task automatic test_numpy();
  localparam logic [19:0] ADDR_BANK_SWAP = 20'h00014;
  localparam logic [19:0] ADDR_MASK0 = 20'h00030;
  localparam logic [19:0] ADDR_MASK1 = 20'h00034;
  localparam logic [19:0] ADDR_CH_CFG = 20'h01000;
  localparam logic [19:0] ADDR_COEF = 20'h02000;
  localparam logic [11:0] UNKNOWN_ENERGY = 12'hFFF;
  localparam int DRAIN_XINGS = 5;

  string dir;
  int xings;
  int swap;
  int warmup;
  int channels;
  longint unsigned base;
  longint unsigned swap_t0;
  logic [63:0] mask;
  int frame_count[NUMPY_MAX_XINGS][NUM_LANES];
  int compared;
  int compared_warm;
  int exact;
  int largest;
  int unknown;

  // Vectors
  if (!$value$plusargs("vectors=%s", dir)) begin
    tb_error("numpy: no +vectors=DIR");
    return;
  end
  $readmemh({dir, "/chain_params.hex"}, numpy_params);
  xings    = int'(numpy_params[0]);
  channels = int'(numpy_params[1]);
  swap     = int'(numpy_params[2]);
  warmup   = int'(numpy_params[3]);
  if (channels != int'(NUM_CHANNELS) || xings <= 0 || xings > NUMPY_MAX_XINGS) begin
    tb_error($sformatf(
             "numpy: vectors for %0d channels and %0d crossings do not fit", channels, xings));
    return;
  end
  $readmemh({dir, "/chain_cfg.hex"}, numpy_cfg);
  $readmemh({dir, "/chain_mask.hex"}, numpy_mask);
  $readmemh({dir, "/chain_coef.hex"}, numpy_coef);
  $readmemh({dir, "/chain_lut.hex"}, numpy_lut);
  $readmemh({dir, "/chain_samples.hex"}, numpy_samples, 0,
              xings * int'(NUM_CHANNELS * SAMPLES_PER_CH) - 1);
  $readmemh({dir, "/chain_expect.hex"}, numpy_expect, 0, xings * int'(NUM_CHANNELS) - 1);
  if ($isunknown(
          numpy_expect[xings*int'(NUM_CHANNELS)-1]
      ) || $isunknown(
          numpy_samples[xings*int'(NUM_CHANNELS*SAMPLES_PER_CH)-1]
      ) || $isunknown(
          numpy_lut[NUM_CHANNELS*LUT_DEPTH-1]
      )) begin
    tb_error("numpy: vector files are short");
    return;
  end

  // Channel configuration, both banks, LUTs and masks
  mask = '0;
  for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
    apb.write_ok(ADDR_CH_CFG + 20'(4 * c), numpy_cfg[c]);
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int k = 0; k < int'(TAPS); k++) begin
        apb.write_ok(ADDR_COEF + 20'(32'h800 * b + 32'h20 * c + 4 * k),
                     32'(numpy_coef[(b*int'(NUM_CHANNELS)+c)*int'(TAPS)+k]));
      end
    end
    mask[c] = numpy_mask[c][0];
    if (!mask[c]) begin
      for (int e = 0; e < int'(LUT_DEPTH); e++) load_lut(c, e, numpy_lut[c*int'(LUT_DEPTH)+e]);
    end
  end
  apb.write_ok(ADDR_MASK0, mask[31:0]);
  if (NUM_CHANNELS > 32) apb.write_ok(ADDR_MASK1, mask[63:32]);

  // Crossings from the lock on
  for (int n = 0; n < xings; n++) begin
    btp_xing_data_t x;
    for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
      for (int s = 0; s < int'(SAMPLES_PER_CH); s++) begin
        x.sample[c][s] = numpy_samples[(n*int'(NUM_CHANNELS)+c)*int'(SAMPLES_PER_CH)+s];
      end
    end
    adc.queue_crossing(x);
  end
  mon.keep_frames = 1'b1;
  mon.frames.delete();
  base = adc.crossings_sent;
  adc.start();

  // The swap is written between T(swap-1) + 4 and T(swap) + 3, so that it
  // applies from crossing swap on.
  while (adc.crossings_sent - base < longint'(swap)) @(adc.xing_start);
  swap_t0 = adc.last_t0;
  wait_cycles(4);
  apb.write_ok(ADDR_BANK_SWAP, 32'h1);
  if (apb.last_access_cycle < swap_t0 + 4 || apb.last_access_cycle > swap_t0 + 14) begin
    tb_error($sformatf(
             "numpy: bank swap access cycle %0d is outside T(%0d) + 4 to + 14 (T = %0d)",
             apb.last_access_cycle,
             swap - 1,
             swap_t0
             ));
  end

  while (adc.crossings_sent - base < longint'(xings + DRAIN_XINGS)) @(adc.xing_start);
  wait_cycles(int'(PHASES) * 2);

  // Compare every frame of the run
  foreach (frame_count[n, l]) frame_count[n][l] = 0;
  compared = 0;
  compared_warm = 0;
  exact = 0;
  largest = 0;
  unknown = 0;
  foreach (mon.frames[i]) begin
    btp_frame_t f;
    int n;
    f = mon.frames[i];
    n = int'(f.header[31:20]);
    if (n >= xings) continue;
    frame_count[n][f.lane]++;
    if (f.header[19:18] != 2'd0) begin
      tb_error($sformatf("numpy: crossing %0d lane %0d is not in filtered mode", n, f.lane));
      continue;
    end
    if (f.header[9] !== 1'(n >= swap)) begin
      tb_error($sformatf(
               "numpy: crossing %0d lane %0d header bank %b, expected %0d",
               n,
               f.lane,
               f.header[9],
               n >= swap
               ));
    end
    for (int c = 0; c < int'(NUM_CHANNELS); c++) begin
      logic [11:0] expected;
      int difference;
      expected = numpy_expect[n*int'(NUM_CHANNELS)+c];
      if (expected == UNKNOWN_ENERGY) begin
        unknown++;
        continue;
      end
      if ($isunknown(f.energy[c])) begin
        tb_error($sformatf(
                 "numpy: crossing %0d lane %0d channel %0d energy %b", n, f.lane, c, f.energy[c]));
        continue;
      end
      difference = int'(f.energy[c]) - int'(expected);
      if (difference < 0) difference = -difference;
      if (n < warmup) compared_warm++;
      else compared++;
      if (difference == 0) exact++;
      if (difference > largest) largest = difference;
      if (difference > 1) begin
        tb_error($sformatf(
                 "numpy: crossing %0d lane %0d channel %0d energy %0d, model %0d",
                 n,
                 f.lane,
                 c,
                 f.energy[c],
                 expected
                 ));
      end
    end
  end

  // Exactly one frame per crossing and lane
  for (int n = 0; n < xings; n++) begin
    for (int l = 0; l < int'(NUM_LANES); l++) begin
      if (frame_count[n][l] != 1) begin
        tb_error($sformatf("numpy: crossing %0d lane %0d has %0d frames", n, l, frame_count[n][l]));
      end
    end
  end
  if (unknown != 0) tb_error($sformatf("numpy: %0d energies have no model value", unknown));
  if (compared == 0) tb_error("numpy: no energy compared");

  $display(
      "NUMPY compared %0d energies after warm-up and %0d in warm-up, %0d exact, largest difference %0d",
      compared, compared_warm, exact, largest);
endtask
