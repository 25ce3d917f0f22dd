// =============================================================================
// btp_test_apb_cut.svh : memory access right after a transfer cut by presetn
// =============================================================================

longint unsigned cut_setup_cycle = 0;

always @(negedge clk) begin
  if (psel && !penable) cut_setup_cycle = cycle;
end

// Rounds, transfers cut, follow-ups that may wait behind a cut access,
// follow-ups slower than the same access after a plain APB reset, and
// test-memory follow-ups refused after their first access cycle
int unsigned cut_rounds = 0;
int unsigned cut_made = 0;
int unsigned cut_behind = 0;
int unsigned cut_slower = 0;
int unsigned cut_refused = 0;

// -----------------------------------------------------------------------------
// APB reset around one transfer
// -----------------------------------------------------------------------------
// With `victim` set, a transfer has its first access cycle in cycle `at`, or
// three cycles on for 0, and presetn falls `offset` cycles after it. presetn
// stays low for `low` cycles, and the next transfer has its setup phase in the
// first cycle after presetn rises. Returns that transfer's result, its first
// access cycle and its wait.
task automatic cut_then_access(longint unsigned at, bit victim, bit write, logic [19:0] addr,
                               logic [31:0] wdata, int unsigned offset, int unsigned low,
                               bit next_write, logic [19:0] next_addr, logic [31:0] next_wdata,
                               output logic [31:0] rdata, output bit error,
                               output longint unsigned first, output longint unsigned waited);
  longint unsigned access;
  longint unsigned victim_ticket;
  longint unsigned next_ticket;
  longint unsigned dropped;
  longint unsigned last;
  logic [31:0] unused;
  bit unused_error;

  dropped = apb.dropped;
  access  = (at == 0) ? cycle + 3 : at;
  if (victim) begin
    wait_until_cycle(access - 2);
    apb.post(write, addr, wdata, victim_ticket);
  end
  wait_until_cycle(access + offset - 1);
  @(posedge clk);
  presetn <= 1'b0;
  repeat (low - 1) @(posedge clk);
  @(negedge clk);
  apb.post(next_write, next_addr, next_wdata, next_ticket);
  @(posedge clk);
  presetn <= 1'b1;
  first = cycle + 1;

  if (victim) apb.collect(victim_ticket, unused, unused_error);
  apb.collect(next_ticket, rdata, error);
  waited = apb.last_access_cycle - first;
  last   = model.cuts.deadline(first, next_addr);
  expect_true(cut_setup_cycle == first - 1, $sformatf(
              "setup in cycle %0d, presetn rose in cycle %0d", cut_setup_cycle, first - 1));
  expect_true(apb.last_access_cycle <= last, $sformatf(
              "access at %h after the cut completed in cycle %0d, limit cycle %0d",
              next_addr,
              apb.last_access_cycle,
              last
              ));
  if (!victim) return;

  cut_rounds++;
  cut_made += int'(apb.dropped - dropped);
  if (model.cuts.behind(first, next_addr)) cut_behind++;
endtask

task automatic cut_note_wait(longint unsigned waited, longint unsigned plain);
  if (waited > plain) cut_slower++;
endtask

// -----------------------------------------------------------------------------
// Chain reads of the LUT banks
// -----------------------------------------------------------------------------
// Identity taps at scale 0 on noise make most crossings fire with a small
// non-zero address, so the enabled channels keep reading their LUT bank.
task automatic cut_enable_chain(bit [NUM_CHANNELS-1:0] channels);
  int taps[TAPS];
  shaping_taps(1, taps);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (!channels[c]) continue;
    set_channel(c, adc.baseline, 0, 0, 0);
    set_taps(0, c, taps);
  end
  set_mask(~channels);
  wait_crossings(WARMUP_XINGS + 2);
endtask

