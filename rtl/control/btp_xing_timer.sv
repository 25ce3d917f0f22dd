// =============================================================================
// btp_xing_timer.sv : crossing timer, commands, input errors, frame descriptors
// =============================================================================

module btp_xing_timer
  import btp_pkg::*;
#(
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic adc_valid,
    input logic adc_strobe,
    input logic cmd_bcr,
    input logic cmd_l1a,
    input logic cmd_test_pulse,
    input logic cmd_resync,

    // Configuration
    input logic [XING_W-1:0] orbit_len,
    input logic [XING_W-1:0] bcr_offset,
    input logic              bank,

    // Playback
    input  logic played,
    output logic test_pulse_accepted,

    // Status clears from APB writes
    input logic clear_misaligned,
    input logic clear_input_error,
    input logic clear_cmd_error,
    input logic clear_misalign_count,
    input logic clear_input_err_count,
    input logic clear_cmd_err_count,
    input logic clear_l1a_count,

    // Timing broadcast
    output logic               locked,
    output logic [PHASE_W-1:0] phase,
    output logic [ SLOT_W-1:0] slot,
    output logic               relock,
    output logic               swap_boundary,
    output logic               next_locked,
    output logic [PHASE_W-1:0] next_phase,

    // Raw-path commands
    output logic l1a_accepted,
    output logic resync_accepted,

    // Frame descriptor
    output logic              frame_start,
    output logic [SLOT_W-1:0] frame_slot,
    output logic [XING_W-1:0] frame_xing_num,
    output logic              frame_bank,
    output logic              frame_playback,
    output logic              frame_misaligned,
    output logic              frame_input_error,
    output logic              frame_cmd_error,

    // State as it will read in the next cycle
    output logic               locked_next,
    output logic               resync_pending_next,
    output logic               misaligned_next,
    output logic               input_error_next,
    output logic               cmd_error_next,
    output logic [ XING_W-1:0] xing_num_next,
    output logic [COUNT_W-1:0] misalign_count_next,
    output logic [COUNT_W-1:0] input_err_count_next,
    output logic [COUNT_W-1:0] cmd_err_count_next,
    output logic [COUNT_W-1:0] l1a_count_next
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] LAST_BEAT_PHASE = PHASE_W'(LAST_BEAT);
  localparam logic [PHASE_W-1:0] SWAP_PHASE = PHASE_W'(BANK_SWAP_PHASE);
  localparam logic [PHASE_W-1:0] BANK_PHASE = PHASE_W'((BANK_SWAP_PHASE + 1) % PHASES);
  localparam logic [PHASE_W-1:0] RELOCK_PHASE = PHASE_W'(X_FIR_OUT0 - TIMER_OFFSET);
  localparam logic [PHASE_W-1:0] START_PHASE = PHASE_W'(FRAME_START_PHASE);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [XING_W-1:0] XING_LAST = '1;
  localparam int unsigned QUEUE_DEPTH = FRAME_START_XINGS + 1;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [XING_W-1:0] xing_num;
    logic              bank;
    logic              playback;
  } descriptor_t;

  function automatic logic [COUNT_W-1:0] count_step(input logic [COUNT_W-1:0] count,
                                                    input logic event_seen, input logic clear);
    if (clear) begin
      return COUNT_W'(event_seen);
    end else if (event_seen && (count != '1)) begin
      return count + 1'b1;
    end
    return count;
  endfunction

  function automatic logic several(input logic bcr, input logic l1a, input logic test_pulse,
                                   input logic resync);
    return (bcr && (l1a || test_pulse || resync)) || (l1a && (test_pulse || resync))
        || (test_pulse && resync);
  endfunction

  function automatic logic [XING_W-1:0] xing_after(input logic [XING_W-1:0] xing_num,
                                                   input logic [XING_W-1:0] last_of_orbit);
    if ((xing_num == last_of_orbit) || (xing_num == XING_LAST)) begin
      return '0;
    end
    return xing_num + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic strobe_q;
  logic valid_q;
  logic bcr_q;
  logic l1a_q;
  logic test_pulse_q;
  logic resync_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q     <= 1'b0;
      valid_q      <= 1'b0;
      bcr_q        <= 1'b0;
      l1a_q        <= 1'b0;
      test_pulse_q <= 1'b0;
      resync_q     <= 1'b0;
    end else begin
      strobe_q     <= adc_strobe;
      valid_q      <= adc_valid;
      bcr_q        <= cmd_bcr;
      l1a_q        <= cmd_l1a;
      test_pulse_q <= cmd_test_pulse;
      resync_q     <= cmd_resync;
    end
  end

  // ---------------------------------------------------------------------------
  // Lock and phase
  // ---------------------------------------------------------------------------
  logic               locked_q;
  logic [PHASE_W-1:0] phase_q;
  logic               resync_pending_q;
  logic               locked_now;
  logic               lock_now;
  logic               relock_now;
  logic               recheck;
  logic [PHASE_W-1:0] phase_now;
  logic               xing_start;

  logic               cmd_any;
  logic               cmd_multiple;
  logic               resync_accept;
  logic               bcr_accept;
  logic               l1a_accept;
  logic               test_pulse_accept;
  logic               cmd_error;

  // rst_n is kept out of the broadcast terms, because it arrives late. In the
  // first cycle with rst_n low they can still act on the input register, so a
  // unit whose state outlives the core reset gates them with rst_n itself.
  assign locked_now = locked_q || strobe_q;
  assign lock_now   = !locked_q && strobe_q;

  // A strobe in the cycle of an accepted resync belongs to the old timing. It
  // still ends a resync pending from before, and the new one stays pending.
  assign recheck    = locked_q && resync_pending_q && strobe_q;
  assign relock_now = recheck && (phase_q != '0);

  assign phase_now  = (lock_now || relock_now) ? '0 : phase_q;
  assign xing_start = locked_now && (phase_now == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q         <= 1'b0;
      phase_q          <= '0;
      resync_pending_q <= 1'b0;
    end else begin
      locked_q <= locked_now;
      if (locked_now) begin
        phase_q <= (phase_now == LAST_PHASE) ? '0 : phase_now + 1'b1;
      end
      if (resync_accept) begin
        resync_pending_q <= 1'b1;
      end else if (recheck) begin
        resync_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  assign cmd_any = bcr_q || l1a_q || test_pulse_q || resync_q;
  assign cmd_multiple = several(bcr_q, l1a_q, test_pulse_q, resync_q);

  assign resync_accept = locked_now && resync_q && !cmd_multiple;
  assign bcr_accept = xing_start && bcr_q && !cmd_multiple;
  assign l1a_accept = xing_start && l1a_q && !cmd_multiple;
  assign test_pulse_accept = xing_start && test_pulse_q && !cmd_multiple;
  assign cmd_error = locked_now && (cmd_multiple || (cmd_any && !resync_q && (phase_now != '0)));

  // ---------------------------------------------------------------------------
  // Input errors
  // ---------------------------------------------------------------------------
  logic input_check;
  logic beat_phase;
  logic input_error;

  assign input_check = locked_now && !resync_pending_q;
  assign beat_phase  = (phase_now <= LAST_BEAT_PHASE);
  assign input_error = input_check && ((strobe_q != (phase_now == '0)) || (valid_q != beat_phase));

  // ---------------------------------------------------------------------------
  // Crossing number and ring slot
  // ---------------------------------------------------------------------------
  // The successor number and its comparison with BCR_OFFSET are registered a
  // cycle ahead, so the orbit length and offset written up to T(n) - 1 apply
  // to crossing n and the phase-0 path stays short.
  logic [XING_W-1:0] xing_q;
  logic [XING_W-1:0] xing_now;
  logic [XING_W-1:0] xing_expected_q;
  logic              xing_differs_q;
  logic [XING_W-1:0] bcr_offset_q;
  logic [XING_W-1:0] orbit_last;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_now;
  logic              misalign_event;

  assign orbit_last = orbit_len - 1'b1;

  always_comb begin
    xing_now = xing_q;
    if (xing_start) begin
      if (bcr_accept) begin
        xing_now = bcr_offset_q;
      end else if (lock_now) begin
        xing_now = '0;
      end else begin
        xing_now = xing_expected_q;
      end
    end
  end

  assign misalign_event = bcr_accept && !lock_now && xing_differs_q;

  always_comb begin
    slot_now = slot_q;
    if (lock_now) begin
      slot_now = '0;
    end else if (xing_start) begin
      slot_now = (slot_q == LAST_SLOT) ? '0 : slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xing_q          <= '0;
      xing_expected_q <= '0;
      xing_differs_q  <= 1'b0;
      bcr_offset_q    <= '0;
      slot_q          <= '0;
    end else begin
      xing_q          <= xing_now;
      xing_expected_q <= xing_after(xing_now, orbit_last);
      xing_differs_q  <= (xing_after(xing_now, orbit_last) != bcr_offset);
      bcr_offset_q    <= bcr_offset;
      slot_q          <= slot_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Re-lock pulse
  // ---------------------------------------------------------------------------
  logic relock_armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relock_armed_q <= 1'b0;
    end else if (relock_now) begin
      relock_armed_q <= 1'b1;
    end else if (relock) begin
      relock_armed_q <= 1'b0;
    end
  end

  assign relock = relock_armed_q && locked_now && (phase_now == RELOCK_PHASE);

  // ---------------------------------------------------------------------------
  // Status flags and counters
  // ---------------------------------------------------------------------------
  logic               misaligned_q;
  logic               input_error_q;
  logic               cmd_error_q;
  logic [COUNT_W-1:0] misalign_count_q;
  logic [COUNT_W-1:0] input_err_count_q;
  logic [COUNT_W-1:0] cmd_err_count_q;
  logic [COUNT_W-1:0] l1a_count_q;
  logic               resync_pending_now;

  assign resync_pending_now = resync_accept || (resync_pending_q && !recheck);

  // A flag set in the cycle of its W1C write stays set, so no error is lost
  always_comb begin
    locked_next          = locked_now;
    resync_pending_next  = resync_pending_now;
    misaligned_next      = misalign_event || (misaligned_q && !clear_misaligned);
    input_error_next     = input_error || (input_error_q && !clear_input_error);
    cmd_error_next       = cmd_error || (cmd_error_q && !clear_cmd_error);
    xing_num_next        = xing_now;
    misalign_count_next  = count_step(misalign_count_q, misalign_event, clear_misalign_count);
    input_err_count_next = count_step(input_err_count_q, input_error, clear_input_err_count);
    cmd_err_count_next   = count_step(cmd_err_count_q, cmd_error, clear_cmd_err_count);
    l1a_count_next       = count_step(l1a_count_q, l1a_accept, clear_l1a_count);
    if (!rst_n) begin
      locked_next          = 1'b0;
      resync_pending_next  = 1'b0;
      misaligned_next      = 1'b0;
      input_error_next     = 1'b0;
      cmd_error_next       = 1'b0;
      xing_num_next        = '0;
      misalign_count_next  = '0;
      input_err_count_next = '0;
      cmd_err_count_next   = '0;
      l1a_count_next       = '0;
    end
  end

  always_ff @(posedge clk) begin
    misaligned_q      <= misaligned_next;
    input_error_q     <= input_error_next;
    cmd_error_q       <= cmd_error_next;
    misalign_count_q  <= misalign_count_next;
    input_err_count_q <= input_err_count_next;
    cmd_err_count_q   <= cmd_err_count_next;
    l1a_count_q       <= l1a_count_next;
  end

  // ---------------------------------------------------------------------------
  // Frame descriptor queue
  // ---------------------------------------------------------------------------
  // Entry k holds the crossing that started k crossings ago. The bank and
  // playback bit of the newest entry are taken again after its phase-3
  // boundary.
  descriptor_t [QUEUE_DEPTH-1:0] queue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else if (xing_start) begin
      queue_q[0] <= '{
          valid: 1'b1,
          slot: slot_now,
          xing_num: xing_now,
          bank: bank,
          playback: played
      };
      for (int entry = 1; entry < QUEUE_DEPTH; entry++) begin
        queue_q[entry] <= relock_now ? '0 : queue_q[entry-1];
      end
    end else if (locked_now && (phase_now == BANK_PHASE)) begin
      queue_q[0].bank     <= bank;
      queue_q[0].playback <= played;
    end
  end

  assign frame_start = locked_now && (phase_now == START_PHASE) && queue_q[QUEUE_DEPTH-1].valid;
  assign frame_slot = queue_q[QUEUE_DEPTH-1].slot;
  assign frame_xing_num = queue_q[QUEUE_DEPTH-1].xing_num;
  assign frame_bank = queue_q[QUEUE_DEPTH-1].bank;
  assign frame_playback = queue_q[QUEUE_DEPTH-1].playback;
  assign frame_misaligned = misaligned_q;
  assign frame_input_error = input_error_q;
  assign frame_cmd_error = cmd_error_q;

  // ---------------------------------------------------------------------------
  // Timing broadcast
  // ---------------------------------------------------------------------------
  assign locked = locked_now;
  assign phase = phase_now;
  assign slot = slot_now;
  assign swap_boundary = locked_now && (phase_now == SWAP_PHASE);

  // ---------------------------------------------------------------------------
  // Look-ahead for the port side
  // ---------------------------------------------------------------------------
  // Lock and phase of the next cycle, from the inputs now at the ports, so that
  // ingress can gate a beat in the cycle it arrives. rst_n is taken as high in
  // both cycles. These repeat the lock and re-check terms above one cycle early.
  logic               port_recheck;
  logic               port_restart;
  logic [PHASE_W-1:0] phase_step;

  assign next_locked  = locked_now || adc_strobe;
  assign port_recheck = locked_now && resync_pending_now && adc_strobe;

  always_comb begin
    phase_step = phase_q;
    if (locked_now) begin
      phase_step = (phase_now == LAST_PHASE) ? '0 : phase_now + 1'b1;
    end
  end

  assign port_restart = (!locked_now && adc_strobe) || (port_recheck && (phase_step != '0));
  assign next_phase = port_restart ? '0 : phase_step;

  // ---------------------------------------------------------------------------
  // Raw-path commands
  // ---------------------------------------------------------------------------
  // A resync alone before lock is accepted too, although it leaves the timer
  // untouched.
  assign l1a_accepted = l1a_accept;
  assign test_pulse_accepted = test_pulse_accept;
  assign resync_accepted = resync_q && !cmd_multiple;

endmodule
