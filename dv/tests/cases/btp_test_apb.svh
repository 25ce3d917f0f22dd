// =============================================================================
// btp_test_apb.svh : register map, access types and LUT window
// =============================================================================

// -----------------------------------------------------------------------------
// Raw-path and playback registers
// -----------------------------------------------------------------------------
localparam logic [19:0] REG_OVERFLOW_COUNT = 20'h00094;
localparam logic [19:0] REG_READOUT_CFG = 20'h000C0;
localparam logic [19:0] REG_FREEZE_CFG = 20'h000C4;
localparam logic [19:0] REG_FREEZE_CMD = 20'h000C8;
localparam logic [19:0] REG_EVENT_NUM = 20'h000CC;
localparam logic [19:0] REG_RAW_POS = 20'h000D0;
localparam logic [19:0] REG_SPY_POS = 20'h000D4;
localparam logic [19:0] REG_PLAYBACK_CFG = 20'h000E0;
localparam logic [19:0] REG_PLAYBACK_CMD = 20'h000E4;
localparam logic [19:0] REG_TEST_MEM = 20'h80000;
localparam logic [19:0] REG_RAW_MEM = 20'hA0000;
localparam logic [19:0] REG_SPY_MEM = 20'hC0000;

localparam logic [31:0] READOUT_CFG_RESET = 32'h0000_0800;

