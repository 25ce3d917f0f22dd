// =============================================================================
// btp_test_spy_resume.svh : spy words across mask changes and unfreezes
// =============================================================================

// Enabled channels, repeated every 16 channels. The first enables one channel
// in every group of four, and each change masks some enabled channels and
// enables some masked ones, in spy words that other channels keep written.
localparam bit [15:0] SPY_PATTERN_A = 16'h2481;
localparam bit [15:0] SPY_PATTERN_B = 16'h0D10;
localparam bit [15:0] SPY_PATTERN_C = 16'h4921;

// Every channel pulses once in 40 samples, at an offset of its own
localparam int unsigned SPY_PULSE_PERIOD = 40;
localparam int unsigned SPY_PULSE_LENGTH = 12;

// Ring positions read around each point of interest
localparam int unsigned SPY_CHANGE_BEFORE = 3;
localparam int unsigned SPY_CHANGE_AFTER = 3;
localparam int unsigned SPY_RESUME_BEFORE = 3;
localparam int unsigned SPY_RESUME_AFTER = 3;

// An unfreeze whose access cycle is in phase 0 or 1 resumes with the crossing
// before, from phase 2 on with its own crossing.
localparam int unsigned SPY_LAST_EARLY_PHASE = 1;
localparam int unsigned SPY_RESUME_PHASES[3] = '{1, 2, 6};

// Strobe shifts of the re-locks. A re-lock in old-timing phase d cuts the raw
// beats from d on, keeps the crossing from its FIR schedule for d up to 4,
// and cuts the spy words of the crossing before (d = 1 and 3, cut at 12 and
// 14 cycles) or of its own crossing (d = 6).
localparam int SPY_RELOCK_SHIFTS[3] = '{1, -5, 3};
localparam int unsigned SPY_RELOCK_BEFORE = 2;
localparam int unsigned SPY_RELOCK_AFTER = 4;

longint unsigned spy_planned;
longint unsigned spy_masked_words;
longint unsigned spy_exact_words;
longint unsigned spy_nonzero_words;
longint unsigned spy_cut_words;
longint unsigned raw_cut_words;
int unsigned raw_cut_events;

function automatic bit [NUM_CHANNELS-1:0] spy_channels(bit [15:0] pattern);
  bit [NUM_CHANNELS-1:0] enabled;
  for (int c = 0; c < NUM_CHANNELS; c++) enabled[c] = pattern[c%16];
  return enabled;
endfunction

function automatic btp_xing_data_t spy_resume_xing(int unsigned n);
  int shape[SPY_PULSE_LENGTH] = '{30, 100, 80, 55, 35, 20, 12, 6, 3, 1, 0, 0};
  btp_xing_data_t x;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int s = 0; s < SAMPLES_PER_CH; s++) begin
      int unsigned t;
      int unsigned height;
      int value;
      t = SAMPLES_PER_CH * n + s + 13 * c;
      height = 150 + 60 * ((7 * c + 11 * (t / SPY_PULSE_PERIOD)) % 19);
      value = adc.baseline;
      if (t % SPY_PULSE_PERIOD < SPY_PULSE_LENGTH)
        value += int'(height) * shape[t%SPY_PULSE_PERIOD] / 100;
      x.sample[c][s] = ADC_W'(value);
    end
  end
  return x;
endfunction

