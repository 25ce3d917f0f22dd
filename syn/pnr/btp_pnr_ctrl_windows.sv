// =============================================================================
// btp_pnr_ctrl_windows.sv : flat-port layout wrapper of the memory windows
// =============================================================================

module btp_pnr_ctrl_windows
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,

    input logic raw_frozen,
    input logic spy_frozen,
    input logic playing,

    output logic                  hit,
    output logic                  fault,
    output logic                  start,
    output logic                  done,
    output logic                  error,
    output logic [APB_DATA_W-1:0] rdata,
    output logic                  refused,

    output logic                      lut_access_req,
    output logic                      lut_access_write,
    output logic [LUT_MEM_ADDR_W-1:0] lut_access_addr,
    output logic [    LUT_WORD_W-1:0] lut_access_wdata,
    input  logic                      lut_access_ack,
    input  logic                      lut_access_error,
    input  logic [    LUT_WORD_W-1:0] lut_access_rdata,

    output logic                       test_access_req,
    output logic                       test_access_write,
    output logic [TEST_MEM_ADDR_W-1:0] test_access_addr,
    output logic [     APB_DATA_W-1:0] test_access_wdata,
    input  logic                       test_access_ack,
    input  logic                       test_access_error,
    input  logic [     APB_DATA_W-1:0] test_access_rdata,

    output logic                      raw_access_req,
    output logic                      raw_access_write,
    output logic [RAW_MEM_ADDR_W-1:0] raw_access_addr,
    output logic [    APB_DATA_W-1:0] raw_access_wdata,
    input  logic                      raw_access_ack,
    input  logic                      raw_access_error,
    input  logic [    APB_DATA_W-1:0] raw_access_rdata,

    output logic                      spy_access_req,
    output logic                      spy_access_write,
    output logic [SPY_MEM_ADDR_W-1:0] spy_access_addr,
    output logic [    APB_DATA_W-1:0] spy_access_wdata,
    input  logic                      spy_access_ack,
    input  logic                      spy_access_error,
    input  logic [    APB_DATA_W-1:0] spy_access_rdata
);

  btp_mem_if #(
      .ADDR_W(LUT_MEM_ADDR_W),
      .DATA_W(LUT_WORD_W)
  ) lut_access ();
  btp_mem_if #(
      .ADDR_W(TEST_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) test_access ();
  btp_mem_if #(
      .ADDR_W(RAW_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) raw_access ();
  btp_mem_if #(
      .ADDR_W(SPY_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) spy_access ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign {lut_access_req, lut_access_write, lut_access_addr, lut_access_wdata} = {
    lut_access.req, lut_access.write, lut_access.addr, lut_access.wdata
  };
  assign {lut_access.ack, lut_access.error, lut_access.rdata} = {
    lut_access_ack, lut_access_error, lut_access_rdata
  };

  assign {test_access_req, test_access_write, test_access_addr, test_access_wdata} = {
    test_access.req, test_access.write, test_access.addr, test_access.wdata
  };
  assign {test_access.ack, test_access.error, test_access.rdata} = {
    test_access_ack, test_access_error, test_access_rdata
  };

  assign {raw_access_req, raw_access_write, raw_access_addr, raw_access_wdata} = {
    raw_access.req, raw_access.write, raw_access.addr, raw_access.wdata
  };
  assign {raw_access.ack, raw_access.error, raw_access.rdata} = {
    raw_access_ack, raw_access_error, raw_access_rdata
  };

  assign {spy_access_req, spy_access_write, spy_access_addr, spy_access_wdata} = {
    spy_access.req, spy_access.write, spy_access.addr, spy_access.wdata
  };
  assign {spy_access.ack, spy_access.error, spy_access.rdata} = {
    spy_access_ack, spy_access_error, spy_access_rdata
  };

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_ctrl_windows u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .presetn    (presetn),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .raw_frozen (raw_frozen),
      .spy_frozen (spy_frozen),
      .playing    (playing),
      .hit        (hit),
      .fault      (fault),
      .start      (start),
      .done       (done),
      .error      (error),
      .rdata      (rdata),
      .refused    (refused),
      .lut_access (lut_access.master),
      .test_access(test_access.master),
      .raw_access (raw_access.master),
      .spy_access (spy_access.master)
  );

endmodule
