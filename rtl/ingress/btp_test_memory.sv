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
  access_addr_t                  access_fields;
  logic         [     ROW_W-1:0] access_row;
  logic         [     ROW_W-1:0] read_row;
  logic         [TEST_WORDS-1:0] access_words;
  logic                          access_conflict;
  logic                          access_busy;
  logic                          access_grant;
  logic                          access_direct;
  logic                          pending_q;

  assign access_fields = access_addr_t'(access.addr);
  assign access_row    = {access_fields.xing, access_fields.beat[BEAT_SEL_W-1:0]};
  assign read_row      = {read_xing, read_beat[BEAT_SEL_W-1:0]};

  // Control sends only beats of the build and words below TEST_WORDS
  if (BEAT_SEL_W < BEAT_IDX_W) begin : g_unused_beat_bits
    logic unused_beat_bits;
    assign unused_beat_bits = ^{access_fields.beat[BEAT_IDX_W-1:BEAT_SEL_W],
                                read_beat[BEAT_IDX_W-1:BEAT_SEL_W]};
  end

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_access_word
    assign access_words[word] = (access_fields.word == WORD_IDX_W'(word));
  end

  // Played reads own the RAMs. Control refuses accesses during a run, so an
  // access meets them only when a re-lock starts a run right after its test
  // pulse. A write is then parked in the buffer and keeps its completion time,
  // while a read waits for its word to be free.
  assign access_conflict = |(access_words & read_words);
  assign access_grant    = rst_n && access.req && !access_busy && !pending_q
                        && (access.write || !access_conflict);
  assign access_direct = access_grant && !access_conflict;

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------
  // The buffer drains in the first cycle its word is not read. Reads stop while
  // rst_n is low, so a parked write also drains in the first reset cycle.
  logic                  pending_clk;
  logic [WORD_IDX_W-1:0] pending_word_q;
  logic [     ROW_W-1:0] pending_row_q;
  logic [APB_DATA_W-1:0] pending_data_q;
  logic [TEST_WORDS-1:0] pending_drain;

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_drain
    assign pending_drain[word] = pending_q && (pending_word_q == WORD_IDX_W'(word))
                              && !read_words[word];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (access_grant && access_conflict) begin
      pending_q <= 1'b1;
    end else if (|pending_drain) begin
      pending_q <= 1'b0;
    end
  end

  btp_clock_gate u_pending_gate (
      .clk      (clk),
      .enable   (access_grant && access_conflict),
      .gated_clk(pending_clk)
  );

  always_ff @(posedge pending_clk) begin
    pending_word_q <= access_fields.word;
    pending_row_q  <= access_row;
    pending_data_q <= access.wdata;
  end

  // ---------------------------------------------------------------------------
  // Word RAMs
  // ---------------------------------------------------------------------------
  logic [TEST_WORDS-1:0][APB_DATA_W-1:0] word_data;

  for (genvar word = 0; word < TEST_WORDS; word++) begin : g_word
    logic             access_hit;
    logic [ROW_W-1:0] row;

    assign access_hit = access_direct && access_words[word];

    always_comb begin
      row = access_row;
      if (read_words[word]) begin
        row = read_row;
      end else if (pending_drain[word]) begin
        row = pending_row_q;
      end
    end

    btp_sram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(APB_DATA_W)
    ) u_ram (
        .clk       (clk),
        .chip_en   (read_words[word] || access_hit || pending_drain[word]),
        .write_en  ((access_hit && access.write) || pending_drain[word]),
        .addr      (row),
        .write_data(pending_drain[word] ? pending_data_q : access.wdata),
        .read_data (word_data[word])
    );
  end

  assign read_data = BEAT_W'(word_data);

  // ---------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------
  // The master holds req through the ack cycle, so a new grant waits until
  // the ack is over.
  logic                  access_read_q;
  logic                  access_ack_q;
  logic                  access_word_clk;
  logic [WORD_IDX_W-1:0] access_word_q;
  logic                  access_data_clk;
  logic [APB_DATA_W-1:0] access_rdata_q;
  logic [APB_DATA_W-1:0] access_selected;

  assign access_busy = access_read_q || access_ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_read_q <= 1'b0;
      access_ack_q  <= 1'b0;
    end else begin
      access_read_q <= access_grant;
      access_ack_q  <= access_read_q;
    end
  end

  btp_clock_gate u_access_word_gate (
      .clk      (clk),
      .enable   (access_grant),
      .gated_clk(access_word_clk)
  );

  always_ff @(posedge access_word_clk) begin
    access_word_q <= access_fields.word;
  end

  always_comb begin
    access_selected = '0;
    for (int unsigned word = 0; word < TEST_WORDS; word++) begin
      if (access_word_q == WORD_IDX_W'(word)) begin
        access_selected = word_data[word];
      end
    end
  end

  btp_clock_gate u_access_data_gate (
      .clk      (clk),
      .enable   (access_read_q && !access.write),
      .gated_clk(access_data_clk)
  );

  always_ff @(posedge access_data_clk) begin
    access_rdata_q <= access_selected;
  end

  assign access.ack   = access_ack_q;
  assign access.rdata = access_rdata_q;

endmodule
