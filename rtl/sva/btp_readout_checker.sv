// =============================================================================
// btp_readout_checker.sv : bound assertions for btp_readout
// =============================================================================

module btp_readout_checker
  import btp_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(EVENTS),
    localparam int unsigned PTR_W   = INDEX_W + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      PHASE_W-1:0] phase,
    input logic                     read_req,
    input logic [  HIST_ADDR_W-1:0] read_addr,
    input logic                     read_valid,
    input logic [EVENT_COUNT_W-1:0] events_accepted,
    input logic [EVENT_COUNT_W-1:0] events_copied,
    input logic                     accept,
    input logic                     resync,
    input logic                     dropped,
    input logic [  EVENT_NUM_W-1:0] event_num,
    input logic [        PTR_W-1:0] alloc_ptr,
    input logic [        PTR_W-1:0] free_ptr,
    input logic [        PTR_W-1:0] copied_ptr,
    input logic [        PTR_W-1:0] drain_ptr,
    input logic                     copy_done,
    input logic                     copy_write,
    input logic [      INDEX_W-1:0] copy_record,
    input logic                     drain_read,
    input logic                     insert_valid,
    input logic                     room,
    input logic [ SLOT_COUNT_W-1:0] ready_count,
    input logic [    NUM_LANES-1:0] first,
    input logic [    NUM_LANES-1:0] last,
    input logic                     overflow,
    input logic                     take,
    input logic [ SLOT_COUNT_W-1:0] take_count
);

  localparam logic [PTR_W-1:0] FULL_COUNT = PTR_W'(EVENTS);

  logic [PTR_W-1:0] held;
  logic [PTR_W-1:0] copied_held;
  logic [PTR_W-1:0] drain_held;

  assign held        = alloc_ptr - free_ptr;
  assign copied_held = copied_ptr - free_ptr;
  assign drain_held  = drain_ptr - free_ptr;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  a_accept_in_phase0 :
  assert property (accept |-> (phase == '0));

  a_accept_not_with_resync :
  assert property (!(accept && resync));

  a_take_within_ready :
  assert property (take |-> (take_count <= ready_count));

  a_read_data_returns :
  assert property (read_req |-> ##HIST_READ_LAT read_valid);

  // ---------------------------------------------------------------------------
  // History reads and copy order
  // ---------------------------------------------------------------------------
  a_read_in_copy_phase :
  assert property (read_req |-> is_copy_phase(phase));

  a_read_addr_idle_zero :
  assert property (!read_req |-> (read_addr == '0));

  // Every derandomizer write goes to the oldest event not yet copied.
  a_copy_write_oldest :
  assert property (copy_write |-> (copy_record == copied_ptr[INDEX_W-1:0]));

  a_copy_done_allocated :
  assert property (copy_done |-> (copied_ptr != alloc_ptr));

  a_copied_step :
  assert property (copy_done && !resync |=> (copied_ptr == $past(copied_ptr) + 1'b1));

  a_copied_stable :
  assert property (!copy_done && !resync |=> $stable(copied_ptr));

  a_copied_within_held :
  assert property (copied_held <= held);

  // ---------------------------------------------------------------------------
  // Events held
  // ---------------------------------------------------------------------------
  a_held_limit :
  assert property (held <= FULL_COUNT);

  a_dropped_when_full :
  assert property (dropped |-> $past(accept && (held == FULL_COUNT)));

  a_full_accept_dropped :
  assert property (accept && !resync && (held == FULL_COUNT) |=> dropped);

  a_events_copied_order :
  assert property ((events_accepted - events_copied) <= EVENT_COUNT_W'(EVENTS));

  // The unfreeze hold of the history compares for equality, so the count
  // never skips a value.
  a_copied_single_steps :
  assert property (##1 ((events_copied - $past(events_copied)) <= EVENT_COUNT_W'(1)));

  // ---------------------------------------------------------------------------
  // Derandomizer port
  // ---------------------------------------------------------------------------
  a_port_one_user :
  assert property (!(copy_write && drain_read));

  a_drain_reads_copied :
  assert property (drain_read |-> (drain_held < copied_held));

  // ---------------------------------------------------------------------------
  // Slot buffer
  // ---------------------------------------------------------------------------
  // The count field has spare codes only where NUM_LANES is below its maximum.
  if (NUM_LANES < (1 << SLOT_COUNT_W) - 1) begin : g_ready_limit
    a_ready_limit :
    assert property (ready_count <= SLOT_COUNT_W'(NUM_LANES));
  end

  a_insert_has_room :
  assert property (insert_valid |-> room);

  a_no_advance_without_take :
  assert property (!take && !resync |=> (ready_count >= $past(ready_count)));

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  a_outputs_known :
  assert property (!$isunknown(
      {
        read_req,
        read_addr,
        events_accepted,
        events_copied,
        dropped,
        event_num,
        ready_count,
        first,
        last,
        overflow
      }
  ));

endmodule

bind btp_readout btp_readout_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (timing.phase),
    .read_req       (hist.read_req),
    .read_addr      (hist.read_addr),
    .read_valid     (hist.read_valid),
    .events_accepted(hist.events_accepted),
    .events_copied  (hist.events_copied),
    .accept         (raw_ctrl.accept),
    .resync         (raw_ctrl.resync),
    .dropped        (raw_ctrl.dropped),
    .event_num      (raw_ctrl.event_num),
    .alloc_ptr      (alloc_ptr),
    .free_ptr       (u_queue.free_q),
    .copied_ptr     (copied_ptr),
    .drain_ptr      (u_drain.read_q),
    .copy_done      (copy_done),
    .copy_write     (copy_write),
    .copy_record    (copy_addr[DERAND_ADDR_W-1-:INDEX_W]),
    .drain_read     (drain_read),
    .insert_valid   (insert_valid),
    .room           (room),
    .ready_count    (slots.ready_count),
    .first          (slots.first),
    .last           (slots.last),
    .overflow       (slots.overflow),
    .take           (slots.take),
    .take_count     (slots.take_count)
);
