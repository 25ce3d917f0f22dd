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
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Calibration LUT access
    input logic                      lut_req,
    input logic                      lut_write,
    input logic [LUT_MEM_ADDR_W-1:0] lut_addr,
    input logic [      ENERGY_W-1:0] lut_wdata,
    input logic                      lut_ack,

    // Timer
    input logic               locked,
    input logic [PHASE_W-1:0] phase,
    input logic [ SLOT_W-1:0] slot,
    input logic               relock,
    input logic               bank,
    input logic               resync_pending,
    input logic               frame_start
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] RELOCK_PHASE = PHASE_W'(X_FIR_OUT0 - TIMER_OFFSET);
  localparam logic [PHASE_W-1:0] START_PHASE = PHASE_W'(FRAME_START_PHASE);
  localparam int unsigned WAIT_W = $clog2(LUT_ACCESS_MAX + 1);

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

  // wait_q counts the access cycles before the current one
  a_apb_ready_in_time :
  assert property (@(posedge clk) disable iff (!presetn)
    access && (wait_q == WAIT_W'(LUT_ACCESS_MAX - 1)) |-> pready);

  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready && !pslverr && (prdata == '0));

  a_apb_known :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown(
      {pready, pslverr}
  ) && (pready -> !$isunknown(
      prdata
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

  a_bank_known :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown(bank));

endmodule

bind btp_control btp_control_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .lut_req       (lut_access.req),
    .lut_write     (lut_access.write),
    .lut_addr      (lut_access.addr),
    .lut_wdata     (lut_access.wdata),
    .lut_ack       (lut_access.ack),
    .locked        (timing.locked),
    .phase         (timing.phase),
    .slot          (timing.slot),
    .relock        (timing.relock),
    .bank          (timing.bank),
    .resync_pending(u_timer.resync_pending_q),
    .frame_start   (frame.start)
);
