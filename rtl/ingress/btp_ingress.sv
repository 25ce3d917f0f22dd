// =============================================================================
// btp_ingress.sv : input register, conditioning and delay line
// =============================================================================

module btp_ingress (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                [btp_pkg::BEAT_W-1:0] adc_data,
    input logic                                      adc_valid,
          btp_timing_if.unit                         timing,
          btp_cfg_if.ingress                         cfg,
          btp_sample_if.source                       samples,
          btp_raw_if.source                          raw,
          btp_play_if.ingress                        play,
          btp_mem_if.slave                           test_access
);
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_SEL_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned LINE_DEPTH = DELAY_XINGS * BEATS;
  localparam int unsigned LINE_ADDR_W = (LINE_DEPTH > 1) ? $clog2(LINE_DEPTH) : 1;

  typedef struct packed {
    logic                sat;
    logic [SAMPLE_W-1:0] value;
  } half_t;

  typedef half_t [HALVES-1:0] entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // The delay-line address is {crossing pointer, beat}, which only packs
  // densely when the beat count is a power of two.
  if (DELAY_W + BEAT_SEL_W != LINE_ADDR_W) begin : g_bad_beats
    $error("btp_ingress: BEATS must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Port side (x = k)
  // ---------------------------------------------------------------------------
  // The input register loads one cycle before timing.phase shows the beat, so
  // the slice enables come from the timer's next phase and the next mask.
  logic                                    port_beat_valid;
  logic                                    port_xing_start;
  logic [ BEAT_SEL_W-1:0]                  port_beat_sel;
  logic [      BEATS-1:0][CH_PER_BEAT-1:0] mask_next_by_beat;
  logic [CH_PER_BEAT-1:0]                  port_enable;
  logic                                    port_played;
  logic [TEST_XING_W-1:0]                  port_xing;
  logic                                    play_beat;

  assign port_beat_valid = rst_n && timing.next_locked && (timing.next_phase < PHASE_W'(BEATS));
  assign port_xing_start = rst_n && timing.next_locked && (timing.next_phase == '0);
  assign port_beat_sel = timing.next_phase[BEAT_SEL_W-1:0];
  assign play_beat = port_beat_valid && port_played;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_mask_beat
    assign mask_next_by_beat[beat] = cfg.mask_next[beat*CH_PER_BEAT+:CH_PER_BEAT];
  end

  assign port_enable = port_beat_valid ? ~mask_next_by_beat[port_beat_sel] : '0;

  // ---------------------------------------------------------------------------
  // Playback
  // ---------------------------------------------------------------------------
  btp_playback u_playback (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_xing_start(port_xing_start),
      .port_played    (port_played),
      .port_xing      (port_xing),
      .play           (play)
  );

  // Only the words that hold bits of an enabled channel are read
  logic [TEST_WORDS-1:0] read_words;
  logic [    BEAT_W-1:0] memory_data;

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_read_word
    localparam int unsigned FIRST_POS = (word * APB_DATA_W) / CH_BEAT_W;
    localparam int unsigned LAST_POS = (word * APB_DATA_W + APB_DATA_W - 1) / CH_BEAT_W;

    assign read_words[word] = play_beat && (|port_enable[LAST_POS:FIRST_POS]);
  end

  btp_test_memory u_test_memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_words(read_words),
      .read_xing (port_xing),
      .read_beat (timing.next_phase[BEAT_IDX_W-1:0]),
      .read_data (memory_data),
      .access    (test_access)
  );

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // Each slice loads only for an enabled channel of an ADC beat, so the slices
  // of masked channels and of played beats hold still.
  logic [BEAT_W-1:0] input_data_q;
  logic              input_valid_q;
  logic              memory_beat_q;
  logic [BEAT_W-1:0] beat_data;

  for (genvar pos = 0; pos < CH_PER_BEAT; pos++) begin : g_input
    logic                 slice_clk;
    logic [CH_BEAT_W-1:0] slice_q;

    btp_clock_gate u_slice_gate (
        .clk      (clk),
        .enable   (port_enable[pos] && adc_valid && !port_played),
        .gated_clk(slice_clk)
    );

    always_ff @(posedge slice_clk) begin
      slice_q <= adc_data[pos*CH_BEAT_W+:CH_BEAT_W];
    end

    assign input_data_q[pos*CH_BEAT_W+:CH_BEAT_W] = slice_q;
  end

  assign beat_data = memory_beat_q ? memory_data : input_data_q;

  // ---------------------------------------------------------------------------
  // Beat decode and configuration select (x = k + 1)
  // ---------------------------------------------------------------------------
  logic                                                      beat_valid;
  logic   [ BEAT_IDX_W-1:0]                                  beat_index;
  logic   [ BEAT_SEL_W-1:0]                                  beat_sel;
  logic   [      BEATS-1:0][CH_PER_BEAT-1:0]                 mask_by_beat;
  logic   [      BEATS-1:0][CH_PER_BEAT-1:0][PEDESTAL_W-1:0] pedestal_by_beat;
  logic   [      BEATS-1:0][CH_PER_BEAT-1:0]                 phase_sel_by_beat;
  logic   [      BEATS-1:0][CH_PER_BEAT-1:0][   DELAY_W-1:0] delay_by_beat;
  logic   [CH_PER_BEAT-1:0]                                  enable;
  entry_t [CH_PER_BEAT-1:0]                                  conditioned;

  assign beat_valid = timing.locked && (timing.phase < PHASE_W'(BEATS));
  assign beat_index = timing.phase[BEAT_IDX_W-1:0];
  assign beat_sel   = beat_index[BEAT_SEL_W-1:0];

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_cfg_beat
    for (genvar pos = 0; pos < CH_PER_BEAT; pos++) begin : g_cfg_pos
      localparam int unsigned CHANNEL = beat * CH_PER_BEAT + pos;

      assign mask_by_beat[beat][pos]      = cfg.mask[CHANNEL];
      assign pedestal_by_beat[beat][pos]  = cfg.pedestal[CHANNEL];
      assign phase_sel_by_beat[beat][pos] = cfg.phase_sel[CHANNEL];
      assign delay_by_beat[beat][pos]     = cfg.delay[CHANNEL];
    end
  end

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic                   stage2_valid_q;
  logic [ BEAT_IDX_W-1:0] stage2_beat_q;
  logic [CH_PER_BEAT-1:0] stage2_enable_q;
  logic                   stage3_valid_q;
  logic [ BEAT_IDX_W-1:0] stage3_beat_q;
  logic [CH_PER_BEAT-1:0] stage3_enable_q;
  logic                   output_valid_q;
  logic [ BEAT_IDX_W-1:0] output_beat_q;
  logic [CH_PER_BEAT-1:0] output_enable_q;
  logic [    DELAY_W-1:0] pointer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid_q   <= 1'b0;
      memory_beat_q   <= 1'b0;
      stage2_valid_q  <= 1'b0;
      stage2_beat_q   <= '0;
      stage2_enable_q <= '0;
      stage3_valid_q  <= 1'b0;
      stage3_beat_q   <= '0;
      stage3_enable_q <= '0;
      output_valid_q  <= 1'b0;
      output_beat_q   <= '0;
      output_enable_q <= '0;
      pointer_q       <= '0;
    end else begin
      input_valid_q   <= adc_valid;
      memory_beat_q   <= play_beat;

      stage2_valid_q  <= beat_valid;
      stage2_enable_q <= enable;
      if (beat_valid) begin
        stage2_beat_q <= beat_index;
      end

      stage3_valid_q  <= stage2_valid_q;
      stage3_enable_q <= stage2_enable_q;
      if (stage2_valid_q) begin
        stage3_beat_q <= stage2_beat_q;
      end

      output_valid_q  <= stage3_valid_q;
      output_enable_q <= stage3_enable_q;
      if (stage3_valid_q) begin
        output_beat_q <= stage3_beat_q;
      end

      // The pointer steps while beat 0 is in the input register, before its
      // write, so every beat of a crossing uses one pointer value.
      if (timing.locked && (timing.phase == '0)) begin
        pointer_q <= pointer_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel positions
  // ---------------------------------------------------------------------------
  for (genvar pos = 0; pos < CH_PER_BEAT; pos++) begin : g_pos
    logic   [  CH_BEAT_W-1:0] channel_raw;
    logic                     load_raw;
    logic   [ PEDESTAL_W-1:0] pedestal;
    logic                     phase_sel;

    logic                     stage2_clk;
    entry_t                   stage2_entry_q;
    logic   [    DELAY_W-1:0] stage2_delay_q;
    logic                     stage3_clk;
    logic   [    DELAY_W-1:0] stage3_pointer_q;
    logic   [ BEAT_SEL_W-1:0] stage3_line_beat_q;
    logic                     output_clk;
    entry_t                   output_entry_q;

    logic   [LINE_ADDR_W-1:0] write_addr;
    logic   [LINE_ADDR_W-1:0] read_addr;
    logic   [    ENTRY_W-1:0] read_data;

    // Operand select
    assign enable[pos] = beat_valid && !mask_by_beat[beat_sel][pos];
    assign load_raw = enable[pos] && (input_valid_q || memory_beat_q);
    assign phase_sel = phase_sel_by_beat[beat_sel][pos];

    // Masked positions and missing beats feed zeros, so the subtractors of a
    // masked position hold still while played beats pass the mux.
    assign channel_raw = load_raw ? beat_data[pos*CH_BEAT_W+:CH_BEAT_W] : '0;
    assign pedestal = enable[pos] ? pedestal_by_beat[beat_sel][pos] : '0;

    assign raw.data[pos*CH_BEAT_W+:CH_BEAT_W] = channel_raw;

    // Pedestal, flags, select
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      localparam int unsigned EVEN = 2 * half;
      localparam int unsigned ODD = EVEN + 1;

      logic [ADC_W-1:0] even;
      logic [ADC_W-1:0] odd;
      logic [ADC_W-1:0] kept;

      assign even = channel_raw[EVEN*ADC_W+:ADC_W];
      assign odd = channel_raw[ODD*ADC_W+:ADC_W];
      assign kept = phase_sel ? odd : even;

      assign conditioned[pos][half].value = {1'b0, kept} - {1'b0, pedestal};
      assign conditioned[pos][half].sat = (kept == ADC_W'(ADC_MAX));
    end

    // Conditioned stage (x = k + 2)
    btp_clock_gate u_stage2_gate (
        .clk      (clk),
        .enable   (enable[pos]),
        .gated_clk(stage2_clk)
    );

    always_ff @(posedge stage2_clk) begin
      stage2_entry_q <= conditioned[pos];
      stage2_delay_q <= delay_by_beat[beat_sel][pos];
    end

    // Delay line
    assign write_addr = {pointer_q, stage2_beat_q[BEAT_SEL_W-1:0]};
    assign read_addr  = {stage3_pointer_q, stage3_line_beat_q};

    // The row gates of the line sit behind a gate of their own, so that they
    // see no clock edge in the cycles of masked channels and missing beats.
    logic line_clk;

    btp_clock_gate u_line_gate (
        .clk      (clk),
        .enable   (stage2_enable_q[pos]),
        .gated_clk(line_clk)
    );

    btp_regfile #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_line (
        .clk       (line_clk),
        .write_en  (stage2_enable_q[pos]),
        .write_addr(write_addr),
        .write_data(ENTRY_W'(stage2_entry_q)),
        .read_addr (read_addr),
        .read_data (read_data)
    );

    // Read pointer (x = k + 3)
    btp_clock_gate u_stage3_gate (
        .clk      (clk),
        .enable   (stage2_enable_q[pos]),
        .gated_clk(stage3_clk)
    );

    // The read row is held per position, so the line's read mux holds still
    // through the beats of masked channels.
    always_ff @(posedge stage3_clk) begin
      stage3_pointer_q   <= pointer_q - stage2_delay_q;
      stage3_line_beat_q <= stage2_beat_q[BEAT_SEL_W-1:0];
    end

    // Output stage (x = k + 4)
    btp_clock_gate u_output_gate (
        .clk      (clk),
        .enable   (stage3_enable_q[pos]),
        .gated_clk(output_clk)
    );

    always_ff @(posedge output_clk) begin
      output_entry_q <= entry_t'(read_data);
    end

    for (genvar half = 0; half < HALVES; half++) begin : g_out_half
      assign samples.sample[pos][half] = output_enable_q[pos] ? output_entry_q[half].value : '0;
      assign samples.sat[pos][half]    = output_enable_q[pos] && output_entry_q[half].sat;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample interface
  // ---------------------------------------------------------------------------
  assign samples.valid    = output_valid_q;
  assign samples.beat     = output_beat_q;
  assign samples.ch_valid = output_enable_q;

  // ---------------------------------------------------------------------------
  // Raw beat for the history (x = k + 1)
  // ---------------------------------------------------------------------------
  assign raw.valid        = beat_valid;
  assign raw.beat         = beat_index;
  assign raw.enabled      = |enable;

endmodule
