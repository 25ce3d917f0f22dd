// =============================================================================
// btp_ctrl_lut_port.sv : APB access port to the calibration LUT
// =============================================================================

module btp_ctrl_lut_port
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB side
    input  logic                      start,
    input  logic                      write,
    input  logic [LUT_MEM_ADDR_W-1:0] addr,
    input  logic [      ENERGY_W-1:0] wdata,
    output logic                      done,
    output logic                      abort,

    // Memory request
    output logic                      mem_req,
    output logic                      mem_write,
    output logic [LUT_MEM_ADDR_W-1:0] mem_addr,
    output logic [      ENERGY_W-1:0] mem_wdata,
    input  logic                      mem_ack
);

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  // The request handshake is reset by rst_n only. A request left by a transfer
  // that presetn cut runs to its acknowledge and is not owned, so its
  // acknowledge never completes a later transfer.
  logic busy_q;
  logic owned_q;
  logic req_q;
  logic launch;

  assign launch = presetn && rst_n && !req_q && (start || (busy_q && !owned_q));
  assign abort  = busy_q && !rst_n;
  assign done   = busy_q && (abort || (req_q && owned_q && mem_ack));

  always_ff @(posedge clk) begin
    if (!presetn) begin
      busy_q  <= 1'b0;
      owned_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (done) begin
        busy_q <= 1'b0;
      end
      if (launch) begin
        owned_q <= 1'b1;
      end else if (abort || (req_q && mem_ack)) begin
        owned_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (launch) begin
      req_q <= 1'b1;
    end else if (req_q && mem_ack) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      mem_write <= write;
      mem_addr  <= addr;
      mem_wdata <= wdata;
    end
  end

  assign mem_req = req_q;

endmodule
