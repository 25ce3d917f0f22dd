// =============================================================================
// btp_test_raw_common.svh : raw-path registers and helpers for raw tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam logic [19:0] RAW_OVERFLOW_COUNT = 20'h00094;
localparam logic [19:0] RAW_READOUT_CFG = 20'h000C0;
localparam logic [19:0] RAW_FREEZE_CFG = 20'h000C4;
localparam logic [19:0] RAW_FREEZE_CMD = 20'h000C8;
localparam logic [19:0] RAW_EVENT_NUM = 20'h000CC;
localparam logic [19:0] RAW_RAW_POS = 20'h000D0;
localparam logic [19:0] RAW_SPY_POS = 20'h000D4;
localparam logic [19:0] RAW_HIST_MEM = 20'hA0000;
localparam logic [19:0] RAW_SPY_MEM = 20'hC0000;

localparam int unsigned RAW_ST_OVERFLOW = 11;
localparam int unsigned RAW_ST_RAW_FROZEN = 16;
localparam int unsigned RAW_ST_SPY_FROZEN = 17;

localparam logic [31:0] FREEZE_TRIGGER_RAW = 32'h1;
localparam logic [31:0] FREEZE_TRIGGER_SPY = 32'h2;
localparam logic [31:0] FREEZE_UNFREEZE_RAW = 32'h4;
localparam logic [31:0] FREEZE_UNFREEZE_SPY = 32'h8;

// Every channel enabled, or only those given
localparam bit [NUM_CHANNELS-1:0] RAW_ALL_CHANNELS = '1;

// Crossings for one event of n samples to leave on all lanes, plus a margin
function automatic int unsigned raw_event_crossings(int unsigned n);
  int unsigned slots;
  slots = 1 + (n * NUM_CHANNELS + SLOT_SAMPLES - 1) / SLOT_SAMPLES;
  return (slots + NUM_LANES - 1) / NUM_LANES + 2;
endfunction

// -----------------------------------------------------------------------------
// Input
// -----------------------------------------------------------------------------
// Random samples, so that every recorded word is distinct from its neighbours
function automatic btp_xing_data_t raw_random_xing();
  btp_xing_data_t x;
  foreach (x.sample[c, s]) begin
    int value;
    value = adc.baseline + $urandom_range(40) - 20;
    if ($urandom_range(30) == 0) value += $urandom_range(3000);
    x.sample[c][s] = ADC_W'(value);
  end
  return x;
endfunction

bit raw_feeding = 1'b0;

// Keeps the ADC queue topped up with random crossings
task automatic raw_feed_start();
  if (raw_feeding) return;
  raw_feeding = 1'b1;
  fork
    forever begin
      while (adc.xing_queue.size() < 4) adc.queue_crossing(raw_random_xing());
      @(adc.xing_start);
    end
  join_none
endtask

task automatic raw_start(bit [NUM_CHANNELS-1:0] channels);
  setup_channels(channels, adc.baseline, 9, 0);
  raw_feed_start();
  start_and_warm_up();
endtask

// -----------------------------------------------------------------------------
// Readout and freeze
// -----------------------------------------------------------------------------
task automatic set_readout(int unsigned lookback, int unsigned nsamples);
  apb.write_ok(RAW_READOUT_CFG, {20'd0, 4'(nsamples), 8'(lookback)});
endtask

task automatic raw_accept();
  cmd.send(CMD_L1A, 0);
endtask

task automatic freeze_command(logic [31:0] bits);
  apb.write_ok(RAW_FREEZE_CMD, bits);
endtask

task automatic wait_status_bit(int unsigned index, bit value, int unsigned crossings, string what);
  logic [31:0] data;
  for (int i = 0; i < crossings; i++) begin
    apb.read_ok(REG_STATUS, data);
    if (data[index] == value) return;
    wait_crossings(1);
  end
  expect_true(0, $sformatf(
              "STATUS bit %0d not %0d after %0d crossings (%s)", index, value, crossings, what));
endtask

// Events accepted and not yet sent whole, as the model sees them
function automatic int unsigned raw_waiting();
  int unsigned count;
  count = 0;
  foreach (model.raw.events[i]) begin
    btp_raw_model_pkg::btp_raw_event e;
    e = model.raw.events[i];
    if (e.state inside {btp_raw_model_pkg::EV_PENDING, btp_raw_model_pkg::EV_KEEP,
                        btp_raw_model_pkg::EV_MAYBE, btp_raw_model_pkg::EV_RESYNC_MAYBE} &&
        !e.last_seen)
      count++;
  end
  return count;
endfunction

task automatic raw_drain(int unsigned max_crossings = 400);
  for (int i = 0; i < max_crossings; i += 4) begin
    if (raw_waiting() == 0 && !evmon.in_event) return;
    wait_crossings(4);
  end
  expect_true(0, $sformatf(
              "%0d events still waiting after %0d crossings", raw_waiting(), max_crossings));
endtask

// Reads every word of the ring positions around `position`; the model checks each
task automatic read_raw_positions(int unsigned position, int unsigned earlier, int unsigned later);
  logic [31:0] data;
  for (int d = -int'(earlier); d <= int'(later); d++) begin
    int unsigned p;
    p = (position + HIST_XINGS + d) % HIST_XINGS;
    for (int k = 0; k < BEATS; k++) begin
      for (int w = 0; w < BEAT_W / 32; w++) begin
        apb.read_ok(RAW_HIST_MEM + 20'(32'h40 * (8 * p + k) + 4 * w), data);
      end
    end
  end
endtask

task automatic read_spy_positions(int unsigned position, int unsigned earlier, int unsigned later);
  logic [31:0] data;
  for (int d = -int'(earlier); d <= int'(later); d++) begin
    int unsigned p;
    p = (position + SPY_XINGS + d) % SPY_XINGS;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + c)), data);
      apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + c) + 4), data);
    end
  end
endtask

function automatic void expect_all_delivered(string what);
  expect_true(evmon.events_received + model.raw.events_dropped == model.raw.events_accepted,
              $sformatf(
              "%s: %0d events received, %0d dropped, %0d accepted",
              what,
              evmon.events_received,
              model.raw.events_dropped,
              model.raw.events_accepted
              ));
endfunction
