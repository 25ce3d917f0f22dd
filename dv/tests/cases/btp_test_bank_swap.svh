// =============================================================================
// btp_test_bank_swap.svh : bank swap requested at every phase
// =============================================================================

task automatic test_bank_swap();
  bit [NUM_CHANNELS-1:0] channels;
  int taps_a[TAPS];
  int taps_b[TAPS];
  int unsigned height[NUM_CHANNELS];
  bit covered[PHASES];
  int unsigned bank_changes;
  bit last_bank;
  bit have_last;

  channels = '1;
  setup_channels(channels, adc.baseline, 10, 0);
  shaping_taps(0, taps_a);
  foreach (taps_b[k]) taps_b[k] = 2 * taps_a[k];
  for (int c = 0; c < NUM_CHANNELS; c++) set_taps(1, c, taps_b);
  mon.keep_frames = 1;
  start_and_warm_up();
  mon.frames.delete();

  // Swap at each phase. The wait before the write is scanned per target, so
  // the lead of the APB model does not need to be known.
  foreach (covered[p]) covered[p] = 0;
  foreach (height[c]) height[c] = 300 + 40 * (c % 16);
  for (int target = 0; target < PHASES; target++) begin
    for (int lead = 1; lead <= PHASES && !covered[target]; lead++) begin
      int unsigned seen;
      queue_pulse_train(height, (target + lead) % SAMPLES_PER_CH, 4);
      wait_crossings(2);
      wait_phase((target + 2 * PHASES - lead) % PHASES);
      apb.write_ok(REG_BANK_SWAP, 1);
      seen = phase_of(apb.last_access_cycle);
      covered[seen] = 1;
      wait_crossings(4);
    end
  end
  foreach (covered[p]) expect_true(covered[p], $sformatf("no swap at phase %0d", p));
  wait_crossings(6);

  // One header bank change per swap
  bank_changes = 0;
  have_last = 0;
  foreach (mon.frames[i]) begin
    bit bank;
    if (mon.frames[i].lane != 0) continue;
    bank = mon.frames[i].header[HEADER_BANK_BIT];
    if (have_last && bank != last_bank) bank_changes++;
    last_bank = bank;
    have_last = 1;
  end
  expect_true(bank_changes >= PHASES, $sformatf("%0d bank changes in the headers", bank_changes));
  compare_kept_energies();
endtask
