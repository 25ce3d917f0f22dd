// =============================================================================
// btp_test_presetn_bank.svh : APB reset across a crossing start, frame BANK
// =============================================================================

localparam int unsigned BANK_ACTIVE = 5;
localparam int unsigned BANK_SWAP_LAST = 3;

typedef enum {
  BANK_NO_SWAP,
  BANK_SWAP_BEFORE,
  BANK_SWAP_AFTER
} bank_swap_e;

int unsigned bank_rounds;
int unsigned bank_frames;

// STATUS.BANK brought to `value` by a swap when it differs
task automatic bank_make(bit value);
  logic [31:0] data;
  apb.read_ok(REG_STATUS, data);
  if (data[2] == value) return;
  apb.write_ok(REG_BANK_SWAP, 1);
  wait_crossings(2);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[2] == value, $sformatf("STATUS.BANK %b after a swap, wanted %b", data[2], value));
endtask

function automatic void bank_expect_header(longint unsigned t0, bit bank, string what);
  btp_frame_t f;
  for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
    if (!frame_of(t0, lane, f)) begin
      expect_true(0, $sformatf("%s: no frame of lane %0d for the crossing at %0d", what, lane, t0));
      continue;
    end
    bank_frames++;
    expect_true(f.header[HEADER_BANK_BIT] == bank, $sformatf(
                "%s: lane %0d frame of the crossing at %0d has BANK %b, expected %b",
                what,
                lane,
                t0,
                f.header[HEADER_BANK_BIT],
                bank
                ));
  end
endfunction

// presetn low from T(n) + k for `cycles` cycles, with bank `held` active,
// and a swap request written before the reset or after it
task automatic bank_round(bit held, int unsigned k, int unsigned cycles, bank_swap_e swap);
  longint unsigned t0;
  longint unsigned low_first;
  longint unsigned low_last;
  longint unsigned write;
  bit swap_n;
  bit reset_n;
  bit bank_n;
  bit bank_next;
  logic [31:0] unused;
  bit error;
  string what;

  bank_make(held);
  wait_crossings(1);
  mon.frames.delete();
  next_crossing_t0(t0);
  t0 = t0 + PHASES;
  low_first = t0 + k;
  low_last = low_first + cycles - 1;
  write = (swap == BANK_SWAP_BEFORE) ? t0 + 2 : low_last + 2;
  what = $sformatf("bank %b, presetn low from T(n) + %0d for %0d cycles%s", held, k, cycles,
                   swap == BANK_NO_SWAP ? "" : $sformatf(", swap written at T(n) + %0d",
                                                         write - t0));

  // Crossing n has bank 0 after a reset from T(n-1) + 5 to T(n) + 4, unless
  // a swap request after the reset applies to it. A swap request before that
  // reset is dropped.
  reset_n = low_first <= t0 + BANK_ACTIVE - 1;
  swap_n = swap != BANK_NO_SWAP && write <= t0 + BANK_SWAP_LAST &&
      !(reset_n && write < low_first);
  bank_n = (reset_n ? 1'b0 : held) ^ swap_n;
  bank_next = (low_last >= t0 + BANK_ACTIVE) ? 1'b0 : bank_n;

  fork
    begin
      wait_until_cycle(low_first - 1);
      apb_reset(cycles);
    end
    if (swap != BANK_NO_SWAP) begin
      apb_at(write, 1'b1, REG_BANK_SWAP, 1, unused, error);
      expect_true(!error && apb.last_access_cycle == write, $sformatf(
                  "%s: swap written at %0d", what, apb.last_access_cycle));
    end
  join
  wait_until_cycle(t0 + PHASES + X_FRAME_BEAT0 + FRAME_BEATS);
  bank_expect_header(t0 - PHASES, held, what);
  bank_expect_header(t0, bank_n, what);
  bank_expect_header(t0 + PHASES, bank_next, what);
  bank_rounds++;
endtask

task automatic test_presetn_bank();
  bank_rounds = 0;
  bank_frames = 0;
  mon.keep_frames = 1;
  setup_channels(RAW_ALL_CHANNELS, adc.baseline, 9, 0);
  raw_feed_start();
  start_and_warm_up();

  for (int held = 0; held < 2; held++) begin
    for (int unsigned k = 0; k < PHASES; k++) begin
      bank_round(held, k, 1, BANK_NO_SWAP);
      bank_round(held, k, 3, BANK_NO_SWAP);
      if (k >= 3) bank_round(held, k, 1, BANK_SWAP_BEFORE);
      if (k + 2 <= BANK_SWAP_LAST) bank_round(held, k, 1, BANK_SWAP_AFTER);
    end
  end
  $display("STATS presetn_bank: %0d rounds, %0d frame headers checked", bank_rounds, bank_frames);
endtask
