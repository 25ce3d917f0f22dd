// =============================================================================
// btp_test_bank_rules.svh : repeated swap requests and the banks across resets
// =============================================================================

localparam int unsigned BANK_HEIGHT = 70;

int unsigned bank_channels[2];
bit bank_feeding = 1'b0;

// A spike in sample 0 of every crossing fires in that crossing, with energy
// BANK_HEIGHT in bank 0 and twice that in bank 1
task automatic bank_feed_start();
  if (bank_feeding) return;
  bank_feeding = 1'b1;
  fork
    forever begin
      while (adc.xing_queue.size() < 4) begin
        btp_xing_data_t x;
        x = flat_xing(adc.baseline);
        foreach (bank_channels[i])
        x.sample[bank_channels[i]][0] = ADC_W'(adc.baseline + BANK_HEIGHT);
        adc.queue_crossing(x);
      end
      @(adc.xing_start);
    end
  join_none
endtask

task automatic bank_setup();
  bit [NUM_CHANNELS-1:0] channels;
  int unit[TAPS] = '{1, 0, 0, 0, 0, 0, 0, 0};
  int twice[TAPS] = '{2, 0, 0, 0, 0, 0, 0, 0};
  channels = '0;
  foreach (bank_channels[i]) begin
    channels[bank_channels[i]] = 1;
    set_channel(bank_channels[i], adc.baseline, 0, 0, 0);
    set_taps(0, bank_channels[i], unit);
    set_taps(1, bank_channels[i], twice);
  end
  set_mask(~channels);
endtask

// Header bank and energy of the crossing that started in cycle t0
function automatic void bank_expect_frame(longint unsigned t0, bit bank, string what);
  btp_frame_t f;
  if (!frame_of(t0, 0, f)) begin
    expect_true(0, $sformatf("%s: no frame at T = %0d", what, t0));
    return;
  end
  expect_true(f.header[HEADER_BANK_BIT] == bank, $sformatf(
              "%s: header bank %b, expected %b", what, f.header[HEADER_BANK_BIT], bank));
  if (f.header[HEADER_WARMUP_BIT]) return;
  foreach (bank_channels[i]) begin
    expect_true(f.energy[bank_channels[i]] == (bank ? 2 : 1) * BANK_HEIGHT, $sformatf(
                "%s: channel %0d energy %0d in bank %b",
                what,
                bank_channels[i],
                f.energy[bank_channels[i]],
                bank
                ));
  end
endfunction

task automatic bank_expect_status(bit bank, bit pending, string what);
  logic [31:0] data;
  apb.read_ok(REG_STATUS, data);
  expect_true(data[2] == bank && data[3] == pending, $sformatf(
              "%s: STATUS %h, expected BANK %b SWAP_PENDING %b", what, data, bank, pending));
endtask

task automatic test_bank_rules();
  logic [31:0] unused;
  bit error;
  longint unsigned t0;

  bank_channels = '{2, NUM_CHANNELS - 5};
  foreach (bank_channels[i]) load_lut_linear(bank_channels[i]);
  bank_setup();
  mon.keep_frames = 1;
  bank_feed_start();
  start_and_warm_up();
  bank_expect_status(0, 0, "start");

  // Two requests before one boundary give one swap, and the pending flag shows in between
  mon.frames.delete();
  next_crossing_t0(t0);
  apb_at(t0 + 4, 1'b1, REG_BANK_SWAP, 1, unused, error);
  apb_at(t0 + 7, 1'b0, REG_STATUS, 0, unused, error);
  expect_true(unused[3:2] == 2'b10, $sformatf("STATUS %h with a swap pending", unused));
  apb_at(t0 + 10, 1'b1, REG_BANK_SWAP, 1, unused, error);
  wait_crossings(8);
  bank_expect_status(1, 0, "after two requests");
  bank_expect_frame(t0, 0, "crossing of both requests");
  bank_expect_frame(t0 + PHASES, 1, "first crossing after the boundary");
  bank_expect_frame(t0 + 2 * PHASES, 1, "second crossing after the boundary");

  // A request and a second one just after the boundary give two swaps
  next_crossing_t0(t0);
  apb_at(t0 + 3, 1'b1, REG_BANK_SWAP, 1, unused, error);
  apb_at(t0 + 5, 1'b1, REG_BANK_SWAP, 1, unused, error);
  wait_crossings(8);
  bank_expect_status(1, 0, "after a request on each side of a boundary");
  bank_expect_frame(t0, 0, "crossing of the first request");
  bank_expect_frame(t0 + PHASES, 1, "crossing after the second request");

  // Core reset keeps the active bank
  core_reset(12);
  wait_crossings(2);
  bank_expect_status(1, 0, "after a core reset");
  wait_crossings(WARMUP_XINGS + 4);
  mon.frames.delete();
  wait_crossings(8);
  next_crossing_t0(t0);
  wait_crossings(8);
  bank_expect_frame(t0, 1, "after a core reset");

  // Core reset keeps a pending swap, which takes the first crossing after the lock
  next_crossing_t0(t0);
  apb_at(t0 + 5, 1'b1, REG_BANK_SWAP, 1, unused, error);
  core_reset(2 * PHASES);
  wait_crossings(3);
  bank_expect_status(0, 0, "after a core reset with a swap pending");
  wait_crossings(WARMUP_XINGS + 4);
  mon.frames.delete();
  next_crossing_t0(t0);
  wait_crossings(8);
  bank_expect_frame(t0, 0, "pending swap across a core reset");

  // APB reset drops a pending swap
  next_crossing_t0(t0);
  apb_at(t0 + 4, 1'b1, REG_BANK_SWAP, 1, unused, error);
  wait_cycles(1);
  apb_reset(3);
  wait_crossings(2);
  bank_expect_status(0, 0, "after an APB reset with a swap pending");
  bank_setup();
  wait_crossings(WARMUP_XINGS + 4);
  mon.frames.delete();
  next_crossing_t0(t0);
  wait_crossings(8);
  bank_expect_frame(t0, 0, "pending swap across an APB reset");

  // APB reset returns the active bank to 0
  apb.write_ok(REG_BANK_SWAP, 1);
  wait_crossings(2);
  bank_expect_status(1, 0, "before an APB reset");
  wait_phase(6);
  apb_reset(3);
  wait_crossings(2);
  bank_expect_status(0, 0, "after an APB reset");
  bank_setup();
  wait_crossings(WARMUP_XINGS + 4);
  mon.frames.delete();
  next_crossing_t0(t0);
  wait_crossings(8);
  bank_expect_frame(t0, 0, "after an APB reset");
  compare_kept_energies();
endtask
