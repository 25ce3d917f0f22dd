// =============================================================================
// btp_test_resync_header.svh : resync beside the frame of a header slot
// =============================================================================

localparam int unsigned HEADER_LOOKBACK = 2;
localparam int unsigned HEADER_NSAMPLES = 4;
localparam int unsigned HEADER_WAIT_XINGS = 40;

// Frame start of the header slot of an event accepted alone, less T(a)
longint unsigned header_delay;
int unsigned header_rounds;
int unsigned header_taken;

// One accept at T(a) of the next crossing, with the derandomizer empty
task automatic header_accept(output longint unsigned t0, output btp_raw_model_pkg::btp_raw_event e);
  raw_drain();
  wait_crossings(2);
  next_crossing_t0(t0);
  command_at(t0, 4'b0010);
  e = model.raw.events[$];
  expect_true(e.accept_cycle == t0, $sformatf("accept in cycle %0d, wanted %0d", e.accept_cycle, t0
              ));
endtask

task automatic header_wait(btp_raw_model_pkg::btp_raw_event e, string what);
  for (int i = 0; i < HEADER_WAIT_XINGS && !e.header_seen; i++) wait_crossings(1);
  expect_true(e.header_seen, $sformatf("%s: no header slot after %0d crossings", what,
                                       HEADER_WAIT_XINGS));
endtask

// The first cycle at or after `from` in timer phase `phase`
function automatic longint unsigned header_cycle_in_phase(longint unsigned from,
                                                          int unsigned phase);
  return from + longint'((phase + PHASES - phase_of(from)) % PHASES);
endfunction

// Resync in phase `phase`, either in the frame that carries the header slot
// (the event is in transmission and finishes) or in the 11 cycles before that
// frame starts (the event is dropped, as is every later one). A header slot
// counts as sent when its frame starts at most three cycles after the
// resync, because the slots of a frame are taken three cycles before it
// starts, so the event is then in transmission and finishes.
task automatic header_round(int unsigned phase, bit in_frame);
  longint unsigned t0;
  longint unsigned frame;
  longint unsigned resync;
  longint unsigned received;
  int unsigned errors;
  bit either;
  btp_raw_model_pkg::btp_raw_event e;
  btp_raw_model_pkg::btp_raw_event later;
  string what;

  header_accept(t0, e);
  frame  = t0 + header_delay;
  resync = in_frame ? header_cycle_in_phase(frame, phase) :
      header_cycle_in_phase(frame - PHASES, phase);
  either = !in_frame && frame - resync <= FRAMER_LEAD;
  what = in_frame ? $sformatf("resync in phase %0d, %0d cycles into the header frame", phase,
                              resync - frame) :
      $sformatf("resync in phase %0d, %0d cycles before the header frame", phase, frame - resync);
  in_frame = in_frame || either;
  received = evmon.events_received;
  errors = evmon.total_errors();
  $display("resync_header: accept at %0d, header frame at %0d, resync at %0d", t0, frame, resync);

  // A second event, still waiting when the resync comes
  later = null;
  fork
    if (resync > t0 + PHASES) begin
      command_at(t0 + PHASES, 4'b0010);
      later = model.raw.events[$];
    end
    command_at(resync, 4'b1000);
  join
  expect_true(phase_of(resync) == phase, $sformatf("%s: phase %0d", what, phase_of(resync)));
  wait_cycles(2);
  expect_read(RAW_EVENT_NUM, 0, what);
  raw_drain();
  wait_crossings(4);

  if (in_frame) begin
    expect_true(e.header_seen && e.header_frame == frame, $sformatf(
                "%s: header slot in the frame at %0d, planned at %0d", what, e.header_frame, frame));
    expect_true(e.last_seen, $sformatf("%s: event in transmission not finished", what));
    expect_true(evmon.events_received == received + 1, $sformatf(
                "%s: %0d events received, expected the one in transmission",
                what,
                evmon.events_received - received
                ));
    if (either) header_taken++;
  end else begin
    expect_true(!e.header_seen, $sformatf(
                "%s: event sent, its header slot in the frame at %0d", what, e.header_frame));
    expect_true(evmon.events_received == received, $sformatf(
                "%s: %0d events received, expected none", what, evmon.events_received - received));
  end
  expect_true(later == null || !later.header_seen, $sformatf("%s: the waiting event was sent", what
              ));
  expect_true(evmon.total_errors() == errors, $sformatf(
              "%s: the event monitor or raw model reported %0d errors",
              what,
              evmon.total_errors() - errors
              ));
  header_rounds++;
endtask

task automatic test_resync_header();
  longint unsigned t0;
  btp_raw_model_pkg::btp_raw_event e;

  header_rounds = 0;
  header_taken  = 0;
  raw_start(RAW_ALL_CHANNELS);
  set_readout(HEADER_LOOKBACK, HEADER_NSAMPLES);

  // Header frame of an accept alone, twice, to see that it does not move
  header_accept(t0, e);
  header_wait(e, "first accept");
  header_delay = e.header_frame - t0;
  header_accept(t0, e);
  header_wait(e, "second accept");
  expect_true(e.header_frame - t0 == header_delay, $sformatf(
              "header frame %0d cycles after the accept, then %0d",
              header_delay,
              e.header_frame - t0
              ));
  expect_true(header_delay > PHASES + 1, $sformatf(
              "header frame only %0d cycles after its accept", header_delay));
  $display("resync_header: header slot in the frame %0d cycles after the accept", header_delay);

  for (int unsigned phase = 0; phase < PHASES; phase++) begin
    header_round(phase, 1'b1);
    header_round(phase, 1'b0);
  end
  raw_drain();
  $display("STATS resync_header: %0d rounds, %0d events sent with the header slot taken before the resync",
           header_rounds, header_taken);
  expect_true(header_rounds == 2 * PHASES, $sformatf("%0d rounds run", header_rounds));
  expect_true(model.raw.events_dropped == 0, "an accept was counted as an overflow");
endtask
