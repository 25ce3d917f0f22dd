// =============================================================================
// btp_top_checker.sv : port-level latency and APB assertions for btp_top
// =============================================================================

module btp_top_checker
  import btp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            presetn,
    input logic                            adc_strobe,
    input logic                            cmd_bcr,
    input logic                            cmd_l1a,
    input logic                            cmd_test_pulse,
    input logic                            cmd_resync,
    input logic                            psel,
    input logic                            penable,
    input logic [                    31:0] prdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic [NUM_LANES*LANE_WIDTH-1:0] lane_data,
    input logic                            frame_start
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned FRAME_DELAY = LAST_BEAT + LATENCY_CYCLES;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  // A strobe is checked only when no resync came in the two crossings before
  // it, and a frame start only when none came since its crossing started.
  localparam int unsigned STROBE_QUIET = 2 * PHASES;
  localparam int unsigned FRAME_QUIET = FRAME_DELAY + 2 * PHASES;

  // ---------------------------------------------------------------------------
  // Shadow crossing timer, from the ports
  // ---------------------------------------------------------------------------
  logic               locked_q;
  logic [PHASE_W-1:0] phase_q;
  logic               pending_q;
  logic               resync_alone;
  logic               relock;
  logic               phase0;

  assign resync_alone = cmd_resync && !cmd_bcr && !cmd_l1a && !cmd_test_pulse;
  assign relock = locked_q && pending_q && adc_strobe && !resync_alone && phase_q != '0;
  assign phase0 = locked_q ? (phase_q == '0 || relock) : adc_strobe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q  <= 1'b0;
      phase_q   <= '0;
      pending_q <= 1'b0;
    end else if (!locked_q) begin
      locked_q <= adc_strobe;
      phase_q  <= PHASE_W'(1);
    end else begin
      if (relock || phase_q == PHASE_W'(PHASES - 1)) phase_q <= relock ? PHASE_W'(1) : '0;
      else phase_q <= phase_q + PHASE_W'(1);
      pending_q <= resync_alone || (pending_q && !adc_strobe);
    end
  end

  // ---------------------------------------------------------------------------
  // Ages of the last strobe, resync and frame start
  // ---------------------------------------------------------------------------
  logic [AGE_W-1:0] strobe_age_q;
  logic [AGE_W-1:0] resync_age_q;
  logic [AGE_W-1:0] frame_age_q;
  logic             strobe_in_phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_age_q      <= AGE_W'(AGE_MAX);
      resync_age_q      <= AGE_W'(AGE_MAX);
      frame_age_q       <= AGE_W'(AGE_MAX);
      strobe_in_phase_q <= 1'b0;
    end else begin
      if (adc_strobe) strobe_age_q <= AGE_W'(1);
      else if (strobe_age_q != AGE_W'(AGE_MAX)) strobe_age_q <= strobe_age_q + AGE_W'(1);

      if (cmd_resync) resync_age_q <= AGE_W'(1);
      else if (resync_age_q != AGE_W'(AGE_MAX)) resync_age_q <= resync_age_q + AGE_W'(1);

      if (frame_start) frame_age_q <= AGE_W'(1);
      else if (frame_age_q != AGE_W'(AGE_MAX)) frame_age_q <= frame_age_q + AGE_W'(1);

      if (adc_strobe) strobe_in_phase_q <= phase0;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame expectations
  // ---------------------------------------------------------------------------
  // A steady strobe is at phase 0 of a timer that was locked before it, 11
  // cycles after the previous strobe, with no resync pending or recent. Its
  // frame is expected FRAME_DELAY cycles later unless a core reset or a resync
  // comes first, because either can drop it.
  logic                   steady_strobe;
  logic [FRAME_DELAY-1:0] expect_q;
  logic [FRAME_DELAY-1:0] phase0_q;

  assign steady_strobe = adc_strobe && locked_q && phase_q == '0 && !pending_q && !cmd_resync &&
      strobe_age_q == AGE_W'(PHASES) && resync_age_q > AGE_W'(STROBE_QUIET);

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_resync) expect_q <= '0;
    else expect_q <= {expect_q[FRAME_DELAY-2:0], steady_strobe};

    if (!rst_n) phase0_q <= '0;
    else phase0_q <= {phase0_q[FRAME_DELAY-2:0], phase0};
  end

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_latency_constant :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q[FRAME_DELAY-1] |-> frame_start)
  else $error("no frame_start %0d cycles after a steady strobe", FRAME_DELAY);

  a_frame_on_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start && strobe_in_phase_q && resync_age_q > AGE_W'(FRAME_QUIET) |->
      phase0_q[FRAME_DELAY-1])
  else $error("frame_start not %0d cycles after a phase 0 of the crossing timer", FRAME_DELAY);

  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start |-> frame_age_q >= AGE_W'(FRAME_BEATS))
  else $error("frame_start %0d cycles after the previous one", frame_age_q);

  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !frame_start && lane_data == '0)
  else $error("lanes not idle after a core reset cycle");

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> pready)
  else $error("pslverr without pready");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> psel && penable)
  else $error("pready outside an access cycle");

  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !presetn ##1 !presetn |-> !pready && !pslverr && prdata == '0)
  else $error("APB outputs not low during the APB reset");

endmodule

bind btp_top btp_top_checker u_top_checker (.*);