// New mask with the first write's access cycle at `phase` of a crossing.
// Returns the model's crossing of that access cycle.
task automatic spy_mask_at(bit [15:0] pattern, int unsigned phase, output longint seq);
  wait_phase((phase + PHASES - 2) % PHASES);
  apb.write_ok(REG_MASK0, 32'(~spy_channels(pattern)));
  seq = model.raw.seq;
  $display("spy_resume: mask %h written at phase %0d, crossing seq %0d", pattern, phase_of(
           apb.last_access_cycle), seq);
  expect_true(phase_of(apb.last_access_cycle) == phase, "mask write missed its phase");
  if (NUM_CHANNELS > 32) apb.write_ok(REG_MASK1, 32'(~spy_channels(pattern) >> 32));
endtask

task automatic spy_freeze_wait();
  wait_status_bit(RAW_ST_SPY_FROZEN, 1, 6, "spy freeze");
  expect_true(model.raw.spy_is_frozen(), "model spy history not frozen");
endtask

// Unfreeze with the access cycle at `phase`. Returns the crossing that the
// model resumes with, after checking it against the phase rule.
task automatic spy_unfreeze_at(int unsigned phase, output longint resumed_seq);
  longint access_seq;
  longint expected_seq;
  wait_phase((phase + PHASES - 2) % PHASES);
  freeze_command(FREEZE_UNFREEZE_SPY);
  access_seq   = model.raw.seq;
  expected_seq = (phase <= SPY_LAST_EARLY_PHASE) ? access_seq - 1 : access_seq;
  resumed_seq  = model.raw.spy_resumed_with();
  $display("spy_resume: unfreeze at phase %0d, crossing seq %0d, resumed with seq %0d", phase_of(
           apb.last_access_cycle), access_seq, resumed_seq);
  expect_true(phase_of(apb.last_access_cycle) == phase, "unfreeze missed its phase");
  expect_true(resumed_seq == expected_seq, $sformatf(
              "model resumed with seq %0d, not %0d", resumed_seq, expected_seq));
  wait_status_bit(RAW_ST_SPY_FROZEN, 0, 6, "spy unfreeze");
endtask

// Both words of every channel at the positions of crossings first_seq to
// last_seq, each checked by the model against one expected value
task automatic spy_read_crossings(longint first_seq, longint last_seq, string what);
  longint unsigned before_exact;
  int unsigned planned;
  before_exact = model.raw.spy_reads_checked;
  planned = 0;
  for (longint s = first_seq; s <= last_seq; s++) begin
    int unsigned p;
    btp_raw_model_pkg::btp_raw_xing x;
    p = model.raw.spy_pos(s);
    x = model.raw.spy_held(p);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int h = 0; h < 2; h++) begin
        logic [31:0] data;
        apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + c) + 4 * h), data);
        planned++;

        // Masked channels record zeros
        if (x != null && x.spy_state == btp_raw_model_pkg::REC_YES && !x.spy_enabled[c]) begin
          expect_true(
              data == '0, $sformatf(
              "spy position %0d channel %0d word %0d of a masked channel reads %h", p, c, h, data));
          spy_masked_words++;
        end else if (x != null && x.spy_state == btp_raw_model_pkg::REC_YES) begin
          if ((h == 0) ? ({x.spy_odd[c], x.spy_even[c]} != '0) : (x.spy_energy[c] != '0))
            spy_nonzero_words++;
        end
      end
    end
  end
  spy_planned += planned;
  spy_exact_words += model.raw.spy_reads_checked - before_exact;
  $display("spy_resume: %s, crossings seq %0d to %0d: %0d words read, %0d checked", what,
           first_seq, last_seq, planned, model.raw.spy_reads_checked - before_exact);
endtask

// Crossings cut by the last re-lock, as the model sees them
function automatic void spy_cut_crossings(output longint spy_cut, output longint raw_cut);
  spy_cut = -1;
  raw_cut = -1;
  for (longint s = model.raw.seq; s > model.raw.seq - 8 && s >= model.raw.seq_base; s--) begin
    btp_raw_model_pkg::btp_raw_xing x;
    if (!model.raw.by_seq.exists(s)) continue;
    x = model.raw.by_seq[s];
    if (x.spy_cut && spy_cut < 0) spy_cut = s;
    if (x.raw_cut && raw_cut < 0) raw_cut = s;
  end
endfunction

