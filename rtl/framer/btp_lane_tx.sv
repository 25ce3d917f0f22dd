// =============================================================================
// btp_lane_tx.sv : one output lane, beat build, CRC and register
// =============================================================================

module btp_lane_tx (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [ btp_pkg::LANE_MODE_W-1:0] mode,
    input  logic [btp_pkg::LANE_CONST_W-1:0] lane_const,
    input  logic [    btp_pkg::HEADER_W-1:0] header,
    input  logic [  btp_pkg::LANE_WIDTH-1:0] field_beat,
    input  logic [  btp_pkg::LANE_WIDTH-1:0] energy_mask,
    input  logic [  btp_pkg::LANE_WIDTH-1:0] raw_beat,
    input  logic                             read_valid,
    input  logic                             read_first,
    input  logic                             beat_valid,
    input  logic                             beat_first,
    input  logic                             beat_last,
    input  logic                             out_valid,
    output logic [  btp_pkg::LANE_WIDTH-1:0] lane_data
);
  import btp_pkg::*;

  localparam int unsigned CONST_REPEAT = LANE_WIDTH / LANE_CONST_W;
  localparam int unsigned PAYLOAD_W = LANE_WIDTH - CRC_W;

  lane_mode_e lane_mode;

  assign lane_mode = lane_mode_e'(mode);

  // ---------------------------------------------------------------------------
  // PRBS-31 source
  // ---------------------------------------------------------------------------
  logic                  prbs_advance;
  logic [LANE_WIDTH-1:0] prbs_bits;

  assign prbs_advance = read_valid && (lane_mode == LANE_PRBS31);

  btp_prbs31 #(
      .WIDTH(LANE_WIDTH)
  ) u_prbs (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(prbs_advance),
      .bits   (prbs_bits)
  );

  // ---------------------------------------------------------------------------
  // Beat build (read stage)
  // ---------------------------------------------------------------------------
  logic [LANE_WIDTH-1:0] header_beat;
  logic [LANE_WIDTH-1:0] next_beat;

  assign header_beat = read_first ? (LANE_WIDTH'(header) << (LANE_WIDTH - HEADER_W)) : '0;

  always_comb begin
    case (lane_mode)
      LANE_FILTERED: next_beat = field_beat | raw_beat | header_beat;
      LANE_RAW_ONLY: next_beat = (field_beat & ~energy_mask) | raw_beat | header_beat;
      LANE_CONSTANT: next_beat = {CONST_REPEAT{lane_const}};
      default:       next_beat = prbs_bits;
    endcase
  end

  logic [LANE_WIDTH-1:0] beat_q;
  logic                  framed_q;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      beat_q <= next_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_q <= 1'b0;
    end else if (read_valid) begin
      framed_q <= (lane_mode == LANE_FILTERED) || (lane_mode == LANE_RAW_ONLY);
    end
  end

  // ---------------------------------------------------------------------------
  // CRC (beat stage)
  // ---------------------------------------------------------------------------
  // The last beat folds only its payload bits into the running CRC and
  // replaces its low bits with the result in the same cycle.
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_start;
  logic [CRC_W-1:0] crc_beat;
  logic [CRC_W-1:0] crc_last;

  assign crc_start = beat_first ? CRC_INIT : crc_q;

  btp_crc16 #(
      .DATA_W(LANE_WIDTH)
  ) u_crc_beat (
      .crc_in (crc_start),
      .data   (beat_q),
      .crc_out(crc_beat)
  );

  btp_crc16 #(
      .DATA_W(PAYLOAD_W)
  ) u_crc_last (
      .crc_in (crc_q),
      .data   (beat_q[LANE_WIDTH-1:CRC_W]),
      .crc_out(crc_last)
  );

  always_ff @(posedge clk) begin
    if (beat_valid && framed_q && !beat_last) begin
      crc_q <= crc_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane register
  // ---------------------------------------------------------------------------
  logic [LANE_WIDTH-1:0] lane_beat;

  assign lane_beat = (framed_q && beat_last) ? {beat_q[LANE_WIDTH-1:CRC_W], crc_last} : beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_data <= '0;
    end else if (beat_valid) begin
      lane_data <= lane_beat;
    end else if (out_valid) begin
      lane_data <= '0;
    end
  end

endmodule
