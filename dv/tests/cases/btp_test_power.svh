// =============================================================================
// btp_test_power.svh : activity run for the masked-power ratio
// =============================================================================

// With +power_masked, channels 16 and up are masked (48 of 64 in the large
// build). The input is the same in both runs, so the two activity files differ
// only by the mask. With +vcd=FILE and a trace build, the window after warm-up
// is dumped for the power analysis.
task automatic test_power();
  localparam int unsigned WINDOW_XINGS = 100;
  localparam int unsigned ENABLED      = 16;
  bit [NUM_CHANNELS-1:0] masked;
  string                 vcd_file;
  int                    taps[TAPS];

  shaping_taps(0, taps);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    load_lut_linear(c);
    set_channel(c, adc.baseline - 10, 0, 0, 6);
    set_taps(0, c, taps);
  end
  masked = '0;
  if ($test$plusargs("power_masked")) begin
    for (int c = ENABLED; c < NUM_CHANNELS; c++) masked[c] = 1'b1;
  end
  set_mask(masked);
  start_and_warm_up();

  // Noisy input with pulses, the same in both runs
  void'($urandom(7));
  for (int n = 0; n < WINDOW_XINGS + 8; n++) begin
    btp_xing_data_t x;
    x = flat_xing(adc.baseline);
    foreach (x.sample[c, s]) begin
      int value;
      value = adc.baseline + $urandom_range(4) - 2;
      if ((n % 6) == (c % 6) && s == 2) value += 200 + $urandom_range(1500);
      x.sample[c][s] = ADC_W'(value);
    end
    adc.queue_crossing(x);
  end

  wait_crossings(4);
  if ($value$plusargs("vcd=%s", vcd_file)) begin
`ifdef BTP_TRACE
    $dumpfile(vcd_file);
    $dumpvars(0, dut);
    wait_crossings(WINDOW_XINGS);
    $dumpoff;
`else
    tb_error("+vcd needs a trace build (make power)");
`endif
  end else begin
    wait_crossings(WINDOW_XINGS);
  end
  expect_true(model.frames_checked > 0, "frames were compared");
endtask
