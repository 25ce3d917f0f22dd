// =============================================================================
// btp_test_raw_load.svh : random accepts at the nominal rate, overflow rate
// =============================================================================

// Required drop rate at a mean accept spacing of 60 crossings
localparam real RAW_LOAD_MAX_RATE = 1.0e-3;
localparam real RAW_LOAD_MEAN_GAP = 60.0;

task automatic test_raw_load();
  int unsigned accepts;
  int unsigned dropped;
  logic [31:0] count;
  real rate;

  accepts = 600;
  void'($value$plusargs("raw_load_accepts=%d", accepts));
  max_cycles = longint'(cycle) + longint'(accepts) * longint'(RAW_LOAD_MEAN_GAP * 2.0) * PHASES +
      200000;

  raw_start(RAW_ALL_CHANNELS);
  set_readout(LOOKBACK_MAX / 2, NSAMPLES_MAX);
  wait_crossings(LOOKBACK_MAX);

  // Exponential gaps, one accept per crossing at most
  for (int i = 0; i < int'(accepts); i++) begin
    real u;
    int unsigned gap;
    u   = (real'($urandom_range(1_000_000, 1))) / 1_000_000.0;
    gap = int'(-RAW_LOAD_MEAN_GAP * $ln(u));
    if (gap < 1) gap = 1;
    wait_crossings(gap - 1);
    if (i % 97 == 0) set_readout($urandom_range(LOOKBACK_MAX), NSAMPLES_MAX);
    raw_accept();
  end
  raw_drain();
  apb.read_ok(RAW_OVERFLOW_COUNT, count);

  // Drops seen as gaps in the stream; the model checks the counter read
  dropped = model.raw.events_accepted - evmon.events_received;
  rate = real'(dropped) / real'(accepts);
  $display("OVERFLOW %0d %0d %.6f", dropped, accepts, rate);
  expect_true(model.raw.events_accepted == accepts, "accepts lost");
  expect_true(rate < RAW_LOAD_MAX_RATE, $sformatf("overflow rate %.6f", rate));
  expect_true(model.frames_checked > 0 && model.energies_checked > 0, "no energy compared");
endtask
