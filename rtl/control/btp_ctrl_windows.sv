// =============================================================================
// btp_ctrl_windows.sv : APB access to the memory windows
// =============================================================================

module btp_ctrl_windows
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB request
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,

    // Access conditions
    input logic raw_frozen,
    input logic spy_frozen,
    input logic playing,

    // Decode and completion
    output logic                  hit,
    output logic                  fault,
    output logic                  start,
    output logic                  done,
    output logic                  error,
    output logic [APB_DATA_W-1:0] rdata,
    output logic                  refused,

    // Memory ports
    btp_mem_if.master lut_access,
    btp_mem_if.master test_access,
    btp_mem_if.master raw_access,
    btp_mem_if.master spy_access
);

  // ---------------------------------------------------------------------------
  // Address fields
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BEAT_LSB = 6;
  localparam int unsigned RAW_POS_LSB = 9;
  localparam int unsigned LUT_SPARE_LSB = WORD_LSB + LUT_WORD_ADDR_W;
  localparam int unsigned LUT_CH_LSB = 12;
  localparam int unsigned SPY_HALF_BIT = 2;
  localparam int unsigned SPY_CH_LSB = 3;
  localparam int unsigned SPY_POS_LSB = 9;

  localparam logic [1:0] REGION_LUT = 2'b01;
  localparam logic [5:0] REGION_TEST = 6'b10_0000;
  localparam logic [2:0] REGION_RAW = 3'b101;
  localparam logic [3:0] REGION_SPY = 4'hC;

  // ---------------------------------------------------------------------------
  // Window decode
  // ---------------------------------------------------------------------------
  logic setup;
  logic aligned;
  logic beat_in_range;
  logic lut_hit;
  logic test_hit;
  logic raw_hit;
  logic spy_hit;

  assign setup = presetn && psel && !penable;
  assign aligned = (paddr[1:0] == 2'b00);
  assign beat_in_range    = (paddr[WORD_LSB+:WORD_IDX_W] < WORD_IDX_W'(TEST_WORDS))
                         && ({1'b0, paddr[BEAT_LSB+:BEAT_IDX_W]} < (BEAT_IDX_W + 1)'(BEATS));

  assign lut_hit = aligned && (paddr[19:18] == REGION_LUT)
                && (paddr[LUT_CH_LSB-1:LUT_SPARE_LSB] == '0)
                && ({1'b0, paddr[LUT_CH_LSB+:CH_IDX_W]} < (CH_IDX_W + 1)'(NUM_CHANNELS));
  assign test_hit = aligned && (paddr[19:14] == REGION_TEST) && beat_in_range;
  assign raw_hit = aligned && (paddr[19:17] == REGION_RAW) && beat_in_range;
  assign spy_hit = aligned && (paddr[19:16] == REGION_SPY)
                && ({1'b0, paddr[SPY_CH_LSB+:CH_IDX_W]} < (CH_IDX_W + 1)'(NUM_CHANNELS));

  // Errors known in the setup cycle, which complete in the first access cycle
  assign hit = lut_hit || test_hit || raw_hit || spy_hit;
  assign fault = !rst_n || ((raw_hit || spy_hit) && pwrite);
  assign start = setup && hit && !fault;

  // ---------------------------------------------------------------------------
  // Calibration LUT
  // ---------------------------------------------------------------------------
  logic                  lut_done;
  logic                  lut_error;
  logic [LUT_WORD_W-1:0] lut_rdata;
  logic                  write_q;

  btp_ctrl_mem_port #(
      .ADDR_W      (LUT_MEM_ADDR_W),
      .DATA_W      (LUT_WORD_W),
      .EARLY_LAUNCH(1'b1)
  ) u_lut_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .start     (start && lut_hit),
      .write     (pwrite),
      .start_addr({paddr[LUT_CH_LSB+:CH_IDX_W], paddr[WORD_LSB+:LUT_WORD_ADDR_W]}),
      .wdata     (pwdata[LUT_WORD_W-1:0]),
      .allowed   (1'b1),
      .done      (lut_done),
      .error     (lut_error),
      .rdata     (lut_rdata),
      .mem_req   (lut_access.req),
      .mem_write (lut_access.write),
      .mem_addr  (lut_access.addr),
      .mem_wdata (lut_access.wdata),
      .mem_ack   (lut_access.ack),
      .mem_error (lut_access.error),
      .mem_rdata (lut_access.rdata)
  );

  always_ff @(posedge clk) begin
    if (setup) begin
      write_q <= pwrite;
    end
  end

  // ---------------------------------------------------------------------------
  // Test memory
  // ---------------------------------------------------------------------------
  // An access is refused while a playback run is in progress, so software
  // never changes a crossing that is being played. A refusal, or an abort by
  // rst_n, completes in the cycle it is seen, ahead of the response register.
  logic                  test_done;
  logic                  test_error;
  logic [APB_DATA_W-1:0] test_rdata;

  btp_ctrl_mem_port #(
      .ADDR_W(TEST_MEM_ADDR_W)
  ) u_test_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .start     (start && test_hit),
      .write     (pwrite),
      .start_addr(paddr[WORD_LSB+:TEST_MEM_ADDR_W]),
      .wdata     (pwdata),
      .allowed   (!playing),
      .done      (test_done),
      .error     (test_error),
      .rdata     (test_rdata),
      .mem_req   (test_access.req),
      .mem_write (test_access.write),
      .mem_addr  (test_access.addr),
      .mem_wdata (test_access.wdata),
      .mem_ack   (test_access.ack),
      .mem_error (test_access.error),
      .mem_rdata (test_access.rdata)
  );

  // ---------------------------------------------------------------------------
  // History reads
  // ---------------------------------------------------------------------------
  logic                      raw_done;
  logic                      raw_error;
  logic [    APB_DATA_W-1:0] raw_rdata;
  logic [RAW_MEM_ADDR_W-1:0] raw_start_addr;
  logic                      spy_done;
  logic                      spy_error;
  logic [    APB_DATA_W-1:0] spy_rdata;
  logic [SPY_MEM_ADDR_W-1:0] spy_start_addr;

  assign raw_start_addr = {
    paddr[RAW_POS_LSB+:HIST_POS_W], paddr[BEAT_LSB+:BEAT_IDX_W], paddr[WORD_LSB+:WORD_IDX_W]
  };
  assign spy_start_addr = {
    paddr[SPY_POS_LSB+:SPY_POS_W], paddr[SPY_CH_LSB+:CH_IDX_W], paddr[SPY_HALF_BIT]
  };

  btp_ctrl_mem_port #(
      .ADDR_W(RAW_MEM_ADDR_W)
  ) u_raw_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .start     (start && raw_hit),
      .write     (1'b0),
      .start_addr(raw_start_addr),
      .wdata     ('0),
      .allowed   (raw_frozen),
      .done      (raw_done),
      .error     (raw_error),
      .rdata     (raw_rdata),
      .mem_req   (raw_access.req),
      .mem_write (raw_access.write),
      .mem_addr  (raw_access.addr),
      .mem_wdata (raw_access.wdata),
      .mem_ack   (raw_access.ack),
      .mem_error (raw_access.error),
      .mem_rdata (raw_access.rdata)
  );

  btp_ctrl_mem_port #(
      .ADDR_W(SPY_MEM_ADDR_W)
  ) u_spy_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .start     (start && spy_hit),
      .write     (1'b0),
      .start_addr(spy_start_addr),
      .wdata     ('0),
      .allowed   (spy_frozen),
      .done      (spy_done),
      .error     (spy_error),
      .rdata     (spy_rdata),
      .mem_req   (spy_access.req),
      .mem_write (spy_access.write),
      .mem_addr  (spy_access.addr),
      .mem_wdata (spy_access.wdata),
      .mem_ack   (spy_access.ack),
      .mem_error (spy_access.error),
      .mem_rdata (spy_access.rdata)
  );

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  // One transfer is in flight at a time, so at most one port completes
  assign refused = test_done && test_error;

  always_comb begin
    done  = lut_done || (test_done && !test_error) || raw_done || spy_done;
    error = (lut_done && lut_error) || (raw_done && raw_error) || (spy_done && spy_error);
    rdata = '0;
    if (lut_done && !write_q && !lut_error) begin
      rdata = APB_DATA_W'(lut_rdata);
    end else if (test_done && !test_error && !write_q) begin
      rdata = test_rdata;
    end else if (raw_done && !raw_error) begin
      rdata = raw_rdata;
    end else if (spy_done && !spy_error) begin
      rdata = spy_rdata;
    end
  end

endmodule
