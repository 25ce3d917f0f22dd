// =============================================================================
// btp_status_regs.sv : overflow flag, overflow count and bank swap request
// =============================================================================

module btp_status_regs
  import btp_pkg::*;
#(
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Events and clears
    input logic dropped,
    input logic clear_overflow,
    input logic clear_overflow_count,
    input logic swap_request,
    input logic swap_boundary,

    // Overflow state as it will read in the next cycle
    output logic               overflow_next,
    output logic [COUNT_W-1:0] overflow_count_next,

    // Bank swap
    output logic swap_pending,
    output logic bank_swap
);

  // ---------------------------------------------------------------------------
  // Overflow flag and count
  // ---------------------------------------------------------------------------
  logic               overflow_q;
  logic [COUNT_W-1:0] overflow_count_q;

  // A drop in the cycle of its clear wins, as in the timer's flags
  always_comb begin
    overflow_next       = dropped || (overflow_q && !clear_overflow);
    overflow_count_next = overflow_count_q;
    if (clear_overflow_count) begin
      overflow_count_next = COUNT_W'(dropped);
    end else if (dropped && (overflow_count_q != '1)) begin
      overflow_count_next = overflow_count_q + 1'b1;
    end
    if (!rst_n) begin
      overflow_next       = 1'b0;
      overflow_count_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    overflow_q       <= overflow_next;
    overflow_count_q <= overflow_count_next;
  end

  // ---------------------------------------------------------------------------
  // Bank swap request
  // ---------------------------------------------------------------------------
  // The timer's swap boundary is not gated by rst_n, and the request lives in
  // the presetn domain, so a boundary in a core reset cycle is ignored here.
  logic swap_pending_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      swap_pending_q <= 1'b0;
    end else if (swap_request) begin
      swap_pending_q <= 1'b1;
    end else if (swap_boundary && rst_n) begin
      swap_pending_q <= 1'b0;
    end
  end

  assign swap_pending = swap_pending_q;
  assign bank_swap    = swap_boundary && swap_pending_q;

endmodule
