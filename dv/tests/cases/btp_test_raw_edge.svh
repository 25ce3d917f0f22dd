// =============================================================================
// btp_test_raw_edge.svh : events at the last crossing of a frozen history
// =============================================================================

// Accept in the next crossing, with the look-back that makes `first` (a model
// sequence number) its first crossing. Called early in a crossing, so the
// readout write ends before the next phase 0.
task automatic raw_edge_accept(longint first, int unsigned nsamples,
                               output btp_raw_model_pkg::btp_raw_event e);
  longint accept_seq;
  wait_crossings(1);
  wait_cycles(2);
  accept_seq = model.raw.seq + 1;
  set_readout(int'(accept_seq - first), nsamples);
  raw_accept();
  wait_cycles(1);
  e = model.raw.events[$];
  expect_true(e.seq == accept_seq && e.first_seq == first, $sformatf(
              "accept landed in seq %0d with first crossing %0d, planned %0d and %0d",
              e.seq,
              e.first_seq,
              accept_seq,
              first
              ));
endtask

// The incomplete bit that the model predicts must be known and match the rule
// of the specification for a history that stopped after crossing `last`.
function automatic void raw_edge_expect_flag(btp_raw_model_pkg::btp_raw_event e, longint last);
  btp_raw_model_pkg::btp_raw_slot_t header;
  bit incomplete;
  incomplete = (e.first_seq > last) || (e.nsamples > SAMPLES_PER_CH && e.first_seq + 1 > last);
  header = model.raw.expected_header(e);
  expect_true(header.care[RAW_SLOT_W-41] && header.data[RAW_SLOT_W-41] == incomplete, $sformatf(
              "event %0d (first crossing %0d, N %0d): model predicts incomplete %b care %b, rule %b",
              e.event_num,
              e.first_seq,
              e.nsamples,
              header.data[RAW_SLOT_W-41],
              header.care[RAW_SLOT_W-41],
              incomplete
              ));
endfunction

task automatic raw_edge_round(bit software);
  // First crossing after the freeze crossing a, and sample count
  int unsigned offsets[9] = '{1, 2, 0, 1, 1, 0, 1, 0, 1};
  int unsigned counts[9] = '{4, 4, 4, 2, 3, 5, 5, 8, 8};
  btp_raw_model_pkg::btp_raw_event trigger;
  btp_raw_model_pkg::btp_raw_event cases[$];
  longint freeze_seq;
  longint last;

  // Freeze in crossing a
  if (software) begin
    apb.write_ok(RAW_FREEZE_CFG, 0);
    wait_crossings(1);
    wait_phase(4);
    freeze_seq = model.raw.seq;
    freeze_command(FREEZE_TRIGGER_RAW);
    wait_cycles(1);
    trigger = null;
  end else begin
    apb.write_ok(RAW_FREEZE_CFG, 1);
    set_readout(0, SAMPLES_PER_CH);
    raw_accept();
    wait_cycles(1);
    trigger = model.raw.events[$];
    freeze_seq = trigger.seq;
    apb.write_ok(RAW_FREEZE_CFG, 0);
  end
  expect_true(model.raw.raw_stopping && model.raw.raw_stop_seq == freeze_seq + 1,
              "raw history not stopping after the freeze crossing");
  last = freeze_seq + 1;
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, "edge freeze");

  // Accepts around the last crossing recorded, spaced so the queue never fills
  foreach (offsets[i]) begin
    btp_raw_model_pkg::btp_raw_event e;
    raw_edge_accept(freeze_seq + longint'(offsets[i]), counts[i], e);
    cases.push_back(e);
    wait_crossings(raw_event_crossings(counts[i]));
  end
  raw_drain();

  // Every event must have been sent whole and compared by the event monitor
  if (trigger != null) cases.push_front(trigger);
  foreach (cases[i]) begin
    expect_true(cases[i].header_seen && cases[i].last_seen, $sformatf(
                "event %0d not received whole", cases[i].event_num));
    raw_edge_expect_flag(cases[i], last);
  end

  // Unfreeze and let the history refill
  freeze_command(FREEZE_UNFREEZE_RAW);
  wait_status_bit(RAW_ST_RAW_FROZEN, 0, 60, "edge unfreeze");
  wait_crossings(8);
endtask

task automatic test_raw_edge();
  raw_start(RAW_ALL_CHANNELS);
  wait_crossings(8);
  raw_edge_round(0);
  raw_edge_round(1);
  expect_all_delivered("edge");
  expect_true(model.raw.events_dropped == 0, "an accept was dropped");
endtask
