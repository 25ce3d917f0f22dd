// =============================================================================
// btp_ctrl_regs.sv : APB slave, register map and configuration
// =============================================================================

module btp_ctrl_regs
  import btp_pkg::*;
#(
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Calibration LUT access
    output logic                      lut_req,
    output logic                      lut_write,
    output logic [LUT_MEM_ADDR_W-1:0] lut_addr,
    output logic [      ENERGY_W-1:0] lut_wdata,
    input  logic                      lut_ack,
    input  logic [      ENERGY_W-1:0] lut_rdata,

    // Timer state as it will read in the next cycle
    input logic               locked_next,
    input logic               resync_pending_next,
    input logic               misaligned_next,
    input logic               input_error_next,
    input logic               cmd_error_next,
    input logic [ XING_W-1:0] xing_num_next,
    input logic [COUNT_W-1:0] misalign_count_next,
    input logic [COUNT_W-1:0] input_err_count_next,
    input logic [COUNT_W-1:0] cmd_err_count_next,
    input logic [COUNT_W-1:0] l1a_count_next,
    input logic               swap_boundary,

    // Status clears to the timer
    output logic clear_misaligned,
    output logic clear_input_error,
    output logic clear_cmd_error,
    output logic clear_misalign_count,
    output logic clear_input_err_count,
    output logic clear_cmd_err_count,
    output logic clear_l1a_count,

    // Voted configuration
    output logic [NUM_CHANNELS-1:0]                                         mask,
    output logic [NUM_CHANNELS-1:0][  PEDESTAL_W-1:0]                       pedestal,
    output logic [NUM_CHANNELS-1:0]                                         phase_sel,
    output logic [NUM_CHANNELS-1:0][     DELAY_W-1:0]                       delay,
    output logic [NUM_CHANNELS-1:0][     SCALE_W-1:0]                       scale,
    output logic [       BANKS-1:0][NUM_CHANNELS-1:0][TAPS-1:0][COEF_W-1:0] coef,
    output logic [   NUM_LANES-1:0][ LANE_MODE_W-1:0]                       lane_mode,
    output logic [   NUM_LANES-1:0][LANE_CONST_W-1:0]                       lane_const,
    output logic [      XING_W-1:0]                                         orbit_len,
    output logic [      XING_W-1:0]                                         bcr_offset,
    output logic                                                            bank
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned REGION_W = 8;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned INDEX_W = OFFSET_W - 2;
  localparam int unsigned CH_SEL_W = $clog2(NUM_CHANNELS);
  localparam int unsigned MASK0_W = (NUM_CHANNELS < 32) ? NUM_CHANNELS : 32;
  localparam int unsigned MASK1_W = (NUM_CHANNELS > 32) ? NUM_CHANNELS - 32 : 1;
  localparam int unsigned LANE_MODES_W = NUM_LANES * LANE_MODE_W;
  localparam int unsigned CH_CFG_W = SCALE_W + DELAY_W + 1 + PEDESTAL_W;
  localparam int unsigned COEF_SET_W = TAPS * COEF_W;
  localparam int unsigned SCRUB_W = $clog2(SCRUB_PERIOD);

  localparam logic [REGION_W-1:0] REGION_GLOBAL = 8'h00;
  localparam logic [REGION_W-1:0] REGION_CHANNEL = 8'h01;
  localparam logic [REGION_W-1:0] REGION_COEF = 8'h02;
  localparam logic [1:0] REGION_LUT = 2'b01;

  localparam logic [OFFSET_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [OFFSET_W-1:0] OFFSET_BUILD = 12'h004;
  localparam logic [OFFSET_W-1:0] OFFSET_LATENCY = 12'h008;
  localparam logic [OFFSET_W-1:0] OFFSET_STATUS = 12'h010;
  localparam logic [OFFSET_W-1:0] OFFSET_BANK_SWAP = 12'h014;
  localparam logic [OFFSET_W-1:0] OFFSET_XING_NUM = 12'h018;
  localparam logic [OFFSET_W-1:0] OFFSET_ORBIT_LEN = 12'h020;
  localparam logic [OFFSET_W-1:0] OFFSET_BCR_OFFSET = 12'h024;
  localparam logic [OFFSET_W-1:0] OFFSET_MASK0 = 12'h030;
  localparam logic [OFFSET_W-1:0] OFFSET_MASK1 = 12'h034;
  localparam logic [OFFSET_W-1:0] OFFSET_LANE_MODE = 12'h040;
  localparam logic [OFFSET_W-1:0] OFFSET_LANE_CONST0 = 12'h044;
  localparam logic [OFFSET_W-1:0] OFFSET_MISALIGN_COUNT = 12'h080;
  localparam logic [OFFSET_W-1:0] OFFSET_INPUT_ERR_COUNT = 12'h084;
  localparam logic [OFFSET_W-1:0] OFFSET_CMD_ERR_COUNT = 12'h088;
  localparam logic [OFFSET_W-1:0] OFFSET_TMR_ERR_COUNT = 12'h08C;
  localparam logic [OFFSET_W-1:0] OFFSET_L1A_COUNT = 12'h090;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4254_5047;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE   = APB_DATA_W'(NUM_CHANNELS)
                                                  | (APB_DATA_W'(NUM_ENGINES) << 8)
                                                  | (APB_DATA_W'(NUM_LANES) << 16)
                                                  | (APB_DATA_W'(LANE_WIDTH) << 20);
  localparam logic [APB_DATA_W-1:0] LATENCY_VALUE = APB_DATA_W'(LATENCY_CYCLES);

  // STATUS bits
  localparam int unsigned STATUS_LOCKED = 0;
  localparam int unsigned STATUS_RESYNC_PENDING = 1;
  localparam int unsigned STATUS_BANK = 2;
  localparam int unsigned STATUS_SWAP_PENDING = 3;
  localparam int unsigned STATUS_MISALIGNED = 8;
  localparam int unsigned STATUS_INPUT_ERROR = 9;
  localparam int unsigned STATUS_CMD_ERROR = 10;

  // CH_CFG fields
  localparam int unsigned CH_PEDESTAL_LSB = 0;
  localparam int unsigned CH_PHASE_SEL_BIT = 12;
  localparam int unsigned CH_DELAY_LSB = 16;
  localparam int unsigned CH_SCALE_LSB = 20;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_GLOBAL,
    TARGET_CHANNEL,
    TARGET_COEF,
    TARGET_LUT
  } target_e;

  // ---------------------------------------------------------------------------
  // Configuration values
  // ---------------------------------------------------------------------------
  logic    [     MASK0_W-1:0]                                   mask0;
  logic    [     MASK1_W-1:0]                                   mask1;
  logic    [LANE_MODES_W-1:0]                                   lane_modes;
  logic    [NUM_CHANNELS-1:0][    CH_CFG_W-1:0]                 channel_cfg;
  logic    [       BANKS-1:0][NUM_CHANNELS-1:0][COEF_SET_W-1:0] coef_set;
  logic    [      XING_W-1:0]                                   orbit_len_value;
  logic    [      XING_W-1:0]                                   bcr_offset_value;
  logic                                                         bank_value;
  logic                                                         swap_pending_q;
  logic    [     COUNT_W-1:0]                                   tmr_err_count_next;

  // ---------------------------------------------------------------------------
  // Setup-cycle decode
  // ---------------------------------------------------------------------------
  logic                                                         setup;
  logic    [    REGION_W-1:0]                                   region;
  logic    [    OFFSET_W-1:0]                                   offset;
  logic    [     INDEX_W-1:0]                                   index;
  logic                                                         aligned;
  logic                                                         channel_in_range;
  logic                                                         coef_in_range;
  logic                                                         lut_in_range;
  target_e                                                      target;
  logic                                                         global_hit;
  logic                                                         global_writable;
  logic                                                         value_error;
  logic                                                         access_error;
  logic    [  APB_DATA_W-1:0]                                   global_rdata;
  logic    [  APB_DATA_W-1:0]                                   channel_rdata;
  logic    [  COEF_SET_W-1:0]                                   coef_group;
  logic    [  APB_DATA_W-1:0]                                   coef_rdata;
  logic    [  APB_DATA_W-1:0]                                   read_data;
  logic    [    CH_CFG_W-1:0]                                   channel_word;
  logic    [NUM_CHANNELS-1:0]                                   mask_all;

  assign setup            = presetn && psel && !penable;
  assign region           = paddr[APB_ADDR_W-1-:REGION_W];
  assign offset           = paddr[OFFSET_W-1:0];
  assign index            = paddr[OFFSET_W-1:2];
  assign aligned          = (paddr[1:0] == 2'b00);

  assign channel_in_range = (index < INDEX_W'(NUM_CHANNELS));
  assign coef_in_range    = ({1'b0, paddr[5+:CH_IDX_W]} < (CH_IDX_W + 1)'(NUM_CHANNELS));
  assign lut_in_range     = ({1'b0, paddr[12+:CH_IDX_W]} < (CH_IDX_W + 1)'(NUM_CHANNELS));

  always_comb begin
    target = TARGET_NONE;
    if (aligned) begin
      if (region == REGION_GLOBAL) begin
        target = TARGET_GLOBAL;
      end else if ((region == REGION_CHANNEL) && channel_in_range) begin
        target = TARGET_CHANNEL;
      end else if ((region == REGION_COEF) && coef_in_range) begin
        target = TARGET_COEF;
      end else if ((paddr[19:18] == REGION_LUT) && lut_in_range) begin
        target = TARGET_LUT;
      end
    end
  end

  assign mask_all = NUM_CHANNELS'({mask1, mask0});

  // Global registers
  always_comb begin
    global_hit      = 1'b1;
    global_writable = 1'b1;
    global_rdata    = '0;
    case (offset)
      OFFSET_ID: begin
        global_writable = 1'b0;
        global_rdata    = ID_VALUE;
      end
      OFFSET_BUILD: begin
        global_writable = 1'b0;
        global_rdata    = BUILD_VALUE;
      end
      OFFSET_LATENCY: begin
        global_writable = 1'b0;
        global_rdata    = LATENCY_VALUE;
      end
      OFFSET_STATUS: begin
        global_rdata[STATUS_LOCKED]         = locked_next;
        global_rdata[STATUS_RESYNC_PENDING] = resync_pending_next;
        global_rdata[STATUS_BANK]           = bank_value ^ (swap_boundary && swap_pending_q);
        global_rdata[STATUS_SWAP_PENDING]   = swap_pending_q && !swap_boundary;
        global_rdata[STATUS_MISALIGNED]     = misaligned_next;
        global_rdata[STATUS_INPUT_ERROR]    = input_error_next;
        global_rdata[STATUS_CMD_ERROR]      = cmd_error_next;
      end
      OFFSET_BANK_SWAP: begin
        global_rdata = '0;
      end
      OFFSET_XING_NUM: begin
        global_writable = 1'b0;
        global_rdata    = APB_DATA_W'(xing_num_next);
      end
      OFFSET_ORBIT_LEN: begin
        global_rdata = APB_DATA_W'(orbit_len_value);
      end
      OFFSET_BCR_OFFSET: begin
        global_rdata = APB_DATA_W'(bcr_offset_value);
      end
      OFFSET_MASK0: begin
        global_rdata = APB_DATA_W'(mask0);
      end
      OFFSET_MASK1: begin
        global_hit   = (NUM_CHANNELS > 32);
        global_rdata = APB_DATA_W'(mask1);
      end
      OFFSET_LANE_MODE: begin
        global_rdata = APB_DATA_W'(lane_modes);
      end
      OFFSET_MISALIGN_COUNT: begin
        global_rdata = misalign_count_next;
      end
      OFFSET_INPUT_ERR_COUNT: begin
        global_rdata = input_err_count_next;
      end
      OFFSET_CMD_ERR_COUNT: begin
        global_rdata = cmd_err_count_next;
      end
      OFFSET_TMR_ERR_COUNT: begin
        global_rdata = tmr_err_count_next;
      end
      OFFSET_L1A_COUNT: begin
        global_rdata = l1a_count_next;
      end
      default: begin
        global_hit = 1'b0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (offset == OFFSET_LANE_CONST0 + OFFSET_W'(4 * lane)) begin
            global_hit   = 1'b1;
            global_rdata = lane_const[lane];
          end
        end
      end
    endcase
  end

  // Channel and coefficient registers
  assign channel_word = channel_cfg[paddr[2+:CH_SEL_W]];

  always_comb begin
    channel_rdata                              = '0;
    channel_rdata[CH_PEDESTAL_LSB+:PEDESTAL_W] = channel_word[0+:PEDESTAL_W];
    channel_rdata[CH_PHASE_SEL_BIT]            = channel_word[PEDESTAL_W];
    channel_rdata[CH_DELAY_LSB+:DELAY_W]       = channel_word[PEDESTAL_W+1+:DELAY_W];
    channel_rdata[CH_SCALE_LSB+:SCALE_W]       = channel_word[PEDESTAL_W+1+DELAY_W+:SCALE_W];
  end

  assign coef_group = coef_set[paddr[11]][paddr[5+:CH_SEL_W]];
  assign coef_rdata = APB_DATA_W'(coef_group[paddr[4:2]*COEF_W+:COEF_W]);

  always_comb begin
    case (target)
      TARGET_GLOBAL:  read_data = global_rdata;
      TARGET_CHANNEL: read_data = channel_rdata;
      TARGET_COEF:    read_data = coef_rdata;
      default:        read_data = '0;
    endcase
  end

  assign value_error  = pwrite && (target == TARGET_GLOBAL) && (offset == OFFSET_ORBIT_LEN)
                     && (pwdata[XING_W-1:0] == '0);
  assign access_error = (target == TARGET_NONE)
                     || ((target == TARGET_GLOBAL)
                         && (!global_hit || (pwrite && !global_writable) || value_error))
                     || ((target == TARGET_LUT) && !rst_n);

  // ---------------------------------------------------------------------------
  // Decode registers
  // ---------------------------------------------------------------------------
  target_e                  target_q;
  logic                     write_q;
  logic                     error_q;
  logic    [   INDEX_W-1:0] index_q;
  logic    [COEF_SET_W-1:0] coef_group_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      target_q     <= TARGET_NONE;
      write_q      <= 1'b0;
      error_q      <= 1'b0;
      index_q      <= '0;
      coef_group_q <= '0;
    end else if (setup) begin
      target_q     <= target;
      write_q      <= pwrite;
      error_q      <= access_error;
      index_q      <= index;
      coef_group_q <= coef_group;
    end
  end

  // ---------------------------------------------------------------------------
  // Calibration LUT access
  // ---------------------------------------------------------------------------
  // The request handshake is reset by rst_n only. A request left by a transfer
  // that presetn cut runs to its acknowledge and is not owned, so its
  // acknowledge never completes a later transfer.
  logic                      lut_start;
  logic                      lut_busy_q;
  logic                      lut_owned_q;
  logic                      lut_launch;
  logic                      lut_done;
  logic                      lut_abort;
  logic                      lut_req_q;
  logic                      lut_write_q;
  logic [LUT_MEM_ADDR_W-1:0] lut_addr_q;
  logic [      ENERGY_W-1:0] lut_wdata_q;

  assign lut_start = setup && (target == TARGET_LUT) && rst_n;
  assign lut_launch = presetn && rst_n && !lut_req_q && (lut_start || (lut_busy_q && !lut_owned_q));
  assign lut_abort = lut_busy_q && !rst_n;
  assign lut_done = lut_busy_q && (lut_abort || (lut_req_q && lut_owned_q && lut_ack));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lut_req_q <= 1'b0;
    end else if (lut_launch) begin
      lut_req_q <= 1'b1;
    end else if (lut_req_q && lut_ack) begin
      lut_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lut_launch) begin
      lut_write_q <= pwrite;
      lut_addr_q  <= {paddr[12+:CH_IDX_W], paddr[2+:LUT_ADDR_W]};
      lut_wdata_q <= pwdata[ENERGY_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      lut_busy_q  <= 1'b0;
      lut_owned_q <= 1'b0;
    end else begin
      if (lut_start) begin
        lut_busy_q <= 1'b1;
      end else if (lut_done) begin
        lut_busy_q <= 1'b0;
      end
      if (lut_launch) begin
        lut_owned_q <= 1'b1;
      end else if (lut_abort || (lut_req_q && lut_ack)) begin
        lut_owned_q <= 1'b0;
      end
    end
  end

  assign lut_req   = lut_req_q;
  assign lut_write = lut_write_q;
  assign lut_addr  = lut_addr_q;
  assign lut_wdata = lut_wdata_q;

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  logic                  pready_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (setup && !lut_start) begin
      pready_q  <= 1'b1;
      pslverr_q <= access_error;
      prdata_q  <= (pwrite || access_error) ? '0 : read_data;
    end else if (lut_done) begin
      pready_q  <= 1'b1;
      pslverr_q <= lut_abort;
      prdata_q  <= (write_q || lut_abort) ? '0 : APB_DATA_W'(lut_rdata);
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end
  end

  // presetn gates the outputs in its first cycle, before the registers clear
  assign pready  = presetn && pready_q;
  assign pslverr = presetn && pslverr_q;
  assign prdata  = presetn ? prdata_q : '0;

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------
  logic                                      write_cycle;
  logic                                      global_write;
  logic [NUM_CHANNELS-1:0]                   channel_write;
  logic [       BANKS-1:0][NUM_CHANNELS-1:0] coef_write;
  logic [   NUM_LANES-1:0]                   lane_const_write;
  logic [    CH_CFG_W-1:0]                   channel_write_data;
  logic [  COEF_SET_W-1:0]                   coef_write_data;
  logic                                      swap_request;
  logic                                      tmr_count_clear;

  assign write_cycle  = presetn && pready_q && write_q && !error_q;
  assign global_write = write_cycle && (target_q == TARGET_GLOBAL);

  function automatic logic global_at(input logic [INDEX_W-1:0] write_index,
                                     input logic [OFFSET_W-1:0] register_offset);
    return {write_index, 2'b00} == register_offset;
  endfunction

  assign clear_misaligned = global_write && global_at(
      index_q, OFFSET_STATUS
  ) && pwdata[STATUS_MISALIGNED];
  assign clear_input_error = global_write && global_at(
      index_q, OFFSET_STATUS
  ) && pwdata[STATUS_INPUT_ERROR];
  assign clear_cmd_error = global_write && global_at(
      index_q, OFFSET_STATUS
  ) && pwdata[STATUS_CMD_ERROR];
  assign clear_misalign_count = global_write && global_at(index_q, OFFSET_MISALIGN_COUNT);
  assign clear_input_err_count = global_write && global_at(index_q, OFFSET_INPUT_ERR_COUNT);
  assign clear_cmd_err_count = global_write && global_at(index_q, OFFSET_CMD_ERR_COUNT);
  assign clear_l1a_count = global_write && global_at(index_q, OFFSET_L1A_COUNT);
  assign tmr_count_clear = global_write && global_at(index_q, OFFSET_TMR_ERR_COUNT);
  assign swap_request = global_write && global_at(index_q, OFFSET_BANK_SWAP) && pwdata[0];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_write
    assign lane_const_write[lane] = global_write && global_at(
        index_q, OFFSET_LANE_CONST0 + OFFSET_W'(4 * lane)
    );
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel_write
    assign channel_write[channel] = write_cycle && (target_q == TARGET_CHANNEL)
                                 && (index_q[CH_SEL_W-1:0] == CH_SEL_W'(channel));
    for (genvar coef_bank = 0; coef_bank < BANKS; coef_bank++) begin : g_bank
      assign coef_write[coef_bank][channel] = write_cycle && (target_q == TARGET_COEF)
                                           && (index_q[9] == 1'(coef_bank))
                                           && (index_q[3+:CH_SEL_W] == CH_SEL_W'(channel));
    end
  end

  assign channel_write_data = {
    pwdata[CH_SCALE_LSB+:SCALE_W],
    pwdata[CH_DELAY_LSB+:DELAY_W],
    pwdata[CH_PHASE_SEL_BIT],
    pwdata[CH_PEDESTAL_LSB+:PEDESTAL_W]
  };

  // The taps of one channel and bank share a register, so a tap write merges
  // into the set captured in the setup cycle.
  always_comb begin
    coef_write_data = coef_group_q;
    coef_write_data[index_q[2:0]*COEF_W+:COEF_W] = pwdata[COEF_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  logic [SCRUB_W-1:0] scrub_count_q;
  logic               scrub;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      scrub_count_q <= '0;
    end else begin
      scrub_count_q <= scrub_count_q + 1'b1;
    end
  end

  assign scrub = (scrub_count_q == SCRUB_W'(SCRUB_PERIOD - 1));

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  localparam int unsigned FIXED_REGS = 6;

  logic [  FIXED_REGS-1:0]                   fixed_mismatch;
  logic [   NUM_LANES-1:0]                   lane_mismatch;
  logic [NUM_CHANNELS-1:0]                   channel_mismatch;
  logic [       BANKS-1:0][NUM_CHANNELS-1:0] coef_mismatch;

  btp_tmr_reg #(
      .WIDTH      (MASK0_W),
      .RESET_VALUE('1)
  ) u_mask0 (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (global_write && global_at(index_q, OFFSET_MASK0)),
      .write_data(pwdata[MASK0_W-1:0]),
      .scrub     (scrub),
      .value     (mask0),
      .mismatch  (fixed_mismatch[0])
  );

  if (NUM_CHANNELS > 32) begin : g_mask1
    btp_tmr_reg #(
        .WIDTH      (MASK1_W),
        .RESET_VALUE('1)
    ) u_mask1 (
        .clk       (clk),
        .rst_n     (presetn),
        .write_en  (global_write && global_at(index_q, OFFSET_MASK1)),
        .write_data(pwdata[MASK1_W-1:0]),
        .scrub     (scrub),
        .value     (mask1),
        .mismatch  (fixed_mismatch[1])
    );
  end else begin : g_no_mask1
    assign mask1             = '0;
    assign fixed_mismatch[1] = 1'b0;
  end

  btp_tmr_reg #(
      .WIDTH      (XING_W),
      .RESET_VALUE(XING_W'(ORBIT_DEFAULT))
  ) u_orbit_len (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (global_write && global_at(index_q, OFFSET_ORBIT_LEN)),
      .write_data(pwdata[XING_W-1:0]),
      .scrub     (scrub),
      .value     (orbit_len_value),
      .mismatch  (fixed_mismatch[2])
  );

  btp_tmr_reg #(
      .WIDTH      (XING_W),
      .RESET_VALUE('0)
  ) u_bcr_offset (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (global_write && global_at(index_q, OFFSET_BCR_OFFSET)),
      .write_data(pwdata[XING_W-1:0]),
      .scrub     (scrub),
      .value     (bcr_offset_value),
      .mismatch  (fixed_mismatch[3])
  );

  btp_tmr_reg #(
      .WIDTH      (LANE_MODES_W),
      .RESET_VALUE('0)
  ) u_lane_mode (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (global_write && global_at(index_q, OFFSET_LANE_MODE)),
      .write_data(pwdata[LANE_MODES_W-1:0]),
      .scrub     (scrub),
      .value     (lane_modes),
      .mismatch  (fixed_mismatch[4])
  );

  btp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_bank (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (swap_boundary && swap_pending_q),
      .write_data(!bank_value),
      .scrub     (scrub),
      .value     (bank_value),
      .mismatch  (fixed_mismatch[5])
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    btp_tmr_reg #(
        .WIDTH      (LANE_CONST_W),
        .RESET_VALUE('0)
    ) u_lane_const (
        .clk       (clk),
        .rst_n     (presetn),
        .write_en  (lane_const_write[lane]),
        .write_data(pwdata[LANE_CONST_W-1:0]),
        .scrub     (scrub),
        .value     (lane_const[lane]),
        .mismatch  (lane_mismatch[lane])
    );

    assign lane_mode[lane] = lane_modes[lane*LANE_MODE_W+:LANE_MODE_W];
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    btp_tmr_reg #(
        .WIDTH      (CH_CFG_W),
        .RESET_VALUE('0)
    ) u_channel (
        .clk       (clk),
        .rst_n     (presetn),
        .write_en  (channel_write[channel]),
        .write_data(channel_write_data),
        .scrub     (scrub),
        .value     (channel_cfg[channel]),
        .mismatch  (channel_mismatch[channel])
    );

    assign pedestal[channel]  = channel_cfg[channel][0+:PEDESTAL_W];
    assign phase_sel[channel] = channel_cfg[channel][PEDESTAL_W];
    assign delay[channel]     = channel_cfg[channel][PEDESTAL_W+1+:DELAY_W];
    assign scale[channel]     = channel_cfg[channel][PEDESTAL_W+1+DELAY_W+:SCALE_W];

    for (genvar coef_bank = 0; coef_bank < BANKS; coef_bank++) begin : g_bank
      btp_tmr_reg #(
          .WIDTH      (COEF_SET_W),
          .RESET_VALUE('0)
      ) u_coef (
          .clk       (clk),
          .rst_n     (presetn),
          .write_en  (coef_write[coef_bank][channel]),
          .write_data(coef_write_data),
          .scrub     (scrub),
          .value     (coef_set[coef_bank][channel]),
          .mismatch  (coef_mismatch[coef_bank][channel])
      );

      assign coef[coef_bank][channel] = coef_set[coef_bank][channel];
    end
  end

  assign mask       = mask_all;
  assign orbit_len  = orbit_len_value;
  assign bcr_offset = bcr_offset_value;
  assign bank       = bank_value;

  // ---------------------------------------------------------------------------
  // Bank swap request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      swap_pending_q <= 1'b0;
    end else if (swap_request) begin
      swap_pending_q <= 1'b1;
    end else if (swap_boundary) begin
      swap_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // TMR error count
  // ---------------------------------------------------------------------------
  logic               any_mismatch;
  logic               scrub_hit_q;
  logic [COUNT_W-1:0] tmr_err_count_q;

  assign any_mismatch = (|fixed_mismatch) || (|lane_mismatch) || (|channel_mismatch)
                     || (|coef_mismatch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_hit_q <= 1'b0;
    end else begin
      scrub_hit_q <= scrub && any_mismatch;
    end
  end

  always_comb begin
    tmr_err_count_next = tmr_err_count_q;
    if (!rst_n) begin
      tmr_err_count_next = '0;
    end else if (tmr_count_clear) begin
      tmr_err_count_next = COUNT_W'(scrub_hit_q);
    end else if (scrub_hit_q && (tmr_err_count_q != '1)) begin
      tmr_err_count_next = tmr_err_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    tmr_err_count_q <= tmr_err_count_next;
  end

endmodule
