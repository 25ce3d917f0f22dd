// =============================================================================
// btp_test_memory.sv : playback beats, one RAM per APB word
// =============================================================================

module btp_test_memory
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Playback reads, data in the next cycle
    input  logic [ TEST_WORDS-1:0] read_words,
    input  logic [TEST_XING_W-1:0] read_xing,
    input  logic [ BEAT_IDX_W-1:0] read_beat,
    output logic [     BEAT_W-1:0] read_data,

    // APB access
    btp_mem_if.slave access
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_SEL_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned DEPTH = TEST_XINGS * BEATS;
  localparam int unsigned ROW_W = TEST_XING_W + BEAT_SEL_W;

  // The row address is {crossing, beat}, which is dense only when the beat
  // count is a power of two.
  if ((1 << BEAT_SEL_W) != BEATS) begin : g_bad_beats
    $error("btp_test_memory: BEATS must be a power of two");
  end

  typedef struct packed {
    logic [TEST_XING_W-1:0] xing;
    logic [BEAT_IDX_W-1:0]  beat;
    logic [WORD_IDX_W-1:0]  word;
  } access_addr_t;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  // Control admits an access only while no run is in progress, and a run plays
  // its first beat after the last admitted access has had its RAM cycle, so an
  // access never meets a played read and is granted when it arrives.
  access_addr_t                  access_fields;
  logic         [     ROW_W-1:0] access_row;
  logic         [     ROW_W-1:0] read_row;
  logic         [TEST_WORDS-1:0] access_words;
  logic                          access_busy;
  logic                          access_grant;

  assign access_fields = access_addr_t'(access.addr);
  assign access_row    = {access_fields.xing, access_fields.beat[BEAT_SEL_W-1:0]};
  assign read_row      = {read_xing, read_beat[BEAT_SEL_W-1:0]};
  assign access_grant  = rst_n && access.req && !access_busy;

  // Control sends only beats of the build and words below TEST_WORDS
  if (BEAT_SEL_W < BEAT_IDX_W) begin : g_unused_beat_bits
    logic unused_beat_bits;
    assign unused_beat_bits = ^{access_fields.beat[BEAT_IDX_W-1:BEAT_SEL_W],
                                read_beat[BEAT_IDX_W-1:BEAT_SEL_W]};
  end

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_access_word
    assign access_words[word] = (access_fields.word == WORD_IDX_W'(word));
  end

  // ---------------------------------------------------------------------------
  // Word RAMs
  // ---------------------------------------------------------------------------
  logic [TEST_WORDS-1:0][APB_DATA_W-1:0] word_data;

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_word
    logic access_hit;

    assign access_hit = access_grant && access_words[word];

    // The small build's 2,048-bit words go on macros too, because as flops
    // they were about 40 % of its cells and were clocked on every played read.
    btp_sram_sp #(
        .DEPTH      (DEPTH),
        .WIDTH      (APB_DATA_W),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk       (clk),
        .chip_en   (read_words[word] || access_hit),
        .write_en  (access_hit && access.write),
        .addr      (read_words[word] ? read_row : access_row),
        .write_data(access.wdata),
        .read_data (word_data[word])
    );
  end

  assign read_data = BEAT_W'(word_data);

  // ---------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------
  btp_mem_reply #(
      .WORDS(TEST_WORDS)
  ) u_reply (
      .clk  (clk),
      .rst_n(rst_n),
      .grant (access_grant),
      .refuse(1'b0),
      .word  (access_fields.word),
      .read  (!access.write),
      .keep  (1'b1),
      .data  (word_data),
      .busy  (access_busy),
      .ack   (access.ack),
      .error (access.error),
      .rdata (access.rdata)
  );

endmodule
