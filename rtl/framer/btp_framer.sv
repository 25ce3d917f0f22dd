// =============================================================================
// btp_framer.sv : energy store, frame build and output lanes
// =============================================================================

module btp_framer (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
           btp_cfg_if.framer                                                cfg,
           btp_energy_if.sink                                               energies,
           btp_frame_if.framer                                              frame,
           btp_slot_if.framer                                               slots,
    output logic               [btp_pkg::NUM_LANES*btp_pkg::LANE_WIDTH-1:0] lane_data,
    output logic                                                            frame_start
);
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and fields
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_COUNT_W = $clog2(FRAME_BEATS);
  localparam int unsigned LANE_NUM_W = 2;
  localparam int unsigned RESERVED_W = 4;
  localparam logic [BEAT_COUNT_W-1:0] FIRST_FRAME_BEAT = '0;
  localparam logic [BEAT_COUNT_W-1:0] LAST_FRAME_BEAT = BEAT_COUNT_W'(FRAME_BEATS - 1);

  typedef struct packed {
    logic [XING_W-1:0]      xing;
    logic [LANE_MODE_W-1:0] mode;
    logic [LANE_NUM_W-1:0]  lane;
    logic                   raw_valid;
    logic                   raw_first;
    logic                   raw_last;
    logic                   overflow;
    logic                   frozen;
    logic                   playback;
    logic                   bank;
    logic                   warmup;
    logic                   saturated;
    logic                   misaligned;
    logic                   input_error;
    logic                   cmd_error;
    logic [RESERVED_W-1:0]  reserved;
  } header_t;

  typedef logic [FRAME_BEATS-1:0][LANE_WIDTH-1:0] frame_beats_t;

  if ($bits(header_t) != HEADER_W) begin : g_bad_header
    $error("btp_framer: header fields do not fill HEADER_W");
  end

  // Energy bits of each beat, beat 0 in the top word
  localparam frame_beats_t ENERGY_MASK = {
    {HEADER_W{1'b0}}, {ENERGY_FIELD_W{1'b1}}, {RAW_SLOT_W{1'b0}}, {CRC_W{1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Frame start and read beat counter
  // ---------------------------------------------------------------------------
  // A start is taken in the cycle of the last read beat, so back-to-back
  // frames leave no idle cycle on the lanes.
  logic                    read_valid_q;
  logic [BEAT_COUNT_W-1:0] read_beat_q;
  logic                    read_first;
  logic                    read_last;
  logic                    start_accept;

  assign read_first   = (read_beat_q == FIRST_FRAME_BEAT);
  assign read_last    = (read_beat_q == LAST_FRAME_BEAT);
  assign start_accept = frame.start && !(read_valid_q && !read_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_beat_q  <= '0;
    end else if (start_accept) begin
      read_valid_q <= 1'b1;
      read_beat_q  <= '0;
    end else if (read_valid_q) begin
      read_valid_q <= !read_last;
      read_beat_q  <= read_last ? '0 : read_beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor and lane configuration capture
  // ---------------------------------------------------------------------------
  logic [   SLOT_W-1:0]                   slot_q;
  logic [   XING_W-1:0]                   xing_q;
  logic                                   bank_q;
  logic                                   misaligned_q;
  logic                                   input_error_q;
  logic                                   cmd_error_q;
  logic                                   playback_q;
  logic [NUM_LANES-1:0][ LANE_MODE_W-1:0] mode_q;
  logic [NUM_LANES-1:0][LANE_CONST_W-1:0] const_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q        <= '0;
      xing_q        <= '0;
      bank_q        <= 1'b0;
      misaligned_q  <= 1'b0;
      input_error_q <= 1'b0;
      cmd_error_q   <= 1'b0;
      playback_q    <= 1'b0;
      mode_q        <= '0;
    end else if (start_accept) begin
      slot_q        <= frame.slot;
      xing_q        <= frame.xing_num;
      bank_q        <= frame.bank;
      misaligned_q  <= frame.misaligned;
      input_error_q <= frame.input_error;
      cmd_error_q   <= frame.cmd_error;
      playback_q    <= frame.playback;
      mode_q        <= cfg.lane_mode;
    end
  end

  logic start_clk;

  btp_clock_gate u_start_gate (
      .clk      (clk),
      .enable   (start_accept),
      .gated_clk(start_clk)
  );

  always_ff @(posedge start_clk) begin
    const_q <= cfg.lane_const;
  end

  // ---------------------------------------------------------------------------
  // Raw slot take
  // ---------------------------------------------------------------------------
  // Framed lanes take the ready slots in lane order, using the modes captured
  // for this frame.
  localparam int unsigned LANE_SEL_W = $clog2(NUM_LANES);

  logic [   NUM_LANES-1:0]                 raw_lane;
  logic [   NUM_LANES-1:0][LANE_SEL_W-1:0] lane_rank;
  logic [SLOT_COUNT_W-1:0]                 raw_lanes;
  logic [SLOT_COUNT_W-1:0]                 take_count;
  logic [   NUM_LANES-1:0]                 slot_valid;
  logic [   NUM_LANES-1:0]                 slot_first;
  logic [   NUM_LANES-1:0]                 slot_last;

  always_comb begin
    raw_lanes = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      raw_lane[lane]  = (cfg.lane_mode[lane] == LANE_FILTERED)
                     || (cfg.lane_mode[lane] == LANE_RAW_ONLY);
      lane_rank[lane] = LANE_SEL_W'(raw_lanes);
      raw_lanes = raw_lanes + SLOT_COUNT_W'(raw_lane[lane]);
    end
  end

  assign take_count = (slots.ready_count < raw_lanes) ? slots.ready_count : raw_lanes;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slot_valid[lane] = raw_lane[lane] && (SLOT_COUNT_W'(lane_rank[lane]) < take_count);
      slot_first[lane] = slot_valid[lane] && slots.first[lane_rank[lane]];
      slot_last[lane]  = slot_valid[lane] && slots.last[lane_rank[lane]];
    end
  end

  assign slots.take       = start_accept;
  assign slots.take_count = start_accept ? take_count : '0;

  logic [NUM_LANES-1:0]                 raw_valid_q;
  logic [NUM_LANES-1:0]                 raw_first_q;
  logic [NUM_LANES-1:0]                 raw_last_q;
  logic                                 overflow_q;
  logic                                 frozen_q;
  logic [NUM_LANES-1:0][RAW_SLOT_W-1:0] raw_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_q <= '0;
      raw_first_q <= '0;
      raw_last_q  <= '0;
      overflow_q  <= 1'b0;
      frozen_q    <= 1'b0;
    end else if (start_accept) begin
      raw_valid_q <= slot_valid;
      raw_first_q <= slot_first;
      raw_last_q  <= slot_last;
      overflow_q  <= slots.overflow;
      frozen_q    <= frame.frozen;
    end
  end

  // A lane's slot register loads only with a slot. Without one its stale
  // contents are masked by the valid bit instead of being cleared.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_slot
    logic                  slot_clk;
    logic [RAW_SLOT_W-1:0] data_q;

    btp_clock_gate u_gate (
        .clk      (clk),
        .enable   (start_accept && slot_valid[lane]),
        .gated_clk(slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      data_q <= slots.data[lane_rank[lane]];
    end

    assign raw_slot_q[lane] = data_q;
  end

  // ---------------------------------------------------------------------------
  // Energy store
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][ENERGY_W-1:0] read_energy;
  logic                                  read_saturated;
  logic                                  read_warmup;

  btp_energy_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .energies      (energies),
      .read_slot     (slot_q),
      .read_energy   (read_energy),
      .read_saturated(read_saturated),
      .read_warmup   (read_warmup)
  );

  // ---------------------------------------------------------------------------
  // Shared beat, energies at their frame positions (read stage)
  // ---------------------------------------------------------------------------
  logic         [ENERGY_FIELD_W-1:0] energy_field;
  frame_beats_t                      field_frame;
  logic         [    LANE_WIDTH-1:0] field_beat;
  logic         [    LANE_WIDTH-1:0] energy_mask;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_field
    assign energy_field[ENERGY_FIELD_W-1-ENERGY_W*channel-:ENERGY_W] = read_energy[channel];
  end

  assign field_frame = {HEADER_W'(0), energy_field, RAW_SLOT_W'(0), CRC_W'(0)};
  assign field_beat  = field_frame[LAST_FRAME_BEAT-read_beat_q];
  assign energy_mask = ENERGY_MASK[LAST_FRAME_BEAT-read_beat_q];

  // ---------------------------------------------------------------------------
  // Beat and output stage control
  // ---------------------------------------------------------------------------
  logic beat_valid_q;
  logic beat_first_q;
  logic beat_last_q;
  logic out_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      out_valid_q  <= 1'b0;
      frame_start  <= 1'b0;
    end else begin
      beat_valid_q <= read_valid_q;
      beat_first_q <= read_valid_q && read_first;
      beat_last_q  <= read_valid_q && read_last;
      out_valid_q  <= beat_valid_q;
      frame_start  <= beat_valid_q && beat_first_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    header_t                       header;
    frame_beats_t                  raw_frame;
    logic         [LANE_WIDTH-1:0] raw_beat;

    assign raw_frame = {
      HEADER_W'(0),
      ENERGY_FIELD_W'(0),
      raw_valid_q[lane] ? raw_slot_q[lane] : RAW_SLOT_W'(0),
      CRC_W'(0)
    };
    assign raw_beat = raw_frame[LAST_FRAME_BEAT-read_beat_q];

    always_comb begin
      header             = '0;
      header.xing        = xing_q;
      header.mode        = mode_q[lane];
      header.lane        = LANE_NUM_W'(lane);
      header.raw_valid   = raw_valid_q[lane];
      header.raw_first   = raw_first_q[lane];
      header.raw_last    = raw_last_q[lane];
      header.overflow    = overflow_q;
      header.frozen      = frozen_q;
      header.playback    = playback_q;
      header.bank        = bank_q;
      header.warmup      = read_warmup;
      header.saturated   = read_saturated;
      header.misaligned  = misaligned_q;
      header.input_error = input_error_q;
      header.cmd_error   = cmd_error_q;
    end

    btp_lane_tx u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .mode       (mode_q[lane]),
        .lane_const (const_q[lane]),
        .header     (header),
        .field_beat (field_beat),
        .energy_mask(energy_mask),
        .raw_beat   (raw_beat),
        .read_valid (read_valid_q),
        .read_first (read_first),
        .beat_valid (beat_valid_q),
        .beat_first (beat_first_q),
        .beat_last  (beat_last_q),
        .out_valid  (out_valid_q),
        .lane_data  (lane_data[lane*LANE_WIDTH+:LANE_WIDTH])
    );
  end

endmodule
