// =============================================================================
// btp_playback.sv : playback run state and test-memory crossing
// =============================================================================

module btp_playback
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beat 0 of a crossing is at the ports in this cycle
    input logic port_xing_start,

    // Crossing at the ports
    output logic                   port_played,
    output logic [TEST_XING_W-1:0] port_xing,

    btp_play_if.ingress play
);

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  logic                   running_q;
  logic                   running_before_q;
  logic                   armed_q;
  logic                   pending_q;
  logic                   pulse_before_q;
  logic [TEST_XING_W-1:0] index_q;
  logic [TEST_XING_W-1:0] last_q;
  logic                   loop_q;
  logic                   current_played_q;
  logic [TEST_XING_W-1:0] current_index_q;

  // ---------------------------------------------------------------------------
  // Settings of the previous cycle
  // ---------------------------------------------------------------------------
  // PLAYBACK_CFG is taken in the access cycle of START, or in T(t) for a test
  // pulse, both one cycle before the pulse, so a write or presetn in that
  // cycle must not reach the run.
  logic [TEST_XING_W-1:0] cfg_last_q;
  logic                   cfg_loop_q;

  always_ff @(posedge clk) begin
    cfg_last_q <= play.last_xing;
    cfg_loop_q <= play.loop;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // START is refused when STATUS.PLAYBACK was set in the access cycle of its
  // write, which is the cycle before the pulse.
  logic start_accept;
  logic pulse_accept;
  logic begin_run;

  assign start_accept = play.start && !play.stop && !running_q && !running_before_q;
  assign pulse_accept = play.test_pulse && (armed_q || play.arm) && !play.stop && !running_q;
  assign begin_run    = start_accept || pulse_accept;

  // ---------------------------------------------------------------------------
  // Crossing at the ports
  // ---------------------------------------------------------------------------
  // A run started by a test pulse skips a crossing that a re-lock starts in
  // the cycle of the pulse or the next one, so its first played read comes
  // after the last test-memory access admitted before STATUS.PLAYBACK rose.
  logic next_played;
  logic run_wraps;

  assign next_played = pending_q && !pulse_before_q;
  assign run_wraps   = (index_q == last_q);

  assign port_played = port_xing_start ? next_played : current_played_q;
  assign port_xing   = port_xing_start ? index_q : current_index_q;

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      running_before_q <= 1'b0;
      armed_q          <= 1'b0;
      pending_q        <= 1'b0;
      pulse_before_q   <= 1'b0;
      index_q          <= '0;
      last_q           <= '0;
      loop_q           <= 1'b0;
      current_played_q <= 1'b0;
      current_index_q  <= '0;
    end else begin
      running_before_q <= running_q;
      pulse_before_q   <= pulse_accept;

      // Armed
      if (play.stop || pulse_accept) begin
        armed_q <= 1'b0;
      end else if (play.arm) begin
        armed_q <= 1'b1;
      end

      // Settings, taken once per run
      if (begin_run) begin
        last_q <= cfg_last_q;
        loop_q <= cfg_loop_q;
      end

      // Next crossing
      if (play.stop) begin
        pending_q <= 1'b0;
      end else if (port_xing_start && next_played) begin
        pending_q <= !run_wraps || loop_q;
        index_q   <= run_wraps ? '0 : index_q + 1'b1;
      end else if (begin_run) begin
        pending_q <= 1'b1;
        index_q   <= '0;
      end

      // Status
      if (begin_run) begin
        running_q <= 1'b1;
      end else if (port_xing_start) begin
        running_q <= pending_q;
      end

      // Crossing in the input register
      if (port_xing_start) begin
        current_played_q <= next_played;
        current_index_q  <= index_q;
      end
    end
  end

  assign play.running = running_q;
  assign play.armed   = armed_q;
  assign play.played  = current_played_q;

endmodule