// Completion cycle of each kind of register access, from its first access
// cycle: one wait state on a read of a channel register or a tap only
task automatic apb_wait_states();
  logic [19:0] addrs[5];
  bit writes[5];
  int unsigned waits[5];
  logic [31:0] data;
  bit error;
  addrs = '{
      REG_CH_CFG + 20'(4 * (NUM_CHANNELS - 1)),
      REG_CH_CFG + 20'(4 * (NUM_CHANNELS - 1)),
      REG_COEF + 20'h800 + 20'(32'h20 * (NUM_CHANNELS - 1)) + 20'd28,
      REG_CH_CFG + 20'(4 * NUM_CHANNELS),
      REG_BCR_OFFSET
  };
  writes = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0};
  waits = '{1, 0, 1, 0, 0};
  foreach (addrs[i]) begin
    if (writes[i]) apb.write(addrs[i], 32'h0000_0123, error);
    else apb.read(addrs[i], data, error);
    expect_true(apb.last_access_cycle == apb.first_access + waits[i], $sformatf(
                "%s of %h completed %0d cycles after its first access cycle, expected %0d",
                writes[i] ? "write" : "read",
                addrs[i],
                apb.last_access_cycle - apb.first_access,
                waits[i]
                ));
  end
  apb.write_ok(REG_CH_CFG + 20'(4 * (NUM_CHANNELS - 1)), 0);
endtask

task automatic test_apb();
  logic [31:0] data;
  bit error;
  longint unsigned first;
  logic [31:0] build_value;

  // Reset values
  build_value = {4'd0, 8'(LANE_WIDTH), 4'(NUM_LANES), 8'(NUM_ENGINES), 8'(NUM_CHANNELS)};
  expect_read(REG_ID, 32'h4254_5047);
  expect_read(REG_BUILD, build_value);
  expect_read(REG_LATENCY, LATENCY_CYCLES);
  expect_read(REG_STATUS, 0);
  expect_read(REG_BANK_SWAP, 0);
  expect_read(REG_XING_NUM, 0);
  expect_read(REG_ORBIT_LEN, ORBIT_DEFAULT);
  expect_read(REG_BCR_OFFSET, 0);
  expect_read(REG_MASK0, NUM_CHANNELS >= 32 ? 32'hFFFF_FFFF : 32'((1 << NUM_CHANNELS) - 1));
  if (NUM_CHANNELS > 32) expect_read(REG_MASK1, 32'hFFFF_FFFF);
  expect_read(REG_LANE_MODE, 0);
  for (int l = 0; l < NUM_LANES; l++) expect_read(REG_LANE_CONST0 + 20'(4 * l), 0);
  for (int i = 0; i < 6; i++) expect_read(REG_MISALIGN_COUNT + 20'(4 * i), 0);
  for (int c = 0; c < NUM_CHANNELS; c += 5) expect_read(REG_CH_CFG + 20'(4 * c), 0);
  expect_read(REG_COEF + 20'h800 + 20'h20 * (NUM_CHANNELS - 1) + 20'd28, 0);
  expect_read(REG_READOUT_CFG, READOUT_CFG_RESET);
  expect_read(REG_FREEZE_CFG, 0);
  expect_read(REG_FREEZE_CMD, 0);
  expect_read(REG_EVENT_NUM, 0);
  expect_read(REG_RAW_POS, 0);
  expect_read(REG_SPY_POS, 0);

  // RW fields and reserved bits
  apb.write_ok(REG_BCR_OFFSET, 32'hFFFF_F123);
  expect_read(REG_BCR_OFFSET, 32'h123);
  apb.write_ok(REG_ORBIT_LEN, 32'h0000_0ABC);
  expect_read(REG_ORBIT_LEN, 32'hABC);
  apb.write_ok(REG_CH_CFG + 4, 32'hFFFF_FFFF);
  expect_read(REG_CH_CFG + 4, 32'h00F7_1FFF);
  apb.write_ok(REG_COEF + 20'h20 + 20'd4, 32'hFFFF_FE01);
  expect_read(REG_COEF + 20'h20 + 20'd4, 32'h201);
  apb_wait_states();
  apb.write_ok(REG_LANE_MODE, 32'hFFFF_FFFF);
  expect_read(REG_LANE_MODE, 32'((1 << (2 * NUM_LANES)) - 1));
  apb.write_ok(REG_LANE_MODE, 0);
  apb.write_ok(REG_LANE_CONST0, 32'hDEAD_BEEF);
  expect_read(REG_LANE_CONST0, 32'hDEAD_BEEF);

  // PSLVERR cases leave the registers unchanged
  expect_slverr(REG_ID, 1, 32'h1);
  expect_slverr(REG_BUILD, 1);
  expect_slverr(REG_LATENCY, 1);
  expect_slverr(REG_XING_NUM, 1);
  expect_slverr(REG_ORBIT_LEN, 1, 0);
  expect_slverr(REG_ORBIT_LEN, 1, 32'h0000_F000);
  expect_read(REG_ORBIT_LEN, 32'hABC);
  expect_slverr(20'h0000C, 0);
  expect_slverr(20'h00FFC, 1);
  expect_slverr(20'h03000, 0);
  expect_slverr(20'h3FFFC, 0);
  expect_slverr(20'hFFFFC, 0);
  expect_slverr(REG_CH_CFG + 20'(4 * NUM_CHANNELS), 0);
  if (NUM_CHANNELS < 64) begin
    expect_slverr(REG_COEF + 20'(32'h20 * NUM_CHANNELS), 1);
    expect_slverr(REG_COEF + 20'h800 + 20'(32'h20 * NUM_CHANNELS), 0);
  end
  // In the large build the test memory follows the last LUT channel.
  if (NUM_CHANNELS < 64) expect_slverr(REG_LUT + 20'(32'h1000 * NUM_CHANNELS), 0);
  if (NUM_CHANNELS <= 32) begin
    expect_slverr(REG_MASK1, 0);
    expect_slverr(REG_MASK1, 1);
  end
  if (NUM_LANES < 3) expect_slverr(REG_LANE_CONST0 + 20'd8, 0);

  // Unaligned addresses, in the register, coefficient and LUT windows
  expect_slverr(REG_BCR_OFFSET + 20'd1, 1, 32'h5);
  expect_slverr(REG_ID + 20'd2, 0);
  expect_slverr(REG_CH_CFG + 20'd3, 1, 32'h1);
  expect_slverr(REG_COEF + 20'd2, 0);
  expect_slverr(REG_LUT + 20'd1, 1, 32'h7);
  expect_read(REG_BCR_OFFSET, 32'h123);
  expect_read(REG_CH_CFG, 0);

  // Readout configuration, range limits and reserved bits
  apb.write_ok(REG_READOUT_CFG, 32'hFFFF_F5C8);
  expect_read(REG_READOUT_CFG, 32'h0000_05C8);
  apb.write_ok(REG_READOUT_CFG, {20'd0, 4'(NSAMPLES_MIN), 8'd0});
  expect_read(REG_READOUT_CFG, {20'd0, 4'(NSAMPLES_MIN), 8'd0});
  apb.write_ok(REG_READOUT_CFG, {20'd0, 4'(NSAMPLES_MAX), 8'(LOOKBACK_MAX)});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'(NSAMPLES_MAX), 8'(LOOKBACK_MAX + 1)});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'(NSAMPLES_MAX), 8'hFF});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'(NSAMPLES_MIN - 1), 8'd10});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'd0, 8'd10});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'(NSAMPLES_MAX + 1), 8'd10});
  expect_slverr(REG_READOUT_CFG, 1, {20'd0, 4'hF, 8'd10});
  expect_read(REG_READOUT_CFG, {20'd0, 4'(NSAMPLES_MAX), 8'(LOOKBACK_MAX)});
  apb.write_ok(REG_READOUT_CFG, READOUT_CFG_RESET);

  // Freeze registers, without a trigger
  apb.write_ok(REG_FREEZE_CFG, 32'hFFFF_FFFF);
  expect_read(REG_FREEZE_CFG, 32'h3);
  apb.write_ok(REG_FREEZE_CFG, 0);
  expect_read(REG_FREEZE_CFG, 0);
  apb.write_ok(REG_FREEZE_CMD, 32'hFFFF_FFF0);
  expect_read(REG_FREEZE_CMD, 0);
  expect_read(REG_STATUS, 0);

  // Read-only raw-path registers
  expect_slverr(REG_EVENT_NUM, 1, 32'h1);
  expect_slverr(REG_RAW_POS, 1, 32'h1);
  expect_slverr(REG_SPY_POS, 1, 32'h1);
  expect_read(REG_EVENT_NUM, 0);

  // Histories are recording, so their windows refuse reads
  expect_slverr(REG_RAW_MEM, 0);
  expect_slverr(REG_SPY_MEM, 0);

  // Playback registers and one test-memory word
  apb.write_ok(REG_PLAYBACK_CFG, 32'h0000_0105);
  expect_read(REG_PLAYBACK_CFG, 32'h0000_0105);
  apb.write_ok(REG_PLAYBACK_CFG, 32'h0);
  expect_read(REG_PLAYBACK_CMD, 0);
  apb.write_ok(REG_TEST_MEM + 20'h4, 32'hC0DE_5A5A);
  expect_read(REG_TEST_MEM + 20'h4, 32'hC0DE_5A5A);
  expect_slverr(REG_TEST_MEM + 20'h30, 0);

  // W1C, WO, RC
  setup_channels(1, adc.baseline, 9, 0);
  start_and_warm_up();
  adc.drop_strobe_next();
  cmd.send(CMD_L1A, 4);
  wait_crossings(2);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[10:9] == 2'b11 && data[0], $sformatf("STATUS %h after errors", data));
  apb.write_ok(REG_STATUS, 32'hFFFF_FDFF);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[10:9] == 2'b01, $sformatf("STATUS %h after W1C of CMD_ERROR", data));
  apb.write_ok(REG_STATUS, 32'h0000_0200);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[10:8] == 3'b000 && data[0], $sformatf("STATUS %h after W1C", data));
  apb.read_ok(REG_CMD_ERR_COUNT, data);
  expect_true(data == 1, $sformatf("CMD_ERR_COUNT %0d", data));
  apb.read_ok(REG_CMD_ERR_COUNT, data);
  expect_true(data == 1, "CMD_ERR_COUNT cleared by a read");
  apb.write_ok(REG_CMD_ERR_COUNT, 32'h0);
  expect_read(REG_CMD_ERR_COUNT, 0);
  expect_read(REG_OVERFLOW_COUNT, 0);
  apb.write_ok(REG_OVERFLOW_COUNT, 32'hFFFF_FFFF);
  expect_read(REG_OVERFLOW_COUNT, 0);
  apb.write_ok(REG_BANK_SWAP, 1);
  expect_read(REG_BANK_SWAP, 0);
  wait_crossings(2);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[3:2] == 2'b01, $sformatf("STATUS %h after a swap", data));
  apb.read_ok(REG_XING_NUM, data);
  expect_true(data < ORBIT_DEFAULT && data > WARMUP_XINGS, $sformatf("XING_NUM %0d", data));

  // LUT window, four entries per word, timing within LUT_ACCESS_MAX
  for (int i = 0; i < 12; i++) begin
    int unsigned c;
    int unsigned w;
    logic [31:0] value;
    c = $urandom_range(NUM_CHANNELS - 1);
    w = (i == 0) ? 0 : (i == 1) ? LUT_WINDOW_WORDS - 1 : $urandom_range(LUT_WINDOW_WORDS - 1);
    value = $urandom;
    wait_phase($urandom_range(PHASES - 1));
    first = cycle;
    apb.write(REG_LUT + 20'(32'h1000 * c + 4 * w), value, error);
    expect_true(!error, "LUT write refused");
    expect_true(apb.last_access_cycle <= first + 2 + LUT_ACCESS_MAX, "LUT write too slow");
    first = cycle;
    apb.read(REG_LUT + 20'(32'h1000 * c + 4 * w), data, error);
    expect_true(!error && data == value, $sformatf(
                "LUT %0d word %0d read %h, wrote %h", c, w, data, value));
    expect_true(apb.last_access_cycle <= first + 2 + LUT_ACCESS_MAX, "LUT read too slow");
  end

  // Past the last word of a channel the window is unmapped
  for (int i = 0; i < 4; i++) begin
    int unsigned c;
    logic [19:0] offset;
    c = (i == 0) ? 0 : $urandom_range(NUM_CHANNELS - 1);
    offset = (i == 0) ? 20'(4 * LUT_WINDOW_WORDS) : (i == 1) ? 20'h00FFC :
        20'(4 * $urandom_range(LUT_WINDOW_WORDS, 32'h3FF));
    first = cycle;
    expect_slverr(REG_LUT + 20'(32'h1000 * c) + offset, i % 2, $urandom);
    expect_true(apb.last_access_cycle <= first + 2 + LUT_ACCESS_MAX,
                "unmapped LUT access too slow");
  end
  expect_slverr(REG_LUT + 20'(4 * LUT_WINDOW_WORDS), 1, 32'hFFFF_FFFF);
  apb.read_ok(REG_LUT, data);
  wait_crossings(4);
endtask
