// =============================================================================
// btp_test_masks.svh : random masks, channel settings and warm-up after unmask
// =============================================================================

task automatic test_masks();
  bit [NUM_CHANNELS-1:0] masked;
  int unsigned height[NUM_CHANNELS];
  int unsigned warm_checked[2];

  warm_checked = '{0, 0};

  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int taps[TAPS];
    load_lut_linear(c);
    set_channel(c, adc.baseline - $urandom_range(20), $urandom_range(1), $urandom_range(MAX_DELAY),
                $urandom_range(11, 7));
    shaping_taps($urandom_range(3), taps);
    set_taps(0, c, taps);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) masked[c] = $urandom_range(1);
  set_mask(masked);
  mon.keep_frames = 1;
  start_and_warm_up();

  for (int round = 0; round < 12; round++) begin
    bit [NUM_CHANNELS-1:0] unmasked_now;
    longint unsigned access[2];

    // New mask in the middle of a crossing
    unmasked_now = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit next;
      next = $urandom_range(3) == 0;
      if (masked[c] && !next) unmasked_now[c] = 1;
      masked[c] = next;
    end
    wait_phase($urandom_range(PHASES - 1));
    apb.write_ok(REG_MASK0, 32'(masked));
    access[0] = apb.last_access_cycle;
    access[1] = access[0];
    if (NUM_CHANNELS > 32) begin
      apb.write_ok(REG_MASK1, 32'(masked >> 32));
      access[1] = apb.last_access_cycle;
    end
    if (round % 3 == 0) begin
      int unsigned c;
      c = $urandom_range(NUM_CHANNELS - 1);
      set_channel(c, adc.baseline - $urandom_range(20), $urandom_range(1), $urandom_range(MAX_DELAY
                  ), $urandom_range(11, 7));
    end

    mon.frames.delete();
    for (int p = 0; p < 5; p++) begin
      foreach (height[c]) height[c] = $urandom_range(2500, 200);
      queue_pulse_train(height, $urandom_range(SAMPLES_PER_CH - 1), 4);
      wait_crossings(4);
    end

    // Warm-up: the first crossings after an unmask carry energy 0, on every
    // channel, each from the access cycle of its own mask register
    foreach (mon.frames[i]) begin
      longint unsigned t0;
      if (mon.frames[i].lane != 0) continue;
      if (!model.crossing_time(mon.frames[i].header[31:20], t0)) continue;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        longint unsigned written;
        written = access[c/32];
        if (!unmasked_now[c] || t0 <= written + PHASES ||
            t0 >= written + (WARMUP_XINGS - 1) * PHASES)
          continue;
        warm_checked[c/32]++;
        expect_true(mon.frames[i].energy[c] == 0, $sformatf(
                    "channel %0d energy %0d in warm-up", c, mon.frames[i].energy[c]));
      end
    end
    compare_kept_energies();
  end
  $display("STATS masks: warm-up energies checked, channels below 32 %0d, from 32 %0d",
           warm_checked[0], warm_checked[1]);
  expect_true(warm_checked[0] != 0 && (NUM_CHANNELS <= 32 || warm_checked[1] != 0), $sformatf(
              "warm-up checked on %0d and %0d energies", warm_checked[0], warm_checked[1]));
endtask
