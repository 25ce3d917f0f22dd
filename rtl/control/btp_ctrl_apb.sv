// =============================================================================
// btp_ctrl_apb.sv : APB slave, register map decode and read data
// =============================================================================

module btp_ctrl_apb
  import btp_pkg::*;
#(
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned INDEX_W = 10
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

    // Memory windows
    input logic                  window_hit,
    input logic                  window_fault,
    input logic                  window_start,
    input logic                  window_done,
    input logic                  window_error,
    input logic [APB_DATA_W-1:0] window_rdata,
    input logic                  window_refused,

    // Raw-path status
    input logic                   raw_frozen,
    input logic                   spy_frozen,
    input logic [EVENT_NUM_W-1:0] event_num,
    input logic [ HIST_POS_W-1:0] raw_pos,
    input logic [     XING_W-1:0] raw_pos_xing,
    input logic [  SPY_POS_W-1:0] spy_pos,
    input logic [     XING_W-1:0] spy_pos_xing,

    // Raw-path commands, one cycle after the write access
    output logic trigger_raw,
    output logic trigger_spy,
    output logic unfreeze_raw,
    output logic unfreeze_spy,

    // Playback commands, one cycle after the write access, and status
    output logic                   play_arm,
    output logic                   play_start,
    output logic                   play_stop,
    input  logic                   play_running,
    input  logic                   play_armed,
    input  logic [TEST_XING_W-1:0] last_xing,
    input  logic                   loop,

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

    // Status clears to the timer
    output logic clear_misaligned,
    output logic clear_input_error,
    output logic clear_cmd_error,
    output logic clear_misalign_count,
    output logic clear_input_err_count,
    output logic clear_cmd_err_count,
    output logic clear_l1a_count,

    // Configuration writes in the access cycle
    output logic                   mask0_write,
    output logic                   mask1_write,
    output logic                   orbit_len_write,
    output logic                   bcr_offset_write,
    output logic                   lane_mode_write,
    output logic                   readout_cfg_write,
    output logic                   freeze_cfg_write,
    output logic                   playback_cfg_write,
    output logic [  NUM_LANES-1:0] lane_const_write,
    output logic                   tmr_count_clear,
    output logic [ APB_DATA_W-1:0] write_data,
    output logic [ LOOKBACK_W-1:0] write_lookback,
    output logic [ NSAMPLES_W-1:0] write_nsamples,
    output logic                   write_freeze_raw,
    output logic                   write_freeze_spy,
    output logic [TEST_XING_W-1:0] write_last_xing,
    output logic                   write_loop,

    // Channel tiles: writes in the access cycle, reads in the first access cycle
    output logic                                    channel_write,
    output logic                                    coef_write,
    output logic [     INDEX_W-1:0]                 write_index,
    output logic                                    channel_read,
    output logic                                    coef_read,
    output logic [     INDEX_W-1:0]                 read_index,
    input  logic [NUM_CHANNELS-1:0][APB_DATA_W-1:0] tile_data,

    // Voted global configuration
    input logic [NUM_CHANNELS-1:0]                   mask,
    input logic [   NUM_LANES-1:0][ LANE_MODE_W-1:0] lane_mode,
    input logic [   NUM_LANES-1:0][LANE_CONST_W-1:0] lane_const,
    input logic [      XING_W-1:0]                   orbit_len,
    input logic [      XING_W-1:0]                   bcr_offset,
    input logic                                      bank,
    input logic [  LOOKBACK_W-1:0]                   lookback,
    input logic [  NSAMPLES_W-1:0]                   nsamples,
    input logic                                      freeze_raw_on_accept,
    input logic                                      freeze_spy_on_accept,
    input logic [     COUNT_W-1:0]                   tmr_err_count_next,

    // Status flags and counters
    input  logic               overflow_next,
    input  logic [COUNT_W-1:0] overflow_count_next,
    input  logic               swap_pending,
    input  logic               bank_swap,
    output logic               clear_overflow,
    output logic               clear_overflow_count,
    output logic               swap_request
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned REGION_W = 8;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned MASK_WORDS_W = 2 * APB_DATA_W;

  localparam logic [REGION_W-1:0] REGION_GLOBAL = 8'h00;
  localparam logic [REGION_W-1:0] REGION_CHANNEL = 8'h01;
  localparam logic [REGION_W-1:0] REGION_COEF = 8'h02;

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
  localparam logic [OFFSET_W-1:0] OFFSET_OVERFLOW_COUNT = 12'h094;
  localparam logic [OFFSET_W-1:0] OFFSET_READOUT_CFG = 12'h0C0;
  localparam logic [OFFSET_W-1:0] OFFSET_FREEZE_CFG = 12'h0C4;
  localparam logic [OFFSET_W-1:0] OFFSET_FREEZE_CMD = 12'h0C8;
  localparam logic [OFFSET_W-1:0] OFFSET_EVENT_NUM = 12'h0CC;
  localparam logic [OFFSET_W-1:0] OFFSET_RAW_POS = 12'h0D0;
  localparam logic [OFFSET_W-1:0] OFFSET_SPY_POS = 12'h0D4;
  localparam logic [OFFSET_W-1:0] OFFSET_PLAYBACK_CFG = 12'h0E0;
  localparam logic [OFFSET_W-1:0] OFFSET_PLAYBACK_CMD = 12'h0E4;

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
  localparam int unsigned STATUS_OVERFLOW = 11;
  localparam int unsigned STATUS_RAW_FROZEN = 16;
  localparam int unsigned STATUS_SPY_FROZEN = 17;
  localparam int unsigned STATUS_PLAYBACK = 18;
  localparam int unsigned STATUS_PLAYBACK_ARMED = 19;

  // READOUT_CFG, FREEZE_CFG and FREEZE_CMD fields
  localparam int unsigned READOUT_LOOKBACK_LSB = 0;
  localparam int unsigned READOUT_NSAMPLES_LSB = 8;
  localparam int unsigned FREEZE_RAW_BIT = 0;
  localparam int unsigned FREEZE_SPY_BIT = 1;
  localparam int unsigned TRIGGER_RAW_BIT = 0;
  localparam int unsigned TRIGGER_SPY_BIT = 1;
  localparam int unsigned UNFREEZE_RAW_BIT = 2;
  localparam int unsigned UNFREEZE_SPY_BIT = 3;

  // RAW_POS and SPY_POS fields
  localparam int unsigned POS_XING_LSB = 16;

  // PLAYBACK_CFG and PLAYBACK_CMD fields
  localparam int unsigned PLAYBACK_XINGS_LSB = 0;
  localparam int unsigned PLAYBACK_LOOP_BIT = 8;
  localparam int unsigned PLAYBACK_ARM_BIT = 0;
  localparam int unsigned PLAYBACK_START_BIT = 1;
  localparam int unsigned PLAYBACK_STOP_BIT = 2;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_GLOBAL,
    TARGET_CHANNEL,
    TARGET_COEF,
    TARGET_MEMORY
  } target_e;

  // ---------------------------------------------------------------------------
  // Setup-cycle decode
  // ---------------------------------------------------------------------------
  logic                       setup;
  logic    [    REGION_W-1:0] region;
  logic    [    OFFSET_W-1:0] offset;
  logic    [     INDEX_W-1:0] index;
  logic                       aligned;
  logic                       channel_in_range;
  logic                       coef_in_range;
  target_e                    target;
  logic                       global_hit;
  logic                       global_writable;
  logic                       value_error;
  logic                       access_error;
  logic    [  APB_DATA_W-1:0] global_rdata;
  logic    [  APB_DATA_W-1:0] read_data;
  logic    [MASK_WORDS_W-1:0] mask_words;

  assign setup = presetn && psel && !penable;
  assign region = paddr[APB_ADDR_W-1-:REGION_W];
  assign offset = paddr[OFFSET_W-1:0];
  assign index = paddr[OFFSET_W-1:2];
  assign aligned = (paddr[1:0] == 2'b00);

  assign channel_in_range = (index < INDEX_W'(NUM_CHANNELS));
  assign coef_in_range = ({1'b0, paddr[5+:CH_IDX_W]} < (CH_IDX_W + 1)'(NUM_CHANNELS));

  always_comb begin
    target = TARGET_NONE;
    if (aligned) begin
      if (region == REGION_GLOBAL) begin
        target = TARGET_GLOBAL;
      end else if ((region == REGION_CHANNEL) && channel_in_range) begin
        target = TARGET_CHANNEL;
      end else if ((region == REGION_COEF) && coef_in_range) begin
        target = TARGET_COEF;
      end else if (window_hit) begin
        target = TARGET_MEMORY;
      end
    end
  end

  // MASK0 and MASK1 as two words, MASK1 zero in the small build
  assign mask_words = MASK_WORDS_W'(mask);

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
        global_rdata[STATUS_BANK]           = bank ^ (bank_swap && rst_n);
        global_rdata[STATUS_SWAP_PENDING]   = swap_pending && !(bank_swap && rst_n);
        global_rdata[STATUS_MISALIGNED]     = misaligned_next;
        global_rdata[STATUS_INPUT_ERROR]    = input_error_next;
        global_rdata[STATUS_CMD_ERROR]      = cmd_error_next;
        global_rdata[STATUS_OVERFLOW]       = overflow_next;
        global_rdata[STATUS_RAW_FROZEN]     = raw_frozen;
        global_rdata[STATUS_SPY_FROZEN]     = spy_frozen;
      end
      OFFSET_BANK_SWAP: begin
        global_rdata = '0;
      end
      OFFSET_XING_NUM: begin
        global_writable = 1'b0;
        global_rdata    = APB_DATA_W'(xing_num_next);
      end
      OFFSET_ORBIT_LEN: begin
        global_rdata = APB_DATA_W'(orbit_len);
      end
      OFFSET_BCR_OFFSET: begin
        global_rdata = APB_DATA_W'(bcr_offset);
      end
      OFFSET_MASK0: begin
        global_rdata = mask_words[0+:APB_DATA_W];
      end
      OFFSET_MASK1: begin
        global_hit   = (NUM_CHANNELS > 32);
        global_rdata = mask_words[APB_DATA_W+:APB_DATA_W];
      end
      OFFSET_LANE_MODE: begin
        global_rdata = APB_DATA_W'(lane_mode);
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
      OFFSET_OVERFLOW_COUNT: begin
        global_rdata = overflow_count_next;
      end
      OFFSET_READOUT_CFG: begin
        global_rdata[READOUT_LOOKBACK_LSB+:LOOKBACK_W] = lookback;
        global_rdata[READOUT_NSAMPLES_LSB+:NSAMPLES_W] = nsamples;
      end
      OFFSET_FREEZE_CFG: begin
        global_rdata[FREEZE_RAW_BIT] = freeze_raw_on_accept;
        global_rdata[FREEZE_SPY_BIT] = freeze_spy_on_accept;
      end
      OFFSET_FREEZE_CMD: begin
        global_rdata = '0;
      end
      OFFSET_EVENT_NUM: begin
        global_writable              = 1'b0;
        global_rdata[0+:EVENT_NUM_W] = event_num;
      end
      OFFSET_RAW_POS: begin
        global_writable                    = 1'b0;
        global_rdata[0+:HIST_POS_W]        = raw_pos;
        global_rdata[POS_XING_LSB+:XING_W] = raw_pos_xing;
      end
      OFFSET_SPY_POS: begin
        global_writable                    = 1'b0;
        global_rdata[0+:SPY_POS_W]         = spy_pos;
        global_rdata[POS_XING_LSB+:XING_W] = spy_pos_xing;
      end
      OFFSET_PLAYBACK_CFG: begin
        global_rdata[PLAYBACK_XINGS_LSB+:TEST_XING_W] = last_xing;
        global_rdata[PLAYBACK_LOOP_BIT]               = loop;
      end
      OFFSET_PLAYBACK_CMD: begin
        global_rdata = '0;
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

  // ---------------------------------------------------------------------------
  // Tile read select
  // ---------------------------------------------------------------------------
  // The select goes out to the tiles from flops loaded at the end of the setup
  // cycle, because the path from paddr to every tile and back cannot close in
  // one cycle. The read then takes one wait state.
  logic                  tile_read;
  logic                  channel_read_q;
  logic                  coef_read_q;
  logic                  tile_read_q;
  logic                  index_clk;
  logic [   INDEX_W-1:0] read_index_q;
  logic [APB_DATA_W-1:0] tile_rdata;

  assign tile_read = setup && !pwrite && ((target == TARGET_CHANNEL) || (target == TARGET_COEF));

  always_ff @(posedge clk) begin
    if (!presetn) begin
      channel_read_q <= 1'b0;
      coef_read_q    <= 1'b0;
    end else if (tile_read || tile_read_q) begin
      channel_read_q <= tile_read && (target == TARGET_CHANNEL);
      coef_read_q    <= tile_read && (target == TARGET_COEF);
    end
  end

  btp_clock_gate u_index_gate (
      .clk      (clk),
      .enable   (tile_read),
      .gated_clk(index_clk)
  );

  always_ff @(posedge index_clk) begin
    read_index_q <= index;
  end

  assign tile_read_q  = channel_read_q || coef_read_q;
  assign channel_read = channel_read_q;
  assign coef_read    = coef_read_q;
  assign read_index   = read_index_q;

  // Every word but the addressed tile's is zero
  always_comb begin
    tile_rdata = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      tile_rdata = tile_rdata | tile_data[channel];
    end
  end

  assign read_data = (target == TARGET_GLOBAL) ? global_rdata : '0;

  // Out-of-range values
  logic readout_error;

  assign write_lookback = pwdata[READOUT_LOOKBACK_LSB+:LOOKBACK_W];
  assign write_nsamples = pwdata[READOUT_NSAMPLES_LSB+:NSAMPLES_W];
  assign readout_error  = (write_lookback > LOOKBACK_W'(LOOKBACK_MAX))
                       || (write_nsamples < NSAMPLES_W'(NSAMPLES_MIN))
                       || (write_nsamples > NSAMPLES_W'(NSAMPLES_MAX));

  assign value_error  = pwrite && (target == TARGET_GLOBAL)
                     && (((offset == OFFSET_ORBIT_LEN) && (pwdata[XING_W-1:0] == '0))
                         || ((offset == OFFSET_READOUT_CFG) && readout_error));
  assign access_error = (target == TARGET_NONE)
                     || ((target == TARGET_GLOBAL)
                         && (!global_hit || (pwrite && !global_writable) || value_error))
                     || ((target == TARGET_MEMORY) && window_fault);

  // ---------------------------------------------------------------------------
  // Decode registers
  // ---------------------------------------------------------------------------
  target_e               target_q;
  logic                  write_q;
  logic                  error_q;
  logic    [INDEX_W-1:0] index_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      target_q <= TARGET_NONE;
      write_q  <= 1'b0;
      error_q  <= 1'b0;
      index_q  <= '0;
    end else if (setup) begin
      target_q <= target;
      write_q  <= pwrite;
      error_q  <= access_error;
      index_q  <= index;
    end
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  // Global register reads are sampled in the setup cycle. The raw-path fields
  // give their value in that cycle, every other field its access-cycle value.
  logic                  pready_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  memory_busy_q;
  logic                  memory_abort;
  logic                  refuse_now;
  logic                  status_read_q;
  logic                  command_write_q;
  logic                  command_refused;
  logic [APB_DATA_W-1:0] playback_status;

  // A memory transfer stays busy here until its pready, because rst_n must
  // still turn a completion already in the response register into PSLVERR.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      memory_busy_q <= 1'b0;
    end else if (window_start) begin
      memory_busy_q <= 1'b1;
    end else if (pready_q || refuse_now) begin
      memory_busy_q <= 1'b0;
    end
  end

  // Refusals and aborts complete in the cycle they are seen
  assign memory_abort = memory_busy_q && !rst_n;
  assign refuse_now   = window_refused || memory_abort;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (setup && !window_start && !tile_read) begin
      pready_q  <= 1'b1;
      pslverr_q <= access_error;
      prdata_q  <= (pwrite || access_error) ? '0 : read_data;
    end else if (tile_read_q) begin
      pready_q  <= 1'b1;
      pslverr_q <= 1'b0;
      prdata_q  <= tile_rdata;
    end else if (window_done && !memory_abort) begin
      pready_q  <= 1'b1;
      pslverr_q <= window_error;
      prdata_q  <= window_rdata;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end
  end

  // The playback bits of STATUS are merged in the access cycle itself,
  // because the run state is kept in ingress and has no next-cycle value here.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      status_read_q   <= 1'b0;
      command_write_q <= 1'b0;
    end else if (setup) begin
      status_read_q   <= !pwrite && (target == TARGET_GLOBAL) && (offset == OFFSET_STATUS);
      command_write_q <= pwrite && (target == TARGET_GLOBAL) && (offset == OFFSET_PLAYBACK_CMD);
    end
  end

  // A playback command refused in reset is known only in its access cycle
  assign command_refused = command_write_q && pready_q && !rst_n;

  always_comb begin
    playback_status                        = '0;
    playback_status[STATUS_PLAYBACK]       = status_read_q && play_running;
    playback_status[STATUS_PLAYBACK_ARMED] = status_read_q && play_armed;
  end

  // presetn gates the outputs in its first cycle, before the registers clear
  assign pready  = presetn && (pready_q || refuse_now);
  assign pslverr = presetn && (pslverr_q || command_refused || refuse_now);
  assign prdata  = (presetn && !refuse_now) ? (prdata_q | playback_status) : '0;

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------
  logic write_cycle;
  logic global_write;
  logic freeze_cmd_write;
  logic playback_cmd_write;

  assign write_cycle  = presetn && pready_q && write_q && !error_q;
  assign global_write = write_cycle && (target_q == TARGET_GLOBAL);

  function automatic logic global_at(input logic [INDEX_W-1:0] access_index,
                                     input logic [OFFSET_W-1:0] register_offset);
    return {access_index, 2'b00} == register_offset;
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
  assign clear_overflow = global_write && global_at(
      index_q, OFFSET_STATUS
  ) && pwdata[STATUS_OVERFLOW];
  assign clear_misalign_count = global_write && global_at(index_q, OFFSET_MISALIGN_COUNT);
  assign clear_input_err_count = global_write && global_at(index_q, OFFSET_INPUT_ERR_COUNT);
  assign clear_cmd_err_count = global_write && global_at(index_q, OFFSET_CMD_ERR_COUNT);
  assign clear_l1a_count = global_write && global_at(index_q, OFFSET_L1A_COUNT);
  assign clear_overflow_count = global_write && global_at(index_q, OFFSET_OVERFLOW_COUNT);
  assign tmr_count_clear = global_write && global_at(index_q, OFFSET_TMR_ERR_COUNT);
  assign swap_request = global_write && global_at(index_q, OFFSET_BANK_SWAP) && pwdata[0];
  assign freeze_cmd_write = global_write && global_at(index_q, OFFSET_FREEZE_CMD);

  assign mask0_write = global_write && global_at(index_q, OFFSET_MASK0);
  assign mask1_write = global_write && global_at(index_q, OFFSET_MASK1);
  assign orbit_len_write = global_write && global_at(index_q, OFFSET_ORBIT_LEN);
  assign bcr_offset_write = global_write && global_at(index_q, OFFSET_BCR_OFFSET);
  assign lane_mode_write = global_write && global_at(index_q, OFFSET_LANE_MODE);
  assign readout_cfg_write = global_write && global_at(index_q, OFFSET_READOUT_CFG);
  assign freeze_cfg_write = global_write && global_at(index_q, OFFSET_FREEZE_CFG);
  assign playback_cfg_write = global_write && global_at(index_q, OFFSET_PLAYBACK_CFG);
  assign playback_cmd_write = global_write && global_at(index_q, OFFSET_PLAYBACK_CMD);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_write
    assign lane_const_write[lane] = global_write && global_at(
        index_q, OFFSET_LANE_CONST0 + OFFSET_W'(4 * lane)
    );
  end

  // Each tile decodes its own channel from the index
  assign channel_write    = write_cycle && (target_q == TARGET_CHANNEL);
  assign coef_write       = write_cycle && (target_q == TARGET_COEF);
  assign write_index      = index_q;

  // Write fields
  assign write_data       = pwdata;
  assign write_freeze_raw = pwdata[FREEZE_RAW_BIT];
  assign write_freeze_spy = pwdata[FREEZE_SPY_BIT];
  assign write_last_xing  = pwdata[PLAYBACK_XINGS_LSB+:TEST_XING_W];
  assign write_loop       = pwdata[PLAYBACK_LOOP_BIT];

  // ---------------------------------------------------------------------------
  // Freeze commands
  // ---------------------------------------------------------------------------
  // A command written while rst_n is low is dropped. Registered, it would
  // reach the histories after a one-cycle reset and act there.
  logic freeze_command;

  assign freeze_command = freeze_cmd_write && rst_n;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      trigger_raw  <= 1'b0;
      trigger_spy  <= 1'b0;
      unfreeze_raw <= 1'b0;
      unfreeze_spy <= 1'b0;
    end else begin
      trigger_raw  <= freeze_command && pwdata[TRIGGER_RAW_BIT];
      trigger_spy  <= freeze_command && pwdata[TRIGGER_SPY_BIT];
      unfreeze_raw <= freeze_command && pwdata[UNFREEZE_RAW_BIT];
      unfreeze_spy <= freeze_command && pwdata[UNFREEZE_SPY_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Playback commands
  // ---------------------------------------------------------------------------
  // A command written while rst_n is low is dropped, as the reset leaves
  // playback stopped and disarmed. STOP overrides the other bits.
  logic playback_command;
  logic playback_stop_bit;

  assign playback_command  = playback_cmd_write && rst_n;
  assign playback_stop_bit = pwdata[PLAYBACK_STOP_BIT];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      play_arm   <= 1'b0;
      play_start <= 1'b0;
      play_stop  <= 1'b0;
    end else begin
      play_arm   <= playback_command && pwdata[PLAYBACK_ARM_BIT] && !playback_stop_bit;
      play_start <= playback_command && pwdata[PLAYBACK_START_BIT] && !playback_stop_bit;
      play_stop  <= playback_command && playback_stop_bit;
    end
  end

endmodule
