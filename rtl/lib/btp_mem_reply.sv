// =============================================================================
// btp_mem_reply.sv : APB word reply of a memory read
// =============================================================================

module btp_mem_reply
  import btp_pkg::*;
#(
    parameter int unsigned WORDS = 12
) (
    input logic clk,
    input logic rst_n,

    // Grant, with the RAM read in the same cycle, or refusal without a read
    input logic                  grant,
    input logic                  refuse,
    input logic [WORD_IDX_W-1:0] word,

    // Direction, held through the ack, and RAM data in the next cycle,
    // cleared when not kept
    input logic                             read,
    input logic                             keep,
    input logic [WORDS-1:0][APB_DATA_W-1:0] data,

    output logic                  busy,
    output logic                  ack,
    output logic                  error,
    output logic [APB_DATA_W-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  // The master holds req through the ack cycle, so a new grant waits until
  // the ack is over.
  logic read_q;
  logic ack_q;
  logic refused_q;
  logic error_q;

  assign busy = read_q || ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q    <= 1'b0;
      ack_q     <= 1'b0;
      refused_q <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      read_q    <= grant || refuse;
      ack_q     <= read_q;
      refused_q <= refuse;
      error_q   <= refused_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Word select
  // ---------------------------------------------------------------------------
  // A write leaves the read data register unclocked
  logic                  word_clk;
  logic [WORD_IDX_W-1:0] word_q;
  logic                  data_clk;
  logic [APB_DATA_W-1:0] rdata_q;
  logic [APB_DATA_W-1:0] selected;

  btp_clock_gate u_word_gate (
      .clk      (clk),
      .enable   (grant),
      .gated_clk(word_clk)
  );

  always_ff @(posedge word_clk) begin
    word_q <= word;
  end

  always_comb begin
    selected = '0;
    for (int unsigned index = 0; index < WORDS; index++) begin
      if (word_q == WORD_IDX_W'(index)) begin
        selected = data[index];
      end
    end
  end

  btp_clock_gate u_data_gate (
      .clk      (clk),
      .enable   (read_q && read && !refused_q),
      .gated_clk(data_clk)
  );

  always_ff @(posedge data_clk) begin
    rdata_q <= keep ? selected : '0;
  end

  assign ack   = ack_q;
  assign error = error_q;
  assign rdata = rdata_q;

endmodule
