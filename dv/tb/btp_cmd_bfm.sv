// =============================================================================
// btp_cmd_bfm.sv : timing commands aligned to the ADC crossings
// =============================================================================

module btp_cmd_bfm
  import btp_pkg::*;
  import btp_tb_pkg::*;
(
    input  logic            clk,
    input  longint unsigned xing_count,
    input  int unsigned     xing_pos,
    output logic            cmd_bcr,
    output logic            cmd_l1a,
    output logic            cmd_test_pulse,
    output logic            cmd_resync
);

  // ---------------------------------------------------------------------------
  // Public state
  // ---------------------------------------------------------------------------
  int unsigned           errors = 0;
  longint unsigned       commands_sent = 0;

  // Commands requested for the current cycle, as {resync, test_pulse, l1a, bcr}
  bit              [3:0] request = '0;

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Requests are collected 1 ps after the rising edge, once the ADC model has
  // moved on, and driven at 2 ps, so that concurrent senders never race.
  initial begin
    cmd_bcr        = 1'b0;
    cmd_l1a        = 1'b0;
    cmd_test_pulse = 1'b0;
    cmd_resync     = 1'b0;
    forever begin
      @(posedge clk);
      #2;
      {cmd_resync, cmd_test_pulse, cmd_l1a, cmd_bcr} = request;
      request = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sending
  // ---------------------------------------------------------------------------
  // Drives the commands for one cycle, phase cycles after the strobe cycle of
  // the next crossing that the ADC model starts. Returns during that cycle.
  task automatic send_raw(bit [3:0] cmds, int phase);
    longint unsigned target;
    int              wait_cycles;
    #1;
    target = xing_count + 1;
    do begin
      @(posedge clk);
      #1;
    end while (xing_count < target);
    wait_cycles = phase - int'(xing_pos);
    if (xing_count != target || wait_cycles < 0) begin
      errors++;
      $display("ERROR cmd: phase %0d of crossing %0d was missed", phase, target);
      return;
    end
    repeat (wait_cycles) begin
      @(posedge clk);
      #1;
    end
    request = request | cmds;
    commands_sent++;
    @(negedge clk);
  endtask

  task automatic send(cmd_e kind, int phase = 0);
    bit [3:0] cmds;
    case (kind)
      CMD_BCR:        cmds = 4'b0001;
      CMD_L1A:        cmds = 4'b0010;
      CMD_TEST_PULSE: cmds = 4'b0100;
      default:        cmds = 4'b1000;
    endcase
    send_raw(cmds, phase);
  endtask

endmodule
