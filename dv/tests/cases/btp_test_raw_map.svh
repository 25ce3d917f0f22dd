// =============================================================================
// btp_test_raw_map.svh : history words read over APB after skips, unfreezes, resets
// =============================================================================

// Reads the words of beat k at ring position p and tells whether any is non-zero
task automatic map_beat_set(int unsigned p, int unsigned k, output bit any_set);
  logic [31:0] data;
  any_set = 0;
  for (int w = 0; w < BEAT_W / 32; w++) begin
    apb.read_ok(RAW_HIST_MEM + 20'(32'h40 * (8 * p + k) + 4 * w), data);
    any_set |= (data != 0);
  end
endtask

task automatic map_expect_beat(int unsigned p, int unsigned k, bit set, string what);
  bit any_set;
  map_beat_set(p, k, any_set);
  expect_true(any_set == set, $sformatf(
              "%s: beat %0d at ring position %0d reads %s", what, k, p, any_set ? "data" : "zero"));
endtask

// Requests are made in mid-crossing, away from the edges that raw_freeze_edges covers
task automatic map_freeze_both();
  wait_phase(4);
  freeze_command(FREEZE_TRIGGER_RAW | FREEZE_TRIGGER_SPY);
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "raw freeze");
  wait_status_bit(RAW_ST_SPY_FROZEN, 1, 4, "spy freeze");
endtask

task automatic map_unfreeze_both();
  wait_phase(4);
  freeze_command(FREEZE_UNFREEZE_RAW | FREEZE_UNFREEZE_SPY);
  wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "raw unfreeze");
  wait_status_bit(RAW_ST_SPY_FROZEN, 0, 4, "spy unfreeze");
endtask

task automatic test_raw_map();
  localparam int unsigned SPY_AGE = 40;
  bit [NUM_CHANNELS-1:0] enabled;
  logic [31:0] data;
  logic [31:0] spy_before[NUM_CHANNELS];
  int unsigned position;
  int unsigned spy_position;
  int unsigned spy_old;

  // Every ring position written with every beat
  raw_start(RAW_ALL_CHANNELS);
  wait_crossings(HIST_XINGS + 8);

  // The last beat skipped: its old words read as zero
  enabled = RAW_ALL_CHANNELS;
  for (int i = 0; i < CH_PER_BEAT; i++) enabled[LAST_BEAT*CH_PER_BEAT+i] = 0;
  set_mask(~enabled);
  wait_crossings(6);
  map_freeze_both();
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];
  for (int age = 0; age < 4; age++) begin
    int unsigned p;
    p = (position + HIST_XINGS - age) % HIST_XINGS;
    map_expect_beat(p, LAST_BEAT, 0, "skipped beat");
    map_expect_beat(p, 0, 1, "recorded beat beside a skipped one");
  end
  map_expect_beat((position + HIST_XINGS - 12) % HIST_XINGS, LAST_BEAT, 1,
                  "beat recorded before the mask");

  // Words past the beat, beats past the build and channels past the build are unmapped
  expect_slverr(RAW_HIST_MEM + 20'(32'h40 * 8 * position + 4 * (BEAT_W / 32)), 0);
  expect_slverr(RAW_HIST_MEM + 20'(32'h40 * 8 * position + 32'h3C), 0);
  if (BEATS < 8) expect_slverr(RAW_HIST_MEM + 20'(32'h40 * (8 * position + BEATS)), 0);
  if (NUM_CHANNELS < 64) expect_slverr(RAW_SPY_MEM + 20'(8 * NUM_CHANNELS), 0);

  // Spy words of an older crossing, for the unfreeze below
  apb.read_ok(RAW_SPY_POS, data);
  spy_position = data[6:0];
  spy_old = (spy_position + SPY_XINGS - SPY_AGE) % SPY_XINGS;
  for (int c = 0; c < NUM_CHANNELS; c++)
    apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * spy_old + c)), spy_before[c]);

  // Unfreeze clears the raw map and keeps the spy map
  set_mask(~RAW_ALL_CHANNELS);
  map_unfreeze_both();
  wait_crossings(3);
  map_freeze_both();
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];
  map_expect_beat(position, 0, 1, "crossing recorded after the unfreeze");
  for (int age = 10; age <= 30; age += 5) begin
    int unsigned p;
    p = (position + HIST_XINGS - age) % HIST_XINGS;
    for (int k = 0; k < BEATS; k++)
    map_expect_beat(p, k, 0, "crossing recorded before the unfreeze");
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * spy_old + c)), data);
    expect_true(data == spy_before[c], $sformatf(
                "spy position %0d channel %0d reads %h after the unfreeze, %h before",
                spy_old,
                c,
                data,
                spy_before[c]
                ));
  end
  map_unfreeze_both();

  // Core reset clears both maps: only the crossings recorded since read as data
  core_reset(8);
  wait_crossings(6);
  map_freeze_both();
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];
  expect_true(position < 12, $sformatf("ring position %0d soon after the core reset", position));
  map_expect_beat(0, 0, 1, "first crossing after the core reset");
  map_expect_beat(position, LAST_BEAT, 1, "last crossing after the core reset");
  for (int p = position + 1; p < position + 6; p++) begin
    for (int k = 0; k < BEATS; k++)
    map_expect_beat(p, k, 0, "position not written since the core reset");
  end
  map_expect_beat(HIST_XINGS - 1, 0, 0, "last ring position after the core reset");
  apb.read_ok(RAW_SPY_POS, data);
  spy_position = data[6:0];
  for (int p = spy_position + 1; p < spy_position + 4; p++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_read(RAW_SPY_MEM + 20'(8 * (64 * p + c)), 0,
                  "spy word not written since the core reset");
      expect_read(RAW_SPY_MEM + 20'(8 * (64 * p + c) + 4), 0,
                  "spy word not written since the core reset");
    end
  end
  map_unfreeze_both();
  wait_crossings(4);
  expect_true(model.raw.hist_reads_checked > 0, "no history read compared by the model");
endtask
