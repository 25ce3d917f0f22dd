// =============================================================================
// btp_ctrl_mem_port.sv : APB access port to a memory behind control
// =============================================================================

module btp_ctrl_mem_port
  import btp_pkg::*;
#(
    parameter int unsigned ADDR_W       = 15,
    parameter int unsigned DATA_W       = APB_DATA_W,
    parameter bit          EARLY_LAUNCH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB side
    input  logic              start,
    input  logic              write,
    input  logic [ADDR_W-1:0] start_addr,
    input  logic [DATA_W-1:0] wdata,
    input  logic              allowed,
    output logic              done,
    output logic              error,
    output logic [DATA_W-1:0] rdata,

    // Memory request
    output logic              mem_req,
    output logic              mem_write,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [DATA_W-1:0] mem_wdata,
    input  logic              mem_ack,
    input  logic              mem_error,
    input  logic [DATA_W-1:0] mem_rdata
);

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  // The access is checked in the first access cycle, the cycle whose
  // status a register read would return. A history unfreeze takes effect two
  // cycles after its own access cycle, so a check in the setup cycle could
  // still let a read through to a recording history. A port that is always
  // allowed (EARLY_LAUNCH, with allowed tied high) launches in the setup cycle.
  // A transfer held back by a request that presetn cut launches later, and
  // allowed is checked again in that cycle, because a playback run can start
  // in the meantime and its played reads must never meet the access.
  logic              busy_q;
  logic              check_q;
  logic              owned_q;
  logic              req_q;
  logic              write_q;
  logic [ADDR_W-1:0] addr_q;
  logic [DATA_W-1:0] wdata_q;
  logic              late_check;
  logic              refuse;
  logic              abort;
  logic              setup_launch;
  logic              launch;
  logic              answer;

  assign late_check = busy_q && !check_q && !owned_q && !req_q;
  assign refuse = (busy_q && check_q && (!allowed || !rst_n)) || (late_check && !allowed);
  assign abort = busy_q && !check_q && !rst_n;
  assign setup_launch = EARLY_LAUNCH && start;
  assign launch       = presetn && rst_n && !req_q
                     && (setup_launch || (busy_q && !owned_q && allowed));
  assign answer = busy_q && owned_q && req_q && mem_ack;
  assign done = refuse || abort || answer;
  assign error = refuse || abort || (answer && mem_error);
  assign rdata = mem_rdata;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      busy_q  <= 1'b0;
      check_q <= 1'b0;
      owned_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (done) begin
        busy_q <= 1'b0;
      end
      check_q <= start;
      if (launch) begin
        owned_q <= 1'b1;
      end else if (done) begin
        owned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      write_q <= write;
      addr_q  <= start_addr;
      wdata_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  // The handshake is reset by rst_n only. A request left by a transfer that
  // presetn cut runs to its acknowledge unowned, and the next transfer waits
  // for it to drop.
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
      mem_write <= setup_launch ? write : write_q;
      mem_addr  <= setup_launch ? start_addr : addr_q;
      mem_wdata <= setup_launch ? wdata : wdata_q;
    end
  end

  assign mem_req = req_q;

endmodule
