// =============================================================================
// btp_test_raw_freeze.svh : freeze on accept and by software, read-back, unfreeze
// =============================================================================

// STATUS reads one to two cycles apart, each checked by the model, so that the
// freeze and unfreeze edges are read on both sides
task automatic poll_status(int unsigned reads);
  logic [31:0] data;
  repeat (reads) begin
    apb.read_ok(REG_STATUS, data);
    wait_cycles($urandom_range(1));
  end
endtask

task automatic raw_freeze_round(int unsigned lookback, bit software);
  logic [31:0] data;
  int unsigned position;
  int unsigned spy_position;

  // Freeze, with accepts continuing every third crossing
  set_readout(lookback, NSAMPLES_MAX);
  if (software) begin
    apb.write_ok(RAW_FREEZE_CFG, 0);
    wait_phase(6);
    freeze_command(FREEZE_TRIGGER_RAW | FREEZE_TRIGGER_SPY);
  end else begin
    apb.write_ok(RAW_FREEZE_CFG, 3);
    raw_accept();
  end
  poll_status(20);
  for (int i = 0; i < 4; i++) begin
    wait_crossings(3);
    set_readout((i % 2 == 0) ? LOOKBACK_MAX : 0, NSAMPLES_MAX);
    raw_accept();
  end
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "raw freeze");
  wait_status_bit(RAW_ST_SPY_FROZEN, 1, 4, "spy freeze");

  // Frozen windows read back, the model checks every word
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];
  read_raw_positions(position, 3, 2);
  read_raw_positions((position + HIST_XINGS - lookback) % HIST_XINGS, 1, 1);
  apb.read_ok(RAW_SPY_POS, data);
  spy_position = data[6:0];
  read_spy_positions(spy_position, 2, 1);
  expect_true(model.raw.hist_reads_checked > 0, "no raw history read was compared");
  raw_drain();

  // Unfreeze, events flow on
  freeze_command(FREEZE_UNFREEZE_RAW | FREEZE_UNFREEZE_SPY);
  poll_status(24);
  apb.write_ok(RAW_FREEZE_CFG, 0);
  wait_status_bit(RAW_ST_RAW_FROZEN, 0, 60, "raw unfreeze");
  wait_status_bit(RAW_ST_SPY_FROZEN, 0, 5, "spy unfreeze");
  expect_slverr(RAW_HIST_MEM + 20'h40, 0);
  expect_slverr(RAW_SPY_MEM + 20'h8, 0);
  wait_crossings(4);
  set_readout(2, 5);
  raw_accept();
  wait_crossings(4);
  raw_drain();
endtask

task automatic test_raw_freeze();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned received;

  channels = RAW_ALL_CHANNELS;
  channels[3] = 0;
  raw_start(channels);
  wait_crossings(LOOKBACK_MAX + 4);

  raw_freeze_round(0, 0);
  wait_crossings(LOOKBACK_MAX + 4);
  raw_freeze_round(LOOKBACK_MAX, 0);
  wait_crossings(20);
  raw_freeze_round(30, 1);

  // Unfreeze held while an accepted event waits for its copy. The event takes
  // crossings recorded before the freeze, so it must arrive with their samples.
  freeze_command(FREEZE_TRIGGER_RAW);
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "software freeze");
  wait_crossings(6);
  set_readout(20, NSAMPLES_MAX);
  received = evmon.events_received;
  raw_accept();
  freeze_command(FREEZE_UNFREEZE_RAW);
  raw_drain();
  expect_true(evmon.events_received == received + 1, "held-unfreeze event not received");
  begin
    btp_raw_model_pkg::btp_raw_event  e;
    btp_raw_model_pkg::btp_raw_slot_t header;
    e = model.raw.events[$];
    header = model.raw.expected_header(e);
    expect_true(
        e.header_seen && header.data[RAW_SLOT_W-41] == 1'b0 && header.care[RAW_SLOT_W-41] == 1'b1,
        "held-unfreeze event not predicted complete");
  end
  wait_status_bit(RAW_ST_RAW_FROZEN, 0, 60, "held unfreeze");
  wait_crossings(4);
  set_readout(0, 4);
  raw_accept();
  wait_crossings(4);
  raw_drain();
  expect_all_delivered("freeze");
  expect_true(model.raw.events_dropped == 0, "an accept was dropped");
endtask
