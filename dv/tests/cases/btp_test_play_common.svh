// =============================================================================
// btp_test_play_common.svh : playback registers and helpers for tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam logic [19:0] PLAY_CFG = 20'h000E0;
localparam logic [19:0] PLAY_CMD = 20'h000E4;
localparam logic [19:0] PLAY_MEM = 20'h80000;

localparam logic [31:0] PLAY_ARM = 32'h1;
localparam logic [31:0] PLAY_START = 32'h2;
localparam logic [31:0] PLAY_STOP = 32'h4;

localparam int unsigned PLAY_ST_RUNNING = 18;
localparam int unsigned PLAY_ST_ARMED = 19;
localparam int unsigned PLAY_HEADER_BIT = 10;
localparam int unsigned PLAY_MEM_WORDS = BEAT_W / 32;

// Testbench copy of the test memory, as written
logic [BEAT_W-1:0] play_image[TEST_XINGS][BEATS];

function automatic logic [19:0] play_word_addr(int unsigned x, int unsigned k, int unsigned w);
  return PLAY_MEM + 20'(32'h40 * (8 * x + k) + 4 * w);
endfunction

function automatic logic [BEAT_W-1:0] play_pack(btp_xing_data_t data, int unsigned k);
  logic [BEAT_W-1:0] word;
  word = '0;
  for (int i = 0; i < CH_PER_BEAT; i++) begin
    for (int s = 0; s < SAMPLES_PER_CH; s++)
      word[CH_BEAT_W*i+ADC_W*s+:ADC_W] = data.sample[CH_PER_BEAT*k+i][s];
  end
  return word;
endfunction

// -----------------------------------------------------------------------------
// Access at an exact cycle
// -----------------------------------------------------------------------------
// A request queued at the falling edge of cycle a - 2 has its setup phase in
// cycle a - 1 and its first access cycle in a.
task automatic wait_until_cycle(longint unsigned target);
  while (cycle < target) wait_cycles(1);
endtask

task automatic apb_at(longint unsigned first_access, bit write, logic [19:0] addr,
                      logic [31:0] wdata, output logic [31:0] rdata, output bit error);
  if (cycle + 2 > first_access)
    tb_error($sformatf("access for cycle %0d queued too late, at cycle %0d", first_access, cycle));
  wait_until_cycle(first_access - 2);
  apb.transfer(write, addr, wdata, rdata, error);
endtask

// Timing commands driven in exactly cycle `at`, as {resync, test_pulse, l1a, bcr}.
// Returns at the falling edge of that cycle.
task automatic command_at(longint unsigned at, bit [3:0] cmds);
  if (cycle + 1 > at)
    tb_error($sformatf("commands for cycle %0d queued too late, at cycle %0d", at, cycle));
  wait_until_cycle(at - 1);
  cmd.request = cmd.request | cmds;
  wait_cycles(1);
endtask

