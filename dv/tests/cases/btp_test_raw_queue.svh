// =============================================================================
// btp_test_raw_queue.svh : full derandomizer, dropped accepts and overflow flags
// =============================================================================

task automatic test_raw_queue();
  logic [31:0] data;
  longint unsigned overflow_before;

  raw_start(RAW_ALL_CHANNELS);
  wait_crossings(LOOKBACK_MAX + 2);
  set_readout(LOOKBACK_MAX, NSAMPLES_MAX);

  // Back-to-back accepts, more than the derandomizer holds
  for (int i = 0; i < 2 * EVENTS; i++) raw_accept();

  // One more at the maximum look-back while the queue is still full
  wait_crossings(1);
  raw_accept();
  wait_crossings(2);
  expect_true(model.raw.accepts_held() >= EVENTS - 1, "derandomizer not full");
  apb.read_ok(REG_STATUS, data);
  expect_true(data[RAW_ST_OVERFLOW] == 1'b1, "STATUS.OVERFLOW not set");
  apb.read_ok(RAW_OVERFLOW_COUNT, data);
  raw_drain();
  expect_true(model.raw.events_dropped > 0, "no accept was dropped");
  expect_true(evmon.overflow_flags > 0, "no frame carried OVERFLOW");
  expect_all_delivered("queue");
  expect_read(RAW_EVENT_NUM, 2 * EVENTS + 1);

  // Counter and flag cleared, then no new drop
  overflow_before = evmon.overflow_flags;
  apb.write_ok(RAW_OVERFLOW_COUNT, 0);
  apb.write_ok(REG_STATUS, 32'(1) << RAW_ST_OVERFLOW);
  expect_read(RAW_OVERFLOW_COUNT, 0);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[RAW_ST_OVERFLOW] == 1'b0, "STATUS.OVERFLOW not cleared");
  set_readout(3, NSAMPLES_MIN);
  for (int i = 0; i < 3; i++) begin
    raw_accept();
    wait_crossings(6);
  end
  raw_drain();
  expect_true(evmon.overflow_flags == overflow_before, "OVERFLOW without a drop");
  expect_all_delivered("queue after clear");
endtask
