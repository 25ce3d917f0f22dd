// =============================================================================
// btp_mem_if.sv : APB memory access request to a unit
// =============================================================================

interface btp_mem_if #(
  parameter int unsigned ADDR_W = 16,
  parameter int unsigned DATA_W = 8
);

  logic               req;
  logic               write;
  logic [ADDR_W-1:0]  addr;
  logic [DATA_W-1:0]  wdata;
  logic               ack;
  logic               error;
  logic [DATA_W-1:0]  rdata;

  modport master(
    output req,
    output write,
    output addr,
    output wdata,
    input  ack,
    input  error,
    input  rdata
  );

  modport slave(
    input  req,
    input  write,
    input  addr,
    input  wdata,
    output ack,
    output error,
    output rdata
  );

  modport monitor(
    input req,
    input write,
    input addr,
    input wdata,
    input ack,
    input error,
    input rdata
  );
endinterface
