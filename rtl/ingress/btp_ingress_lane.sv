// =============================================================================
// btp_ingress_lane.sv : input slice, conditioning and delay of one position
// =============================================================================

module btp_ingress_lane
  import btp_pkg::*;
#(
    localparam int unsigned BEAT_SEL_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,

    // Input slice
    input logic [CH_BEAT_W-1:0] adc_data,
    input logic                 adc_valid,
    input logic                 port_enable,
    input logic                 port_played,
    input logic [CH_BEAT_W-1:0] memory_data,
    input logic                 memory_beat,
    input logic                 input_valid,

    // Configuration of this position in every beat
    input logic [BEATS-1:0]                 mask,
    input logic [BEATS-1:0][PEDESTAL_W-1:0] pedestal,
    input logic [BEATS-1:0]                 phase_sel,
    input logic [BEATS-1:0][   DELAY_W-1:0] delay,

    // Beat control
    input  logic                  beat_valid,
    input  logic [BEAT_SEL_W-1:0] beat_sel,
    input  logic [BEAT_SEL_W-1:0] line_beat,
    input  logic [   DELAY_W-1:0] pointer,
    input  logic                  stage2_enable,
    input  logic                  stage3_enable,
    input  logic                  output_enable,
    output logic                  enable,

    // Raw data and samples
    output logic [CH_BEAT_W-1:0]               raw_data,
    output logic [   HALVES-1:0][SAMPLE_W-1:0] sample,
    output logic [   HALVES-1:0]               sat
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned LINE_DEPTH = DELAY_XINGS * BEATS;
  localparam int unsigned LINE_ADDR_W = (LINE_DEPTH > 1) ? $clog2(LINE_DEPTH) : 1;

  typedef struct packed {
    logic                sat;
    logic [SAMPLE_W-1:0] value;
  } half_t;

  typedef half_t [HALVES-1:0] entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // The delay-line address is {crossing pointer, beat}, which only packs
  // densely when the beat count is a power of two.
  if (DELAY_W + BEAT_SEL_W != LINE_ADDR_W) begin : g_bad_beats
    $error("btp_ingress_lane: BEATS must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Input slice
  // ---------------------------------------------------------------------------
  // The slice loads only for an enabled channel of an ADC beat, so the slices
  // of masked channels and of played beats hold still.
  logic                 slice_clk;
  logic [CH_BEAT_W-1:0] slice_q;
  logic [CH_BEAT_W-1:0] beat_data;

  btp_clock_gate u_slice_gate (
      .clk      (clk),
      .enable   (port_enable && adc_valid && !port_played),
      .gated_clk(slice_clk)
  );

  always_ff @(posedge slice_clk) begin
    slice_q <= adc_data;
  end

  assign beat_data = memory_beat ? memory_data : slice_q;

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  logic   [ CH_BEAT_W-1:0] channel_raw;
  logic                    load_raw;
  logic   [PEDESTAL_W-1:0] channel_pedestal;
  logic                    channel_phase_sel;
  entry_t                  conditioned;

  assign enable = beat_valid && !mask[beat_sel];
  assign load_raw = enable && (input_valid || memory_beat);
  assign channel_phase_sel = phase_sel[beat_sel];

  // A masked position and a missing beat feed zeros, so the subtractors of a
  // masked position hold still while played beats pass the mux.
  assign channel_raw = load_raw ? beat_data : '0;
  assign channel_pedestal = enable ? pedestal[beat_sel] : '0;

  assign raw_data = channel_raw;

  // Pedestal, flags, select
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    localparam int unsigned EVEN = 2 * half;
    localparam int unsigned ODD = EVEN + 1;

    logic [ADC_W-1:0] even;
    logic [ADC_W-1:0] odd;
    logic [ADC_W-1:0] kept;

    assign even = channel_raw[EVEN*ADC_W+:ADC_W];
    assign odd = channel_raw[ODD*ADC_W+:ADC_W];
    assign kept = channel_phase_sel ? odd : even;

    assign conditioned[half].value = {1'b0, kept} - {1'b0, channel_pedestal};
    assign conditioned[half].sat = (kept == ADC_W'(ADC_MAX));
  end

  // ---------------------------------------------------------------------------
  // Conditioned stage (x = k + 2)
  // ---------------------------------------------------------------------------
  logic                 stage2_clk;
  entry_t               stage2_entry_q;
  logic   [DELAY_W-1:0] stage2_delay_q;

  btp_clock_gate u_stage2_gate (
      .clk      (clk),
      .enable   (enable),
      .gated_clk(stage2_clk)
  );

  always_ff @(posedge stage2_clk) begin
    stage2_entry_q <= conditioned;
    stage2_delay_q <= delay[beat_sel];
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic                   stage3_clk;
  logic [    DELAY_W-1:0] stage3_pointer_q;
  logic [ BEAT_SEL_W-1:0] stage3_line_beat_q;
  logic [LINE_ADDR_W-1:0] write_addr;
  logic [LINE_ADDR_W-1:0] read_addr;
  logic [    ENTRY_W-1:0] read_data;

  assign write_addr = {pointer, line_beat};
  assign read_addr  = {stage3_pointer_q, stage3_line_beat_q};

  // The row gates of the line sit behind a gate of their own, so that they
  // see no clock edge in the cycles of masked channels and missing beats.
  logic line_clk;

  btp_clock_gate u_line_gate (
      .clk      (clk),
      .enable   (stage2_enable),
      .gated_clk(line_clk)
  );

  btp_regfile #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_line (
      .clk       (line_clk),
      .write_en  (stage2_enable),
      .write_addr(write_addr),
      .write_data(ENTRY_W'(stage2_entry_q)),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // Read pointer (x = k + 3)
  btp_clock_gate u_stage3_gate (
      .clk      (clk),
      .enable   (stage2_enable),
      .gated_clk(stage3_clk)
  );

  // The read row is held per position, so the line's read mux holds still
  // through the beats of masked channels.
  always_ff @(posedge stage3_clk) begin
    stage3_pointer_q   <= pointer - stage2_delay_q;
    stage3_line_beat_q <= line_beat;
  end

  // ---------------------------------------------------------------------------
  // Output stage (x = k + 4)
  // ---------------------------------------------------------------------------
  logic   output_clk;
  entry_t output_entry_q;

  btp_clock_gate u_output_gate (
      .clk      (clk),
      .enable   (stage3_enable),
      .gated_clk(output_clk)
  );

  always_ff @(posedge output_clk) begin
    output_entry_q <= entry_t'(read_data);
  end

  for (genvar half = 0; half < HALVES; half++) begin : g_out_half
    assign sample[half] = output_enable ? output_entry_q[half].value : '0;
    assign sat[half]    = output_enable && output_entry_q[half].sat;
  end

endmodule
