// =============================================================================
// btp_test_relock_copy.svh : event copies beside a re-locking strobe
// =============================================================================

localparam int unsigned RELOCK_COPY_SETTINGS = 4;
localparam int unsigned RELOCK_COPY_LOOKBACK[RELOCK_COPY_SETTINGS] = '{2, 1, 2, 3};
localparam int unsigned RELOCK_COPY_SAMPLES[RELOCK_COPY_SETTINGS] = '{2, 4, 5, 8};
localparam int unsigned RELOCK_COPY_RESYNC_PHASE = 8;
localparam int unsigned RELOCK_COPY_CONFIG_PHASE = 4;
localparam int unsigned RELOCK_COPY_UNFREEZE = 3;

int unsigned relock_copy_rounds;
int unsigned relock_copy_events;
int unsigned relock_copy_failed;

function automatic logic [31:0] relock_copy_readout(int unsigned setting);
  return {20'd0, 4'(RELOCK_COPY_SAMPLES[setting]), 8'(RELOCK_COPY_LOOKBACK[setting])};
endfunction

// Crossing a starts at the old phase 0 in which the ADC has no strobe. A
// resync at T(a) - 3 is pending there, and the strobe comes `delay` cycles
// after T(a), or after T(a + 1) when `late` is set, so that the old timer
// starts a + 1 as well. Accepts go out in the old phases 0 given by
// `accepts` (bit 0 for a, bit 1 for a + 1). Every LB and N used reaches
// back to crossings recorded whole, so each copy waits for nothing but its
// copy cycles, and most copies have a word due in the copy cycle right after
// the strobe.
task automatic relock_copy_round(int unsigned delay, bit late, bit [1:0] accepts,
                                 int unsigned setting, int unsigned second_setting,
                                 bit unfreeze = 1'b0);
  longint unsigned t0;
  longint unsigned ta;
  longint unsigned strobe;
  int unsigned first_event;
  int unsigned errors;
  int unsigned restart;
  logic [31:0] unused;
  bit error;
  string what;

  what = $sformatf("strobe %0d cycles after T(a)", delay);
  if (late) what = $sformatf("strobe %0d cycles after T(a + 1)", delay);
  if (accepts[0]) what = {what, ", accept in a"};
  if (accepts[1]) what = {what, ", accept in a + 1"};
  what = {
    what, $sformatf(", LB %0d N %0d", RELOCK_COPY_LOOKBACK[setting], RELOCK_COPY_SAMPLES[setting])
  };
  if (accepts == 2'b11)
    what = {
      what,
      $sformatf(
          " then LB %0d N %0d",
          RELOCK_COPY_LOOKBACK[second_setting],
          RELOCK_COPY_SAMPLES[second_setting]
      )
    };
  raw_drain();
  wait_crossings(RELOCK_COPY_LOOKBACK[RELOCK_COPY_SETTINGS-1] + 2);
  if (unfreeze) what = {what, ", freeze on the accept"};
  apb.write_ok(RAW_READOUT_CFG, relock_copy_readout(setting));
  if (unfreeze) apb.write_ok(RAW_FREEZE_CFG, 32'h1);
  errors = evmon.total_errors();
  first_event = model.raw.events.size();

  // Stimulus
  next_crossing_t0(t0);
  ta = t0 + PHASES;
  strobe = ta + (late ? PHASES : 0) + delay;
  fork
    begin
      wait_until_cycle(t0 + 1);
      adc.shift_next(int'(strobe - ta));
    end
    begin
      command_at(t0 + RELOCK_COPY_RESYNC_PHASE, 4'b1000);
      if (accepts[0]) command_at(ta, 4'b0010);
      if (accepts == 2'b11) begin
        apb_at(ta + RELOCK_COPY_CONFIG_PHASE, 1'b1, RAW_READOUT_CFG, relock_copy_readout(
               second_setting), unused, error);
        expect_true(!error, $sformatf("%s: READOUT_CFG write refused", what));
      end
      if (accepts[1]) command_at(ta + PHASES, 4'b0010);
    end
  join
  wait_until_cycle(strobe + 1);

  // The freeze on the accept stops after the re-locking crossing r. An
  // unfreeze written once the status is set waits for the copy, whose last
  // word moves to the next crossing when the copy cycle after the strobe
  // carries none, so the restart crossing shows that cycle.
  if (unfreeze) begin
    apb_at(strobe + BEATS + RELOCK_COPY_UNFREEZE, 1'b1, RAW_FREEZE_CMD, FREEZE_UNFREEZE_RAW, unused,
           error);
    expect_true(!error, $sformatf("%s: unfreeze refused", what));
    corner_restart(strobe + PHASES, what, restart);
    $display("relock_copy: %s: recording restarts with r + %0d", what, restart + 1);
    apb.write_ok(RAW_FREEZE_CFG, 32'h0);
  end
  expect_true(model.raw.by_t0.exists(strobe) && model.raw.by_t0[strobe].relocked, $sformatf(
              "%s: no re-lock at cycle %0d", what, strobe));
  raw_drain();

  // Every event whole and checked slot by slot
  expect_true(model.raw.events.size() == first_event + ((accepts == 2'b11) ? 2 : 1), $sformatf(
              "%s: %0d accepts seen by the model", what, model.raw.events.size() - first_event));
  for (int i = first_event; i < model.raw.events.size(); i++) begin
    btp_raw_model_pkg::btp_raw_event e;
    e = model.raw.events[i];
    expect_true(
        e.header_seen && e.last_seen, $sformatf(
        "%s: event %0d (accept at %0d) not received whole", what, e.event_num, e.accept_cycle));
    relock_copy_events++;
  end
  if (evmon.total_errors() != errors) begin
    if (relock_copy_failed == 0)
      $display(
          "relock_copy: first failing round (T(a) = %0d, strobe at %0d): %s", ta, strobe, what
      );
    relock_copy_failed++;
    expect_true(0, $sformatf("%s: %0d event errors", what, evmon.total_errors() - errors));
  end
  relock_copy_rounds++;
endtask

task automatic test_relock_copy();
  relock_copy_rounds = 0;
  relock_copy_events = 0;
  relock_copy_failed = 0;
  raw_start(RAW_ALL_CHANNELS);
  wait_crossings(4);

  for (int unsigned delay = 1; delay <= BEATS; delay++) begin
    for (int unsigned setting = 0; setting < RELOCK_COPY_SETTINGS; setting++)
    relock_copy_round(delay, 1'b0, 2'b01, setting, setting);
    relock_copy_round(delay, 1'b1, 2'b01, delay % RELOCK_COPY_SETTINGS, 0);
    relock_copy_round(delay, 1'b1, 2'b10, (delay + 1) % RELOCK_COPY_SETTINGS, 0);
    relock_copy_round(delay, 1'b1, 2'b11, (delay + 2) % RELOCK_COPY_SETTINGS,
                      (delay + 3) % RELOCK_COPY_SETTINGS);
    relock_copy_round(delay, 1'b0, 2'b01, 2, 2, 1'b1);
    relock_copy_round(delay, 1'b1, 2'b01, 3, 3, 1'b1);
  end

  expect_all_delivered("relock_copy");
  $display("STATS relock_copy: %0d rounds, %0d events, %0d rounds with event errors",
           relock_copy_rounds, relock_copy_events, relock_copy_failed);
endtask
