// =============================================================================
// btp_energy_store.sv : three ring slots of energies and flags
// =============================================================================

module btp_energy_store (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
           btp_energy_if.sink                                                    energies,
    input  logic              [      btp_pkg::SLOT_W-1:0]                        read_slot,
    output logic              [btp_pkg::NUM_CHANNELS-1:0][btp_pkg::ENERGY_W-1:0] read_energy,
    output logic                                                                 read_saturated,
    output logic                                                                 read_warmup
);
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0]               channel_write;
  logic [NUM_CHANNELS-1:0][ENERGY_W-1:0] channel_data;
  logic [       SLOTS-1:0]               slot_write;
  logic                                  any_saturated;
  logic                                  any_warmup;

  // Ports never share a channel in one cycle, so the data is an AND-OR mux
  always_comb begin
    channel_write = '0;
    channel_data  = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int port = 0; port < ENERGY_PORTS; port++) begin
        if (energies.we[port] && (energies.channel[port] == CH_IDX_W'(channel))) begin
          channel_write[channel] = 1'b1;
          channel_data[channel]  = channel_data[channel] | energies.energy[port];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_write[slot] = energies.active && (energies.slot == SLOT_W'(slot));
    end
  end

  assign any_saturated = |(energies.we & energies.sat);
  assign any_warmup    = |(energies.we & energies.warm);

  // ---------------------------------------------------------------------------
  // Energy rows, one gated byte per slot and channel
  // ---------------------------------------------------------------------------
  // A zero written over a zero is left out, so the rows of a masked channel,
  // whose energies are all zero, never clock. Reset clears the rows to make
  // that comparison known from the start.
  logic [       SLOTS-1:0][NUM_CHANNELS-1:0][ENERGY_W-1:0] rows;
  logic [       SLOTS-1:0][NUM_CHANNELS-1:0]               row_enable;
  logic [NUM_CHANNELS-1:0]                                 data_nonzero;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      data_nonzero[channel] = (channel_data[channel] != '0);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      logic                row_clk;
      logic [ENERGY_W-1:0] row_q;

      assign row_enable[slot][channel] = slot_write[slot] && channel_write[channel]
          && (data_nonzero[channel] || (row_q != '0));

      btp_clock_gate u_gate (
          .clk      (clk),
          .enable   (!rst_n || row_enable[slot][channel]),
          .gated_clk(row_clk)
      );

      always_ff @(posedge row_clk) begin
        if (!rst_n) begin
          row_q <= '0;
        end else begin
          row_q <= channel_data[channel];
        end
      end

      assign rows[slot][channel] = row_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot flags, cleared by schedule cycle 0 of the crossing
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] saturated_q;
  logic [SLOTS-1:0] warmup_q;
  logic             first_write;

  assign first_write = (energies.sched == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturated_q <= '0;
      warmup_q    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_write[slot]) begin
          saturated_q[slot] <= (saturated_q[slot] && !first_write) || any_saturated;
          warmup_q[slot]    <= (warmup_q[slot] && !first_write) || any_warmup;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  always_comb begin
    read_energy    = '0;
    read_saturated = 1'b0;
    read_warmup    = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (read_slot == SLOT_W'(slot)) begin
        read_energy    = rows[slot];
        read_saturated = saturated_q[slot];
        read_warmup    = warmup_q[slot];
      end
    end
  end

endmodule
