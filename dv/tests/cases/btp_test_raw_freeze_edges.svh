// =============================================================================
// btp_test_raw_freeze_edges.svh : software freeze and raw unfreeze next to T(n)
// =============================================================================

// Number in the header of the crossing that started in cycle t0
function automatic int edge_number_at(longint unsigned t0);
  btp_frame_t f;
  if (!frame_of(t0, 0, f)) return -1;
  return int'(f.header[31:20]);
endfunction

// The event of an unfreeze edge is predicted exactly by the model, and its
// incomplete bit matches the rule for crossing n recorded or not
function automatic void edge_expect_event(btp_raw_model_pkg::btp_raw_event e, int unsigned shape,
                                          bit recorded, int unsigned received, int errors);
  btp_raw_model_pkg::btp_raw_slot_t header;
  btp_raw_model_pkg::btp_raw_slot_t slots[$];
  bit exact;
  bit incomplete;
  incomplete = (shape == 2) || !recorded;
  header = model.raw.expected_header(e);
  model.raw.expected_data(e, slots);
  exact = (header.care == '1);
  foreach (slots[i]) exact &= (slots[i].care == '1);
  expect_true(exact, $sformatf(
              "event %0d of shape %0d: model prediction not exact", e.event_num, shape));
  expect_true(header.data[RAW_SLOT_W-41] == incomplete, $sformatf(
              "event %0d of shape %0d: model predicts incomplete %b, rule %b",
              e.event_num,
              shape,
              header.data[RAW_SLOT_W-41],
              incomplete
              ));
  expect_true(e.header_seen && e.last_seen && evmon.events_received == received + 1, $sformatf(
              "event %0d of shape %0d not received whole", e.event_num, shape));
  expect_true(evmon.total_errors() == errors, $sformatf(
              "round of event %0d, shape %0d: raw model or event monitor reported errors",
              e.event_num,
              shape
              ));
endfunction

task automatic test_raw_freeze_edges();
  logic [31:0] data;
  logic [31:0] unused;
  bit error;
  longint unsigned t0;
  int number;

  raw_start(RAW_ALL_CHANNELS);
  mon.keep_frames = 1;
  wait_crossings(8);

  // A software trigger belongs to crossing n from T(n) on, and the history
  // ends with the crossing after the one it belongs to
  for (int d = -2; d <= 1; d++) begin
    int expected;
    mon.frames.delete();
    next_crossing_t0(t0);
    apb_at(t0 + longint'(d), 1'b1, RAW_FREEZE_CMD, FREEZE_TRIGGER_RAW | FREEZE_TRIGGER_SPY, unused,
           error);
    expect_true(!error && apb.last_access_cycle == t0 + longint'(d), $sformatf(
                "trigger at %0d, wanted %0d", apb.last_access_cycle, t0 + longint'(d)));
    wait_status_bit(RAW_ST_RAW_FROZEN, 1, 8, "raw freeze");
    wait_status_bit(RAW_ST_SPY_FROZEN, 1, 8, "spy freeze");
    wait_crossings(6);
    number   = edge_number_at(t0);
    expected = (d < 0) ? number : (number + 1) % int'(ORBIT_DEFAULT);
    apb.read_ok(RAW_RAW_POS, data);
    expect_true(number >= 0 && int'(data[27:16]) == expected, $sformatf(
                "trigger at T(n) + (%0d), crossing n numbered %0d: RAW_POS shows crossing %0d, expected %0d",
                d,
                number,
                data[27:16],
                expected
                ));
    apb.read_ok(RAW_SPY_POS, data);
    expect_true(number >= 0 && int'(data[27:16]) == expected, $sformatf(
                "trigger at T(n) + (%0d), crossing n numbered %0d: SPY_POS shows crossing %0d, expected %0d",
                d,
                number,
                data[27:16],
                expected
                ));
    wait_phase(4);
    freeze_command(FREEZE_UNFREEZE_RAW | FREEZE_UNFREEZE_SPY);
    wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "raw unfreeze");
    wait_status_bit(RAW_ST_SPY_FROZEN, 0, 8, "spy unfreeze");
    wait_crossings(2);
  end

  // A raw unfreeze with no event waiting takes effect with crossing n when
  // its access cycle is at or before T(n): n is recorded and the status is
  // clear from T(n) + 2, which a read with access cycle T(n) + 3 returns.
  // Each round also accepts one event that reaches back to crossing n: shape 0
  // is accepted in n with LB 0 and N 4, shape 1 in n + 1 with LB 1 and N 8
  // (crossings n and n + 1), and shape 2 in n + 1 with LB 2 and N 8 (crossings
  // n - 1, never recorded, and n). An accept in n comes after the request for
  // every access cycle but T(n) + 1, where the unfreeze waits for its copy.
  for (int shape = 0; shape < 3; shape++) begin
    for (int e = -3; e <= 1; e++) begin
      bit recorded;
      bit any_set;
      int unsigned position;
      int unsigned last_number;
      int unsigned age;
      int unsigned received;
      int errors;
      btp_raw_model_pkg::btp_raw_event accepted;
      set_readout((shape == 0) ? 0 : shape, (shape == 0) ? SAMPLES_PER_CH : NSAMPLES_MAX);
      wait_phase(4);
      freeze_command(FREEZE_TRIGGER_RAW);
      wait_status_bit(RAW_ST_RAW_FROZEN, 1, 8, "raw freeze before an unfreeze");
      wait_crossings(2);
      received = int'(evmon.events_received);
      errors   = int'(evmon.total_errors());
      mon.frames.delete();
      next_crossing_t0(t0);
      fork
        begin
          if (shape != 0) wait_cycles(PHASES);
          raw_accept();
        end
        begin
          apb_at(t0 + longint'(e), 1'b1, RAW_FREEZE_CMD, FREEZE_UNFREEZE_RAW, unused, error);
          expect_true(!error && apb.last_access_cycle == t0 + longint'(e), $sformatf(
                      "unfreeze at %0d, wanted %0d", apb.last_access_cycle, t0 + longint'(e)));
          apb_at(t0 + 3, 1'b0, REG_STATUS, 0, data, error);
        end
      join
      wait_cycles(1);
      recorded = (e <= 0);
      expect_true(!error && data[RAW_ST_RAW_FROZEN] == !recorded, $sformatf(
                  "unfreeze at T(n) + (%0d): STATUS.RAW_FROZEN %b at T(n) + 3, expected %b",
                  e,
                  data[RAW_ST_RAW_FROZEN],
                  !recorded
                  ));
      accepted = model.raw.events[$];
      wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "raw unfreeze");
      wait_crossings(3);

      // Crossing n read back after the next freeze: its words, or zeros from the cleared map
      wait_phase(4);
      freeze_command(FREEZE_TRIGGER_RAW);
      wait_status_bit(RAW_ST_RAW_FROZEN, 1, 8, "raw freeze after an unfreeze");
      number = edge_number_at(t0);
      expect_true(
          number >= 0 &&
                  int'(accepted.xing_number) == (number + int'(shape != 0)) % int'(ORBIT_DEFAULT),
          $sformatf(
          "shape %0d: accept in crossing %0d, crossing n numbered %0d",
          shape,
          accepted.xing_number,
          number
          ));
      apb.read_ok(RAW_RAW_POS, data);
      position = data[7:0];
      last_number = data[27:16];
      age = (last_number + ORBIT_DEFAULT - number) % ORBIT_DEFAULT;

      // An unfreeze held for a copy delays this freeze, so n can lie more
      // than eight positions back in the large build
      expect_true(number >= 0 && age < 16, $sformatf(
                  "crossing n numbered %0d, last recorded %0d", number, last_number));
      map_beat_set((position + HIST_XINGS - age) % HIST_XINGS, 0, any_set);
      expect_true(any_set == recorded, $sformatf(
                  "unfreeze at T(n) + (%0d): crossing n reads %s, expected %s",
                  e,
                  any_set ? "data" : "zero",
                  recorded ? "data" : "zero"
                  ));
      wait_phase(4);
      freeze_command(FREEZE_UNFREEZE_RAW);
      wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "raw unfreeze");

      // The event, compared slot by slot with the model by the event monitor
      raw_drain();
      edge_expect_event(accepted, shape, recorded, received, errors);
      wait_crossings(2);
    end
  end
endtask