task automatic test_apb_cut();
  bit [NUM_CHANNELS-1:0] channels;
  logic [31:0] data;
  bit error;
  longint unsigned first;
  longint unsigned waited;
  longint unsigned plain_test;
  longint unsigned plain_raw;
  longint unsigned plain_lut;
  int unsigned position;
  int unsigned checked;
  int unsigned offsets[8] = '{0, 1, 2, 3, 5, 8, 12, 15};

  // Chain reads on the LUT banks of the odd channels, random input into the
  // raw history
  channels = '0;
  for (int c = 1; c < NUM_CHANNELS; c += 2) channels[c] = 1;
  setup_channels(channels, adc.baseline, 0, 1);
  raw_feed_start();
  start_and_warm_up();
  apb.restart_lost = 1'b0;

  // Test-memory words of crossings 0 and 1
  for (int x = 0; x < 2; x++) begin
    for (int k = 0; k < BEATS; k++) begin
      for (int w = 0; w < PLAY_MEM_WORDS; w++) apb.write_ok(play_word_addr(x, k, w), $urandom);
    end
  end

  // Raw history frozen for reading
  freeze_command(FREEZE_TRIGGER_RAW);
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "raw freeze");
  apb.read_ok(RAW_RAW_POS, data);
  position = data[7:0];

  // ---------------------------------------------------------------------------
  // Wait of each memory after a plain APB reset
  // ---------------------------------------------------------------------------
  cut_then_access(0, 0, 0, '0, '0, 0, 2, 1'b0, play_word_addr(0, 0, 0), '0, data, error, first,
                  plain_test);
  expect_true(!error, "test-memory read after a plain APB reset refused");
  cut_then_access(0, 0, 0, '0, '0, 0, 2, 1'b0, RAW_HIST_MEM + 20'(32'h40 * 8 * position), '0, data,
                  error, first, plain_raw);
  expect_true(!error, "raw history read after a plain APB reset refused");
  cut_enable_chain(channels);
  cut_then_access(0, 0, 0, '0, '0, 0, 2, 1'b0, REG_LUT + 20'h1000 + 20'd4, '0, data, error, first,
                  plain_lut);
  expect_true(!error, "LUT read after a plain APB reset refused");

  // ---------------------------------------------------------------------------
  // Test-memory write cut, then a read or write of the same word
  // ---------------------------------------------------------------------------
  for (int round = 0; round < 12; round++) begin
    int unsigned offset;
    int unsigned low;
    int unsigned k;
    int unsigned w;
    logic [31:0] value;
    logic [31:0] next_value;
    bit next_write;
    offset = round % 4;
    low = 1 + (round / 4);
    k = $urandom_range(BEATS - 1);
    w = $urandom_range(PLAY_MEM_WORDS - 1);
    value = $urandom;
    next_value = $urandom;
    next_write = round % 2;
    cut_then_access(0, 1, 1'b1, play_word_addr(1, k, w), value, offset, low, next_write,
                    play_word_addr(1, k, w), next_value, data, error, first, waited);
    expect_true(!error, $sformatf("round %0d: test-memory access after a cut write refused", round
                ));
    cut_note_wait(waited, plain_test);

    // A write cut after its first access cycle has reached the memory
    if (!next_write && offset != 0)
      expect_true(model.test_known[1][k][w] && data === model.test_mem[1][k][w], $sformatf(
                  "round %0d: word read %h after a write cut %0d cycles in, model %h",
                  round,
                  data,
                  offset,
                  model.test_mem[1][k][w]
                  ));
    if (next_write) begin
      apb.read_ok(play_word_addr(1, k, w), data);
      expect_true(
          data === next_value, $sformatf(
          "round %0d: word read %h, the write after the cut wrote %h", round, data, next_value));
    end
  end

  // ---------------------------------------------------------------------------
  // Test-memory read cut, then a read of the memory
  // ---------------------------------------------------------------------------
  for (int round = 0; round < 8; round++) begin
    int unsigned k;
    int unsigned w;
    k = $urandom_range(BEATS - 1);
    w = $urandom_range(PLAY_MEM_WORDS - 1);
    cut_then_access(0, 1, 1'b0, play_word_addr(0, k, w), '0, round % 4, 1 + round / 4, 1'b0,
                    play_word_addr(0, (k + round) % BEATS, (w + 1) % PLAY_MEM_WORDS), '0, data,
                    error, first, waited);
    expect_true(!error, $sformatf("round %0d: test-memory read after a cut read refused", round));
    cut_note_wait(waited, plain_test);
  end

  // ---------------------------------------------------------------------------
  // Test-memory write cut, then a write that may start the memory after
  // STATUS.PLAYBACK rises
  // ---------------------------------------------------------------------------
  // The write after the cut has its first access cycle 1 to 5 cycles before
  // STATUS.PLAYBACK rises at T(t) + 2 of an armed test pulse.
  for (int lead = 1; lead <= 5; lead++) begin
    longint unsigned t_pulse;
    logic [31:0] next_value;
    int unsigned w;
    w = $urandom_range(PLAY_MEM_WORDS - 1);
    next_value = $urandom;
    apb.write_ok(PLAY_CMD, PLAY_ARM);
    wait_crossings(1);
    wait_phase(1);
    t_pulse = adc.last_t0 + 2 * PHASES;
    fork
      begin
        @(adc.xing_start);
        cmd.send(CMD_TEST_PULSE, 0);
      end
      cut_then_access(t_pulse + PULSE_STATUS_LEAD - 3 - lead, 1, 1'b1, play_word_addr(1, 0, w),
                      $urandom, 1, 1, 1'b1, play_word_addr(1, 0, w), next_value, data, error, first,
                      waited);
    join
    if (error && apb.last_access_cycle > first) cut_refused++;
    play_wait_idle(8);
    apb.read_ok(play_word_addr(1, 0, w), data);
    expect_true(data === (error ? model.test_mem[1][0][w] : next_value), $sformatf(
                "word read %h after a write %0d cycles before the run that gave pslverr %b",
                data,
                lead,
                error
                ));
  end

  // ---------------------------------------------------------------------------
  // Raw history read cut, then a read of the history
  // ---------------------------------------------------------------------------
  checked = model.raw.hist_reads_checked;
  foreach (offsets[i]) begin
    int unsigned p;
    int unsigned k;
    p = (position + HIST_XINGS - i) % HIST_XINGS;
    k = $urandom_range(BEATS - 1);
    cut_then_access(0, 1, 1'b0, RAW_HIST_MEM + 20'(32'h40 * (8 * p + k) + 4 * i), '0, offsets[i],
                    1 + i % 3, 1'b0, RAW_HIST_MEM + 20'(32'h40 * (8 * p + k) + 4 * (i + 1)), '0,
                    data, error, first, waited);
    expect_true(!error, $sformatf(
                "raw history read after a read cut %0d cycles in refused", offsets[i]));
    cut_note_wait(waited, plain_raw);
  end
  expect_true(model.raw.hist_reads_checked >= checked + $size(offsets), $sformatf(
              "%0d raw history reads compared", model.raw.hist_reads_checked - checked));

  // ---------------------------------------------------------------------------
  // LUT read cut, then a read of the LUT
  // ---------------------------------------------------------------------------
  foreach (offsets[i]) begin
    for (int same_channel = 0; same_channel < 2; same_channel++) begin
      int unsigned c;
      int unsigned next_c;
      c = 1 + 2 * $urandom_range(NUM_CHANNELS / 2 - 1);
      next_c = same_channel ? c : (c + 2) % NUM_CHANNELS;
      cut_enable_chain(channels);
      cut_then_access(0, 1, 1'b0, REG_LUT + 20'(32'h1000 * c + 4 * $urandom_range(1, 255)), '0,
                      offsets[i], 1 + i % 3, 1'b0,
                      REG_LUT + 20'(32'h1000 * next_c + 4 * $urandom_range(1, 255)), '0, data,
                      error, first, waited);
      expect_true(!error, $sformatf("LUT read after a read cut %0d cycles in refused", offsets[i]));
      cut_note_wait(waited, plain_lut);
    end
  end

  apb.restart_lost = 1'b1;
  $display("apb_cut: %0d rounds, %0d transfers cut, %0d accesses behind a cut access, %0d %s",
           cut_rounds, cut_made, cut_behind, cut_slower, "slower than after a plain APB reset");
  $display("apb_cut: %0d test-memory accesses refused after their first access cycle", cut_refused);
  expect_true(cut_made >= cut_rounds / 2, $sformatf(
              "%0d of %0d transfers cut in their access phase", cut_made, cut_rounds));
  expect_true(cut_behind != 0, "no transfer followed a cut access to the same memory");
  wait_crossings(4);
endtask
