// =============================================================================
// btp_sram_sp.sv : one-port RAM wrapper
// =============================================================================

module btp_sram_sp #(
    parameter  int unsigned DEPTH       = 1024,
    parameter  int unsigned WIDTH       = 8,
    // Read only with BTP_ASAP7, where the macros exist
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          FORCE_MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              chip_en,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Read data is valid only in the cycle after a read access, as on the
  // macros, whose outputs are undefined after a cycle without chip enable.

`ifdef BTP_ASAP7
  // Macro choice by shape: byte-wide arrays on 512x8, shallow wide arrays on
  // 128x64, word arrays of up to 256 entries on 256x32, the rest on 2048x39.
  localparam int unsigned MACRO = (WIDTH <= 8) ? 0 : ((DEPTH <= 128) ? 1 :
                                  (((WIDTH <= 32) && (DEPTH <= 256)) ? 3 : 2));
  localparam int unsigned TILE_DEPTH = (MACRO == 0) ? 512 : ((MACRO == 1) ? 128 :
                                       ((MACRO == 3) ? 256 : 2048));
  localparam int unsigned TILE_WIDTH = (MACRO == 0) ? 8 : ((MACRO == 1) ? 64 :
                                       ((MACRO == 3) ? 32 : 39));
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  // Arrays up to 4,096 bits are flops unless FORCE_MACRO puts them on a macro
  localparam bit USE_MACROS = FORCE_MACRO || (DEPTH * WIDTH > 4096);

  if (USE_MACROS) begin : g_macro
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_data;
    logic [          ROW_W-1:0]                      row_sel;
    logic [          ROW_W-1:0]                      row_sel_q;
    logic [COLS*TILE_WIDTH-1:0]                      write_wide;
    logic [    TILE_ADDR_W-1:0]                      tile_addr;

    assign row_sel    = ROW_W'(addr >> TILE_ADDR_W);
    assign write_wide = (COLS * TILE_WIDTH)'(write_data);
    assign tile_addr  = TILE_ADDR_W'(addr);

    // Row select of the last access
    logic select_clk;

    btp_clock_gate u_select_gate (
        .clk      (clk),
        .enable   (chip_en),
        .gated_clk(select_clk)
    );

    always_ff @(posedge select_clk) begin
      row_sel_q <= row_sel;
    end

    // The macro Liberty charges power on every clock edge, whatever ce_in
    // says, so only the row accessed is clocked. Every macro has a gate of its
    // own that can be placed beside it. ce_in follows the access as well, so
    // that a gate opened without an access shows as an edge without ce_in.
    //
    // The macro clock arrives 100 to 150 ps after the launching flops in
    // layout, against a 50 ps macro hold time, and repairing that hold on
    // thousands of pins stalled. Every macro input therefore passes a lockup
    // latch, closed through the high phase by an x1 logic gate on the same
    // enable. Clock-tree synthesis balances that gate with the launching
    // flops, so the pins hold until the falling edge wherever the macro gate
    // sits.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = chip_en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic                   macro_clk;
        logic                   latch_clk;
        logic                   macro_ce;
        logic                   macro_we;
        logic [TILE_ADDR_W-1:0] macro_addr;
        logic [ TILE_WIDTH-1:0] macro_data;

        btp_clock_gate #(
            .MACRO_DRIVE(1'b1)
        ) u_gate (
            .clk      (clk),
            .enable   (row_en),
            .gated_clk(macro_clk)
        );

        // Macro pin latches
        btp_clock_gate u_latch_gate (
            .clk      (clk),
            .enable   (row_en),
            .gated_clk(latch_clk)
        );

        btp_lockup_latch #(
            .WIDTH(TILE_ADDR_W + TILE_WIDTH + 2)
        ) u_lockup (
            .clk     (latch_clk),
            .data_in ({row_en, write_en, tile_addr, write_wide[col*TILE_WIDTH+:TILE_WIDTH]}),
            .data_out({macro_ce, macro_we, macro_addr, macro_data})
        );

        if (MACRO == 0) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (macro_clk),
              .ce_in  (macro_ce),
              .we_in  (macro_we),
              .addr_in(macro_addr),
              .wd_in  (macro_data),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (macro_clk),
              .ce_in  (macro_ce),
              .we_in  (macro_we),
              .addr_in(macro_addr),
              .wd_in  (macro_data),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (macro_clk),
              .ce_in  (macro_ce),
              .we_in  (macro_we),
              .addr_in(macro_addr),
              .wd_in  (macro_data),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (macro_clk),
              .ce_in  (macro_ce),
              .we_in  (macro_we),
              .addr_in(macro_addr),
              .wd_in  (macro_data),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign read_data = WIDTH'(tile_data[row_sel_q]);
  end else begin : g_flops
    logic             ram_clk;
    logic [WIDTH-1:0] mem     [DEPTH];

    btp_clock_gate u_gate (
        .clk      (clk),
        .enable   (chip_en),
        .gated_clk(ram_clk)
    );

    always_ff @(posedge ram_clk) begin
      if (write_en) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end
`else
  // Behavioural model
  logic             ram_clk;
  logic [WIDTH-1:0] mem     [DEPTH];

  btp_clock_gate u_gate (
      .clk      (clk),
      .enable   (chip_en),
      .gated_clk(ram_clk)
  );

  always_ff @(posedge ram_clk) begin
    if (write_en) begin
      mem[addr] <= write_data;
    end else begin
      read_data <= mem[addr];
    end
  end
`endif

endmodule