// Re-lock while both histories record, then an event that covers the raw
// crossing it cut, and reads of both rings around the cuts. Both histories
// freeze together, because the spy reads take longer than the raw ring.
task automatic spy_relock_cut(int shift);
  longint spy_cut;
  longint raw_cut;
  longint accept_seq;
  longint resume_seq;
  longint unsigned received;
  btp_raw_model_pkg::btp_raw_event e;
  btp_raw_model_pkg::btp_raw_xing x;
  logic [31:0] data;
  logic [31:0] status;
  longint unsigned checked_before;
  int unsigned raw_reads;
  int unsigned p;
  int unsigned phase;

  // Re-lock with the spy history recording, once every ring position holds a
  // crossing, so that a position cleared by mistake shows
  spy_unfreeze_at(2, resume_seq);
  wait_crossings(SPY_XINGS + 4);
  adc.shift_next(shift);
  cmd.send(CMD_RESYNC, 2);
  wait_crossings(3);
  spy_cut_crossings(spy_cut, raw_cut);
  $display("spy_resume: shift %0d, spy cut seq %0d, raw cut seq %0d", shift, spy_cut, raw_cut);
  phase = (shift + PHASES) % PHASES;
  expect_true(spy_cut >= 0, $sformatf("shift %0d: no spy crossing cut", shift));
  expect_true((raw_cut >= 0) == (phase < BEATS), $sformatf(
              "shift %0d: raw cut seq %0d with the re-lock in phase %0d", shift, raw_cut, phase));

  // Event whose first crossing is the raw crossing cut
  if (raw_cut >= 0) begin
    received = evmon.events_received;
    wait_phase(5);
    accept_seq = model.raw.seq + 1;
    set_readout(int'(accept_seq - raw_cut), NSAMPLES_MAX);
    raw_accept();
    e = model.raw.events[$];
    expect_true(e.first_seq == raw_cut, $sformatf(
                "shift %0d: event starts at seq %0d, not at the cut seq %0d",
                shift, e.first_seq, raw_cut));
    x = model.raw.by_seq[raw_cut];
    expect_true(x.raw_counted == btp_raw_model_pkg::REC_YES, $sformatf(
                "shift %0d: cut raw crossing not counted as recorded", shift));
    raw_drain();
    expect_true(e.last_seen && evmon.events_received == received + 1, $sformatf(
                "shift %0d: event over the cut crossing not received", shift));
    raw_cut_events++;
  end

  // Spy ring around the cuts. The position of a cut crossing reads as zero.
  wait_crossings(3);
  freeze_command(FREEZE_TRIGGER_SPY | FREEZE_TRIGGER_RAW);
  spy_freeze_wait();
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "raw freeze");
  spy_read_crossings(spy_cut - SPY_RELOCK_BEFORE, spy_cut + SPY_RELOCK_AFTER, $sformatf(
                     "re-lock shift %0d", shift));
  p = model.raw.spy_pos(spy_cut);
  expect_true(model.raw.spy_held(p) == null, $sformatf(
              "shift %0d: model holds a crossing at cut position %0d", shift, p));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int h = 0; h < 2; h++) begin
      apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + c) + 4 * h), data);
      expect_true(data == '0, $sformatf(
                  "shift %0d: cut spy position %0d channel %0d word %0d reads %h",
                  shift, p, c, h, data));
      spy_cut_words++;
    end
  end

  // Raw ring around the cut. Beats the crossing did not get read as zero.
  if (raw_cut >= 0) begin
    p = model.raw.ring_pos(raw_cut);
    x = model.raw.by_seq[raw_cut];
    checked_before = model.raw.hist_reads_checked;
    for (int d = -1; d <= 1; d++) begin
      for (int k = 0; k < BEATS; k++) begin
        logic [BEAT_W-1:0] word;
        expect_true(model.raw.ring_word_known((p + HIST_XINGS + d) % HIST_XINGS, k, word),
                    $sformatf("shift %0d: raw position %0d beat %0d left open by the model", shift,
                              (p + HIST_XINGS + d) % HIST_XINGS, k));
      end
    end
    read_raw_positions(p, 1, 1);
    raw_reads = 3 * BEATS * (BEAT_W / 32);
    for (int k = x.beats_taken; k < BEATS; k++) begin
      for (int w = 0; w < BEAT_W / 32; w++) begin
        apb.read_ok(RAW_HIST_MEM + 20'(32'h40 * (8 * p + k) + 4 * w), data);
        expect_true(data == '0, $sformatf(
                    "shift %0d: beat %0d word %0d of the cut raw crossing reads %h",
                    shift, k, w, data));
        raw_cut_words++;
        raw_reads++;
      end
    end
    expect_true(model.raw.hist_reads_checked - checked_before == raw_reads, $sformatf(
                "shift %0d: %0d raw words read, %0d checked by the model",
                shift, raw_reads, model.raw.hist_reads_checked - checked_before));
  end
  freeze_command(FREEZE_UNFREEZE_RAW);
  wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "raw unfreeze");
  apb.read_ok(REG_STATUS, status);
  expect_true(status[1:0] == 2'b01, $sformatf("shift %0d: STATUS %h after the re-lock", shift, status
              ));
endtask

