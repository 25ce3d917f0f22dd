// =============================================================================
// btp_slot_packer.sv : event headers, sample buffer and slot cutting
// =============================================================================

module btp_slot_packer
  import btp_pkg::*;
#(
    localparam int unsigned INDEX_W       = $clog2(EVENTS),
    localparam int unsigned PTR_W         = INDEX_W + 1,
    localparam int unsigned GROUP_SAMPLES = CH_PER_BEAT * NSAMPLES_MAX,
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_SAMPLES + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [        PTR_W-1:0]                  copied_ptr,
    input  logic [       EVENTS-1:0][     XING_W-1:0] entry_xing,
    input  logic [       EVENTS-1:0][EVENT_NUM_W-1:0] entry_event_num,
    input  logic [       EVENTS-1:0][ LOOKBACK_W-1:0] entry_lookback,
    input  logic [       EVENTS-1:0][ NSAMPLES_W-1:0] entry_nsamples,
    input  logic [       EVENTS-1:0]                  entry_incomplete,
    input  logic                                      group_valid,
    input  logic [GROUP_SAMPLES-1:0][      ADC_W-1:0] group_samples,
    input  logic [GROUP_COUNT_W-1:0]                  group_count,
    input  logic                                      group_last,
    output logic                                      group_consume,
    output logic                                      insert_valid,
    output logic [   RAW_SLOT_W-1:0]                  insert_data,
    output logic                                      insert_first,
    output logic                                      insert_last,
    input  logic                                      room,
    input  logic                                      flush,
    input  logic                                      keep_valid,
    input  logic [        PTR_W-1:0]                  keep_ptr,
    input  logic [        PTR_W-1:0]                  restart_ptr
);

  // ---------------------------------------------------------------------------
  // Widths and fields
  // ---------------------------------------------------------------------------
  localparam int unsigned BUFFER_SAMPLES = SLOT_SAMPLES - 1 + GROUP_SAMPLES;
  localparam int unsigned FILL_W = $clog2(BUFFER_SAMPLES + 1);
  localparam int unsigned SLOT_DATA_W = SLOT_SAMPLES * ADC_W;
  localparam int unsigned SPARE_W = RAW_SLOT_W - SLOT_DATA_W;
  localparam logic [FILL_W-1:0] SLOT_FILL = FILL_W'(SLOT_SAMPLES);

  typedef logic [BUFFER_SAMPLES-1:0][ADC_W-1:0] buffer_t;

  typedef struct packed {
    logic [XING_W-1:0]      xing;
    logic [EVENT_NUM_W-1:0] event_num;
    logic [LOOKBACK_W-1:0]  lookback;
    logic [NSAMPLES_W-1:0]  nsamples;
    logic                   incomplete;
  } header_t;

  localparam int unsigned HEADER_PAD_W = RAW_SLOT_W - $bits(header_t);

  // ---------------------------------------------------------------------------
  // Event state
  // ---------------------------------------------------------------------------
  logic [  PTR_W-1:0] cut_q;
  logic               in_data_q;
  logic [ FILL_W-1:0] fill_q;
  logic               last_in_q;
  logic [INDEX_W-1:0] cut_index;
  logic               packer_keep;
  logic               discard;
  logic               header_go;
  logic               cut_ready;
  logic               cut_go;
  logic               cut_last;
  logic               append_go;

  assign cut_index = cut_q[INDEX_W-1:0];
  assign packer_keep = keep_valid && in_data_q && (cut_q == keep_ptr);
  assign discard = flush && !packer_keep;

  assign header_go = !in_data_q && (cut_q != copied_ptr) && room && !discard;
  assign cut_ready = in_data_q && ((fill_q >= SLOT_FILL) || (last_in_q && (fill_q != '0)));
  assign cut_go = cut_ready && room && !discard;
  assign cut_last = last_in_q && (fill_q <= SLOT_FILL);
  assign append_go = in_data_q && !cut_ready && !last_in_q && group_valid && !discard;

  assign group_consume = append_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_q     <= '0;
      in_data_q <= 1'b0;
      fill_q    <= '0;
      last_in_q <= 1'b0;
    end else if (discard) begin
      cut_q     <= restart_ptr;
      in_data_q <= 1'b0;
      fill_q    <= '0;
      last_in_q <= 1'b0;
    end else if (header_go) begin
      in_data_q <= 1'b1;
      fill_q    <= '0;
      last_in_q <= 1'b0;
    end else if (cut_go) begin
      fill_q <= cut_last ? '0 : fill_q - SLOT_FILL;
      if (cut_last) begin
        in_data_q <= 1'b0;
        cut_q     <= cut_q + 1'b1;
      end
    end else if (append_go) begin
      fill_q    <= fill_q + group_count;
      last_in_q <= group_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample buffer
  // ---------------------------------------------------------------------------
  // Sample 0 is the oldest. Positions at and above the fill level hold stale
  // samples and are masked where they are read.
  buffer_t buffer_q;
  buffer_t filled_mask;
  buffer_t appended;

  assign filled_mask = ~({$bits(buffer_t) {1'b1}} << (fill_q * ADC_W));
  assign appended = (buffer_q & filled_mask) | (buffer_t'(group_samples) << (fill_q * ADC_W));

  logic buffer_load;
  logic buffer_clk;

  assign buffer_load = append_go || cut_go;

  btp_clock_gate u_buffer_gate (
      .clk      (clk),
      .enable   (buffer_load),
      .gated_clk(buffer_clk)
  );

  always_ff @(posedge buffer_clk) begin
    if (append_go) begin
      buffer_q <= appended;
    end else begin
      buffer_q <= buffer_q >> SLOT_DATA_W;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  header_t                               header;
  logic    [SLOT_SAMPLES-1:0][ADC_W-1:0] slot_samples;
  logic    [  RAW_SLOT_W-1:0]            data_slot;

  assign header = '{
          xing: entry_xing[cut_index],
          event_num: entry_event_num[cut_index],
          lookback: entry_lookback[cut_index],
          nsamples: entry_nsamples[cut_index],
          incomplete: entry_incomplete[cut_index]
      };

  // First sample in the most significant bits, zero past the fill level
  always_comb begin
    for (int sample = 0; sample < SLOT_SAMPLES; sample ++) begin
      slot_samples[SLOT_SAMPLES-1-sample] = filled_mask[sample] & buffer_q[sample];
    end
  end

  if (SPARE_W > 0) begin : g_spare
    assign data_slot = {slot_samples, {SPARE_W{1'b0}}};
  end else begin : g_no_spare
    assign data_slot = slot_samples;
  end

  assign insert_valid = header_go || cut_go;
  assign insert_first = header_go;
  assign insert_last  = cut_go && cut_last;
  assign insert_data  = header_go ? {header, {HEADER_PAD_W{1'b0}}} : data_slot;

endmodule
