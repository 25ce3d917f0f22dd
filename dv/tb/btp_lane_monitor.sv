// =============================================================================
// btp_lane_monitor.sv : lane decoder, CRC, PRBS and latency checks
// =============================================================================

module btp_lane_monitor
  import btp_pkg::*;
  import btp_tb_pkg::*;
  import btp_ref_pkg::btp_ref_model;
(
    input logic                                       clk,
    input longint unsigned                            cycle,
    input logic                                       rst_n,
    input logic                                       presetn,
    input logic                                       frame_start,
    input logic            [NUM_LANES*LANE_WIDTH-1:0] lane_data
);

  // ---------------------------------------------------------------------------
  // Public state
  // ---------------------------------------------------------------------------
  btp_ref_model    model;
  int unsigned     errors = 0;
  bit              keep_frames = 1'b0;
  longint unsigned frames_seen = 0;
  longint unsigned frames_cut = 0;
  longint unsigned crc_errors = 0;
  int              latency_min = 0;
  int              latency_max = 0;
  longint unsigned latency_count = 0;
  longint unsigned latency_unmeasured = 0;

  btp_frame_t      frames                 [        $];

  // Frames per lane and mode
  longint unsigned lane_frames            [NUM_LANES] [4];

  // ---------------------------------------------------------------------------
  // Lane modes as told by the test
  // ---------------------------------------------------------------------------
  // A LANE_MODE write applies to every frame that starts MODE_LEAD or more
  // cycles after its access cycle.
  localparam int unsigned MODE_LEAD = FRAMER_LEAD + 1;

  // The last changes of each lane, newest first, so that writes closer
  // together than a frame are told apart
  localparam int unsigned MODE_HISTORY = 4;

  int              mode_value[NUM_LANES] [MODE_HISTORY];
  longint unsigned mode_start[NUM_LANES] [MODE_HISTORY];

  function automatic void set_mode(int lane, int mode, longint unsigned access);
    longint unsigned from;
    if (lane < 0 || lane >= int'(NUM_LANES) || mode < 0 || mode > 3) begin
      errors++;
      $display("ERROR monitor: set_mode(%0d, %0d) is out of range", lane, mode);
      return;
    end
    from = access + longint'(MODE_LEAD);

    // A change replaces any that would take effect at or after it
    for (int n = 0; n < int'(MODE_HISTORY) - 1 && mode_start[lane][0] >= from; n++) begin
      for (int i = 0; i < MODE_HISTORY - 1; i++) begin
        mode_value[lane][i] = mode_value[lane][i+1];
        mode_start[lane][i] = mode_start[lane][i+1];
      end
    end
    for (int i = MODE_HISTORY - 1; i > 0; i--) begin
      mode_value[lane][i] = mode_value[lane][i-1];
      mode_start[lane][i] = mode_start[lane][i-1];
    end
    mode_value[lane][0] = mode;
    mode_start[lane][0] = from;
  endfunction

  // Lane numbers index arrays, so only their low bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int mode_of(int unsigned lane, longint unsigned start);
    for (int i = 0; i < MODE_HISTORY; i++) begin
      if (start >= mode_start[lane][i]) return mode_value[lane][i];
    end
    return mode_value[lane][MODE_HISTORY-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // CRC-16, polynomial 0x1021, initial value 0xFFFF, one bit at a time
  // ---------------------------------------------------------------------------
  function automatic logic [CRC_W-1:0] crc_bit(logic [CRC_W-1:0] crc, logic data_bit);
    logic feedback;
    feedback = crc[CRC_W-1] ^ data_bit;
    crc = {crc[CRC_W-2:0], 1'b0};
    if (feedback) crc = crc ^ CRC_POLY;
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] frame_crc(logic [FRAME_W-1:0] frame);
    logic [CRC_W-1:0] crc;
    crc = CRC_INIT;
    for (int bit_index = FRAME_W - 1; bit_index >= int'(CRC_W); bit_index--) begin
      crc = crc_bit(crc, frame[bit_index]);
    end
    return crc;
  endfunction

  function automatic bit crc_self_test();
    string             check_string;
    logic  [CRC_W-1:0] crc;
    logic  [      7:0] character;
    check_string = "123456789";
    crc = CRC_INIT;
    for (int index = 0; index < check_string.len(); index++) begin
      character = check_string[index];
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        crc = crc_bit(crc, character[bit_index]);
      end
    end
    return crc == 16'h29B1;
  endfunction

  // ---------------------------------------------------------------------------
  // PRBS-31 receiver, self-synchronising
  // ---------------------------------------------------------------------------
  localparam int unsigned PRBS_LEN = 31;
  localparam int unsigned PRBS_TAP = 28;

  typedef struct {
    logic [PRBS_LEN-1:0] history;  // bit 0 is the newest
    int unsigned         trained;
  } prbs_state_t;

  prbs_state_t prbs[NUM_LANES];

  // Checks the frame against the lane's sequence and returns the next state
  function automatic bit prbs_check(input prbs_state_t state, input logic [FRAME_W-1:0] frame,
                                    output prbs_state_t next, output string message);
    int unsigned mismatches;
    int          first_bad;
    logic        predicted;
    logic        received;
    mismatches = 0;
    first_bad  = -1;
    next       = state;
    for (int bit_index = FRAME_W - 1; bit_index >= 0; bit_index--) begin
      received = frame[bit_index];
      if (next.trained >= PRBS_LEN) begin
        predicted = next.history[PRBS_LEN-1] ^ next.history[PRBS_TAP-1];
        if (predicted != received) begin
          mismatches++;
          if (first_bad < 0) first_bad = FRAME_W - 1 - bit_index;
        end
      end
      next.history = {next.history[PRBS_LEN-2:0], received};
      if (next.trained < PRBS_LEN) next.trained++;
    end
    if (mismatches != 0) begin
      message =
          $sformatf("PRBS-31 mismatch in %0d bits, first at frame bit %0d", mismatches, first_bad);
      return 1'b0;
    end
    if (next.trained >= PRBS_LEN && next.history == '0) begin
      message = "PRBS-31 lane stuck at zero";
      return 1'b0;
    end
    message = "";
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Constant lanes
  // ---------------------------------------------------------------------------
  function automatic bit constant_check(input logic [FRAME_W-1:0] frame, output string message);
    logic [LANE_CONST_W-1:0] word;
    logic [  LANE_WIDTH-1:0] beat;
    word = frame[FRAME_W-1-:LANE_CONST_W];
    for (int unsigned b = 0; b < FRAME_BEATS; b++) begin
      beat = frame[FRAME_W-1-LANE_WIDTH*b-:LANE_WIDTH];
      if (beat != {(LANE_WIDTH / LANE_CONST_W) {word}}) begin
        message = $sformatf("constant lane beat %0d is 0x%h, beat 0 word is 0x%h", b, beat, word);
        return 1'b0;
      end
    end
    message = "";
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Framed lanes
  // ---------------------------------------------------------------------------
  localparam int unsigned ENERGY_TOP = FRAME_W - HEADER_W - 1;

  function automatic btp_frame_t decode(input logic [FRAME_W-1:0] frame, input int unsigned lane,
                                        input longint unsigned start);
    btp_frame_t decoded;
    decoded.cycle  = start;
    decoded.lane   = lane;
    decoded.header = frame[FRAME_W-1-:HEADER_W];
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      decoded.energy[channel] = frame[ENERGY_TOP-ENERGY_W*channel-:ENERGY_W];
    end
    decoded.raw    = frame[CRC_W+:RAW_SLOT_W];
    decoded.crc_ok = frame_crc(frame) == frame[CRC_W-1:0];
    return decoded;
  endfunction

  function automatic bit framed_check(input btp_frame_t decoded, input int mode,
                                      output string message);
    logic [1:0] header_mode;
    logic [1:0] header_lane;
    header_mode = decoded.header[19:18];
    header_lane = decoded.header[17:16];
    message     = "";
    if (!decoded.crc_ok) message = {message, " CRC"};
    if (int'(header_mode) != mode) message = {message, $sformatf(" MODE=%0d", header_mode)};
    if (header_lane != decoded.lane[1:0]) message = {message, $sformatf(" LANE=%0d", header_lane)};
    if (decoded.header[3:0] != '0) message = {message, " reserved bits set"};
    if (mode == int'(LANE_RAW_ONLY)) begin
      for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (decoded.energy[channel] != '0) begin
          message = {message, " raw-only energy field not zero"};
          break;
        end
      end
    end
    return message.len() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one lane, for one mode
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit lane_check(input int unsigned lane, input int mode,
                                    input logic [FRAME_W-1:0] frame, input btp_frame_t decoded,
                                    output prbs_state_t next, output string message);
    next = prbs[lane];
    if (mode == int'(LANE_FILTERED) || mode == int'(LANE_RAW_ONLY)) begin
      return framed_check(decoded, mode, message);
    end
    if (mode == int'(LANE_CONSTANT)) return constant_check(frame, message);
    return prbs_check(prbs[lane], frame, next, message);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Frame assembly
  // ---------------------------------------------------------------------------
  bit                            in_frame;
  int unsigned                   beat_count;
  longint unsigned               start_cycle;
  logic            [FRAME_W-1:0] frame_bits  [NUM_LANES];
  bit                            armed;
  bit                            reset_seen;

  function automatic void error(string message);
    errors++;
    $display("ERROR monitor: cycle %0d: %s", cycle, message);
  endfunction

  // The frame is matched to the crossing of its number that started within one
  // crossing of the expected time. Where that number started twice in the
  // window, as with BCRs one crossing apart, the frame is counted as unmeasured.
  function automatic void measure_latency(int unsigned number, longint unsigned start);
    longint unsigned found    [$];
    longint unsigned expected;
    longint unsigned earliest;
    longint unsigned latest;
    longint          latency;
    if (model == null) begin
      error("no reference model to find the crossing time");
      return;
    end
    expected = (start > longint'(X_FRAME_BEAT0)) ? start - longint'(X_FRAME_BEAT0) : 0;
    earliest = (expected > longint'(PHASES)) ? expected - longint'(PHASES) : 0;
    latest   = expected + longint'(PHASES);
    model.crossing_times(number, earliest, latest, found);
    if (found.size() == 0) begin
      error($sformatf(
            "frame of crossing %0d at %0d, which did not start between %0d and %0d",
            number,
            start,
            earliest,
            latest
            ));
      return;
    end
    if (found.size() > 1) begin
      latency_unmeasured++;
      return;
    end
    latency = longint'(start) - longint'(found[0]) - longint'(LAST_BEAT);
    if (latency_count == 0 || latency < longint'(latency_min)) latency_min = int'(latency);
    if (latency_count == 0 || latency > longint'(latency_max)) latency_max = int'(latency);
    latency_count++;
    if (latency != longint'(LATENCY_CYCLES)) begin
      error($sformatf(
            "frame of crossing %0d has latency %0d, %0d expected", number, latency, LATENCY_CYCLES
            ));
    end
  endfunction

  function automatic bit is_framed(int mode);
    return mode == int'(LANE_FILTERED) || mode == int'(LANE_RAW_ONLY);
  endfunction

  function automatic void end_frame();
    btp_frame_t  decoded;
    btp_frame_t  reference;
    btp_frame_t  filtered;
    bit          have_filtered;
    prbs_state_t next;
    string       message;
    int          mode;
    bit          have_reference;
    bit          passed;

    have_reference = 1'b0;
    have_filtered  = 1'b0;
    frames_seen++;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      decoded = decode(frame_bits[lane], lane, start_cycle);
      mode    = mode_of(lane, start_cycle);
      passed  = lane_check(lane, mode, frame_bits[lane], decoded, next, message);

      if (mode == int'(LANE_PRBS31)) prbs[lane] = next;
      lane_frames[lane][mode]++;
      if (is_framed(mode) && !decoded.crc_ok) crc_errors++;
      if (!passed) begin
        error($sformatf("lane %0d, mode %0d, frame at %0d:%s", lane, mode, start_cycle, message));
      end

      if (is_framed(mode)) begin
        if (!have_reference) begin
          reference      = decoded;
          have_reference = 1'b1;
          measure_latency(int'(decoded.header[31:20]), start_cycle);
        end else if (decoded.header[31:20] != reference.header[31:20]) begin
          error($sformatf(
                "lane %0d sends crossing %0d, lane %0d sends %0d",
                lane,
                decoded.header[31:20],
                reference.lane,
                reference.header[31:20]
                ));
        end
      end
      if (mode == int'(LANE_FILTERED)) begin
        if (!have_filtered) begin
          filtered      = decoded;
          have_filtered = 1'b1;
        end else if (decoded.energy != filtered.energy) begin
          error($sformatf("lane %0d energies differ from lane %0d", lane, filtered.lane));
        end
      end
      if (keep_frames) frames.push_back(decoded);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling at the falling edge
  // ---------------------------------------------------------------------------
  function automatic void sample ();
    // The lanes are checked from the first cycle after a core reset cycle
    if (reset_seen) armed = 1'b1;

    if (armed && reset_seen) begin
      if (in_frame) frames_cut++;
      in_frame = 1'b0;
      if (frame_start || lane_data != '0) error("lanes not idle after a core reset cycle");
    end else if (armed) begin
      if (frame_start) begin
        if (in_frame) begin
          frames_cut++;
          error($sformatf("frame_start in beat %0d of the frame at %0d", beat_count, start_cycle));
        end
        in_frame    = 1'b1;
        beat_count  = 0;
        start_cycle = cycle;
      end
      if (in_frame) begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          frame_bits[lane][FRAME_W-1-LANE_WIDTH*beat_count-:LANE_WIDTH] =
              lane_data[LANE_WIDTH*lane+:LANE_WIDTH];
        end
        beat_count++;
        if (beat_count == FRAME_BEATS) begin
          in_frame = 1'b0;
          end_frame();
        end
      end else if (lane_data != '0) begin
        error("lane data not zero outside a frame");
      end
    end

    // The configuration reset restores the filtered mode like a write in this cycle
    if (!presetn) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (mode_value[lane][0] != int'(LANE_FILTERED) ||
            mode_start[lane][0] > cycle + longint'(MODE_LEAD)) begin
          set_mode(int'(lane), int'(LANE_FILTERED), cycle);
        end
      end
    end

    // The PRBS generators restart after a core reset
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) prbs[lane].trained = 0;
    end
    reset_seen = !rst_n;
  endfunction

  // ---------------------------------------------------------------------------
  // Start and summary
  // ---------------------------------------------------------------------------
  initial begin
    in_frame    = 1'b0;
    beat_count  = 0;
    start_cycle = 0;
    armed       = 1'b0;
    reset_seen  = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int i = 0; i < MODE_HISTORY; i++) begin
        mode_value[lane][i] = int'(LANE_FILTERED);
        mode_start[lane][i] = 0;
      end
      prbs[lane]      = '{history: '1, trained: 0};
      for (int mode = 0; mode < 4; mode++) lane_frames[lane][mode] = 0;
    end
    if (!crc_self_test()) begin
      errors++;
      $display("ERROR monitor: CRC self-test failed, \"123456789\" does not give 0x29B1");
    end
    forever begin
      @(negedge clk);
      sample ();
    end
  end

  function automatic void report();
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      $display("MONITOR lane %0d: frames filtered=%0d raw-only=%0d constant=%0d prbs31=%0d", lane,
               lane_frames[lane][LANE_FILTERED], lane_frames[lane][LANE_RAW_ONLY],
               lane_frames[lane][LANE_CONSTANT], lane_frames[lane][LANE_PRBS31]);
    end
    $display("MONITOR frames=%0d cut=%0d crc_errors=%0d errors=%0d", frames_seen, frames_cut,
             crc_errors, errors);
    if (latency_count != 0) $display("LATENCY %0d %0d", latency_min, latency_max);
    else $display("LATENCY none none");
    $display("MONITOR latency measured=%0d unmeasured=%0d", latency_count, latency_unmeasured);
  endfunction

endmodule
