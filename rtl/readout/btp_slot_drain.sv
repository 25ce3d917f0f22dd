// =============================================================================
// btp_slot_drain.sv : derandomizer reads and sample extraction
// =============================================================================

module btp_slot_drain
  import btp_pkg::*;
#(
    localparam int unsigned INDEX_W       = $clog2(EVENTS),
    localparam int unsigned PTR_W         = INDEX_W + 1,
    localparam int unsigned DERAND_ADDR_W = $clog2(EVENTS * RECORD_WORDS),
    localparam int unsigned GROUP_SAMPLES = CH_PER_BEAT * NSAMPLES_MAX,
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_SAMPLES + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     drain_slot,
    input  logic [        PTR_W-1:0]                 copied_ptr,
    input  logic [       EVENTS-1:0][NSAMPLES_W-1:0] entry_nsamples,
    output logic                                     ram_read,
    output logic [DERAND_ADDR_W-1:0]                 ram_addr,
    input  logic [       BEAT_W-1:0]                 ram_data,
    input  logic                                     flush,
    input  logic                                     keep_valid,
    input  logic [        PTR_W-1:0]                 keep_ptr,
    input  logic [        PTR_W-1:0]                 restart_ptr,
    output logic                                     group_valid,
    output logic [GROUP_SAMPLES-1:0][     ADC_W-1:0] group_samples,
    output logic [GROUP_COUNT_W-1:0]                 group_count,
    output logic                                     group_last,
    input  logic                                     group_consume
);

  localparam int unsigned BEAT_BITS = $clog2(BEATS);
  localparam logic [BEAT_BITS-1:0] LAST_GROUP = BEAT_BITS'(LAST_BEAT);

  typedef logic [GROUP_SAMPLES-1:0][ADC_W-1:0] group_t;

  // Samples of eight channels, channel by channel, from the words of the
  // first and second crossing of a group
  function automatic group_t extract(input logic [BEAT_W-1:0] first_word,
                                     input logic [BEAT_W-1:0] second_word,
                                     input logic [NSAMPLES_W-1:0] sample_count);
    group_t packed_samples;
    packed_samples = '0;
    for (int count = NSAMPLES_MIN; count <= NSAMPLES_MAX; count++) begin
      if (sample_count == NSAMPLES_W'(count)) begin
        for (int channel = 0; channel < CH_PER_BEAT; channel++) begin
          for (int sample = 0; sample < count; sample ++) begin
            if (sample < SAMPLES_PER_CH) begin
              packed_samples[channel*count+sample] =
                  first_word[CH_BEAT_W*channel+ADC_W*sample+:ADC_W];
            end else begin
              packed_samples[channel*count+sample] =
                  second_word[CH_BEAT_W*channel+ADC_W*(sample-SAMPLES_PER_CH)+:ADC_W];
            end
          end
        end
      end
    end
    return packed_samples;
  endfunction

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  logic [     PTR_W-1:0] read_q;
  logic                  reading_q;
  logic [ BEAT_BITS-1:0] read_group_q;
  logic                  read_second_q;
  logic                  read_two_q;
  logic [NSAMPLES_W-1:0] read_nsamples_q;
  logic                  reader_keep;
  logic                  reader_discard;
  logic                  read_start;
  logic                  words_free;
  logic                  issue;
  logic                  issue_group_done;
  logic                  issue_event_done;

  assign reader_keep = keep_valid && reading_q && (read_q == keep_ptr);
  assign reader_discard = flush && !reader_keep;
  assign read_start = !reading_q && (read_q != copied_ptr) && !flush;

  // The second word of a group is read into the stage reserved by the first.
  assign issue = drain_slot && reading_q && !reader_discard && (read_second_q || words_free);
  assign issue_group_done = !read_two_q || read_second_q;
  assign issue_event_done = issue_group_done && (read_group_q == LAST_GROUP);

  assign ram_read = issue;
  assign ram_addr = {read_q[INDEX_W-1:0], read_second_q, read_group_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q        <= '0;
      reading_q     <= 1'b0;
      read_group_q  <= '0;
      read_second_q <= 1'b0;
    end else if (reader_discard) begin
      read_q        <= restart_ptr;
      reading_q     <= 1'b0;
      read_group_q  <= '0;
      read_second_q <= 1'b0;
    end else if (read_start) begin
      reading_q     <= 1'b1;
      read_group_q  <= '0;
      read_second_q <= 1'b0;
    end else if (issue) begin
      if (issue_group_done) begin
        read_second_q <= 1'b0;
        read_group_q  <= read_group_q + 1'b1;
        if (issue_event_done) begin
          reading_q <= 1'b0;
          read_q    <= read_q + 1'b1;
        end
      end else begin
        read_second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_nsamples_q <= entry_nsamples[read_q[INDEX_W-1:0]];
      read_two_q      <= (entry_nsamples[read_q[INDEX_W-1:0]] > NSAMPLES_W'(SAMPLES_PER_CH));
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage
  // ---------------------------------------------------------------------------
  // The stage is reserved at the first read of a group and takes the group
  // fields then, so a resync finds the event of a read still in flight.
  logic                  pending_valid_q;
  logic                  pending_second_q;
  logic                  pending_done_q;
  logic [    BEAT_W-1:0] first_word_q;
  logic [    BEAT_W-1:0] second_word_q;
  logic                  words_busy_q;
  logic                  words_valid_q;
  logic                  words_last_q;
  logic [     PTR_W-1:0] words_tag_q;
  logic [NSAMPLES_W-1:0] words_nsamples_q;
  logic                  words_keep;
  logic                  words_discard;
  logic                  words_move;
  logic                  words_arrive;
  logic                  group_start;

  assign group_start   = issue && !read_second_q;
  assign words_keep    = keep_valid && (words_tag_q == keep_ptr);
  assign words_discard = flush && !words_keep;
  assign words_free    = !words_busy_q || words_move;
  assign words_arrive  = pending_valid_q && pending_done_q && !words_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending_second_q <= read_second_q;
      pending_done_q   <= issue_group_done;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      words_last_q     <= (read_group_q == LAST_GROUP);
      words_tag_q      <= read_q;
      words_nsamples_q <= read_nsamples_q;
    end
  end

  // The wide word and group registers are clock-gated by their loads
  logic first_word_load;
  logic first_word_clk;
  logic second_word_load;
  logic second_word_clk;

  assign first_word_load  = pending_valid_q && !pending_second_q;
  assign second_word_load = pending_valid_q && pending_second_q;

  btp_clock_gate u_first_word_gate (
      .clk      (clk),
      .enable   (first_word_load),
      .gated_clk(first_word_clk)
  );

  btp_clock_gate u_second_word_gate (
      .clk      (clk),
      .enable   (second_word_load),
      .gated_clk(second_word_clk)
  );

  always_ff @(posedge first_word_clk) begin
    first_word_q <= ram_data;
  end

  always_ff @(posedge second_word_clk) begin
    second_word_q <= ram_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_busy_q  <= 1'b0;
      words_valid_q <= 1'b0;
    end else if (words_discard) begin
      words_busy_q  <= group_start;
      words_valid_q <= 1'b0;
    end else begin
      if (group_start) begin
        words_busy_q <= 1'b1;
      end else if (words_move) begin
        words_busy_q <= 1'b0;
      end

      if (words_arrive) begin
        words_valid_q <= 1'b1;
      end else if (words_move) begin
        words_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Extraction register
  // ---------------------------------------------------------------------------
  group_t                     group_q;
  logic                       group_valid_q;
  logic   [GROUP_COUNT_W-1:0] group_count_q;
  logic                       group_last_q;
  logic   [        PTR_W-1:0] group_tag_q;
  logic                       group_keep;

  assign group_keep = keep_valid && (group_tag_q == keep_ptr);
  assign words_move = words_valid_q && (!group_valid_q || group_consume);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else if (words_move) begin
      group_valid_q <= !words_discard;
    end else if (flush && !group_keep) begin
      group_valid_q <= 1'b0;
    end else if (group_consume) begin
      group_valid_q <= 1'b0;
    end
  end

  logic move_clk;

  btp_clock_gate u_move_gate (
      .clk      (clk),
      .enable   (words_move),
      .gated_clk(move_clk)
  );

  always_ff @(posedge move_clk) begin
    group_q <= extract(first_word_q, second_word_q, words_nsamples_q);
  end

  always_ff @(posedge clk) begin
    if (words_move) begin
      group_count_q <= GROUP_COUNT_W'(words_nsamples_q) << $clog2(CH_PER_BEAT);
      group_last_q  <= words_last_q;
      group_tag_q   <= words_tag_q;
    end
  end

  assign group_valid   = group_valid_q;
  assign group_samples = group_q;
  assign group_count   = group_count_q;
  assign group_last    = group_last_q;

endmodule
