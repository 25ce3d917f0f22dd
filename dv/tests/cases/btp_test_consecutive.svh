// =============================================================================
// btp_test_consecutive.svh : new energies in every crossing on every channel
// =============================================================================

task automatic test_consecutive();
  bit [NUM_CHANNELS-1:0] channels;
  btp_xing_data_t x;
  longint unsigned previous_cycle;
  int unsigned previous_number;
  bit have_previous;

  channels = '1;
  setup_channels(channels, adc.baseline, 8, 0);
  for (int c = 0; c < NUM_CHANNELS; c++) if (c % 2) set_channel(c, adc.baseline, 0, c % 8, 8);
  mon.keep_frames = 1;
  start_and_warm_up();

  // Three coefficient sets, loaded into the inactive bank and swapped in
  for (int set = 0; set < 3; set++) begin
    int taps[TAPS];
    shaping_taps(set + 1, taps);
    for (int c = 0; c < NUM_CHANNELS; c++) set_taps(!model.current_bank(), c, taps);
    apb.write_ok(REG_BANK_SWAP, 1);
    for (int n = 0; n < 40; n++) begin
      x = flat_xing(adc.baseline);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned s;
        s = $urandom_range(SAMPLES_PER_CH - 1);
        x.sample[c][s] = ADC_W'(adc.baseline + $urandom_range(1500, 50));
      end
      adc.queue_crossing(x);
    end
    wait_crossings(40);
  end
  wait_crossings(8);

  // Crossing numbers and frame spacing
  have_previous = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    if (have_previous) begin
      expect_true(mon.frames[i].cycle == previous_cycle + PHASES, $sformatf(
                  "frame at %0d follows %0d", mon.frames[i].cycle, previous_cycle));
      expect_true(mon.frames[i].header[31:20] == XING_W'(previous_number + 1), $sformatf(
                  "crossing %0d follows %0d", mon.frames[i].header[31:20], previous_number));
    end
    previous_cycle  = mon.frames[i].cycle;
    previous_number = mon.frames[i].header[31:20];
    have_previous   = 1;
  end
  expect_true(mon.frames_seen > 100, "too few frames");
  expect_true(mon.latency_min == LATENCY_CYCLES && mon.latency_max == LATENCY_CYCLES, $sformatf(
              "latency %0d to %0d", mon.latency_min, mon.latency_max));
  compare_kept_energies();
endtask
