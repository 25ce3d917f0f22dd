// =============================================================================
// btp_ctrl_tile.sv : triplicated configuration of one channel
// =============================================================================

// Kept as a block of its own for the floorplan. The channel number is a port
// rather than a parameter, so every tile holds the same logic.
(* keep_hierarchy *)
module btp_ctrl_tile
  import btp_pkg::*;
#(
    localparam int unsigned INDEX_W = 10
) (
    input logic                clk,
    input logic                presetn,
    input logic [CH_IDX_W-1:0] channel,

    // Write bus, access cycle
    input logic                  channel_write,
    input logic                  coef_write,
    input logic [   INDEX_W-1:0] write_index,
    input logic [APB_DATA_W-1:0] write_data,

    // Read bus, first access cycle
    input  logic                  channel_read,
    input  logic                  coef_read,
    input  logic [   INDEX_W-1:0] read_index,
    output logic [APB_DATA_W-1:0] read_data,

    // Scrub
    input  logic scrub,
    output logic mismatch,

    // Voted configuration
    output logic [PEDESTAL_W-1:0]                       pedestal,
    output logic                                        phase_sel,
    output logic [   DELAY_W-1:0]                       delay,
    output logic [   SCALE_W-1:0]                       scale,
    output logic [     BANKS-1:0][TAPS-1:0][COEF_W-1:0] coef
);

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam int unsigned CH_CFG_W = SCALE_W + DELAY_W + 1 + PEDESTAL_W;
  localparam int unsigned COEF_SET_W = TAPS * COEF_W;
  localparam int unsigned TAP_W = $clog2(TAPS);
  localparam int unsigned COEF_CHANNEL_LSB = TAP_W;
  localparam int unsigned COEF_BANK_BIT = INDEX_W - 1;

  // CH_CFG fields
  localparam int unsigned CH_PEDESTAL_LSB = 0;
  localparam int unsigned CH_PHASE_SEL_BIT = 12;
  localparam int unsigned CH_DELAY_LSB = 16;
  localparam int unsigned CH_SCALE_LSB = 20;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic                channel_write_en;
  logic                coef_write_hit;
  logic [   TAP_W-1:0] write_tap;
  logic [CH_CFG_W-1:0] channel_write_data;

  assign channel_write_en = channel_write && (write_index[CH_IDX_W-1:0] == channel);
  assign coef_write_hit = coef_write && (write_index[COEF_CHANNEL_LSB+:CH_IDX_W] == channel);
  assign write_tap = write_index[TAP_W-1:0];

  assign channel_write_data = {
    write_data[CH_SCALE_LSB+:SCALE_W],
    write_data[CH_DELAY_LSB+:DELAY_W],
    write_data[CH_PHASE_SEL_BIT],
    write_data[CH_PEDESTAL_LSB+:PEDESTAL_W]
  };

  // ---------------------------------------------------------------------------
  // Channel register
  // ---------------------------------------------------------------------------
  logic [CH_CFG_W-1:0] channel_cfg;
  logic                channel_mismatch;

  btp_tmr_reg #(
      .WIDTH      (CH_CFG_W),
      .RESET_VALUE('0)
  ) u_channel (
      .clk       (clk),
      .rst_n     (presetn),
      .write_en  (channel_write_en),
      .write_data(channel_write_data),
      .scrub     (scrub),
      .value     (channel_cfg),
      .mismatch  (channel_mismatch)
  );

  assign pedestal  = channel_cfg[0+:PEDESTAL_W];
  assign phase_sel = channel_cfg[PEDESTAL_W];
  assign delay     = channel_cfg[PEDESTAL_W+1+:DELAY_W];
  assign scale     = channel_cfg[PEDESTAL_W+1+DELAY_W+:SCALE_W];

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  // The taps of one bank share a register, so a tap write merges into the
  // voted set of that bank.
  logic [BANKS-1:0] coef_mismatch;

  for (genvar coef_bank = 0; coef_bank < BANKS; coef_bank++) begin : g_bank
    logic                              bank_write_en;
    logic [      TAPS-1:0][COEF_W-1:0] merged;
    logic [COEF_SET_W-1:0]             coef_set;

    assign bank_write_en = coef_write_hit && (write_index[COEF_BANK_BIT] == 1'(coef_bank));

    always_comb begin
      merged            = coef[coef_bank];
      merged[write_tap] = write_data[COEF_W-1:0];
    end

    btp_tmr_reg #(
        .WIDTH      (COEF_SET_W),
        .RESET_VALUE('0)
    ) u_coef (
        .clk       (clk),
        .rst_n     (presetn),
        .write_en  (bank_write_en),
        .write_data(merged),
        .scrub     (scrub),
        .value     (coef_set),
        .mismatch  (coef_mismatch[coef_bank])
    );

    assign coef[coef_bank] = coef_set;
  end

  assign mismatch = channel_mismatch || (|coef_mismatch);

  // ---------------------------------------------------------------------------
  // Read-back word
  // ---------------------------------------------------------------------------
  // Zero unless this channel is addressed, so control ORs the words of all
  // tiles.
  logic              channel_hit;
  logic              coef_hit;
  logic              read_bank;
  logic [ TAP_W-1:0] read_tap;
  logic [COEF_W-1:0] read_coef;

  assign channel_hit = channel_read && (read_index[CH_IDX_W-1:0] == channel);
  assign coef_hit    = coef_read && (read_index[COEF_CHANNEL_LSB+:CH_IDX_W] == channel);
  assign read_bank   = read_index[COEF_BANK_BIT];
  assign read_tap    = read_index[TAP_W-1:0];
  assign read_coef   = coef[read_bank][read_tap];

  always_comb begin
    read_data = '0;
    if (channel_hit) begin
      read_data[CH_PEDESTAL_LSB+:PEDESTAL_W] = pedestal;
      read_data[CH_PHASE_SEL_BIT]            = phase_sel;
      read_data[CH_DELAY_LSB+:DELAY_W]       = delay;
      read_data[CH_SCALE_LSB+:SCALE_W]       = scale;
    end else if (coef_hit) begin
      read_data = APB_DATA_W'(read_coef);
    end
  end

endmodule