task automatic test_spy_resume();
  longint change_seq;
  longint stop_seq;
  longint resume_seq;
  int unsigned next_xing;

  spy_planned = 0;
  spy_masked_words = 0;
  spy_exact_words = 0;
  spy_nonzero_words = 0;
  spy_cut_words = 0;
  raw_cut_words = 0;
  raw_cut_events = 0;

  // Channels: quiet and offset pedestals, four tap sets, three scales
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int taps[TAPS];
    load_lut_linear(c);
    set_channel(c, adc.baseline - 40 * (c % 2), 0, 0, 2 + c % 3);
    shaping_taps((c / 2) % 4, taps);
    set_taps(0, c, taps);
  end
  set_mask(~spy_channels(SPY_PATTERN_A));

  next_xing = 0;
  fork
    forever begin
      while (adc.xing_queue.size() < 4) begin
        adc.queue_crossing(spy_resume_xing(next_xing));
        next_xing++;
      end
      @(adc.xing_start);
    end
  join_none
  start_and_warm_up();

  // Mask change while recording
  wait_crossings(12);
  spy_mask_at(SPY_PATTERN_B, 1, change_seq);
  wait_crossings(12);

  // Software freeze, then the crossings around the change and the last ones
  wait_phase(4);
  freeze_command(FREEZE_TRIGGER_SPY);
  spy_freeze_wait();
  stop_seq = model.raw.spy_stop_seq;
  spy_read_crossings(change_seq - SPY_CHANGE_BEFORE, change_seq + SPY_CHANGE_AFTER, "mask change");
  spy_read_crossings(stop_seq - 1, stop_seq, "before the freeze");
  spy_read_crossings(stop_seq + 1, stop_seq + 1, "not recorded since reset");

  // Mask changed while frozen, unfreeze with the access cycle on a crossing start
  spy_mask_at(SPY_PATTERN_C, 5, change_seq);
  wait_crossings(3);
  spy_unfreeze_at(0, resume_seq);

  // Recording again, a change, then a freeze on an accept
  wait_crossings(6);
  spy_mask_at(SPY_PATTERN_A, 4, change_seq);
  wait_crossings(6);
  apb.write_ok(RAW_FREEZE_CFG, 2);
  raw_accept();
  spy_freeze_wait();
  apb.write_ok(RAW_FREEZE_CFG, 0);
  stop_seq = model.raw.spy_stop_seq;
  spy_read_crossings(resume_seq - SPY_RESUME_BEFORE, resume_seq + SPY_RESUME_AFTER, "first resume");
  spy_read_crossings(change_seq - 1, change_seq + 1, "mask change after the resume");
  spy_read_crossings(stop_seq - 1, stop_seq, "accept freeze");

  // Resumes on both sides of the phase rule and mid-crossing, no mask change
  foreach (SPY_RESUME_PHASES[i]) begin
    spy_unfreeze_at(SPY_RESUME_PHASES[i], resume_seq);
    wait_crossings(8);
    freeze_command(FREEZE_TRIGGER_SPY);
    spy_freeze_wait();
    spy_read_crossings(resume_seq - SPY_RESUME_BEFORE, resume_seq + SPY_RESUME_AFTER, $sformatf(
                       "resume at phase %0d", SPY_RESUME_PHASES[i]));
  end
  raw_drain();

  // Re-locks that cut crossings
  foreach (SPY_RELOCK_SHIFTS[i]) spy_relock_cut(SPY_RELOCK_SHIFTS[i]);

  $display("STATS spy words planned=%0d checked=%0d masked=%0d nonzero=%0d", spy_planned,
           spy_exact_words, spy_masked_words, spy_nonzero_words);
  $display("STATS re-lock cuts: spy words read as zero=%0d raw words read as zero=%0d events=%0d",
           spy_cut_words, raw_cut_words, raw_cut_events);
  expect_true(spy_exact_words == spy_planned, $sformatf(
              "%0d spy words planned, %0d checked", spy_planned, spy_exact_words));
  expect_true(spy_masked_words > 0, "no spy word of a masked channel was read");
  expect_true(spy_nonzero_words > 0, "no non-zero spy word was read");
  expect_true(spy_cut_words == $size(SPY_RELOCK_SHIFTS) * NUM_CHANNELS * 2, $sformatf(
              "%0d words of cut spy crossings read", spy_cut_words));
  expect_true(raw_cut_events > 0 && raw_cut_words > 0, $sformatf(
              "%0d events and %0d raw words over cut crossings", raw_cut_events, raw_cut_words));
endtask
