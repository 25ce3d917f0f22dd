// =============================================================================
// btp_framer_checker.sv : bound assertions for btp_framer
// =============================================================================

module btp_framer_checker
  import btp_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             frame_start_in,
    input logic [              SLOT_W-1:0]                  frame_slot,
    input logic                                             frame_playback,
    input logic                                             energy_active,
    input logic [             SCHED_W-1:0]                  energy_sched,
    input logic [              SLOT_W-1:0]                  energy_slot,
    input logic [        ENERGY_PORTS-1:0]                  energy_we,
    input logic [        ENERGY_PORTS-1:0][   CH_IDX_W-1:0] energy_channel,
    input logic [           NUM_LANES-1:0][LANE_MODE_W-1:0] lane_mode,
    input logic [        SLOT_COUNT_W-1:0]                  ready_count,
    input logic                                             overflow,
    input logic                                             take,
    input logic [        SLOT_COUNT_W-1:0]                  take_count,
    input logic                                             frame_start,
    input logic [NUM_LANES*LANE_WIDTH-1:0]                  lane_data,

    // Energy rows
    input logic [       SLOTS-1:0][NUM_CHANNELS-1:0]               row_enable,
    input logic [       SLOTS-1:0][NUM_CHANNELS-1:0][ENERGY_W-1:0] rows,
    input logic [NUM_CHANNELS-1:0][    ENERGY_W-1:0]               row_data,

    // Raw slot registers
    input logic                                 start_accept,
    input logic [NUM_LANES-1:0]                 slot_valid,
    input logic [NUM_LANES-1:0]                 raw_valid,
    input logic [NUM_LANES-1:0][RAW_SLOT_W-1:0] raw_slot
);

  localparam int unsigned BEAT_COUNT_W = $clog2(FRAME_BEATS + 1);
  localparam logic [BEAT_COUNT_W-1:0] FULL_GAP = BEAT_COUNT_W'(FRAME_BEATS);

  typedef logic [SLOTS-1:0][NUM_CHANNELS-1:0] slot_channels_t;

  // Frame beat that carries a channel
  function automatic int unsigned channel_beat(input int unsigned channel);
    return (HEADER_W + ENERGY_W * channel) / LANE_WIDTH;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference frame control
  // ---------------------------------------------------------------------------
  // Beat b of the slot is read in cycle b + 1 after the accepted start, as in
  // the read stage of the framer.
  logic [BEAT_COUNT_W-1:0] gap_q;
  logic                    start_taken;
  logic                    read_valid_q;
  logic [BEAT_COUNT_W-1:0] read_beat_q;
  logic [      SLOT_W-1:0] read_slot_q;
  logic [BEAT_COUNT_W-1:0] out_left_q;

  assign start_taken = frame_start_in && (gap_q >= FULL_GAP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q        <= FULL_GAP;
      read_valid_q <= 1'b0;
      read_beat_q  <= '0;
      read_slot_q  <= '0;
      out_left_q   <= '0;
    end else begin
      if (start_taken) begin
        gap_q <= BEAT_COUNT_W'(1);
      end else if (gap_q < FULL_GAP) begin
        gap_q <= gap_q + 1'b1;
      end

      if (start_taken) begin
        read_valid_q <= 1'b1;
        read_beat_q  <= '0;
        read_slot_q  <= frame_slot;
      end else if (read_valid_q) begin
        read_valid_q <= (read_beat_q != BEAT_COUNT_W'(FRAME_BEATS - 1));
        read_beat_q  <= read_beat_q + 1'b1;
      end

      if (frame_start) begin
        out_left_q <= BEAT_COUNT_W'(FRAME_BEATS - 1);
      end else if (out_left_q != '0) begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store writes, reads and pending reads
  // ---------------------------------------------------------------------------
  slot_channels_t write_hit;
  slot_channels_t reading_now;
  slot_channels_t crossing_first;
  slot_channels_t pending_q;
  slot_channels_t written_q;
  logic           slot_complete;

  always_comb begin
    write_hit      = '0;
    reading_now    = '0;
    crossing_first = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int port = 0; port < ENERGY_PORTS; port++) begin
          if (energy_active && (int'(energy_slot) == slot) && energy_we[port] &&
              (int'(energy_channel[port]) == channel)) begin
            write_hit[slot][channel] = 1'b1;
          end
        end
        reading_now[slot][channel] = read_valid_q && (int'(read_slot_q) == slot) &&
            (int'(read_beat_q) == channel_beat(channel));
        crossing_first[slot][channel] = energy_active && (int'(energy_slot) == slot) &&
            (energy_sched == '0);
      end
    end
  end

  always_comb begin
    slot_complete = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (int'(frame_slot) == slot) begin
        slot_complete = &written_q[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      written_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (start_taken && (int'(frame_slot) == slot)) begin
          pending_q[slot] <= '1;
        end else begin
          pending_q[slot] <= pending_q[slot] & ~reading_now[slot];
        end
      end
      written_q <= (written_q & ~crossing_first) | write_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Raw slots sent
  // ---------------------------------------------------------------------------
  // The header sits in the top bits of beat 0, so each framed lane's flags are
  // read from lane_data in the frame_start cycle.
  localparam int unsigned HEADER_LSB = LANE_WIDTH - HEADER_W;
  localparam int unsigned RAW_VALID_BIT = 15;
  localparam int unsigned OVERFLOW_BIT = 12;
  localparam int unsigned PLAYBACK_BIT = 10;

  logic [   NUM_LANES-1:0] framed_lane;
  logic [SLOT_COUNT_W-1:0] framed_count;
  logic [   NUM_LANES-1:0] framed_q        [FRAMER_LEAD];
  logic [SLOT_COUNT_W-1:0] take_count_q    [FRAMER_LEAD];
  logic                    overflow_q      [FRAMER_LEAD];
  logic                    playback_q      [FRAMER_LEAD];
  logic [SLOT_COUNT_W-1:0] raw_valid_count;
  logic                    overflow_seen;
  logic                    overflow_match;
  logic                    playback_match;

  always_comb begin
    framed_count = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      framed_lane[lane] = (lane_mode[lane] == LANE_FILTERED) || (lane_mode[lane] == LANE_RAW_ONLY);
      framed_count      = framed_count + SLOT_COUNT_W'(framed_lane[lane]);
    end
  end

  always_ff @(posedge clk) begin
    framed_q[0]     <= framed_lane;
    take_count_q[0] <= take_count;
    overflow_q[0]   <= overflow;
    playback_q[0]   <= frame_playback;
    for (int stage = 1; stage < FRAMER_LEAD; stage++) begin
      framed_q[stage]     <= framed_q[stage-1];
      take_count_q[stage] <= take_count_q[stage-1];
      overflow_q[stage]   <= overflow_q[stage-1];
      playback_q[stage]   <= playback_q[stage-1];
    end
  end

  always_comb begin
    raw_valid_count = '0;
    overflow_seen   = 1'b0;
    overflow_match  = 1'b1;
    playback_match  = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (framed_q[FRAMER_LEAD-1][lane]) begin
        raw_valid_count = raw_valid_count
                        + SLOT_COUNT_W'(lane_data[lane*LANE_WIDTH+HEADER_LSB+RAW_VALID_BIT]);
        overflow_seen = lane_data[lane*LANE_WIDTH+HEADER_LSB+OVERFLOW_BIT];
        if (overflow_seen != overflow_q[FRAMER_LEAD-1]) begin
          overflow_match = 1'b0;
        end
        if (lane_data[lane*LANE_WIDTH+HEADER_LSB+PLAYBACK_BIT] != playback_q[FRAMER_LEAD-1]) begin
          playback_match = 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Descriptor and write port inputs
  // ---------------------------------------------------------------------------
  a_start_not_in_frame :
  assert property (frame_start_in |-> (gap_q >= FULL_GAP));

  a_frame_slot_range :
  assert property (frame_start_in |-> (int'(frame_slot) < SLOTS));

  a_energy_slot_range :
  assert property (energy_active |-> (int'(energy_slot) < SLOTS));

  for (genvar port = 0; port < ENERGY_PORTS; port++) begin : g_port
    a_energy_channel_range :
    assert property (
      energy_active && energy_we[port] |-> (int'(energy_channel[port]) < NUM_CHANNELS)
    );

    for (genvar other = port + 1; other < ENERGY_PORTS; other++) begin : g_other
      a_energy_ports_distinct :
      assert property (
        energy_active && energy_we[port] && energy_we[other] |->
          (energy_channel[port] != energy_channel[other])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Store slots
  // ---------------------------------------------------------------------------
  // A write in the read cycle itself is safe, because the read takes the
  // value held before that edge.
  a_no_write_before_read :
  assert property ((write_hit & pending_q & ~reading_now) == '0);

  a_write_once_per_crossing :
  assert property ((write_hit & written_q & ~crossing_first) == '0);

  a_frame_slot_written :
  assert property (start_taken |-> slot_complete);

  // ---------------------------------------------------------------------------
  // Frame start and idle lanes
  // ---------------------------------------------------------------------------
  a_start_to_frame :
  assert property (start_taken |-> ##FRAMER_LEAD frame_start);

  a_frame_has_start :
  assert property (frame_start |-> $past(start_taken, FRAMER_LEAD));

  a_frame_spacing :
  assert property (frame_start |=> !frame_start [* FRAME_BEATS - 1]);

  // ---------------------------------------------------------------------------
  // Raw slot take
  // ---------------------------------------------------------------------------
  a_take_with_start :
  assert property (take == start_taken);

  a_take_count_ready :
  assert property (take |-> (take_count <= ready_count) && (take_count <= framed_count));

  a_take_count_all :
  assert property (take |-> (take_count == ((ready_count < framed_count) ? ready_count
                                                                            : framed_count)));

  a_slots_sent_taken :
  assert property (frame_start |-> (raw_valid_count == take_count_q[FRAMER_LEAD-1]));

  a_overflow_sent :
  assert property (frame_start |-> overflow_match);

  a_playback_sent :
  assert property (frame_start |-> playback_match);

  a_idle_lanes_zero :
  assert property (!frame_start && (out_left_q == '0) |-> (lane_data == '0));

  // ---------------------------------------------------------------------------
  // Energy row gating
  // ---------------------------------------------------------------------------
  // A zero is never written over a zero, so the rows of a masked channel stay
  // unclocked, and a row without a write holds.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      a_no_zero_over_zero :
      assert property (row_enable[slot][channel] |->
                       (row_data[channel] != '0) || (rows[slot][channel] != '0));

      a_row_holds :
      assert property (!row_enable[slot][channel] |=> $stable(rows[slot][channel]));
    end
  end

  // A lane's slot register loads only with a slot
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_slot_holds :
    assert property (!(start_accept && slot_valid[lane]) |=> $stable(raw_slot[lane]));

    a_slot_valid_with_load :
    assert property (start_accept |=> (raw_valid[lane] == $past(slot_valid[lane])));
  end

endmodule

bind btp_framer btp_framer_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_start_in(frame.start),
    .frame_slot    (frame.slot),
    .frame_playback(frame.playback),
    .energy_active (energies.active),
    .energy_sched  (energies.sched),
    .energy_slot   (energies.slot),
    .energy_we     (energies.we),
    .energy_channel(energies.channel),
    .lane_mode     (cfg.lane_mode),
    .ready_count   (slots.ready_count),
    .overflow      (slots.overflow),
    .take          (slots.take),
    .take_count    (slots.take_count),
    .frame_start   (frame_start),
    .lane_data     (lane_data),
    .row_enable    (u_store.row_enable),
    .rows          (u_store.rows),
    .row_data      (u_store.channel_data),
    .start_accept  (start_accept),
    .slot_valid    (slot_valid),
    .raw_valid     (raw_valid_q),
    .raw_slot      (raw_slot_q)
);
