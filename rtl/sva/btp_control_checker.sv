// =============================================================================
// btp_control_checker.sv : APB, memory handshake and timer assertions
// =============================================================================

module btp_control_checker
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Channel tiles
    input logic [NUM_CHANNELS-1:0][APB_DATA_W-1:0] tile_data,
    input logic                                    channel_read,
    input logic                                    coef_read,

    // Calibration LUT access
    input logic                      lut_req,
    input logic                      lut_write,
    input logic [LUT_MEM_ADDR_W-1:0] lut_addr,
    input logic [    LUT_WORD_W-1:0] lut_wdata,
    input logic                      lut_ack,

    // History reads
    input logic                      raw_req,
    input logic                      raw_write,
    input logic [RAW_MEM_ADDR_W-1:0] raw_addr,
    input logic                      raw_ack,
    input logic                      raw_error,
    input logic                      spy_req,
    input logic                      spy_write,
    input logic [SPY_MEM_ADDR_W-1:0] spy_addr,
    input logic                      spy_ack,
    input logic                      spy_error,

    // Test memory access
    input logic                       test_req,
    input logic                       test_write,
    input logic [TEST_MEM_ADDR_W-1:0] test_addr,
    input logic [     APB_DATA_W-1:0] test_wdata,
    input logic                       test_ack,

    // Playback
    input logic                   play_arm,
    input logic                   play_start,
    input logic                   play_stop,
    input logic                   play_test_pulse,
    input logic [TEST_XING_W-1:0] play_last_xing,
    input logic                   play_loop,
    input logic                   play_running,
    input logic                   play_armed,
    input logic                   frame_playback,

    // Raw-path control
    input logic                   accept,
    input logic                   resync,
    input logic                   trigger_raw,
    input logic                   trigger_spy,
    input logic                   unfreeze_raw,
    input logic                   unfreeze_spy,
    input logic [ LOOKBACK_W-1:0] lookback,
    input logic [ NSAMPLES_W-1:0] nsamples,
    input logic                   raw_frozen,
    input logic                   spy_frozen,
    input logic                   frame_frozen,
    input logic [EVENT_NUM_W-1:0] event_num,
    input logic [ HIST_POS_W-1:0] raw_pos,
    input logic [     XING_W-1:0] raw_pos_xing,
    input logic [  SPY_POS_W-1:0] spy_pos,
    input logic [     XING_W-1:0] spy_pos_xing,

    // Timer
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [ SLOT_W-1:0] slot,
    input logic               relock,
    input logic               bank,
    input logic               resync_pending,
    input logic               frame_start,
    input logic               next_locked,
    input logic [PHASE_W-1:0] next_phase,
    input logic               adc_strobe
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] RELOCK_PHASE = PHASE_W'(X_FIR_OUT0 - TIMER_OFFSET);
  localparam logic [PHASE_W-1:0] START_PHASE = PHASE_W'(FRAME_START_PHASE);
  localparam int unsigned WAIT_W = $clog2(LUT_ACCESS_MAX + 1);

  // Registers whose raw-path fields read as they were in the setup cycle
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = 20'h00010;
  localparam logic [APB_ADDR_W-1:0] EVENT_NUM_ADDR = 20'h000CC;
  localparam logic [APB_ADDR_W-1:0] RAW_POS_ADDR = 20'h000D0;
  localparam logic [APB_ADDR_W-1:0] SPY_POS_ADDR = 20'h000D4;
  localparam int unsigned RAW_FROZEN_BIT = 16;
  localparam int unsigned SPY_FROZEN_BIT = 17;
  localparam int unsigned POS_XING_LSB = 16;

  // Playback registers and test-memory window
  localparam logic [APB_ADDR_W-1:0] PLAYBACK_CMD_ADDR = 20'h000E4;
  localparam int unsigned PLAYBACK_BIT = 18;
  localparam int unsigned PLAYBACK_ARMED_BIT = 19;
  localparam int unsigned ARM_BIT = 0;
  localparam int unsigned START_BIT = 1;
  localparam int unsigned STOP_BIT = 2;
  localparam int unsigned TEST_ACCESS_MAX = 4;
  localparam logic [5:0] TEST_REGION = 6'b10_0000;

  // Channel and coefficient registers
  localparam logic [7:0] CHANNEL_REGION = 8'h01;
  localparam logic [7:0] COEF_REGION = 8'h02;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  logic              access;
  logic [WAIT_W-1:0] wait_q;

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      wait_q <= '0;
    end else begin
      if (pready || !access) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> access);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> pready);

  // Requests left by a transfer that presetn cut, from a cycle with presetn
  // low to their acknowledge
  logic lut_left;
  logic test_left;
  logic raw_left;
  logic spy_left;
  logic lut_left_q;
  logic test_left_q;
  logic raw_left_q;
  logic spy_left_q;
  logic left_waiting;
  logic left_waited_q;
  logic [WAIT_W-1:0] limit_wait_q;

  assign lut_left = lut_req && (lut_left_q || !presetn);
  assign test_left = test_req && (test_left_q || !presetn);
  assign raw_left = raw_req && (raw_left_q || !presetn);
  assign spy_left = spy_req && (spy_left_q || !presetn);

  assign left_waiting = ((paddr[19:18] == 2'b01) && lut_left)
                     || ((paddr[19:14] == TEST_REGION) && test_left)
                     || ((paddr[19:17] == 3'b101) && raw_left)
                     || ((paddr[19:16] == 4'hC) && spy_left);

  // limit_wait_q counts from the first access cycle, or from the second
  // cycle after a left request to the same memory ends if that is later
  always_ff @(posedge clk) begin
    lut_left_q    <= lut_left && !lut_ack;
    test_left_q   <= test_left && !test_ack;
    raw_left_q    <= raw_left && !raw_ack;
    spy_left_q    <= spy_left && !spy_ack;
    left_waited_q <= left_waiting;
    if ((psel && !penable) || left_waiting || left_waited_q) begin
      limit_wait_q <= '0;
    end else if (limit_wait_q != '1) begin
      limit_wait_q <= limit_wait_q + 1'b1;
    end
  end

  a_apb_ready_in_time :
  assert property (@(posedge clk) disable iff (!presetn)
    access && (limit_wait_q == WAIT_W'(LUT_ACCESS_MAX)) |-> pready);

  // Every address outside the memory windows completes in its first access
  // cycle, except a channel or coefficient read, which completes in its second
  logic memory_window;
  logic tile_setup;
  logic tile_transfer_q;

  assign memory_window = (paddr[19:18] == 2'b01) || (paddr[19:14] == TEST_REGION)
                      || (paddr[19:17] == 3'b101) || (paddr[19:16] == 4'hC);
  assign tile_setup = psel && !penable && !pwrite && (paddr[1:0] == 2'b00)
                   && (((paddr[19:12] == CHANNEL_REGION) && (paddr[11:2] < 10'(NUM_CHANNELS)))
                       || ((paddr[19:12] == COEF_REGION) && (7'(paddr[10:5]) < 7'(NUM_CHANNELS))));

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      tile_transfer_q <= tile_setup;
    end
  end

  a_apb_register_in_time :
  assert property (@(posedge clk) disable iff (!presetn)
    access && (wait_q == '0) && !memory_window && !tile_transfer_q |-> pready);

  a_apb_tile_read_wait :
  assert property (@(posedge clk) disable iff (!presetn)
    tile_setup |=> !pready ##1 pready && !pslverr);

  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready && !pslverr && (prdata == '0));

  a_apb_known :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown(
      {pready, pslverr}
  ) && (pready -> !$isunknown(
      prdata
  )));

  // ---------------------------------------------------------------------------
  // Channel tile read-back
  // ---------------------------------------------------------------------------
  // The OR of the tile words is the read data only if no other tile drives a
  // bit.
  logic [NUM_CHANNELS-1:0] tile_driving;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_tile_driving
    assign tile_driving[channel] = |tile_data[channel];
  end

  a_tile_read_single :
  assert property (@(posedge clk) disable iff (!presetn) $onehot0(tile_driving));

  a_tile_read_quiet :
  assert property (@(posedge clk) disable iff (!presetn)
    !channel_read && !coef_read |-> (tile_driving == '0));

  // The select reaches the tiles from flops, in the first access cycle only,
  // and the word of that cycle is the read data
  logic [APB_DATA_W-1:0] tile_word;

  always_comb begin
    tile_word = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      tile_word = tile_word | tile_data[channel];
    end
  end

  a_tile_select_registered :
  assert property (@(posedge clk) disable iff (!presetn)
    channel_read || coef_read |-> access && $past(
      tile_setup
  ));

  a_tile_read_data :
  assert property (@(posedge clk) disable iff (!presetn) tile_setup ##1 access |=> (prdata == $past(
      tile_word
  )));

  // ---------------------------------------------------------------------------
  // Raw-path fields in register reads
  // ---------------------------------------------------------------------------
  logic                  read_setup;
  logic [APB_DATA_W-1:0] raw_pos_word;
  logic [APB_DATA_W-1:0] spy_pos_word;

  assign read_setup   = psel && !penable && !pwrite;
  assign raw_pos_word = (APB_DATA_W'(raw_pos_xing) << POS_XING_LSB) | APB_DATA_W'(raw_pos);
  assign spy_pos_word = (APB_DATA_W'(spy_pos_xing) << POS_XING_LSB) | APB_DATA_W'(spy_pos);

  a_apb_status_frozen_setup :
  assert property (@(posedge clk) disable iff (!presetn)
    read_setup && (paddr == STATUS_ADDR) |=> pready && !pslverr
    && (prdata[RAW_FROZEN_BIT] == $past(
      raw_frozen
  )) && (prdata[SPY_FROZEN_BIT] == $past(
      spy_frozen
  )));

  a_apb_event_num_setup :
  assert property (@(posedge clk) disable iff (!presetn)
    read_setup && (paddr == EVENT_NUM_ADDR) |=> pready && !pslverr
    && (prdata == APB_DATA_W'($past(
      event_num
  ))));

  a_apb_raw_pos_setup :
  assert property (@(posedge clk) disable iff (!presetn)
    read_setup && (paddr == RAW_POS_ADDR) |=> pready && !pslverr && (prdata == $past(
      raw_pos_word
  )));

  a_apb_spy_pos_setup :
  assert property (@(posedge clk) disable iff (!presetn)
    read_setup && (paddr == SPY_POS_ADDR) |=> pready && !pslverr && (prdata == $past(
      spy_pos_word
  )));

  // ---------------------------------------------------------------------------
  // Memory access handshake
  // ---------------------------------------------------------------------------
  a_mem_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req && !lut_ack |=> lut_req && $stable(
      lut_write
  ) && $stable(
      lut_addr
  ) && $stable(
      lut_wdata
  ));

  a_mem_release :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req && lut_ack |=> !lut_req);

  a_mem_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) lut_ack |-> lut_req);

  a_mem_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      lut_req
  ) && (lut_req -> !$isunknown(
      {lut_write, lut_addr, lut_wdata}
  )));

  // ---------------------------------------------------------------------------
  // History read handshakes
  // ---------------------------------------------------------------------------
  // A history read is launched only while its status shows it frozen. Reset
  // unfreezes it, and the port aborts the request in the same cycle. Both
  // histories take the word two cycles before the acknowledge, and the status
  // in that cycle decides between data and a refusal.
  a_raw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) raw_req && !raw_ack |=> raw_req && $stable(
      raw_addr
  ));

  a_raw_release :
  assert property (@(posedge clk) disable iff (!rst_n) raw_req && raw_ack |=> !raw_req);

  a_raw_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) raw_ack |-> raw_req);

  a_raw_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) raw_req |-> !raw_write);

  a_raw_req_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(raw_req) |-> $past(raw_frozen));

  a_raw_data_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) raw_ack && !raw_error |-> $past(
      raw_frozen, 2
  ));

  a_raw_error_recording :
  assert property (@(posedge clk) disable iff (!rst_n) raw_ack && raw_error |-> !$past(
      raw_frozen, 2
  ));

  a_spy_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req && !spy_ack |=> spy_req && $stable(
      spy_addr
  ));

  a_spy_release :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req && spy_ack |=> !spy_req);

  a_spy_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) spy_ack |-> spy_req);

  a_spy_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req |-> !spy_write);

  a_spy_req_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(spy_req) |-> $past(spy_frozen));

  a_spy_data_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) spy_ack && !spy_error |-> $past(
      spy_frozen, 2
  ));

  a_spy_error_recording :
  assert property (@(posedge clk) disable iff (!rst_n) spy_ack && spy_error |-> !$past(
      spy_frozen, 2
  ));

  a_spy_taken_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(spy_req) |=> ##2 spy_ack);

  a_hist_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {raw_req, spy_req}
  ) && (raw_req -> !$isunknown(
      raw_addr
  )) && (spy_req -> !$isunknown(
      spy_addr
  )));

  // ---------------------------------------------------------------------------
  // Test memory access
  // ---------------------------------------------------------------------------
  logic test_setup;
  logic test_pending_q;

  // An in-range test-memory address, decoded independently of the slave
  assign test_setup = psel && !penable && (paddr[19:14] == TEST_REGION) && (paddr[1:0] == 2'b00)
                   && (paddr[5:2] < 4'(TEST_WORDS)) && ({1'b0, paddr[8:6]} < 4'(BEATS));

  a_test_hold :
  assert property (@(posedge clk) disable iff (!rst_n) test_req && !test_ack |=> test_req
    && $stable(
      test_write
  ) && $stable(
      test_addr
  ) && $stable(
      test_wdata
  ));

  a_test_release :
  assert property (@(posedge clk) disable iff (!rst_n) test_req && test_ack |=> !test_req);

  a_test_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) test_ack |-> test_req);

  a_test_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) test_req |->
    (test_addr[0+:WORD_IDX_W] < WORD_IDX_W'(TEST_WORDS))
    && ({1'b0, test_addr[WORD_IDX_W+:BEAT_IDX_W]} < (BEAT_IDX_W + 1)'(BEATS)));

  a_test_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      test_req
  ) && (test_req -> !$isunknown(
      {test_write, test_addr, test_wdata}
  )));

  logic test_transfer_q;

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      test_transfer_q <= test_setup;
    end
  end

  a_test_ready_in_time :
  assert property (@(posedge clk) disable iff (!presetn)
    access && test_transfer_q && (limit_wait_q == WAIT_W'(TEST_ACCESS_MAX)) |-> pready);

  a_test_error_in_reset :
  assert property (@(posedge clk) disable iff (!presetn) test_setup && !rst_n |=> pready && pslverr);

  a_test_error_playing :
  assert property (@(posedge clk) disable iff (!presetn)
    test_setup && rst_n ##1 (play_running || !rst_n) |-> pready && pslverr);

  // An admitted access still waiting for pready
  always_ff @(posedge clk) begin
    if (!presetn) begin
      test_pending_q <= 1'b0;
    end else if (test_setup) begin
      test_pending_q <= 1'b1;
    end else if (pready) begin
      test_pending_q <= 1'b0;
    end
  end

  a_test_abort_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    test_pending_q && !rst_n |-> pready && pslverr);

  // ---------------------------------------------------------------------------
  // Playback commands and status
  // ---------------------------------------------------------------------------
  logic command_write;

  assign command_write = rst_n && psel && penable && pready && !pslverr && pwrite
                      && (paddr == PLAYBACK_CMD_ADDR);

  a_play_commands :
  assert property (@(posedge clk) disable iff (!presetn) ##1 (play_arm == $past(
      command_write && pwdata[ARM_BIT] && !pwdata[STOP_BIT]
  )) && (play_start == $past(
      command_write && pwdata[START_BIT] && !pwdata[STOP_BIT]
  )) && (play_stop == $past(
      command_write && pwdata[STOP_BIT]
  )));

  a_play_command_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    psel && !penable && pwrite && (paddr == PLAYBACK_CMD_ADDR) ##1 !rst_n |-> pready && pslverr);

  a_test_pulse_phase :
  assert property (@(posedge clk) disable iff (!rst_n) play_test_pulse |-> locked && (phase == '0));

  a_test_pulse_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(play_test_pulse && (accept || resync)));

  a_apb_status_playback :
  assert property (@(posedge clk) disable iff (!presetn)
    read_setup && (paddr == STATUS_ADDR) |=> (prdata[PLAYBACK_BIT] == play_running)
    && (prdata[PLAYBACK_ARMED_BIT] == play_armed));

  a_play_known :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown(
      {play_arm, play_start, play_stop, play_last_xing, play_loop}
  ));

  a_play_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {play_test_pulse, play_running, play_armed}
  ) && (frame_start -> !$isunknown(
      frame_playback
  )));

  // ---------------------------------------------------------------------------
  // Raw-path commands and settings
  // ---------------------------------------------------------------------------
  a_accept_phase :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> locked && (phase == '0));

  a_accept_resync_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && resync));

  a_freeze_cmd_pulses :
  assert property (@(posedge clk) disable iff (!presetn)
    (trigger_raw |=> !trigger_raw) and (trigger_spy |=> !trigger_spy)
    and (unfreeze_raw |=> !unfreeze_raw) and (unfreeze_spy |=> !unfreeze_spy));

  a_lookback_range :
  assert property (@(posedge clk) disable iff (!presetn) lookback <= LOOKBACK_W'(LOOKBACK_MAX));

  a_nsamples_range :
  assert property (@(posedge clk) disable iff (!presetn)
    (nsamples >= NSAMPLES_W'(NSAMPLES_MIN)) && (nsamples <= NSAMPLES_W'(NSAMPLES_MAX)));

  a_frame_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> (frame_frozen == raw_frozen));

  a_raw_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {accept, resync, trigger_raw, trigger_spy, unfreeze_raw, unfreeze_spy}
  ));

  // ---------------------------------------------------------------------------
  // Crossing timer
  // ---------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> (phase <= LAST_PHASE));

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) locked && $past(
      locked
  ) |-> (phase == (($past(
      phase
  ) == LAST_PHASE) ? '0 : $past(
      phase
  ) + 1'b1)) || ((phase == '0) && resync_pending));

  a_lock_at_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n) locked && !$past(locked) |-> (phase == '0));

  a_frame_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start |-> locked && (phase == START_PHASE));

  a_relock_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    relock |-> locked && (phase == RELOCK_PHASE));

  a_relock_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) relock |=> !relock);

  a_timer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {locked, relock, frame_start}
  ) && (locked -> !$isunknown(
      {phase, slot}
  )));

  // The look-ahead must match what the timer shows one cycle later
  a_next_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> (locked == $past(
      next_locked
  )));

  a_next_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) && locked |-> (phase == $past(
      next_phase
  )));

  a_bank_known :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown(bank));

  // ---------------------------------------------------------------------------
  // Memory completions owned by the transfer
  // ---------------------------------------------------------------------------
  // A request raised before the setup cycle of a transfer belongs to one that
  // presetn cut, so its acknowledge must not complete this transfer.
  logic lut_target;
  logic raw_target;
  logic spy_target;
  logic lut_prev_q;
  logic raw_prev_q;
  logic spy_prev_q;
  logic lut_raised_q;
  logic raw_raised_q;
  logic spy_raised_q;
  logic lut_owned_q;
  logic raw_owned_q;
  logic spy_owned_q;

  assign lut_target = (paddr[19:18] == 2'b01);
  assign raw_target = (paddr[19:17] == 3'b101);
  assign spy_target = (paddr[19:16] == 4'hC);

  always_ff @(posedge clk) begin
    lut_prev_q <= lut_req;
    raw_prev_q <= raw_req;
    spy_prev_q <= spy_req;
    if (!presetn || (psel && !penable)) begin
      lut_raised_q <= 1'b0;
      raw_raised_q <= 1'b0;
      spy_raised_q <= 1'b0;
      lut_owned_q  <= 1'b0;
      raw_owned_q  <= 1'b0;
      spy_owned_q  <= 1'b0;
    end else begin
      lut_raised_q <= lut_raised_q || (lut_req && !lut_prev_q);
      raw_raised_q <= raw_raised_q || (raw_req && !raw_prev_q);
      spy_raised_q <= spy_raised_q || (spy_req && !spy_prev_q);
      lut_owned_q  <= lut_owned_q || (lut_ack && (lut_raised_q || !lut_prev_q));
      raw_owned_q  <= raw_owned_q || (raw_ack && (raw_raised_q || !raw_prev_q));
      spy_owned_q  <= spy_owned_q || (spy_ack && (spy_raised_q || !spy_prev_q));
    end
  end

  a_apb_lut_completion_owned :
  assert property (@(posedge clk) disable iff (!presetn)
    access && pready && !pslverr && lut_target |-> lut_owned_q);

  a_apb_raw_completion_owned :
  assert property (@(posedge clk) disable iff (!presetn)
    access && pready && !pslverr && raw_target |-> raw_owned_q);

  a_apb_spy_completion_owned :
  assert property (@(posedge clk) disable iff (!presetn)
    access && pready && !pslverr && spy_target |-> spy_owned_q);

  // ---------------------------------------------------------------------------
  // Core-memory transfers in reset
  // ---------------------------------------------------------------------------
  // A transfer to any memory window whose setup cycle has rst_n low completes
  // with PSLVERR in its first access cycle. One past its setup cycle when
  // rst_n falls completes with PSLVERR and zero data in that cycle, also when
  // its completion was already due.
  logic memory_pending_q;
  logic lut_transfer_q;
  logic test_window_q;
  logic raw_transfer_q;
  logic spy_transfer_q;
  logic memory_abort;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      memory_pending_q <= 1'b0;
    end else if (psel && !penable) begin
      memory_pending_q <= memory_window;
    end else if (pready) begin
      memory_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      lut_transfer_q <= lut_target;
      test_window_q  <= (paddr[19:14] == TEST_REGION);
      raw_transfer_q <= raw_target;
      spy_transfer_q <= spy_target;
    end
  end

  assign memory_abort = memory_pending_q && !rst_n;

  a_memory_error_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    psel && !penable && memory_window && !rst_n |=> pready && pslverr && (prdata == '0));

  a_lut_abort_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    memory_abort && lut_transfer_q |-> pready && pslverr && (prdata == '0));

  a_test_abort_zero_data :
  assert property (@(posedge clk) disable iff (!presetn)
    memory_abort && test_window_q |-> pready && pslverr && (prdata == '0));

  a_raw_abort_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    memory_abort && raw_transfer_q |-> pready && pslverr && (prdata == '0));

  a_spy_abort_in_reset :
  assert property (@(posedge clk) disable iff (!presetn)
    memory_abort && spy_transfer_q |-> pready && pslverr && (prdata == '0));

  // ---------------------------------------------------------------------------
  // Re-lock
  // ---------------------------------------------------------------------------
  // The first strobe after an accepted resync is phase 0, whatever the phase
  // before it, even when it comes with a new resync, which then stays pending.
  logic locked_q;
  logic strobe_q;

  always_ff @(posedge clk) begin
    locked_q <= locked;
    strobe_q <= adc_strobe;
  end

  a_resync_relock :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked_q && resync_pending && strobe_q |-> locked && (phase == '0));

  a_resync_relock_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked_q && resync_pending && strobe_q && !resync |=> !resync_pending);

endmodule

bind btp_control btp_control_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .presetn        (presetn),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .tile_data      (tile_data),
    .channel_read   (channel_read),
    .coef_read      (coef_read),
    .lut_req        (lut_access.req),
    .lut_write      (lut_access.write),
    .lut_addr       (lut_access.addr),
    .lut_wdata      (lut_access.wdata),
    .lut_ack        (lut_access.ack),
    .raw_req        (raw_access.req),
    .raw_write      (raw_access.write),
    .raw_addr       (raw_access.addr),
    .raw_ack        (raw_access.ack),
    .raw_error      (raw_access.error),
    .spy_req        (spy_access.req),
    .spy_write      (spy_access.write),
    .spy_addr       (spy_access.addr),
    .spy_ack        (spy_access.ack),
    .spy_error      (spy_access.error),
    .test_req       (test_access.req),
    .test_write     (test_access.write),
    .test_addr      (test_access.addr),
    .test_wdata     (test_access.wdata),
    .test_ack       (test_access.ack),
    .play_arm       (play.arm),
    .play_start     (play.start),
    .play_stop      (play.stop),
    .play_test_pulse(play.test_pulse),
    .play_last_xing (play.last_xing),
    .play_loop      (play.loop),
    .play_running   (play.running),
    .play_armed     (play.armed),
    .frame_playback (frame.playback),
    .accept         (raw_ctrl.accept),
    .resync         (raw_ctrl.resync),
    .trigger_raw    (raw_ctrl.trigger_raw),
    .trigger_spy    (raw_ctrl.trigger_spy),
    .unfreeze_raw   (raw_ctrl.unfreeze_raw),
    .unfreeze_spy   (raw_ctrl.unfreeze_spy),
    .lookback       (raw_ctrl.lookback),
    .nsamples       (raw_ctrl.nsamples),
    .raw_frozen     (raw_ctrl.raw_frozen),
    .spy_frozen     (raw_ctrl.spy_frozen),
    .frame_frozen   (frame.frozen),
    .event_num      (raw_ctrl.event_num),
    .raw_pos        (raw_ctrl.raw_pos),
    .raw_pos_xing   (raw_ctrl.raw_pos_xing),
    .spy_pos        (raw_ctrl.spy_pos),
    .spy_pos_xing   (raw_ctrl.spy_pos_xing),
    .locked         (timing.locked),
    .phase          (timing.phase),
    .slot           (timing.slot),
    .relock         (timing.relock),
    .bank           (timing.bank),
    .resync_pending (u_timer.resync_pending_q),
    .frame_start    (frame.start),
    .next_locked    (timing.next_locked),
    .next_phase     (timing.next_phase),
    .adc_strobe     (adc_strobe)
);
