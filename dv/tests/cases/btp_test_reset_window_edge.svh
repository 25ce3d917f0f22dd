// =============================================================================
// btp_test_reset_window_edge.svh : core reset at the edges of a memory access
// =============================================================================

typedef enum {
  EDGE_TEST,
  EDGE_LUT,
  EDGE_RAW,
  EDGE_SPY
} edge_window_e;

localparam int unsigned EDGE_PHASE = 3;
localparam int unsigned EDGE_LONG_RESET = 20;
localparam int unsigned EDGE_SETTLE_XINGS = 3;
localparam int unsigned EDGE_LUT_CHANNEL = 3;
localparam int unsigned EDGE_LUT_WORD = 5;

int unsigned edge_trials;
int unsigned edge_refused;
int unsigned edge_at_completion;
longint unsigned edge_salt;

function automatic string edge_name(edge_window_e window, bit write);
  string name;
  case (window)
    EDGE_TEST: name = "test memory";
    EDGE_LUT:  name = "LUT";
    EDGE_RAW:  name = "raw history";
    default:   name = "spy history";
  endcase
  if (write) return {name, " write"};
  return {name, " read"};
endfunction

// Address of the word under test. The histories are read at the position
// last recorded, so the word holds data.
task automatic edge_address(edge_window_e window, output logic [19:0] addr);
  logic [31:0] position;
  case (window)
    EDGE_TEST: addr = play_word_addr(3, BEATS - 1, 2);
    EDGE_LUT:  addr = REG_LUT + 20'(32'h1000 * EDGE_LUT_CHANNEL + 4 * EDGE_LUT_WORD);
    EDGE_RAW: begin
      apb.read_ok(RAW_RAW_POS, position);
      addr = RAW_HIST_MEM + 20'(32'h40 * (8 * position[7:0] + BEATS - 1) + 4);
    end
    default: begin
      apb.read_ok(RAW_SPY_POS, position);
      addr = RAW_SPY_MEM + 20'(8 * (64 * position[6:0] + 1) + 4);
    end
  endcase
endtask

// Histories frozen, or the word written with a known value
task automatic edge_prepare(edge_window_e window, logic [31:0] old_value);
  wait_crossings(EDGE_SETTLE_XINGS);
  case (window)
    EDGE_TEST: apb.write_ok(play_word_addr(3, BEATS - 1, 2), old_value);
    EDGE_LUT:
    apb.write_ok(REG_LUT + 20'(32'h1000 * EDGE_LUT_CHANNEL + 4 * EDGE_LUT_WORD), old_value);
    default: begin
      freeze_command(FREEZE_TRIGGER_RAW | FREEZE_TRIGGER_SPY);
      wait_status_bit(RAW_ST_RAW_FROZEN, 1, 8, "freeze before a history read");
      wait_status_bit(RAW_ST_SPY_FROZEN, 1, 8, "freeze before a history read");
    end
  endcase
endtask

// Completion cycle of the access with no reset near, as an offset from its
// first access cycle
task automatic edge_measure(edge_window_e window, bit write, output int unsigned span);
  longint unsigned t0;
  longint unsigned first;
  logic [19:0] addr;
  logic [31:0] data;
  bit error;
  edge_prepare(window, 32'h5A5A_0000 ^ 32'(edge_salt++));
  edge_address(window, addr);
  next_crossing_t0(t0);
  first = t0 + EDGE_PHASE;
  apb_at(first, write, addr, 32'hC3C3_0000 ^ 32'(edge_salt++), data, error);
  span = int'(apb.last_access_cycle - first);
  expect_true(!error && apb.last_access_cycle >= first, $sformatf(
              "%s without reset: pslverr %b in cycle A + %0d", edge_name(window, write), error, span
              ));
  if (window inside {EDGE_RAW, EDGE_SPY}) begin
    freeze_command(FREEZE_UNFREEZE_RAW | FREEZE_UNFREEZE_SPY);
    wait_status_bit(RAW_ST_RAW_FROZEN, 0, 8, "unfreeze after a history read");
  end
  $display("reset_window_edge: %s completes in cycle A + %0d", edge_name(window, write), span);
endtask

