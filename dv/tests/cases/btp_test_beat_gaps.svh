// =============================================================================
// btp_test_beat_gaps.svh : missing beats processed as zeros, error cycles counted
// =============================================================================

localparam int unsigned GAP_HEIGHT = 150;

// Spike of a known height on every channel, in sample 0
function automatic btp_xing_data_t gap_spike_xing(int unsigned round);
  btp_xing_data_t x;
  x = flat_xing(adc.baseline);
  for (int c = 0; c < NUM_CHANNELS; c++)
  x.sample[c][0] = ADC_W'(adc.baseline + GAP_HEIGHT - 2 * (c % 16) - round);
  return x;
endfunction

task automatic test_beat_gaps();
  bit [NUM_CHANNELS-1:0] channels;
  longint unsigned dropped_t0[BEATS];
  int unsigned dropped_number[BEATS];
  int unsigned spiked_rounds;
  logic [31:0] data;
  int unsigned errors_expected;
  int unsigned position;
  int unsigned last_number;

  channels = '1;
  setup_channels(channels, adc.baseline, 0, 1);
  mon.keep_frames = 1;
  start_and_warm_up();
  apb.write_ok(REG_INPUT_ERR_COUNT, 0);
  apb.write_ok(REG_STATUS, 32'h0000_0200);
  errors_expected = 0;

  // Each beat in turn goes missing in a spiked crossing. Its channels then
  // see zeros below the pedestal, so they cannot fire in that crossing.
  mon.frames.delete();
  for (int k = 0; k < BEATS; k++) begin
    @(adc.xing_start);
    adc.queue_crossing(gap_spike_xing(k));
    adc.drop_valid_next(k);
    @(adc.xing_start);
    dropped_t0[k] = adc.last_t0;
    wait_cycles(PHASES / 2);
    apb.read_ok(REG_XING_NUM, data);
    dropped_number[k] = data[XING_W-1:0];
    errors_expected++;
    wait_crossings(3);
  end

  // Strobe and valid both missing in phase 0 is one error cycle, and so is an
  // extra valid after the last beat
  @(adc.xing_start);
  adc.drop_strobe_next();
  adc.drop_valid_next(0);
  errors_expected++;
  wait_crossings(3);
  adc.extra_valid_next(PHASES - 2);
  errors_expected++;
  wait_crossings(3);

  // Raw history frozen behind the last dropped beat
  apb.write_ok(RAW_FREEZE_CMD, FREEZE_TRIGGER_RAW);
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "freeze after the missing beats");
  wait_crossings(5);

  // Counted once per cycle
  apb.read_ok(REG_INPUT_ERR_COUNT, data);
  expect_true(data == errors_expected, $sformatf(
              "INPUT_ERR_COUNT %0d, expected %0d", data, errors_expected));
  apb.read_ok(REG_STATUS, data);
  expect_true(data[9] && data[0], $sformatf("STATUS %h after the missing beats", data));

  // Energies: zero on the missing beat, the spike on every other beat
  spiked_rounds = 0;
  for (int k = 0; k < BEATS; k++) begin
    btp_frame_t f;
    if (!frame_of(dropped_t0[k], 0, f)) begin
      expect_true(0, $sformatf("no frame of the crossing with beat %0d missing", k));
      continue;
    end
    spiked_rounds++;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int unsigned expected;
      expected = (c / CH_PER_BEAT == k) ? 0 : GAP_HEIGHT - 2 * (c % 16) - k;
      expect_true(
          f.energy[c] == expected, $sformatf(
          "beat %0d missing: channel %0d energy %0d, expected %0d", k, c, f.energy[c], expected));
    end
  end
  expect_true(spiked_rounds == BEATS, "crossings with a missing beat not all framed");

  // History words of the missing beat read as zero, the others hold the beat
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];
  last_number = data[27:16];
  for (int k = 0; k < BEATS; k++) begin
    int unsigned p;
    int unsigned age;
    age = (last_number + (1 << XING_W) - dropped_number[k]) % (1 << XING_W);
    expect_true(age < HIST_XINGS, $sformatf("crossing %0d left the history", dropped_number[k]));
    p = (position + HIST_XINGS - age) % HIST_XINGS;
    for (int beat = 0; beat < BEATS; beat++) begin
      bit any_set;
      any_set = 0;
      for (int w = 0; w < BEAT_W / 32; w++) begin
        apb.read_ok(RAW_HIST_MEM + 20'(32'h40 * (8 * p + beat) + 4 * w), data);
        if (beat == k)
          expect_true(data == 0, $sformatf(
                      "missing beat %0d at position %0d word %0d reads %h", k, p, w, data));
        any_set |= (data != 0);
      end
      if (beat != k)
        expect_true(any_set, $sformatf("beat %0d at position %0d reads as zero", beat, p));
    end
  end
  freeze_command(FREEZE_UNFREEZE_RAW);
  wait_crossings(4);
  compare_kept_energies();
endtask
