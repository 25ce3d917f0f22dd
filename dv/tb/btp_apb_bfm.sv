// =============================================================================
// btp_apb_bfm.sv : APB3 master with blocking transfer tasks
// =============================================================================

module btp_apb_bfm
  import btp_pkg::*;
  import btp_tb_pkg::*;
  import btp_raw_model_pkg::btp_apb_cuts;
  import btp_ref_pkg::register_wait;
(
    input  logic                   clk,
    input  logic                   presetn,
    input  longint unsigned        cycle,
    output logic                   psel,
    output logic                   penable,
    output logic                   pwrite,
    output logic            [19:0] paddr,
    output logic            [31:0] pwdata,
    input  logic            [31:0] prdata,
    input  logic                   pready,
    input  logic                   pslverr
);

  // ---------------------------------------------------------------------------
  // Public state
  // ---------------------------------------------------------------------------
  longint unsigned last_access_cycle = 0;
  longint unsigned transfers = 0;
  longint unsigned restarts = 0;
  int unsigned     errors = 0;
  int unsigned     hang_limit = 1000;

  // Cleared, a transfer lost to presetn completes with PSLVERR and is counted
  // in `dropped` instead of being started again
  bit              restart_lost = 1'b1;
  longint unsigned dropped = 0;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  typedef struct {
    bit              write;
    logic [19:0]     addr;
    logic [31:0]     wdata;
    longint unsigned ticket;
  } request_t;

  typedef enum {
    IDLE,
    SETUP,
    ACCESS,
    LOST
  } state_e;

  localparam logic [19:0] LUT_BASE = 20'h40000;
  localparam logic [19:0] LUT_SPAN = 20'h01000;

  request_t               queue            [$];
  request_t               current;
  state_e                 state = IDLE;
  longint unsigned        next_ticket = 0;
  longint unsigned        done_tickets = 0;
  longint unsigned        first_access = 0;
  logic            [31:0] result_data      [longint unsigned];
  bit                     result_slverr    [longint unsigned];
  btp_apb_cuts            cuts;

  // ---------------------------------------------------------------------------
  // Completion time rules
  // ---------------------------------------------------------------------------
  function automatic void check_wait(request_t request, longint unsigned done);
    bit lut;
    longint unsigned waited;
    waited = done - first_access;
    lut = 32'(request.addr) >= 32'(LUT_BASE) &&
        32'(request.addr) < 32'(LUT_BASE) + 32'(LUT_SPAN) * NUM_CHANNELS;
    if (request.addr < LUT_BASE && waited != register_wait(request.addr, request.write)) begin
      errors++;
      $display("ERROR apb: register %s 0x%05h completed %0d cycles after its first access cycle",
               request.write ? "write" : "read", request.addr, waited);
    end
    if (lut && done > cuts.deadline(first_access, request.addr)) begin
      errors++;
      $display("ERROR apb: LUT access 0x%05h completed %0d cycles after its first access cycle",
               request.addr, waited);
    end
  endfunction

  function automatic void finish(logic [31:0] data, bit slverr);
    result_data[current.ticket]   = data;
    result_slverr[current.ticket] = slverr;
    done_tickets++;
    transfers++;
    state = IDLE;
  endfunction

  function automatic void lose();
    if (restart_lost) begin
      state = LOST;
      return;
    end
    dropped++;
    finish('0, 1'b1);
  endfunction

  function automatic void observe_bus();
    btp_port_sample_t sample;
    sample = '{default: '0};
    sample.presetn = presetn;
    sample.apb_setup = psel && !penable;
    sample.apb_done = psel && penable && pready;
    sample.apb_addr = paddr;
    cuts.step(cycle, sample);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus driver: drive after the rising edge, sample at the falling edge
  // ---------------------------------------------------------------------------
  initial begin
    cuts    = new();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    forever begin
      @(posedge clk);
      case (state)
        SETUP: begin
          penable <= 1'b1;
          first_access = cycle;
          state        = ACCESS;
        end
        ACCESS: ;
        LOST: begin
          psel    <= 1'b0;
          penable <= 1'b0;
        end
        default: begin
          if (queue.size() != 0) begin
            current = queue.pop_front();
            psel    <= 1'b1;
            penable <= 1'b0;
            pwrite  <= current.write;
            paddr   <= current.addr;
            pwdata  <= current.wdata;
            state = SETUP;
          end else begin
            psel    <= 1'b0;
            penable <= 1'b0;
          end
        end
      endcase

      @(negedge clk);
      observe_bus();
      case (state)
        SETUP:   if (!presetn) lose();
        ACCESS: begin
          if (!presetn) begin
            lose();
          end else if (pready) begin
            last_access_cycle = cycle;
            check_wait(current, cycle);
            finish(prdata, pslverr);
          end else if (cycle - first_access >= longint'(hang_limit)) begin
            errors++;
            $display("ERROR apb: no PREADY for 0x%05h after %0d cycles", current.addr, hang_limit);
            finish('0, 1'b1);
          end
        end
        LOST: begin
          // A transfer cut by the APB reset is started again once it is released
          if (presetn) begin
            restarts++;
            queue.push_front(current);
            state = IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer tasks, returning in the access cycle that completed
  // ---------------------------------------------------------------------------
  // The wait is on done_tickets alone. Verilator inlines every call of these
  // tasks, and a wait on an expression that holds a task local becomes one
  // trigger per call, which made the testbench take minutes to schedule.
  task automatic wait_done(input longint unsigned ticket);
    while (done_tickets <= ticket) @(done_tickets);
  endtask

  task automatic transfer(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr);
    request_t request;
    request.write  = write;
    request.addr   = addr;
    request.wdata  = wdata;
    request.ticket = next_ticket;
    next_ticket++;
    queue.push_back(request);
    wait_done(request.ticket);
    rdata  = result_data[request.ticket];
    slverr = result_slverr[request.ticket];
    result_data.delete(request.ticket);
    result_slverr.delete(request.ticket);
  endtask

  task automatic write(input logic [19:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [19:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("ERROR apb: write 0x%08h to 0x%05h completed with PSLVERR", data, addr);
    end
  endtask

  task automatic read_ok(input logic [19:0] addr, output logic [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("ERROR apb: read of 0x%05h completed with PSLVERR", addr);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Split transfers: queue one and return at once, collect its result later
  // ---------------------------------------------------------------------------
  task automatic post(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                      output longint unsigned ticket);
    request_t request;
    request.write  = write;
    request.addr   = addr;
    request.wdata  = wdata;
    request.ticket = next_ticket;
    ticket         = next_ticket;
    next_ticket++;
    queue.push_back(request);
  endtask

  task automatic collect(input longint unsigned ticket, output logic [31:0] rdata,
                         output bit slverr);
    wait_done(ticket);
    rdata  = result_data[ticket];
    slverr = result_slverr[ticket];
    result_data.delete(ticket);
    result_slverr.delete(ticket);
  endtask

endmodule
