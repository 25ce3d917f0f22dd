// =============================================================================
// btp_test_raw_read_freeze.svh : history reads that meet a freeze or unfreeze
// =============================================================================

// Setup cycle of the read to the end of its 16-cycle limit
localparam int unsigned READ_SPAN = 18;

// Cycles of the status changes, from T(n) of the crossing named
localparam int unsigned READ_RAW_SET = PHASES + BEATS + 2;
localparam int unsigned READ_SPY_SET = PHASES + 26;
localparam int unsigned READ_RAW_CLEAR = PHASES + 2;
localparam int unsigned READ_SPY_UNFREEZE = 2;
localparam int unsigned READ_SPY_CLEAR = 15;

typedef enum {
  READ_UNFREEZE,
  READ_ACCEPT,
  READ_TRIGGER
} read_case_e;

int unsigned read_total;
int unsigned read_words;
int unsigned read_refused;
int unsigned read_late;
int unsigned read_offsets[2][3][READ_SPAN];

task automatic read_recover();
  // A read that hangs holds the bus until presetn, so the configuration is
  // written again after the APB reset
  apb_reset(2);
  wait_cycles(2);
  setup_channels(RAW_ALL_CHANNELS, adc.baseline, 9, 0);
  wait_crossings(WARMUP_XINGS);
endtask

// One read with its setup cycle at `setup`, checked by the model
task automatic read_at(longint unsigned setup, bit spy, string what);
  logic [31:0] data;
  logic [19:0] addr;
  bit error;
  int unsigned errors;
  longint unsigned exact;
  longint stop_seq;
  if (spy) begin
    stop_seq = model.raw.spy_stop_seq;
    addr = RAW_SPY_MEM + 20'(8 * (64 * model.raw.spy_pos(stop_seq - 1) + 1));
  end else begin
    stop_seq = model.raw.raw_stop_seq;
    addr = RAW_HIST_MEM + 20'(32'h40 * 8 * model.raw.ring_pos(stop_seq - 1));
  end
  errors = apb.errors;
  exact = model.raw.hread_exact_reads;
  apb_at(setup + 1, 1'b0, addr, '0, data, error);
  read_total++;
  if (apb.errors != errors) begin
    read_late++;
    model.report($sformatf("%s: read of %h did not complete in its limit", what, addr));
    read_recover();
    return;
  end
  if (error) read_refused++;
  else read_words++;
  expect_true(model.raw.hread_exact_reads == exact + 1, $sformatf(
              "%s: read not decided exactly by the model", what));
endtask

// Unfreeze with access cycle U, then a read with setup cycle U + 1 + step.
// The raw unfreeze takes effect with the next crossing n and its status is
// clear from T(n) + 2. The spy unfreeze at T(n) + 2 resumes with n and its
// status is clear from T(n) + 15. Later offsets need the access cycle of the
// unfreeze after the setup cycle of the read, which one APB master cannot do.
task automatic read_unfreeze_round(bit spy, int unsigned step);
  longint unsigned t0;
  longint unsigned unfreeze;
  longint unsigned clear;
  logic [31:0] unused;
  bit error;
  string what;

  freeze_command(spy ? FREEZE_TRIGGER_SPY : FREEZE_TRIGGER_RAW);
  wait_status_bit(spy ? RAW_ST_SPY_FROZEN : RAW_ST_RAW_FROZEN, 1, 6, "freeze before an unfreeze");
  next_crossing_t0(t0);
  unfreeze = spy ? t0 + READ_SPY_UNFREEZE : t0 + 1;
  clear = spy ? t0 + READ_SPY_CLEAR : t0 + READ_RAW_CLEAR;
  what = $sformatf("%s unfreeze at %0d, read setup %0d cycles before the status clears",
                   spy ? "spy" : "raw", unfreeze, longint'(clear) - longint'(unfreeze + 1 + step));
  apb_at(unfreeze, 1'b1, RAW_FREEZE_CMD, spy ? FREEZE_UNFREEZE_SPY : FREEZE_UNFREEZE_RAW, unused,
         error);
  expect_true(!error && apb.last_access_cycle == unfreeze, $sformatf("%s: unfreeze at %0d", what,
                                                                      apb.last_access_cycle));
  if (clear >= unfreeze + 1 + step && clear - (unfreeze + 1 + step) < READ_SPAN)
    read_offsets[spy][READ_UNFREEZE][clear-(unfreeze+1+step)]++;
  read_at(unfreeze + 1 + step, spy, what);
  wait_status_bit(spy ? RAW_ST_SPY_FROZEN : RAW_ST_RAW_FROZEN, 0, 6, "unfreeze");
  wait_crossings(2);
