// =============================================================================
// btp_cover.sv : test-plan cover points seen at the top ports
// =============================================================================

module btp_cover
  import btp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            presetn,
    input logic [              BEAT_W-1:0] adc_data,
    input logic                            adc_valid,
    input logic                            adc_strobe,
    input logic                            cmd_bcr,
    input logic                            cmd_l1a,
    input logic                            cmd_test_pulse,
    input logic                            cmd_resync,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic [                    19:0] paddr,
    input logic [                    31:0] pwdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic [NUM_LANES*LANE_WIDTH-1:0] lane_data,
    input logic                            frame_start
);

  // ---------------------------------------------------------------------------
  // Register addresses and fields
  // ---------------------------------------------------------------------------
  localparam logic [19:0] ADDR_BANK_SWAP = 20'h00014;
  localparam logic [19:0] ADDR_ORBIT_LEN = 20'h00020;
  localparam logic [19:0] ADDR_BCR_OFFSET = 20'h00024;
  localparam logic [19:0] ADDR_MASK0 = 20'h00030;
  localparam logic [19:0] ADDR_MASK1 = 20'h00034;
  localparam logic [19:0] ADDR_LANE_MODE = 20'h00040;
  localparam logic [19:0] ADDR_READOUT_CFG = 20'h000C0;
  localparam logic [19:0] ADDR_FREEZE_CFG = 20'h000C4;
  localparam logic [19:0] ADDR_FREEZE_CMD = 20'h000C8;
  localparam logic [19:0] ADDR_PLAYBACK_CFG = 20'h000E0;
  localparam logic [19:0] ADDR_PLAYBACK_CMD = 20'h000E4;
  localparam logic [19:0] ADDR_TEST_MEM = 20'h80000;
  localparam logic [19:0] ADDR_TEST_END = 20'hA0000;
  localparam logic [19:0] ADDR_SPY_MEM = 20'hC0000;
  localparam logic [19:0] ADDR_SPY_END = 20'hD0000;

  localparam int unsigned XING_MAX = (1 << XING_W) - 1;
  localparam int unsigned RECENT_FRAME_CYCLES = 2 * PHASES;

  localparam int unsigned HDR_RAW_VALID = 15;
  localparam int unsigned HDR_RAW_FIRST = 14;
  localparam int unsigned HDR_RAW_LAST = 13;
  localparam int unsigned HDR_PLAYBACK = 10;
  localparam int unsigned HDR_SATURATED = 7;

  localparam logic [LANE_MODE_W-1:0] MODE_FILTERED = 2'd0;
  localparam logic [LANE_MODE_W-1:0] MODE_RAW_ONLY = 2'd1;

  // ---------------------------------------------------------------------------
  // APB transfers
  // ---------------------------------------------------------------------------
  logic apb_setup;
  logic apb_done;
  logic apb_write;

  assign apb_setup = psel && !penable;
  assign apb_done  = psel && penable && pready;
  assign apb_write = apb_done && pwrite && !pslverr;

  // ---------------------------------------------------------------------------
  // Register shadows
  // ---------------------------------------------------------------------------
  logic [NUM_LANES*LANE_MODE_W-1:0] lane_mode_q;
  logic [           LOOKBACK_W-1:0] lookback_q;
  logic [           NSAMPLES_W-1:0] nsamples_q;
  logic                             freeze_raw_on_accept_q;
  logic                             freeze_spy_on_accept_q;
  logic [                     63:0] mask_q;
  logic [               XING_W-1:0] orbit_len_q;
  logic [               XING_W-1:0] bcr_offset_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      lane_mode_q            <= '0;
      lookback_q             <= '0;
      nsamples_q             <= NSAMPLES_W'(NSAMPLES_MAX);
      freeze_raw_on_accept_q <= 1'b0;
      freeze_spy_on_accept_q <= 1'b0;
      mask_q                 <= '1;
      orbit_len_q            <= XING_W'(ORBIT_DEFAULT);
      bcr_offset_q           <= '0;
    end else if (apb_write) begin
      case (paddr)
        ADDR_LANE_MODE: lane_mode_q <= pwdata[NUM_LANES*LANE_MODE_W-1:0];
        ADDR_READOUT_CFG: begin
          lookback_q <= pwdata[LOOKBACK_W-1:0];
          nsamples_q <= pwdata[8+:NSAMPLES_W];
        end
        ADDR_FREEZE_CFG: begin
          freeze_raw_on_accept_q <= pwdata[0];
          freeze_spy_on_accept_q <= pwdata[1];
        end
        ADDR_MASK0: mask_q[31:0] <= pwdata[31:0];
        ADDR_MASK1: mask_q[63:32] <= pwdata;
        ADDR_ORBIT_LEN: orbit_len_q <= pwdata[XING_W-1:0];
        ADDR_BCR_OFFSET: bcr_offset_q <= pwdata[XING_W-1:0];
        default: ;
      endcase
    end
  end

  // Lane modes of a frame are the ones held three cycles before frame_start
  logic [NUM_LANES*LANE_MODE_W-1:0] mode_history_q[3];

  always_ff @(posedge clk) begin
    mode_history_q[0] <= lane_mode_q;
    mode_history_q[1] <= mode_history_q[0];
    mode_history_q[2] <= mode_history_q[1];
  end

  function automatic logic [LANE_MODE_W-1:0] frame_mode(int unsigned lane);
    return mode_history_q[2][lane*LANE_MODE_W+:LANE_MODE_W];
  endfunction

  function automatic logic [HEADER_W-1:0] lane_header(int unsigned lane);
    return lane_data[lane*LANE_WIDTH+LANE_WIDTH-1-:HEADER_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing timer, as the specification defines it
  // ---------------------------------------------------------------------------
  logic               locked_q;
  logic [PHASE_W-1:0] phase_q;
  logic               resync_pending_q;
  logic [ XING_W-1:0] xing_q;
  logic               timer_lock;
  logic               timer_relock;
  logic               timer_on;
  logic [PHASE_W-1:0] phase;
  logic               single_command;
  logic               bcr_ok;
  logic               l1a_ok;
  logic               test_pulse_ok;
  logic               resync_ok;
  logic [ XING_W-1:0] xing_expected;
  logic               misaligned_bcr;

  assign timer_lock = rst_n && !locked_q && adc_strobe;
  assign timer_relock = rst_n && locked_q && resync_pending_q && adc_strobe && phase_q != '0;
  assign timer_on = rst_n && (locked_q || adc_strobe);
  assign phase = (timer_lock || timer_relock) ? '0 : phase_q;
  assign single_command = $onehot({cmd_bcr, cmd_l1a, cmd_test_pulse, cmd_resync});
  assign bcr_ok = timer_on && single_command && cmd_bcr && phase == '0;
  assign l1a_ok = timer_on && single_command && cmd_l1a && phase == '0;
  assign test_pulse_ok = timer_on && single_command && cmd_test_pulse && phase == '0;
  assign resync_ok = locked_q && rst_n && single_command && cmd_resync;
  assign xing_expected  = (xing_q == orbit_len_q - 1'b1 || xing_q == XING_W'(XING_MAX)) ? '0 :
      xing_q + 1'b1;
  assign misaligned_bcr = bcr_ok && !timer_lock && xing_expected != bcr_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q         <= 1'b0;
      phase_q          <= '0;
      resync_pending_q <= 1'b0;
      xing_q           <= '0;
    end else begin
      if (timer_on) phase_q <= (phase == PHASE_W'(PHASES - 1)) ? '0 : phase + 1'b1;
      if (timer_lock) locked_q <= 1'b1;

      if (resync_ok) resync_pending_q <= 1'b1;
      else if (resync_pending_q && adc_strobe) resync_pending_q <= 1'b0;

      if (timer_lock) xing_q <= bcr_ok ? bcr_offset_q : '0;
      else if (timer_on && phase == '0) xing_q <= bcr_ok ? bcr_offset_q : xing_expected;
    end
  end

  // ---------------------------------------------------------------------------
  // Derandomizer occupancy, from accepts and the event flags of the headers
  // ---------------------------------------------------------------------------
  int unsigned events_q;
  logic        in_flight_q;
  logic        accept_full;
  int unsigned events_done;
  logic        in_flight_next;

  assign accept_full = l1a_ok && events_q >= EVENTS;

  always_comb begin
    events_done    = 0;
    in_flight_next = in_flight_q;
    if (frame_start) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        logic [HEADER_W-1:0] header;
        header = lane_header(lane);
        if (frame_mode(lane) != MODE_FILTERED && frame_mode(lane) != MODE_RAW_ONLY) continue;
        if (!header[HDR_RAW_VALID]) continue;
        if (header[HDR_RAW_FIRST]) in_flight_next = 1'b1;
        if (header[HDR_RAW_LAST]) begin
          in_flight_next = 1'b0;
          events_done++;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q    <= 0;
      in_flight_q <= 1'b0;
    end else if (resync_ok) begin
      events_q    <= in_flight_next ? 1 : 0;
      in_flight_q <= in_flight_next;
    end else begin
      events_q    <= events_q - (events_done > events_q ? events_q : events_done) +
          ((l1a_ok && !accept_full) ? 1 : 0);
      in_flight_q <= in_flight_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Frames of lane 0 and their energies
  // ---------------------------------------------------------------------------
  logic        [ FRAME_W-1:0] frame_q;
  int unsigned                beat_q;
  logic                       frame_filtered_q;
  logic                       frame_done;
  logic        [ENERGY_W-1:0] energy_last_q    [NUM_CHANNELS];
  logic        [  XING_W-1:0] xing_last_q;
  logic                       energy_known_q;
  logic                       adjacent_pulses;

  assign frame_done = beat_q == PHASES - 1 && frame_filtered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q           <= PHASES;
      frame_filtered_q <= 1'b0;
    end else if (frame_start) begin
      frame_q[FRAME_W-1-:LANE_WIDTH] <= lane_data[LANE_WIDTH-1:0];
      beat_q                         <= 0;
      frame_filtered_q               <= frame_mode(0) == MODE_FILTERED;
    end else if (beat_q < PHASES - 1) begin
      frame_q[FRAME_W-1-LANE_WIDTH*(beat_q+1)-:LANE_WIDTH] <= lane_data[LANE_WIDTH-1:0];
      beat_q <= beat_q + 1;
    end else begin
      beat_q <= PHASES;
    end
  end

  function automatic logic [ENERGY_W-1:0] frame_energy(int unsigned channel);
    return frame_q[FRAME_W-1-HEADER_W-ENERGY_W*channel-:ENERGY_W];
  endfunction

  always_comb begin
    adjacent_pulses = 1'b0;
    if (frame_done && energy_known_q && frame_q[FRAME_W-1-:XING_W] == xing_last_q + 1'b1) begin
      for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (frame_energy(channel) != '0 && energy_last_q[channel] != '0) adjacent_pulses = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_known_q <= 1'b0;
    end else if (beat_q == PHASES - 1) begin
      energy_known_q <= frame_filtered_q;
      xing_last_q    <= frame_q[FRAME_W-1-:XING_W];
      for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
        energy_last_q[channel] <= frame_energy(channel);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flags of the framed lanes
  // ---------------------------------------------------------------------------
  logic any_framed;
  logic saturated_frame;
  logic playback_frame;

  always_comb begin
    any_framed      = 1'b0;
    saturated_frame = 1'b0;
    playback_frame  = 1'b0;
    if (frame_start) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        logic [HEADER_W-1:0] header;
        header = lane_header(lane);
        if (frame_mode(lane) != MODE_FILTERED && frame_mode(lane) != MODE_RAW_ONLY) continue;
        any_framed = 1'b1;
        if (header[HDR_SATURATED]) saturated_frame = 1'b1;
        if (header[HDR_PLAYBACK]) playback_frame = 1'b1;
      end
    end
  end

  // Playback start, by test pulse or by software
  typedef enum logic [1:0] {
    START_NONE,
    START_TEST_PULSE,
    START_SOFTWARE
  } start_e;

  start_e start_q;
  logic   playing_q;
  logic   playback_start_write;
  logic   playback_stop_write;

  assign playback_start_write = apb_write && paddr == ADDR_PLAYBACK_CMD && pwdata[1];
  assign playback_stop_write  = apb_write && paddr == ADDR_PLAYBACK_CMD && pwdata[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q   <= START_NONE;
      playing_q <= 1'b0;
    end else begin
      if (test_pulse_ok) start_q <= START_TEST_PULSE;
      else if (playback_start_write) start_q <= START_SOFTWARE;
      if (frame_start && any_framed) playing_q <= playback_frame;
    end
  end

  // ---------------------------------------------------------------------------
  // Resets and traffic
  // ---------------------------------------------------------------------------
  logic        rst_n_q;
  logic        presetn_q;
  int unsigned since_frame_q;
  logic        traffic;

  always_ff @(posedge clk) begin
    rst_n_q   <= rst_n;
    presetn_q <= presetn;
    if (frame_start) since_frame_q <= 0;
    else if (since_frame_q < RECENT_FRAME_CYCLES) since_frame_q <= since_frame_q + 1;
  end

  assign traffic = since_frame_q < RECENT_FRAME_CYCLES;

  // ---------------------------------------------------------------------------
  // Memory transfers cut by the APB reset
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MEMORY_NONE,
    MEMORY_LUT,
    MEMORY_TEST,
    MEMORY_RAW,
    MEMORY_SPY
  } memory_e;

  memory_e cut_memory_q;
  logic    cut_write_q;
  logic    access_after_cut;

  function automatic memory_e memory_of(logic [19:0] address);
    if (address[19:18] == 2'b01) return MEMORY_LUT;
    if (address >= ADDR_TEST_MEM && address < ADDR_TEST_END) return MEMORY_TEST;
    if (address[19:17] == 3'b101) return MEMORY_RAW;
    if (address[19:16] == 4'hC) return MEMORY_SPY;
    return MEMORY_NONE;
  endfunction

  always_ff @(posedge clk) begin
    if (presetn_q && !presetn) begin
      cut_memory_q <= (psel && penable) ? memory_of(paddr) : MEMORY_NONE;
      cut_write_q  <= pwrite;
    end
  end

  assign access_after_cut = !presetn_q && presetn && apb_setup && cut_memory_q != MEMORY_NONE &&
      memory_of(paddr) == cut_memory_q;

  // ---------------------------------------------------------------------------
  // Saturated input
  // ---------------------------------------------------------------------------
  logic flat_top_beat;

  always_comb begin
    flat_top_beat = 1'b0;
    if (adc_valid) begin
      for (int unsigned channel = 0; channel < CH_PER_BEAT; channel++) begin
        if (adc_data[channel*CH_BEAT_W+:CH_BEAT_W] == {SAMPLES_PER_CH{ADC_W'(ADC_MAX)}})
          flat_top_beat = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover groups
  // ---------------------------------------------------------------------------
  int unsigned sample_lane;
  int unsigned sample_mode;
  int unsigned sample_phase;

  covergroup cg_lane_mode;
    cp_lane: coverpoint sample_lane {bins lane[] = {[0 : NUM_LANES - 1]};}
    cp_mode: coverpoint sample_mode {bins mode[] = {[0 : 3]};}
    x_lane_mode: cross cp_lane, cp_mode;
  endgroup

  covergroup cg_swap_phase;
    cp_phase: coverpoint sample_phase {bins phase[] = {[0 : PHASES - 1]};}
  endgroup

  covergroup cg_resync_phase;
    cp_phase: coverpoint sample_phase {bins phase[] = {[0 : PHASES - 1]};}
  endgroup

  covergroup cg_accept;
    cp_lookback: coverpoint lookback_q {bins zero = {0}; bins max = {LOOKBACK_MAX};}
    cp_nsamples: coverpoint nsamples_q {
      bins two = {2}; bins four = {4}; bins five = {5}; bins eight = {8};
    }
  endgroup

  cg_lane_mode    lane_mode_cover = new;
  cg_swap_phase   swap_phase_cover = new;
  cg_resync_phase resync_phase_cover = new;
  cg_accept       accept_cover = new;

  always @(posedge clk) begin
    if (rst_n && frame_start) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        sample_lane = lane;
        sample_mode = 32'(frame_mode(lane));
        lane_mode_cover.sample();
      end
    end
    if (apb_write && paddr == ADDR_BANK_SWAP && pwdata[0] && timer_on) begin
      sample_phase = 32'(phase);
      swap_phase_cover.sample();
    end
    if (resync_ok) begin
      sample_phase = 32'(phase);
      resync_phase_cover.sample();
    end
    if (l1a_ok) accept_cover.sample();
  end

  // ---------------------------------------------------------------------------
  // Cover properties
  // ---------------------------------------------------------------------------
  logic mode_write;
  logic raw_trigger;
  // ---------------------------------------------------------------------------
  // Playback requests that meet
  // ---------------------------------------------------------------------------
  // Ages count the cycles since the request, from 1 in the cycle after it, and
  // are 0 when there was none. ARMED is followed from the writes and pulses
  // only, without the refusal of a pulse during a run.
  localparam int unsigned AGE_MAX = 2 * PHASES;

  logic        armed_q;
  int unsigned pulse_age_q;
  int unsigned start_age_q;
  int unsigned cfg_age_q;
  logic        setup_q;
  logic        pulse_armed;
  logic        cfg_write;
  logic        command_in_reset;
  logic        test_first;
  logic        test_first_after_pulse;
  logic        test_access_after_pulse_q;
  logic        test_write_after_pulse_q;

  assign pulse_armed = test_pulse_ok && armed_q;
  assign cfg_write = apb_write && paddr == ADDR_PLAYBACK_CFG;
  assign command_in_reset = apb_done && pwrite && paddr == ADDR_PLAYBACK_CMD && !rst_n;
  assign test_first = psel && penable && setup_q && paddr >= ADDR_TEST_MEM &&
      paddr < ADDR_TEST_END;
  assign test_first_after_pulse = test_first && pulse_age_q == 1;

  function automatic int unsigned next_age(int unsigned age);
    return (age == 0 || age >= AGE_MAX) ? age : age + 1;
  endfunction

  always_ff @(posedge clk) begin
    setup_q <= apb_setup;
    if (!rst_n) begin
      armed_q                   <= 1'b0;
      pulse_age_q               <= 0;
      start_age_q               <= 0;
      cfg_age_q                 <= 0;
      test_access_after_pulse_q <= 1'b0;
      test_write_after_pulse_q  <= 1'b0;
    end else begin
      if (apb_write && paddr == ADDR_PLAYBACK_CMD && pwdata[2]) armed_q <= 1'b0;
      else if (apb_write && paddr == ADDR_PLAYBACK_CMD && pwdata[0]) armed_q <= 1'b1;
      else if (pulse_armed) armed_q <= 1'b0;
      pulse_age_q <= pulse_armed ? 1 : next_age(pulse_age_q);
      start_age_q <= playback_start_write ? 1 : next_age(start_age_q);
      cfg_age_q   <= cfg_write ? 1 : next_age(cfg_age_q);
      if (pulse_armed) begin
        test_access_after_pulse_q <= 1'b0;
        test_write_after_pulse_q  <= 1'b0;
      end else if (test_first_after_pulse) begin
        test_access_after_pulse_q <= 1'b1;
        test_write_after_pulse_q  <= pwrite;
      end
    end
  end

  logic raw_unfreeze;
  logic freeze_cfg_write;
  logic readout_cfg_write;

  // A configuration write applies to an accept in its own access cycle
  assign freeze_cfg_write = apb_write && paddr == ADDR_FREEZE_CFG;
  assign readout_cfg_write = apb_write && paddr == ADDR_READOUT_CFG;

  assign mode_write = apb_write && paddr == ADDR_LANE_MODE &&
      pwdata[NUM_LANES*LANE_MODE_W-1:0] != lane_mode_q;
  assign raw_trigger = (apb_write && paddr == ADDR_FREEZE_CMD && pwdata[0]) ||
      (l1a_ok && (freeze_cfg_write ? pwdata[0] : freeze_raw_on_accept_q));
  assign raw_unfreeze = apb_write && paddr == ADDR_FREEZE_CMD && pwdata[2];

  // ---------------------------------------------------------------------------
  // Spy history, from the freeze commands and accepts
  // ---------------------------------------------------------------------------
  // Recording is taken as stopped from the trigger on, which the ports show,
  // rather than from the crossing after it.
  logic        spy_recording_q;
  logic        spy_unfrozen_q;
  logic        spy_trigger;
  logic        spy_unfreeze;
  logic [63:0] mask_written;
  logic        mask_write;
  logic        mask_swap;
  logic        spy_read_ok;

  assign spy_trigger = (apb_write && paddr == ADDR_FREEZE_CMD && pwdata[1]) ||
      (l1a_ok && (freeze_cfg_write ? pwdata[1] : freeze_spy_on_accept_q));
  assign spy_unfreeze = apb_write && paddr == ADDR_FREEZE_CMD && pwdata[3];
  assign spy_read_ok = apb_done && !pwrite && !pslverr && paddr >= ADDR_SPY_MEM &&
      paddr < ADDR_SPY_END;

  always_comb begin
    mask_written = mask_q;
    mask_write   = 1'b0;
    if (apb_write && paddr == ADDR_MASK0) begin
      mask_written[31:0] = pwdata[31:0];
      mask_write         = 1'b1;
    end
    if (apb_write && paddr == ADDR_MASK1) begin
      mask_written[63:32] = pwdata;
      mask_write          = 1'b1;
    end
  end

  // Reserved bits of a small-build MASK0 write do not count
  assign mask_swap = mask_write && |(mask_written[NUM_CHANNELS-1:0] & ~mask_q[NUM_CHANNELS-1:0]) &&
      |(~mask_written[NUM_CHANNELS-1:0] & mask_q[NUM_CHANNELS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_recording_q <= 1'b1;
      spy_unfrozen_q  <= 1'b0;
    end else if (spy_unfreeze) begin
      spy_recording_q <= 1'b1;
      spy_unfrozen_q  <= 1'b1;
    end else if (spy_trigger) begin
      spy_recording_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Freeze and unfreeze edges of both histories, for the soak corners
  // ---------------------------------------------------------------------------
  // A freeze takes effect when the frozen status is set, T(a+1) + BEATS + 2
  // (raw) or T(a+1) + 26 (spy). A raw unfreeze sent with the derandomizer
  // empty takes effect at the first crossing start at or after its access
  // cycle, and a spy unfreeze when its status clears. A raw unfreeze that
  // waits for copies is not placed, because the ports do not show its end.
  // Re-locks are not followed, so a corner next to one may be misplaced.
  localparam int unsigned RAW_FREEZE_DONE = PHASES + BEATS + 2;
  localparam int unsigned SPY_FREEZE_DONE = PHASES + 26;
  localparam int unsigned SPY_RESUME_EARLY = 4;
  localparam int unsigned SPY_RESUME_DONE = 15;

  typedef enum logic [2:0] {
    HIST_RECORDING,
    HIST_STOPPING,
    HIST_FROZEN,
    HIST_RESUMING,
    HIST_WAITING
  } hist_e;

  hist_e       raw_hist_q;
  hist_e       spy_hist_q;
  int unsigned raw_countdown_q;
  int unsigned spy_countdown_q;
  logic        raw_read_busy;
  logic        spy_read_busy;
  logic        raw_freeze_now;
  logic        raw_unfreeze_now;
  logic        spy_freeze_now;
  logic        spy_unfreeze_now;
  logic        xing_start;
  logic        raw_read_at_freeze;
  logic        raw_read_at_unfreeze;
  logic        spy_read_at_freeze;
  logic        spy_read_at_unfreeze;

  assign xing_start = timer_on && phase == '0;
  assign raw_read_busy = psel && penable && !pwrite && memory_of(paddr) == MEMORY_RAW;
  assign spy_read_busy = psel && penable && !pwrite && memory_of(paddr) == MEMORY_SPY;
  assign raw_freeze_now = raw_hist_q == HIST_STOPPING && raw_countdown_q == 1;
  assign spy_freeze_now = spy_hist_q == HIST_STOPPING && spy_countdown_q == 1;
  assign raw_unfreeze_now = raw_hist_q == HIST_RESUMING && xing_start;
  assign spy_unfreeze_now = spy_hist_q == HIST_RESUMING && spy_countdown_q == 1;
  assign raw_read_at_freeze = rst_n && raw_freeze_now && raw_read_busy;
  assign raw_read_at_unfreeze = rst_n && raw_unfreeze_now && raw_read_busy;
  assign spy_read_at_freeze = rst_n && spy_freeze_now && spy_read_busy;
  assign spy_read_at_unfreeze = rst_n && spy_unfreeze_now && spy_read_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_hist_q      <= HIST_RECORDING;
      spy_hist_q      <= HIST_RECORDING;
      raw_countdown_q <= 0;
      spy_countdown_q <= 0;
    end else begin
      if (raw_countdown_q != 0) raw_countdown_q <= raw_countdown_q - 1;
      case (raw_hist_q)
        HIST_RECORDING: begin
          if (raw_trigger) begin
            raw_hist_q      <= HIST_STOPPING;
            raw_countdown_q <= RAW_FREEZE_DONE - 32'(phase);
          end
        end
        HIST_STOPPING: if (raw_freeze_now) raw_hist_q <= HIST_FROZEN;
        HIST_FROZEN: begin
          if (raw_unfreeze && events_q == 0) begin
            raw_hist_q <= xing_start ? HIST_RECORDING : HIST_RESUMING;
          end else if (raw_unfreeze) begin
            raw_hist_q <= HIST_WAITING;
          end
        end
        HIST_RESUMING: begin
          if (raw_unfreeze_now && raw_trigger) begin
            raw_hist_q      <= HIST_STOPPING;
            raw_countdown_q <= RAW_FREEZE_DONE;
          end else if (raw_unfreeze_now) begin
            raw_hist_q <= HIST_RECORDING;
          end
        end
        default: if (events_q == 0 && xing_start) raw_hist_q <= HIST_RECORDING;
      endcase

      if (spy_countdown_q != 0) spy_countdown_q <= spy_countdown_q - 1;
      case (spy_hist_q)
        HIST_RECORDING: begin
          if (spy_trigger) begin
            spy_hist_q      <= HIST_STOPPING;
            spy_countdown_q <= SPY_FREEZE_DONE - 32'(phase);
          end
        end
        HIST_STOPPING: if (spy_freeze_now) spy_hist_q <= HIST_FROZEN;
        HIST_FROZEN: begin
          if (spy_unfreeze) begin
            spy_hist_q      <= HIST_RESUMING;
            spy_countdown_q <= (phase <= 1) ? SPY_RESUME_EARLY - 32'(phase) :
                SPY_RESUME_DONE - 32'(phase);
          end
        end
        default: if (spy_unfreeze_now) spy_hist_q <= HIST_RECORDING;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Resync before a header slot is taken, and short reset pulses
  // ---------------------------------------------------------------------------
  // The framer takes the slots of a frame three cycles before frame_start, so
  // a resync four cycles before it, with an event whose header slot is unsent,
  // comes in the cycle before the take.
  localparam int unsigned TAKE_AHEAD = FRAMER_LEAD + 1;

  logic [TAKE_AHEAD-1:0] resync_waiting_q;
  logic                  rst_n_q2;
  logic                  presetn_q2;
  logic                  resync_before_take;
  logic                  core_reset_pulse;
  logic                  apb_reset_pulse;
  logic                  apb_reset_across_start;

  always_ff @(posedge clk) begin
    resync_waiting_q <= {resync_waiting_q[TAKE_AHEAD-2:0],
                         resync_ok && events_q > (in_flight_q ? 1 : 0)};
    rst_n_q2         <= rst_n_q;
    presetn_q2       <= presetn_q;
  end

  assign resync_before_take = rst_n && frame_start && resync_waiting_q[TAKE_AHEAD-1];
  assign core_reset_pulse = rst_n && !rst_n_q && rst_n_q2 && presetn && traffic;
  assign apb_reset_pulse = presetn && !presetn_q && presetn_q2 && rst_n && traffic;
  assign apb_reset_across_start = !presetn && !presetn_q && xing_start;

  // Hits of the soak corners, which the soak test prints
  int unsigned soak_hits[17];
  int unsigned resync_phase_hits[PHASES];
  int unsigned full_max_lookback_hits;

  initial begin
    foreach (soak_hits[i]) soak_hits[i] = 0;
    foreach (resync_phase_hits[i]) resync_phase_hits[i] = 0;
    full_max_lookback_hits = 0;
  end

  always @(posedge clk) begin
    if (raw_read_at_unfreeze) soak_hits[0]++;
    if (spy_read_at_unfreeze) soak_hits[1]++;
    if (raw_read_at_freeze) soak_hits[2]++;
    if (spy_read_at_freeze) soak_hits[3]++;
    if (resync_before_take) soak_hits[4]++;
    if (apb_reset_pulse) soak_hits[5]++;
    if (core_reset_pulse) soak_hits[6]++;
    if (apb_reset_across_start) soak_hits[7]++;
    if (resync_ok) resync_phase_hits[phase]++;
    if (accept_full && lookback_q == LOOKBACK_W'(LOOKBACK_MAX)) full_max_lookback_hits++;
  end

  // Resync against the frames that take header slots. The age counts the
  // cycles since a resync that found an event waiting for its header slot.
  int unsigned resync_wait_age_q;
  logic        resync_waiting;

  assign resync_waiting = resync_ok && events_q > (in_flight_q ? 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_n) resync_wait_age_q <= 0;
    else if (resync_waiting) resync_wait_age_q <= 1;
    else resync_wait_age_q <= next_age(resync_wait_age_q);
  end

  cov_resync_before_frame :
  cover property (@(posedge clk) rst_n && frame_start && resync_wait_age_q != 0 &&
                  resync_wait_age_q <= FRAMER_LEAD + 1);

  cov_resync_in_transmission :
  cover property (@(posedge clk) resync_ok && in_flight_q && events_q > 1);

  // History reads set up while a freeze or an unfreeze is on its way. The
  // ages count the cycles since the last request.
  localparam int unsigned FREEZE_REACH = PHASES + 26;
  localparam int unsigned UNFREEZE_REACH = 15;

  int unsigned freeze_age_q;
  int unsigned unfreeze_age_q;
  logic        history_setup;

  assign history_setup = apb_setup && !pwrite &&
      (paddr[19:17] == 3'b101 || (paddr >= ADDR_SPY_MEM && paddr < ADDR_SPY_END));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_age_q   <= 0;
      unfreeze_age_q <= 0;
    end else begin
      if (raw_trigger || spy_trigger) freeze_age_q <= 1;
      else if (freeze_age_q != 0 && freeze_age_q < FREEZE_REACH) freeze_age_q <= freeze_age_q + 1;
      else freeze_age_q <= 0;
      if (raw_unfreeze || spy_unfreeze) unfreeze_age_q <= 1;
      else if (unfreeze_age_q != 0 && unfreeze_age_q < UNFREEZE_REACH)
        unfreeze_age_q <= unfreeze_age_q + 1;
      else unfreeze_age_q <= 0;
    end
  end

  cov_history_read_near_freeze :
  cover property (@(posedge clk) rst_n && history_setup && freeze_age_q != 0);

  cov_history_read_near_unfreeze :
  cover property (@(posedge clk) rst_n && history_setup && unfreeze_age_q != 0);

  // Raw unfreeze next to a crossing start with events held, and next to a
  // re-locking phase 0, alone or with an accept dropped there
  int unsigned relock_age_q;
  logic        relock_accept_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relock_age_q         <= 0;
      relock_accept_full_q <= 1'b0;
    end else if (timer_relock) begin
      relock_age_q         <= 1;
      relock_accept_full_q <= accept_full;
    end else begin
      relock_age_q <= next_age(relock_age_q);
    end
  end

  cov_unfreeze_at_start_events_held :
  cover property (@(posedge clk) rst_n && raw_unfreeze && events_q != 0 &&
                  (phase == '0 || phase == PHASE_W'(PHASES - 1)));

  cov_unfreeze_at_relock :
  cover property (@(posedge clk) rst_n && raw_unfreeze && (timer_relock || relock_age_q == 1));

  cov_unfreeze_at_relock_accept_dropped :
  cover property (@(posedge clk) rst_n && raw_unfreeze && ((timer_relock && accept_full) ||
                  (relock_age_q == 1 && relock_accept_full_q)));

  // Re-locking strobe 1 to BEATS cycles after an accepted L1A, or one
  // crossing later, while the copy of its event may run
  int unsigned accept_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) accept_age_q <= 0;
    else accept_age_q <= l1a_ok ? 1 : next_age(accept_age_q);
  end

  cov_relock_after_accept :
  cover property (@(posedge clk) timer_relock && accept_age_q >= 1 && accept_age_q <= BEATS);

  cov_relock_late_after_accept :
  cover property (@(posedge clk) timer_relock && accept_age_q > PHASES &&
                  accept_age_q <= PHASES + BEATS);

  // Raw-path requests next to a freeze or an unfreeze. The crossing with
  // which an unfreeze takes effect is known only for one sent with the
  // derandomizer empty.
  logic resume_xing_q;
  logic resume_start;
  int unsigned raw_edge_age_q;

  assign resume_start = rst_n && (raw_unfreeze_now || (raw_hist_q == HIST_FROZEN && raw_unfreeze &&
                                                        events_q == 0 && xing_start));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume_xing_q  <= 1'b0;
      raw_edge_age_q <= 0;
    end else begin
      if (resume_start) resume_xing_q <= 1'b1;
      else if (xing_start) resume_xing_q <= 1'b0;
      raw_edge_age_q <= (raw_freeze_now || resume_start) ? 1 : next_age(raw_edge_age_q);
    end
  end

  logic raw_unfreeze_before_frozen;
  logic raw_unfreeze_while_waiting;
  logic raw_trigger_while_waiting;
  logic raw_trigger_at_resume;
  logic raw_accept_trigger_at_resume;
  logic raw_trigger_near_frozen_edge;
  logic accept_at_readout_cfg_write;
  logic accept_at_freeze_cfg_write;
  logic trigger_unlocked;

  assign raw_unfreeze_before_frozen = rst_n && raw_unfreeze && raw_hist_q == HIST_STOPPING;
  assign raw_unfreeze_while_waiting = rst_n && raw_unfreeze && raw_hist_q == HIST_WAITING;
  assign raw_trigger_while_waiting = rst_n && raw_trigger && raw_hist_q == HIST_WAITING;
  assign raw_trigger_at_resume = raw_trigger && (resume_start || (resume_xing_q && !xing_start));
  assign raw_accept_trigger_at_resume = raw_trigger && l1a_ok && resume_start;
  assign raw_trigger_near_frozen_edge = rst_n && raw_trigger &&
      ((raw_hist_q == HIST_STOPPING && raw_countdown_q <= 4) ||
       (raw_edge_age_q != 0 && raw_edge_age_q <= 6));
  assign accept_at_readout_cfg_write = l1a_ok && readout_cfg_write;
  assign accept_at_freeze_cfg_write = l1a_ok && freeze_cfg_write;
  assign trigger_unlocked = rst_n && !locked_q && apb_write && paddr == ADDR_FREEZE_CMD &&
      (pwdata[0] || pwdata[1]);

  always @(posedge clk) begin
    if (raw_unfreeze_before_frozen) soak_hits[8]++;
    if (raw_unfreeze_while_waiting) soak_hits[9]++;
    if (raw_trigger_while_waiting) soak_hits[10]++;
    if (raw_trigger_at_resume) soak_hits[11]++;
    if (raw_accept_trigger_at_resume) soak_hits[12]++;
    if (raw_trigger_near_frozen_edge) soak_hits[13]++;
    if (accept_at_readout_cfg_write) soak_hits[14]++;
    if (accept_at_freeze_cfg_write) soak_hits[15]++;
    if (trigger_unlocked) soak_hits[16]++;
  end

  cov_raw_unfreeze_before_frozen :
  cover property (@(posedge clk) raw_unfreeze_before_frozen);

  cov_raw_unfreeze_while_waiting :
  cover property (@(posedge clk) raw_unfreeze_while_waiting);

  cov_raw_trigger_while_waiting :
  cover property (@(posedge clk) raw_trigger_while_waiting);

  cov_raw_trigger_at_resume :
  cover property (@(posedge clk) raw_trigger_at_resume);

  cov_raw_accept_trigger_at_resume :
  cover property (@(posedge clk) raw_accept_trigger_at_resume);

  cov_raw_trigger_near_frozen_edge :
  cover property (@(posedge clk) raw_trigger_near_frozen_edge);

  cov_accept_at_readout_cfg_write :
  cover property (@(posedge clk) accept_at_readout_cfg_write);

  cov_accept_at_freeze_cfg_write :
  cover property (@(posedge clk) accept_at_freeze_cfg_write);

  cov_trigger_unlocked :
  cover property (@(posedge clk) trigger_unlocked);

  // APB reset on both sides of the bank capture of a crossing
  cov_apb_reset_bank_last :
  cover property (@(posedge clk) presetn_q && !presetn && locked_q && phase == PHASE_W'(4));

  cov_apb_reset_bank_next :
  cover property (@(posedge clk) presetn_q && !presetn && locked_q && phase == PHASE_W'(5));

  // Core reset of exactly one cycle, with playback armed or running before it
  logic armed_seen_q;
  logic playing_seen_q;
  logic one_cycle_reset;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      armed_seen_q   <= armed_q;
      playing_seen_q <= playing_q;
    end
  end

  assign one_cycle_reset = rst_n && !rst_n_q && rst_n_q2;

  cov_core_reset_pulse_armed :
  cover property (@(posedge clk) one_cycle_reset && armed_seen_q);

  cov_core_reset_pulse_playing :
  cover property (@(posedge clk) one_cycle_reset && playing_seen_q);

  cov_mode_change_in_flight :
  cover property (@(posedge clk) mode_write && in_flight_q);

  cov_misaligned_bcr :
  cover property (@(posedge clk) misaligned_bcr);

  cov_accept_full :
  cover property (@(posedge clk) accept_full);

  cov_accept_full_max_lookback :
  cover property (@(posedge clk) accept_full && lookback_q == LOOKBACK_W'(LOOKBACK_MAX));

  cov_freeze_events_waiting :
  cover property (@(posedge clk) rst_n && raw_trigger && events_q != 0);

  cov_unfreeze_events_waiting :
  cover property (@(posedge clk) rst_n && raw_unfreeze && events_q != 0);

  cov_spy_mask_swap :
  cover property (@(posedge clk) rst_n && spy_recording_q && mask_swap);

  cov_spy_read_after_unfreeze :
  cover property (@(posedge clk) rst_n && spy_unfrozen_q && spy_read_ok);

  cov_flat_top_input :
  cover property (@(posedge clk) rst_n && flat_top_beat);

  cov_saturated_energy :
  cover property (@(posedge clk) rst_n && saturated_frame);

  cov_adjacent_pulses :
  cover property (@(posedge clk) rst_n && adjacent_pulses);

  cov_core_reset_in_traffic :
  cover property (@(posedge clk) rst_n_q && !rst_n && presetn && traffic);

  cov_apb_reset_in_traffic :
  cover property (@(posedge clk) presetn_q && !presetn && rst_n && traffic);

  cov_apb_reset_in_transfer :
  cover property (@(posedge clk) presetn_q && !presetn && rst_n && psel);

  cov_access_after_core_reset :
  cover property (@(posedge clk) !rst_n_q && rst_n && apb_setup);

  cov_core_reset_in_memory_access :
  cover property (@(posedge clk) rst_n_q && !rst_n && psel && penable &&
                  memory_of(paddr) != MEMORY_NONE);

  cov_core_reset_at_memory_completion :
  cover property (@(posedge clk) rst_n_q && !rst_n && apb_done && memory_of(paddr) != MEMORY_NONE);

  cov_access_after_apb_reset :
  cover property (@(posedge clk) !presetn_q && presetn && apb_setup);

  cov_test_access_after_cut_write :
  cover property (@(posedge clk) access_after_cut && cut_memory_q == MEMORY_TEST && cut_write_q);

  cov_test_access_after_cut_read :
  cover property (@(posedge clk) access_after_cut && cut_memory_q == MEMORY_TEST && !cut_write_q);

  cov_raw_access_after_cut :
  cover property (@(posedge clk) access_after_cut && cut_memory_q == MEMORY_RAW);

  cov_lut_access_after_cut :
  cover property (@(posedge clk) access_after_cut && cut_memory_q == MEMORY_LUT);

  cov_playback_test_pulse :
  cover property (@(posedge clk) rst_n && frame_start && playback_frame && !playing_q &&
                  start_q == START_TEST_PULSE);

  cov_playback_software :
  cover property (@(posedge clk) rst_n && frame_start && playback_frame && !playing_q &&
                  start_q == START_SOFTWARE);

  cov_playback_stop :
  cover property (@(posedge clk) rst_n && playback_stop_write && playing_q);

  cov_playback_apb_error :
  cover property (@(posedge clk) rst_n && apb_done && pslverr && playing_q);

  cov_playback_stop_at_pulse :
  cover property (@(posedge clk) playback_stop_write && pulse_armed);

  cov_playback_stop_after_pulse :
  cover property (@(posedge clk) playback_stop_write && pulse_age_q != 0 &&
                  pulse_age_q <= PHASES - 2);

  cov_playback_cfg_near_start :
  cover property (@(posedge clk) (cfg_write && start_age_q != 0 && start_age_q <= 2) ||
                  (playback_start_write && cfg_age_q != 0 && cfg_age_q <= 2));

  cov_playback_cfg_near_pulse :
  cover property (@(posedge clk) (cfg_write && pulse_age_q != 0 && pulse_age_q <= 2) ||
                  (pulse_armed && (cfg_write || (cfg_age_q != 0 && cfg_age_q <= 2))));

  cov_playback_command_in_reset :
  cover property (@(posedge clk) command_in_reset);

  cov_test_access_relock_pulse :
  cover property (@(posedge clk) timer_relock && pulse_age_q != 0 && pulse_age_q < PHASES &&
                  (test_access_after_pulse_q || test_first_after_pulse));

  cov_test_write_relock_pulse :
  cover property (@(posedge clk) timer_relock && pulse_age_q != 0 && pulse_age_q < PHASES &&
                  (test_write_after_pulse_q || (test_first_after_pulse && pwrite)));

  cov_raw_read_at_unfreeze :
  cover property (@(posedge clk) raw_read_at_unfreeze);

  cov_spy_read_at_unfreeze :
  cover property (@(posedge clk) spy_read_at_unfreeze);

  cov_raw_read_at_freeze :
  cover property (@(posedge clk) raw_read_at_freeze);

  cov_spy_read_at_freeze :
  cover property (@(posedge clk) spy_read_at_freeze);

  cov_resync_before_header_take :
  cover property (@(posedge clk) resync_before_take);

  cov_apb_reset_pulse_in_traffic :
  cover property (@(posedge clk) apb_reset_pulse);

  cov_core_reset_pulse_in_traffic :
  cover property (@(posedge clk) core_reset_pulse);

  cov_apb_reset_across_start :
  cover property (@(posedge clk) apb_reset_across_start);

endmodule
