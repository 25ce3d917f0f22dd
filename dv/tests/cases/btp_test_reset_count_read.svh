// =============================================================================
// btp_test_reset_count_read.svh : OVERFLOW_COUNT read at the fall of rst_n
// =============================================================================

// Every lane in constant mode takes no slot, so EVENTS accepts fill the
// derandomizer and the ones after them are dropped. The counter is then read
// with its first access cycle A at phase COUNT_READ_PHASE while rst_n falls
// at A + `offset`. rst_n low in cycle c clears the counter from c + 1, so
// only a read whose setup cycle has rst_n low returns zero.
localparam int unsigned COUNT_READ_DROPS = 3;
localparam int unsigned COUNT_READ_PHASE = 4;
localparam int unsigned COUNT_READ_SETTLE = 2 * PHASES;

int unsigned count_read_rounds;

task automatic count_read_round(int offset, int unsigned width, ref string outcomes);
  longint unsigned t0;
  longint unsigned first;
  longint unsigned fall;
  longint unsigned dropped;
  logic [31:0] count;
  logic [31:0] expected;
  bit error;
  string what;

  what = $sformatf("rst_n low from A + (%0d) for %0d cycles", offset, width);
  raw_drain();
  overflow_lanes(int'(LANE_CONSTANT));
  apb.write_ok(RAW_OVERFLOW_COUNT, 0);
  dropped = model.raw.events_dropped;

  // Accepts, one per crossing
  next_crossing_t0(t0);
  for (int i = 0; i < EVENTS + COUNT_READ_DROPS; i++) command_at(t0 + i * PHASES, 4'b0010);
  wait_cycles(COUNT_READ_SETTLE);
  expect_true(model.raw.events_dropped - dropped == COUNT_READ_DROPS, $sformatf(
              "%s: %0d accepts dropped, wanted %0d",
              what,
              model.raw.events_dropped - dropped,
              COUNT_READ_DROPS
              ));

  // Read and reset
  next_crossing_t0(t0);
  first = t0 + COUNT_READ_PHASE;
  fall  = longint'(first) + longint'(offset);
  fork
    apb_at(first, 1'b0, RAW_OVERFLOW_COUNT, 0, count, error);
    begin
      wait_until_cycle(fall - 1);
      core_reset(int'(width));
    end
  join
  expect_true(!error && apb.last_access_cycle == first, $sformatf(
              "%s: read completed in cycle A + %0d with pslverr %b",
              what,
              apb.last_access_cycle - first,
              error
              ));
  expected = (offset < 0) ? 0 : COUNT_READ_DROPS;
  expect_true(count == expected, $sformatf(
              "%s: OVERFLOW_COUNT %0d, expected %0d", what, count, expected));
  outcomes = {outcomes, $sformatf(" %0d/%0d:%0d", offset, width, count)};

  // Lock and warm-up again
  overflow_lanes(int'(LANE_FILTERED));
  wait_crossings(WARMUP_XINGS + 2);
  count_read_rounds++;
endtask

task automatic test_reset_count_read();
  string outcomes;
  outcomes = "";
  count_read_rounds = 0;
  raw_start(RAW_ALL_CHANNELS);
  set_readout(0, NSAMPLES_MIN);
  count_read_round(-1, 5, outcomes);
  count_read_round(0, 5, outcomes);
  count_read_round(0, 1, outcomes);
  count_read_round(1, 5, outcomes);
  raw_drain();
  $display("STATS reset_count_read: %0d rounds, offset/width:count%s", count_read_rounds, outcomes);
endtask