endtask

// Freeze on an accept in crossing a, or by a software trigger with access
// cycle T(a), and a read whose setup cycle is `offset` cycles before the
// status is set
task automatic read_freeze_round(bit spy, bit by_accept, int unsigned offset);
  longint unsigned t0;
  longint unsigned set;
  longint unsigned setup;
  logic [31:0] unused;
  bit error;
  string what;

  if (by_accept) apb.write_ok(RAW_FREEZE_CFG, spy ? 2 : 1);
  next_crossing_t0(t0);
  t0 = t0 + PHASES;
  set = t0 + (spy ? READ_SPY_SET : READ_RAW_SET);
  setup = set - offset;
  what = $sformatf("%s freeze %s at %0d, read setup %0d cycles before the status is set",
                   spy ? "spy" : "raw", by_accept ? "on an accept" : "by a trigger", t0, offset);
  if (!by_accept && setup <= t0) return;
  read_offsets[spy][by_accept?READ_ACCEPT : READ_TRIGGER][offset]++;
  fork
    if (by_accept) command_at(t0, 4'b0010);
    else begin
      apb_at(t0, 1'b1, RAW_FREEZE_CMD, spy ? FREEZE_TRIGGER_SPY : FREEZE_TRIGGER_RAW, unused, error);
      expect_true(!error && apb.last_access_cycle == t0, $sformatf(
                  "%s: trigger at %0d", what, apb.last_access_cycle));
    end
    read_at(setup, spy, what);
  join
  if (by_accept) apb.write_ok(RAW_FREEZE_CFG, 0);
  wait_status_bit(spy ? RAW_ST_SPY_FROZEN : RAW_ST_RAW_FROZEN, 1, 6, "freeze");
  if (by_accept) raw_drain();
  freeze_command(spy ? FREEZE_UNFREEZE_SPY : FREEZE_UNFREEZE_RAW);
  wait_status_bit(spy ? RAW_ST_SPY_FROZEN : RAW_ST_RAW_FROZEN, 0, 8, "unfreeze after a freeze");
  wait_crossings(2);
endtask

task automatic test_raw_read_freeze();
  read_total = 0;
  read_words = 0;
  read_refused = 0;
  read_late = 0;
  foreach (read_offsets[h, k, o]) read_offsets[h][k][o] = 0;
  raw_start(RAW_ALL_CHANNELS);
  set_readout(0, SAMPLES_PER_CH);

  // A read that hangs is given up well before the assertions that fail in
  // every cycle of the hang reach the report limit
  apb.hang_limit = 3 * btp_raw_model_pkg::HIST_ACCESS_MAX;
  wait_crossings(4);

  for (int spy = 0; spy < 2; spy++) begin
    for (int unsigned step = 0; step < 14; step++) read_unfreeze_round(spy, step);
    for (int unsigned offset = 0; offset < READ_SPAN; offset++) begin
      read_freeze_round(spy, 1'b1, offset);
      read_freeze_round(spy, 1'b0, offset);
    end
  end

  $display("STATS raw_read_freeze: %0d reads, %0d words, %0d refused, %0d over the limit",
           read_total, read_words, read_refused, read_late);
  for (int spy = 0; spy < 2; spy++) begin
    for (int k = 0; k < 3; k++) begin
      string line;
      line = "";
      for (int o = 0; o < READ_SPAN; o++) line = {line, $sformatf(" %0d", read_offsets[spy][k][o])};
      $display("STATS raw_read_freeze: %s %s, reads by offset 0 to %0d:%s", spy ? "spy" : "raw",
               k == 0 ? "unfreeze" : (k == 1 ? "accept freeze" : "trigger freeze"), READ_SPAN - 1,
               line);
    end
  end
  expect_true(read_words != 0 && read_refused != 0, "reads did not reach both outcomes");
endtask