// One transfer with its first access cycle A at phase EDGE_PHASE and rst_n
// low from cycle A + `offset` for `width` cycles. A transfer then starts
// right after the reset: its first access cycle is the first cycle with
// rst_n high when `setup_in_reset` is set, else the cycle after.
task automatic edge_trial(edge_window_e window, bit write, int unsigned span, int offset,
                          int unsigned width, bit setup_in_reset);
  longint unsigned t0;
  longint unsigned first;
  longint unsigned fall;
  longint unsigned high_again;
  longint unsigned completion;
  longint unsigned done;
  longint unsigned after_first;
  logic [19:0] addr;
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  logic [31:0] after_data;
  bit error;
  bit after_error;
  bit setup_low;
  bit cut;
  bit history;
  string what;

  history   = window inside {EDGE_RAW, EDGE_SPY};
  old_value = 32'h5A5A_0000 ^ 32'(edge_salt++);
  new_value = ~old_value;
  edge_prepare(window, old_value);
  edge_address(window, addr);
  next_crossing_t0(t0);
  first = t0 + EDGE_PHASE;
  fall = longint'(first) + longint'(offset);
  high_again = fall + width;
  completion = first + span;
  after_first = high_again + (setup_in_reset ? 0 : 1);
  what = $sformatf("%s, rst_n low from A + (%0d) for %0d cycles", edge_name(window, write), offset,
                   width);

  fork
    begin
      apb_at(first, write, addr, new_value, data, error);
      done = apb.last_access_cycle;
      if (width > 1) begin
        apb_at(after_first, write, addr, new_value, after_data, after_error);
        expect_true(apb.last_access_cycle >= after_first, $sformatf(
                    "%s: access after the reset not in its access phase", what));
      end
    end
    begin
      wait_until_cycle(fall - 1);
      core_reset(int'(width));
    end
  join
  edge_trials++;
  $display("reset_window_edge: %s: pready in A + %0d, pslverr %b", what, done - first, error);

  // The transfer itself
  setup_low = fall < first && high_again >= first;
  cut = fall >= first && fall <= done;
  if (error) edge_refused++;
  if (done == fall) edge_at_completion++;
  if (setup_low) begin
    expect_true(error && done == first, $sformatf(
                "%s: rst_n low in the setup cycle, pready in A + %0d with pslverr %b",
                what,
                done - first,
                error
                ));
  end else if (cut) begin
    expect_true(error && done == fall, $sformatf(
                "%s: pready in A + %0d with pslverr %b, expected pslverr in A + %0d",
                what,
                done - first,
                error,
                offset
                ));
    if (!write)
      expect_true(data === '0, $sformatf("%s: read cut by rst_n returned %h", what, data));
  end else begin
    expect_true(!error && done == completion, $sformatf(
                "%s: pready in A + %0d with pslverr %b, expected A + %0d without",
                what,
                done - first,
                error,
                span
                ));
  end

  // The transfer right after the reset, refused when its setup cycle has
  // rst_n low, and for a history unfrozen by the reset
  if (width > 1)
    expect_true(after_error == (setup_in_reset || history), $sformatf(
                "%s: access with its %s cycle first after the reset, pslverr %b",
                what,
                setup_in_reset ? "access" : "setup",
                after_error
                ));

  // Word left in memory. The access after a long reset may have written the
  // new value too, so only the trials without one tell.
  wait_crossings(EDGE_SETTLE_XINGS);
  if (write && width == 1) begin
    logic [31:0] held;
    bit unchanged;
    bit either;
    apb.read_ok(addr, held);
    unchanged = window == EDGE_TEST && core_low_in(fall, high_again, first);
    either = setup_low || cut;
    if (unchanged)
      expect_true(held === old_value, $sformatf(
                  "%s: word %h after a refused write, old %h", what, held, old_value));
    else if (either)
      expect_true(held === old_value || held === new_value, $sformatf(
                  "%s: word %h after a write refused for rst_n, old %h, new %h",
                  what,
                  held,
                  old_value,
                  new_value
                  ));
    else
      expect_true(held === new_value, $sformatf(
                  "%s: word %h after the write, expected %h", what, held, new_value));
  end
endtask

function automatic bit core_low_in(longint unsigned fall, longint unsigned high_again,
                                   longint unsigned at);
  return at >= fall && at < high_again;
endfunction

task automatic edge_window(edge_window_e window, bit write);
  int unsigned span;
  edge_measure(window, write, span);
  for (int offset = -1; offset <= int'(span) + 1; offset++) begin
    edge_trial(window, write, span, offset, 1, 1'b0);
    edge_trial(window, write, span, offset, EDGE_LONG_RESET, offset[0]);
  end
endtask

task automatic test_reset_window_edge();
  edge_trials = 0;
  edge_refused = 0;
  edge_at_completion = 0;
  edge_salt = 1;
  raw_start(RAW_ALL_CHANNELS);

  // Zero taps, so that no output peaks and the chain never reads the LUT,
  // which would move the completion of a LUT access from one trial to the
  // next
  for (int c = 0; c < NUM_CHANNELS; c++) set_taps(0, c, '{default: 0});

  edge_window(EDGE_TEST, 1'b0);
  edge_window(EDGE_TEST, 1'b1);
  edge_window(EDGE_LUT, 1'b0);
  edge_window(EDGE_LUT, 1'b1);
  edge_window(EDGE_RAW, 1'b0);
  edge_window(EDGE_SPY, 1'b0);

  $display(
      "STATS reset_window_edge: %0d transfers, %0d refused, %0d with rst_n falling in their pready cycle",
      edge_trials, edge_refused, edge_at_completion);
  expect_true(
      edge_at_completion >= 12, $sformatf(
      "rst_n fell in the pready cycle of %0d transfers, expected at least 12", edge_at_completion));
endtask
