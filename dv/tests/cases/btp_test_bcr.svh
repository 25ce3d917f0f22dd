// =============================================================================
// btp_test_bcr.svh : crossing-counter resets, offsets and misalignment
// =============================================================================

// Send a BCR with the crossing that starts `distance` crossings after `last_t0`.
// The command is issued in the middle of the crossing before, so that its
// next crossing is the intended one.
task automatic bcr_after(int unsigned distance, ref longint unsigned last_t0);
  longint unsigned target;
  target = last_t0 + PHASES * distance;
  while (!(adc.last_t0 + PHASES == target && phase_of(cycle) == 5)) wait_cycles(1);
  cmd.send(CMD_BCR, 0);
  last_t0 = target;
endtask

task automatic test_bcr();
  localparam int unsigned ORBIT = 20;
  longint unsigned last_t0;
  int unsigned expected_misaligned;
  int unsigned offset;
  int unsigned distances[10] = '{
      ORBIT,
      ORBIT,
      7,
      ORBIT,
      ORBIT - 1,
      ORBIT + 1,
      2 * ORBIT,
      1,
      ORBIT,
      3
  };
  logic [31:0] data;

  setup_channels(1, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  apb.write_ok(REG_ORBIT_LEN, ORBIT);
  start_and_warm_up();

  // First BCR sets the reference, then counters are cleared
  for (int round = 0; round < 2; round++) begin
    offset = (round == 0) ? 0 : 13;
    apb.write_ok(REG_BCR_OFFSET, offset);
    wait_crossings(2);
    wait_phase(5);
    last_t0 = adc.last_t0 + PHASES;
    cmd.send(CMD_BCR, 0);
    wait_crossings(2);
    apb.write_ok(REG_MISALIGN_COUNT, 0);
    apb.write_ok(REG_STATUS, 32'h0000_0700);
    expected_misaligned = 0;
    foreach (distances[i]) begin
      bcr_after(distances[i], last_t0);
      if (distances[i] % ORBIT != 0) expected_misaligned++;
    end
    wait_crossings(3);
    apb.read_ok(REG_MISALIGN_COUNT, data);
    expect_true(data == expected_misaligned, $sformatf(
                "offset %0d: MISALIGN_COUNT %0d, expected %0d", offset, data, expected_misaligned));
    apb.read_ok(REG_STATUS, data);
    expect_true(data[8] == (expected_misaligned != 0), "STATUS.MISALIGNED");
  end

  // The wrap point, seen in the headers
  begin
    int unsigned previous;
    bit have_previous;
    int unsigned wraps;
    have_previous = 0;
    wraps = 0;
    foreach (mon.frames[i]) begin
      int unsigned number;
      if (mon.frames[i].lane != 0) continue;
      number = mon.frames[i].header[31:20];
      if (have_previous && previous == ORBIT - 1 && number == 0) wraps++;
      expect_true(number < ORBIT || number == 13, $sformatf("crossing number %0d", number));
      previous = number;
      have_previous = 1;
    end
    expect_true(wraps > 0, "no wrap at ORBIT_LEN seen");
  end
endtask