task automatic play_command_at(longint unsigned access, logic [31:0] bits);
  logic [31:0] unused;
  bit error;
  apb_at(access, 1'b1, PLAY_CMD, bits, unused, error);
  expect_true(!error, $sformatf("PLAYBACK_CMD write %h refused", bits));
  expect_true(apb.last_access_cycle == access, $sformatf(
              "PLAYBACK_CMD write in cycle %0d, wanted %0d", apb.last_access_cycle, access));
endtask

// -----------------------------------------------------------------------------
// Test memory
// -----------------------------------------------------------------------------
task automatic play_load(int unsigned x, btp_xing_data_t data);
  for (int k = 0; k < BEATS; k++) begin
    play_image[x][k] = play_pack(data, k);
    for (int w = 0; w < PLAY_MEM_WORDS; w++)
      apb.write_ok(play_word_addr(x, k, w), play_image[x][k][32*w+:32]);
  end
endtask

task automatic play_read_back(int unsigned first, int unsigned count);
  logic [31:0] data;
  for (int x = first; x < first + count; x++) begin
    for (int k = 0; k < BEATS; k++) begin
      for (int w = 0; w < PLAY_MEM_WORDS; w++) begin
        apb.read_ok(play_word_addr(x, k, w), data);
        expect_true(data === play_image[x][k][32*w+:32], $sformatf(
                    "test memory %0d/%0d/%0d read %h, written %h",
                    x,
                    k,
                    w,
                    data,
                    play_image[x][k][32*w+:32]
                    ));
      end
    end
  end
endtask

task automatic play_config(int unsigned crossings, bit loop);
  apb.write_ok(PLAY_CFG, {23'd0, loop, 3'd0, 5'(crossings - 1)});
endtask

// -----------------------------------------------------------------------------
// Stimulus crossings
// -----------------------------------------------------------------------------
function automatic btp_xing_data_t play_random_xing();
  btp_xing_data_t x;
  foreach (x.sample[c, s]) begin
    int value;
    value = adc.baseline + $urandom_range(40) - 20;
    if ($urandom_range(12) == 0) value += $urandom_range(3500);
    if (value > ADC_MAX) value = ADC_MAX;
    x.sample[c][s] = ADC_W'(value);
  end
  return x;
endfunction

// Pulse of the given height from sample `offset` of crossing `first` in a list
function automatic void play_add_pulse(ref btp_xing_data_t list[$], input int unsigned first,
                                       input int unsigned offset, input int unsigned height,
                                       input bit flat_top);
  int shape[12] = '{30, 100, 80, 55, 35, 20, 12, 6, 3, 1, 0, 0};
  for (int k = 0; k < 12; k++) begin
    int unsigned position;
    int value;
    position = SAMPLES_PER_CH * first + offset + k;
    if (position / SAMPLES_PER_CH >= list.size()) continue;
    value = adc.baseline + (int'(height) * shape[k]) / 100;
    if (flat_top && k >= 1 && k <= 5) value = ADC_MAX;
    if (value > ADC_MAX) value = ADC_MAX;
    for (int c = 0; c < NUM_CHANNELS; c++)
      list[position/SAMPLES_PER_CH].sample[c][position%SAMPLES_PER_CH] = ADC_W'(value);
  end
endfunction

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
// Start cycle T(n) of the crossing of a frame, from its frame_start cycle
function automatic longint unsigned play_frame_t0(btp_frame_t f);
  return f.cycle - X_FRAME_BEAT0;
endfunction

// Frames of lane 0 with frame_start in [from, to) and the PLAYBACK flag given
function automatic int unsigned play_count_frames(longint unsigned from, longint unsigned to,
                                                  bit played);
  int unsigned count;
  count = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0 || mon.frames[i].cycle < from || mon.frames[i].cycle >= to)
      continue;
    if (mon.frames[i].header[PLAY_HEADER_BIT] === played) count++;
  end
  return count;
endfunction

// T(n) of the first and last played crossing of lane 0 after `from`
function automatic bit play_span(longint unsigned from, output longint unsigned first,
                                 output longint unsigned last);
  bit found;
  found = 0;
  first = 0;
  last  = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0 || mon.frames[i].cycle < from) continue;
    if (mon.frames[i].header[PLAY_HEADER_BIT] !== 1'b1) continue;
    if (!found) first = play_frame_t0(mon.frames[i]);
    last  = play_frame_t0(mon.frames[i]);
    found = 1;
  end
  return found;
endfunction

task automatic play_wait_idle(int unsigned crossings);
  logic [31:0] data;
  for (int i = 0; i < crossings; i++) begin
    apb.read_ok(REG_STATUS, data);
    if (!data[PLAY_ST_RUNNING]) return;
    wait_crossings(1);
  end
  expect_true(0, $sformatf("playback still running after %0d crossings", crossings));
endtask

task automatic play_expect_status(bit running, bit armed, string what);
  logic [31:0] data;
  apb.read_ok(REG_STATUS, data);
  expect_true(data[PLAY_ST_RUNNING] == running && data[PLAY_ST_ARMED] == armed, $sformatf(
              "%s: STATUS %h, expected PLAYBACK %b and PLAYBACK_ARMED %b", what, data, running, armed
              ));
endtask
