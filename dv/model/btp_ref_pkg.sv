// =============================================================================
// btp_ref_pkg.sv : cycle-driven reference model of the block
// =============================================================================

package btp_ref_pkg;
  import btp_pkg::*;
  import btp_tb_pkg::*;
  import btp_raw_model_pkg::btp_raw_model;
  import btp_raw_model_pkg::btp_raw_facts_t;
  import btp_raw_model_pkg::btp_raw_timeline;
  import btp_raw_model_pkg::btp_apb_cuts;

  // ---------------------------------------------------------------------------
  // Model switches
  // ---------------------------------------------------------------------------
  // While 0, the raw-path registers and the history windows are expected to
  // complete with PSLVERR. Set to 1, the raw-path model checks its registers,
  // windows, status bits and header flags. Playback and the test memory are
  // always modelled and expected to work.
  localparam bit RAW_PATH_BUILT = 1'b1;

  // Cycles in which a status bit, counter or crossing number may still show
  // its old value after the event that changes it
  localparam int unsigned STATUS_SLACK = 3;

  // XING_NUM and STATUS.LOCKED change in cycle T(n) + 2, and an event at the
  // ports shows in the flags and counters two cycles later
  localparam int unsigned STATUS_LEAD = 2;

  // Cycles after the upset in which a scrub must have counted it
  localparam int unsigned SCRUB_SLACK = SCRUB_PERIOD + 8;

  localparam int unsigned MAX_REPORTS = 20;

  // Last frame start, after the re-locking strobe, that is still sent
  localparam int unsigned RELOCK_KEEP = FRAMER_LEAD;

  // A crossing whose last FIR schedule cycle has passed by the re-locking
  // strobe still completes its energies and spy words, without a frame
  localparam int unsigned RELOCK_SCHED_DONE = X_SCHED0 + SCHED_CYCLES - 1;

  // Crossing starts kept for the latency measurement
  localparam int unsigned START_HISTORY = 64;

  // Cycles after T(n) at which the steps of crossing n are evaluated
  // The bank of a crossing is active from T(n) + 5. The model settles it one
  // cycle earlier, for the jobs evaluated at X_JOBS, once the APB reset and
  // the swap requests of that cycle are known.
  localparam int unsigned X_BANK = 4;
  localparam int unsigned X_BANK_ACTIVE = 5;
  localparam int unsigned SWAP_LEAD = 3;
  localparam int unsigned X_JOBS = 4;
  localparam int unsigned X_SCALE = 10;
  localparam int unsigned X_LUT = 14;
  localparam int unsigned X_FRAME = LAST_BEAT + LATENCY_CYCLES;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_BUILD = 20'h00004;
  localparam logic [19:0] A_LATENCY = 20'h00008;
  localparam logic [19:0] A_STATUS = 20'h00010;
  localparam logic [19:0] A_BANK_SWAP = 20'h00014;
  localparam logic [19:0] A_XING_NUM = 20'h00018;
  localparam logic [19:0] A_ORBIT_LEN = 20'h00020;
  localparam logic [19:0] A_BCR_OFFSET = 20'h00024;
  localparam logic [19:0] A_MASK0 = 20'h00030;
  localparam logic [19:0] A_MASK1 = 20'h00034;
  localparam logic [19:0] A_LANE_MODE = 20'h00040;
  localparam logic [19:0] A_LANE_CONST0 = 20'h00044;
  localparam logic [19:0] A_MISALIGN_COUNT = 20'h00080;
  localparam logic [19:0] A_INPUT_ERR_COUNT = 20'h00084;
  localparam logic [19:0] A_CMD_ERR_COUNT = 20'h00088;
  localparam logic [19:0] A_TMR_ERR_COUNT = 20'h0008C;
  localparam logic [19:0] A_L1A_COUNT = 20'h00090;
  localparam logic [19:0] A_OVERFLOW_COUNT = 20'h00094;
  localparam logic [19:0] A_READOUT_CFG = 20'h000C0;
  localparam logic [19:0] A_FREEZE_CFG = 20'h000C4;
  localparam logic [19:0] A_FREEZE_CMD = 20'h000C8;
  localparam logic [19:0] A_EVENT_NUM = 20'h000CC;
  localparam logic [19:0] A_RAW_POS = 20'h000D0;
  localparam logic [19:0] A_SPY_POS = 20'h000D4;
  localparam logic [19:0] A_PLAYBACK_CFG = 20'h000E0;
  localparam logic [19:0] A_PLAYBACK_CMD = 20'h000E4;
  localparam logic [19:0] A_CH_CFG = 20'h01000;
  localparam logic [19:0] A_COEF = 20'h02000;
  localparam logic [19:0] A_LUT = 20'h40000;
  localparam logic [19:0] A_TEST_MEM = 20'h80000;
  localparam logic [19:0] A_RAW_MEM = 20'hA0000;
  localparam logic [19:0] A_TEST_BEAT = 20'h00040;
  localparam logic [19:0] A_TEST_XING = 20'h00200;
  localparam logic [19:0] A_TEST_END = A_TEST_MEM + A_TEST_XING * TEST_XINGS;

  // Calibration LUT window: four entries per word, the rest of a channel's
  // window unmapped
  localparam int unsigned LUT_WORD_ENTRIES = 4;
  localparam int unsigned LUT_WINDOW_WORDS = LUT_DEPTH / LUT_WORD_ENTRIES;

  localparam logic [31:0] ID_VALUE = 32'h4254_5047;
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 8'(LANE_WIDTH), 4'(NUM_LANES), 8'(NUM_ENGINES), 8'(NUM_CHANNELS)
  };
  localparam logic [31:0] CH_CFG_BITS = 32'h00F7_1FFF;
  localparam logic [31:0] MASK0_BITS = (NUM_CHANNELS >= 32) ? 32'hFFFF_FFFF :
      32'((64'd1 << NUM_CHANNELS) - 1);
  localparam logic [31:0] LANE_MODE_BITS = 32'((64'd1 << (2 * NUM_LANES)) - 1);

  // Status bits
  localparam int unsigned ST_LOCKED = 0;
  localparam int unsigned ST_RESYNC = 1;
  localparam int unsigned ST_BANK = 2;
  localparam int unsigned ST_SWAP = 3;
  localparam int unsigned ST_MISALIGNED = 8;
  localparam int unsigned ST_INPUT_ERROR = 9;
  localparam int unsigned ST_CMD_ERROR = 10;
  localparam int unsigned ST_PLAYBACK = 18;
  localparam int unsigned ST_PLAYBACK_ARMED = 19;

  // Playback
  localparam int unsigned H_PLAYBACK = 10;
  localparam int unsigned TEST_ACCESS_MAX = btp_raw_model_pkg::TEST_MEM_ACCESS_MAX;
  localparam int unsigned PLAY_CMD_LEAD = 2;
  localparam int unsigned START_STATUS_LEAD = 2;
  localparam int unsigned PULSE_STATUS_LEAD = 2;
  localparam int unsigned PULSE_START_LEAD = 3;

  typedef enum {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_LATENCY,
    REG_STATUS,
    REG_BANK_SWAP,
    REG_XING_NUM,
    REG_ORBIT_LEN,
    REG_BCR_OFFSET,
    REG_MASK0,
    REG_MASK1,
    REG_LANE_MODE,
    REG_LANE_CONST,
    REG_COUNTER,
    REG_RAW_PATH,
    REG_RAW_MEM,
    REG_PLAYBACK_CFG,
    REG_PLAYBACK_CMD,
    REG_TEST_MEM,
    REG_CH_CFG,
    REG_COEF,
    REG_LUT,
    REG_LUT_UNMAPPED,
    REG_UNALIGNED
  } reg_kind_e;

  typedef struct {
    reg_kind_e   kind;
    int unsigned index;
    int unsigned bank;
    int unsigned tap;
  } reg_decode_t;

  function automatic reg_decode_t decode_address(input logic [19:0] addr);
    reg_decode_t d;
    d.kind  = REG_NONE;
    d.index = 0;
    d.bank  = 0;
    d.tap   = 0;
    if (addr[1:0] != 2'b00) begin
      d.kind = REG_UNALIGNED;
      return d;
    end
    if (addr < 20'h01000) begin
      case (addr)
        A_ID: d.kind = REG_ID;
        A_BUILD: d.kind = REG_BUILD;
        A_LATENCY: d.kind = REG_LATENCY;
        A_STATUS: d.kind = REG_STATUS;
        A_BANK_SWAP: d.kind = REG_BANK_SWAP;
        A_XING_NUM: d.kind = REG_XING_NUM;
        A_ORBIT_LEN: d.kind = REG_ORBIT_LEN;
        A_BCR_OFFSET: d.kind = REG_BCR_OFFSET;
        A_MASK0: d.kind = REG_MASK0;
        A_MASK1: if (NUM_CHANNELS > 32) d.kind = REG_MASK1;
        A_LANE_MODE: d.kind = REG_LANE_MODE;
        A_READOUT_CFG, A_FREEZE_CFG, A_FREEZE_CMD, A_EVENT_NUM, A_OVERFLOW_COUNT, A_RAW_POS,
            A_SPY_POS:
        d.kind = REG_RAW_PATH;
        A_PLAYBACK_CFG: d.kind = REG_PLAYBACK_CFG;
        A_PLAYBACK_CMD: d.kind = REG_PLAYBACK_CMD;
        default: begin
          if (addr >= A_LANE_CONST0 && addr < A_LANE_CONST0 + 4 * NUM_LANES) begin
            d.kind  = REG_LANE_CONST;
            d.index = (addr - A_LANE_CONST0) / 4;
          end else if (addr >= A_MISALIGN_COUNT && addr <= A_L1A_COUNT) begin
            d.kind  = REG_COUNTER;
            d.index = (addr - A_MISALIGN_COUNT) / 4;
          end
        end
      endcase
    end else if (addr < 20'h02000) begin
      if (addr < A_CH_CFG + 4 * NUM_CHANNELS) begin
        d.kind  = REG_CH_CFG;
        d.index = (addr - A_CH_CFG) / 4;
      end
    end else if (addr < 20'h03000) begin
      d.bank  = (addr - A_COEF) / 20'h800;
      d.index = ((addr - A_COEF) % 20'h800) / 20'h20;
      d.tap   = (addr % 20'h20) / 4;
      if (d.index < NUM_CHANNELS) d.kind = REG_COEF;
    end else if (addr >= A_LUT && addr < A_TEST_MEM) begin
      d.index = (addr - A_LUT) / 20'h1000;
      d.tap   = (addr % 20'h1000) / 4;
      if (d.index < NUM_CHANNELS) d.kind = (d.tap < LUT_WINDOW_WORDS) ? REG_LUT : REG_LUT_UNMAPPED;
    end else if (addr >= A_RAW_MEM) begin
      d.kind = REG_RAW_MEM;
    end else if (addr >= A_TEST_MEM && addr < A_TEST_END) begin
      // index: crossing, bank: beat, tap: word
      d.index = (addr - A_TEST_MEM) / A_TEST_XING;
      d.bank  = ((addr - A_TEST_MEM) % A_TEST_XING) / A_TEST_BEAT;
      d.tap   = (addr % A_TEST_BEAT) / 4;
      if (d.bank < BEATS && d.tap < TEST_WORDS) d.kind = REG_TEST_MEM;
    end
    return d;
  endfunction

  // Wait states of a register access: a read of a channel register or a
  // coefficient tap completes in its second access cycle
  function automatic int unsigned register_wait(input logic [19:0] addr, input bit write);
    reg_decode_t d;
    d = decode_address(addr);
    return (!write && (d.kind == REG_CH_CFG || d.kind == REG_COEF)) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC and PRBS helpers
  // ---------------------------------------------------------------------------
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] crc, input logic data_bit);
    logic feedback;
    feedback = crc[CRC_W-1] ^ data_bit;
    crc = {crc[CRC_W-2:0], 1'b0};
    if (feedback) crc = crc ^ CRC_POLY;
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Value seen by software with a few cycles of slack
  // ---------------------------------------------------------------------------
  class btp_ref_tracked;
    int unsigned     base;
    int unsigned     value;
    longint unsigned change_cycle[$];
    int unsigned     change_value[$];

    function new(int unsigned initial_value);
      base  = initial_value;
      value = initial_value;
    endfunction

    function void set(longint unsigned cycle, int unsigned new_value);
      if (new_value == value) return;
      value = new_value;
      change_cycle.push_back(cycle);
      change_value.push_back(new_value);
      while (change_cycle.size() > 8) begin
        base = change_value.pop_front();
        void'(change_cycle.pop_front());
      end
    endfunction

    // Values a read with its access cycle at `cycle` may return
    function void candidates(longint unsigned cycle, ref int unsigned list[$]);
      int unsigned settled;
      settled = base;
      list.delete();
      foreach (change_cycle[i]) begin
        if (change_cycle[i] + 1 + STATUS_SLACK <= cycle) settled = change_value[i];
      end
      list.push_back(settled);
      foreach (change_cycle[i]) begin
        if (change_cycle[i] + 1 + STATUS_SLACK > cycle && change_cycle[i] < cycle)
          list.push_back(change_value[i]);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sticky status flag with exact set and clear timing
  // ---------------------------------------------------------------------------
  class btp_ref_sticky;
    typedef struct {
      longint unsigned cycle;
      bit              set;
    } event_t;

    logic   base;
    event_t events[$];

    function new();
      base = 1'b0;
    endfunction

    function void add(longint unsigned effective, bit set);
      event_t e;
      e.cycle = effective;
      e.set   = set;
      events.push_back(e);
      events.sort with (item.cycle);
    endfunction

    // A set and a clear that take effect in one cycle leave the flag set
    function logic at(longint unsigned cycle);
      logic value;
      int unsigned i;
      value = base;
      i = 0;
      while (i < events.size() && events[i].cycle <= cycle) begin
        longint unsigned group;
        bit any_set;
        group   = events[i].cycle;
        any_set = 0;
        while (i < events.size() && events[i].cycle == group) begin
          if (events[i].set) any_set = 1;
          i++;
        end
        value = logic'(any_set);
      end
      return value;
    endfunction

    // Sets that would take effect with or after a clear at `cycle`
    function void drop_sets_from(longint unsigned cycle);
      events = events.find(e) with (!e.set || e.cycle < cycle);
    endfunction

    // Events of one cycle go together, so that a set keeps winning over a
    // clear of the same cycle once they are folded into the base.
    function void prune(longint unsigned now);
      if (now < 64) return;
      while (events.size() > 0 && events[0].cycle + 64 < now) begin
        longint unsigned group;
        group = events[0].cycle;
        base  = at(group);
        while (events.size() > 0 && events[0].cycle == group) void'(events.pop_front());
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Saturating counter with an uncertain recent part
  // ---------------------------------------------------------------------------
  class btp_ref_counter;
    longint unsigned low;
    longint unsigned high;
    longint unsigned certain_at[$];
    longint unsigned shows_at[$];

    function new();
      low  = 0;
      high = 0;
    endfunction

    // An increment with exact timing shows from cycle + lag, and one without
    // may show at any point up to then
    function void increment(longint unsigned cycle, longint unsigned lag = STATUS_LEAD,
                           bit exact = 1);
      if (high < 64'hFFFF_FFFF) high++;
      certain_at.push_back(cycle + lag);
      shows_at.push_back(exact ? cycle + lag : cycle);
    endfunction

    function void settle(longint unsigned cycle);
      while (certain_at.size() > 0 && certain_at[0] <= cycle) begin
        void'(certain_at.pop_front());
        void'(shows_at.pop_front());
        if (low < 64'hFFFF_FFFF) low++;
      end
    endfunction

    // Largest value a read in `cycle` may return
    function longint unsigned high_at(longint unsigned cycle);
      longint unsigned result;
      result = high;
      foreach (shows_at[i]) if (shows_at[i] > cycle && result > low) result--;
      return result;
    endfunction

    // A write clears. Increments still in flight may land on either side.
    function void clear(longint unsigned cycle);
      settle(cycle);
      high = high - low;
      low  = 0;
      certain_at.delete();
      shows_at.delete();
    endfunction

    function void reset();
      low  = 0;
      high = 0;
      certain_at.delete();
      shows_at.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One crossing in flight
  // ---------------------------------------------------------------------------
  class btp_ref_xing;
    longint unsigned t0;
    int unsigned number;
    int unsigned pointer;
    bit bank;
    bit enabled[NUM_CHANNELS];
    longint window[NUM_CHANNELS][WINDOW];
    bit window_sat[NUM_CHANNELS][WINDOW];
    longint fir[NUM_CHANNELS][HALVES];
    bit fir_sat[NUM_CHANNELS][HALVES];
    logic [ENERGY_W-1:0] energy[NUM_CHANNELS];
    bit energy_care[NUM_CHANNELS];
    bit needs_lut[NUM_CHANNELS];
    int unsigned lut_addr[NUM_CHANNELS];
    int unsigned spy_scale[NUM_CHANNELS];
    bit spy_fir_open[NUM_CHANNELS];
    bit warm_flag;
    bit sat_flag;
    bit sat_unsure;
    bit played;
    bit frame_dropped;
    int unsigned test_xing;
    logic [LANE_MODE_W-1:0] lane_mode[NUM_LANES];
    logic [LANE_CONST_W-1:0] lane_const[NUM_LANES];

    function new(longint unsigned start, int unsigned num, int unsigned ptr);
      t0 = start;
      number = num;
      pointer = ptr;
      bank = 0;
      warm_flag = 0;
      sat_flag = 0;
      sat_unsure = 0;
      played = 0;
      frame_dropped = 0;
      test_xing = 0;
      foreach (enabled[c]) begin
        enabled[c] = 0;
        energy[c] = '0;
        energy_care[c] = 1;
        needs_lut[c] = 0;
        lut_addr[c] = 0;
        spy_scale[c] = 0;
        spy_fir_open[c] = 0;
      end
    endfunction

    function longint unsigned frame_cycle();
      return t0 + X_FRAME;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected lane content of one frame
  // ---------------------------------------------------------------------------
  class btp_ref_frame;
    longint unsigned start;
    longint unsigned cut;
    int unsigned number;
    logic [FRAME_W-1:0] data[NUM_LANES];
    logic [FRAME_W-1:0] care[NUM_LANES];
    bit framed[NUM_LANES];
    int unsigned energies[NUM_LANES];
  endclass

  typedef struct {
    longint unsigned first;
    longint unsigned done;
    logic [7:0]      old_value;
    bit              old_known;
    bit              cut;
  } lut_write_t;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class btp_ref_model;
    int unsigned errors;
    longint unsigned frames_checked;
    longint unsigned energies_checked;
    longint unsigned apb_checked;

    // Configuration
    bit [NUM_CHANNELS-1:0] mask;
    logic [PEDESTAL_W-1:0] pedestal[NUM_CHANNELS];
    bit phase_sel[NUM_CHANNELS];
    int unsigned delay[NUM_CHANNELS];
    int unsigned scale[NUM_CHANNELS];
    int coef[BANKS][NUM_CHANNELS][TAPS];
    logic [LANE_MODE_W-1:0] lane_mode[NUM_LANES];
    logic [LANE_CONST_W-1:0] lane_const[NUM_LANES];
    int unsigned orbit_len;
    int unsigned bcr_offset;
    bit bank;
    bit swap_pending;
    longint unsigned swap_access;
    bit swap_next;
    longint unsigned swap_next_access;
    longint unsigned last_preset_low;

    // Memories
    logic [7:0] lut[NUM_CHANNELS][LUT_DEPTH];
    bit lut_known[NUM_CHANNELS][LUT_DEPTH];
    lut_write_t lut_writes[int unsigned][$];

    // Timer
    bit locked;
    int unsigned phase;
    bit resync_pending;
    int unsigned xing_num;
    int unsigned xing_count;
    bit seen_core_reset;
    longint unsigned first_core_reset;
    bit seen_apb_reset;
    bit preset_low_before;

    // Channel state
    longint delay_line[NUM_CHANNELS][DELAY_XINGS][HALVES];
    bit delay_sat[NUM_CHANNELS][DELAY_XINGS][HALVES];
    longint window[NUM_CHANNELS][WINDOW];
    bit window_sat[NUM_CHANNELS][WINDOW];
    longint peak_fir[NUM_CHANNELS][HALVES];
    bit peak_sat[NUM_CHANNELS][HALVES];
    bit used[NUM_CHANNELS];
    int unsigned warmup[NUM_CHANNELS];

    // The specification does not say what the delay lines and filter windows
    // hold after rst_n empties the pipeline, so the FIR outputs of a channel
    // are open in the spy history until its first warm-up after a rst_n that
    // follows processed crossings ends.
    bit reset_warmup[NUM_CHANNELS];
    bit relock_state_pending;
    longint unsigned relock_state_at;

    // Status and counters
    btp_raw_timeline st_locked;
    btp_ref_tracked st_resync;
    btp_raw_timeline st_bank;
    btp_raw_timeline st_swap;
    btp_raw_timeline st_xing;
    btp_ref_sticky fl_misaligned;
    btp_ref_sticky fl_input_error;
    btp_ref_sticky fl_cmd_error;
    btp_ref_counter counters[5];

    // Playback
    typedef enum {
      PLAY_IDLE,
      PLAY_STARTING,
      PLAY_RUNNING
    } play_state_e;

    logic [31:0] test_mem[TEST_XINGS][BEATS][TEST_WORDS];
    bit test_known[TEST_XINGS][BEATS][TEST_WORDS];
    int unsigned play_xings;
    bit play_loop;
    play_state_e play_state;
    bit play_armed;
    longint unsigned play_start_after;
    bit play_stopping;
    longint unsigned play_stop_after;
    int unsigned run_length;
    bit run_loop;
    int unsigned run_index;
    btp_ref_xing current_xing;
    btp_raw_timeline st_playback;
    btp_raw_timeline st_armed;
    bit tm_early;
    longint unsigned tm_first;
    reg_decode_t tm_target;
    logic [31:0] tm_old;
    bit tm_old_known;
    int unsigned cfg_xings_held;
    bit cfg_loop_held;
    longint unsigned runs_started;
    longint unsigned played_xings;

    // Pipeline and lanes
    btp_ref_xing xings[$];
    btp_ref_xing by_number[int unsigned];
    btp_ref_frame frames[$];

    // Raw path, checked by its own model
    btp_raw_model raw;
    btp_raw_facts_t raw_facts;
    logic [30:0] prbs[NUM_LANES];
    longint unsigned xing_t0[1 << XING_W];
    bit xing_seen[1 << XING_W];
    longint unsigned start_t0[$];
    int unsigned start_number[$];

    // APB observation
    bit apb_open;
    longint unsigned apb_setup_cycle;
    logic [19:0] apb_open_addr;
    bit apb_open_write;
    logic [31:0] apb_open_wdata;
    bit rst_history[longint unsigned];
    btp_apb_cuts cuts;
    longint unsigned now;
    bit trace;

    // -------------------------------------------------------------------------
    // Construction and resets
    // -------------------------------------------------------------------------
    function new();
      errors = 0;
      frames_checked = 0;
      energies_checked = 0;
      apb_checked = 0;
      st_locked = new(0);
      st_resync = new(0);
      st_bank = new(0);
      swap_access = 0;
      swap_next = 0;
      st_swap = new(0);
      st_xing = new(0);
      fl_misaligned = new();
      fl_input_error = new();
      fl_cmd_error = new();
      foreach (counters[i]) counters[i] = new();
      foreach (lut[c, e]) begin
        lut[c][e] = '0;
        lut_known[c][e] = 0;
      end
      foreach (delay_line[c, x, h]) begin
        delay_line[c][x][h] = 0;
        delay_sat[c][x][h]  = 0;
      end
      foreach (window[c, i]) begin
        window[c][i] = 0;
        window_sat[c][i] = 0;
      end
      foreach (xing_seen[i]) xing_seen[i] = 0;
      foreach (test_mem[x, k, w]) begin
        test_mem[x][k][w]   = 'x;
        test_known[x][k][w] = 0;
      end
      st_playback = new(0);
      st_armed = new(0);
      tm_early = 0;
      tm_first = 0;
      cfg_xings_held = 0;
      cfg_loop_held = 0;
      runs_started = 0;
      played_xings = 0;
      play_state = PLAY_IDLE;
      play_armed = 0;
      play_stopping = 0;
      current_xing = null;
      locked = 0;
      phase = 0;
      resync_pending = 0;
      xing_num = 0;
      xing_count = 0;
      seen_core_reset = 0;
      seen_apb_reset = 0;
      preset_low_before = 0;
      first_core_reset = 0;
      apb_open = 0;
      last_preset_low = 0;
      now = 0;
      trace = $test$plusargs("model_trace");
      apply_config_defaults(0);
      core_reset(0);
      raw  = new();
      cuts = raw.cuts;
      self_test();
    endfunction

    local function void self_test();
      string check = "123456789";
      logic [CRC_W-1:0] crc;
      crc = CRC_INIT;
      foreach (check[i]) for (int b = 7; b >= 0; b--) crc = crc_step(crc, check[i][b]);
      if (crc !== 16'h29B1) report($sformatf("model CRC self-test gave %h", crc));
    endfunction

    function void report(string text);
      errors++;
      if (errors <= MAX_REPORTS) $display("MODEL ERROR: %s", text);
      else if (errors == MAX_REPORTS + 1) $display("MODEL ERROR: further mismatches counted only");
    endfunction

    local function void apply_config_defaults(longint unsigned cycle);
      mask = '1;
      foreach (pedestal[c]) begin
        pedestal[c] = '0;
        phase_sel[c] = 0;
        delay[c] = 0;
        scale[c] = 0;
      end
      foreach (coef[b, c, k]) coef[b][c][k] = 0;
      foreach (lane_mode[l]) begin
        lane_mode[l]  = '0;
        lane_const[l] = '0;
      end
      orbit_len = ORBIT_DEFAULT;
      bcr_offset = 0;
      play_xings = 0;
      play_loop = 0;
      bank = 0;
      swap_pending = 0;
      swap_next = 0;
      st_bank.set(cycle + 1, 0);
      st_swap.set(cycle + 1, 0);
    endfunction

    local function void core_reset(longint unsigned cycle);
      locked = 0;
      resync_pending = 0;
      xing_num = 0;
      st_locked.set(cycle + 1, 0);
      st_resync.set(cycle, 0);
      st_xing.set(cycle + 1, 0);

      // The commands and beats of the cycle before rst_n falls are ignored,
      // so their flags, due in cycle + 1, never show.
      fl_misaligned.drop_sets_from(cycle + 1);
      fl_input_error.drop_sets_from(cycle + 1);
      fl_cmd_error.drop_sets_from(cycle + 1);
      fl_misaligned.add(cycle + 1, 0);
      fl_input_error.add(cycle + 1, 0);
      fl_cmd_error.add(cycle + 1, 0);
      foreach (counters[i]) counters[i].reset();
      xings.delete();
      foreach (frames[i]) begin
        if (frames[i].start <= cycle && frames[i].cut > cycle) frames[i].cut = cycle;
      end
      frames = frames.find(f) with (f.start <= cycle);
      foreach (used[c]) begin
        used[c]   = 0;
        warmup[c] = WARMUP_XINGS;
        reset_warmup[c] = (xing_count != 0);
      end
      relock_state_pending = 0;
      foreach (prbs[l]) begin
        prbs[l] = '1;
      end
      current_xing = null;
      play_state = PLAY_IDLE;
      play_armed = 0;
      play_stopping = 0;
      if (st_playback != null) begin
        st_playback.set(cycle, 0, 0);
        st_playback.set(cycle + 1, 0);
        st_armed.set(cycle, 0, 0);
        st_armed.set(cycle + 1, 0);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Public helpers
    // -------------------------------------------------------------------------
    function void set_lut(int unsigned channel, int unsigned entry, logic [7:0] value);
      lut[channel][entry] = value;
      lut_known[channel][entry] = 1;
    endfunction

    function bit crossing_time(int unsigned number, output longint unsigned t0);
      t0 = 0;
      if (number >= (1 << XING_W) || !xing_seen[number]) return 0;
      t0 = xing_t0[number];
      return 1;
    endfunction

    // Start cycles T(n) of the crossings numbered `number` that started
    // between `earliest` and `latest`
    function void crossing_times(int unsigned number, longint unsigned earliest,
                                 longint unsigned latest, ref longint unsigned found[$]);
      found.delete();
      foreach (start_t0[i]) begin
        if (start_number[i] == number && start_t0[i] >= earliest && start_t0[i] <= latest)
          found.push_back(start_t0[i]);
      end
    endfunction

    function bit expected_energy(int unsigned xing_number, int unsigned channel,
                                 output logic [7:0] energy);
      btp_ref_xing x;
      energy = '0;
      if (!by_number.exists(xing_number) || channel >= NUM_CHANNELS) return 0;
      x = by_number[xing_number];
      if (now < x.t0 + X_LUT + SCHED_CYCLES || !x.energy_care[channel]) return 0;
      energy = x.energy[channel];
      return 1;
    endfunction

    // A copy of a protected register was upset in this cycle
    function void note_tmr_upset(longint unsigned cycle);
      counters[3].increment(cycle, SCRUB_SLACK, 0);
    endfunction

    function bit is_locked();
      return locked;
    endfunction

    function bit current_bank();
      return bank;
    endfunction

    // -------------------------------------------------------------------------
    // Cycle step
    // -------------------------------------------------------------------------
    function void step(longint unsigned cycle, btp_port_sample_t in);
      int unsigned orbit_before;
      int unsigned offset_before;
      btp_port_sample_t beat_in;
      now = cycle;
      cuts.step(cycle, in);
      rst_history[cycle] = in.rst_n;
      if (rst_history.size() > 64) rst_history.delete(cycle - 64);
      orbit_before   = orbit_len;
      offset_before  = bcr_offset;
      cfg_xings_held = play_xings;
      cfg_loop_held  = play_loop;

      // APB
      if (in.apb_setup) begin
        apb_open = 1;
        apb_setup_cycle = cycle;
        apb_open_addr = in.apb_addr;
        apb_open_write = in.apb_write;
        apb_open_wdata = in.apb_wdata;
      end
      if (in.apb_done) observe_transfer(cycle, in);

      // Resets
      preset_low_before = !in.presetn;
      if (!in.presetn) begin
        if (apb_open && apb_open_write && cycle > apb_setup_cycle) cut_write(cycle);
        apply_config_defaults(cycle);
        last_preset_low = cycle;
        seen_apb_reset = 1;
        apb_open = 0;
      end
      raw_facts.start  = 0;
      raw_facts.number = 0;
      raw_facts.accept = 0;
      raw_facts.resync = 0;
      raw_facts.relock = 0;
      if (!in.rst_n) begin
        if (!seen_core_reset) first_core_reset = cycle;
        seen_core_reset = 1;
        core_reset(cycle);
        prune(cycle);
        raw_facts.mask = mask;
        if (RAW_PATH_BUILT) raw.step(cycle, in, raw_facts);
        return;
      end

      if (apb_open && apb_open_write && cycle == apb_setup_cycle + 1) test_write_admit(cycle);
      step_timer(cycle, in, orbit_before, offset_before);
      beat_in = played_beat(cycle, in);
      if (relock_state_pending && cycle >= relock_state_at) relock_channel_state();
      foreach (xings[i]) step_xing(cycle, xings[i], beat_in);
      retire_xings(cycle);
      prune(cycle);
      raw_facts.mask = mask;
      if (RAW_PATH_BUILT) begin
        raw.step(cycle, beat_in, raw_facts);
      end
    endfunction

    // A test-memory write admitted in its first access cycle completes before
    // the first played beat is read, so it is applied here rather than when
    // pready rises.
    local function void test_write_admit(longint unsigned cycle);
      reg_decode_t d;
      longint value;
      d = decode_address(apb_open_addr);
      if (d.kind != REG_TEST_MEM || !st_playback.steady(cycle, cycle, value) || value != 0) return;
      tm_early = 1;
      tm_first = cycle;
      tm_target = d;
      tm_old = test_mem[d.index][d.bank][d.tap];
      tm_old_known = test_known[d.index][d.bank][d.tap];
      test_mem[d.index][d.bank][d.tap] = apb_open_wdata;
      test_known[d.index][d.bank][d.tap] = 1;
    endfunction

    // A write cut by presetn after its first access cycle has started its
    // memory and runs to its end. Cut in its first access cycle it may have
    // started or not, so the word holds its old or its new value.
    local function void cut_write(longint unsigned cycle);
      reg_decode_t d;
      longint unsigned first;
      bit started;
      first = apb_setup_cycle + 1;
      started = cycle > first && rst_history.exists(first) && rst_history[first];
      d = decode_address(apb_open_addr);
      case (d.kind)
        REG_TEST_MEM: begin
          if (tm_early && tm_first == first) begin
            tm_early = 0;
            return;
          end
          if (test_mem[d.index][d.bank][d.tap] !== apb_open_wdata)
            test_known[d.index][d.bank][d.tap] = 0;
          test_mem[d.index][d.bank][d.tap] = apb_open_wdata;
        end
        REG_LUT:
        lut_store(d, apb_open_wdata, first, cuts.left_end[btp_raw_model_pkg::MEM_LUT], started, 1);
        default: ;
      endcase
    endfunction

    // A test-memory write refused when it starts the memory changes nothing
    local function void undo_test_write(longint unsigned first, reg_decode_t d);
      if (!tm_early || tm_first != first || tm_target.index != d.index || tm_target.bank != d.bank ||
          tm_target.tap != d.tap)
        return;
      test_mem[d.index][d.bank][d.tap] = tm_old;
      test_known[d.index][d.bank][d.tap] = tm_old_known;
      tm_early = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Playback
    // -------------------------------------------------------------------------
    // Port sample with the beat of a played crossing in place of the ADC beat.
    // Timer and input errors keep using the ports.
    local function btp_port_sample_t played_beat(longint unsigned cycle, btp_port_sample_t in);
      btp_port_sample_t out;
      int unsigned k;
      out = in;
      if (current_xing == null || !current_xing.played || cycle - current_xing.t0 > LAST_BEAT)
        return out;
      k = int'(cycle - current_xing.t0);
      out.adc_valid = 1'b1;
      for (int w = 0; w < TEST_WORDS; w++) begin
        if (!test_known[current_xing.test_xing][k][w])
          report($sformatf(
                 "cycle %0d: crossing %0d plays test-memory crossing %0d beat %0d word %0d, never written",
                 cycle,
                 current_xing.number,
                 current_xing.test_xing,
                 k,
                 w
                 ));
        out.adc_data[32*w+:32] = test_mem[current_xing.test_xing][k][w];
      end
      return out;
    endfunction

    // Start and end of a run at a crossing that starts in cycle t0. It comes
    // before the commands of that cycle, so that a pulse in the first crossing
    // after a run finds the run ended.
    local function void play_boundary(longint unsigned t0);
      if (play_state == PLAY_STARTING && t0 >= play_start_after) begin
        play_state = PLAY_RUNNING;
        run_index  = 0;
        runs_started++;
      end
      if (play_state != PLAY_RUNNING) return;
      if ((play_stopping && t0 >= play_stop_after) || (!run_loop && run_index >= run_length)) begin
        play_state = PLAY_IDLE;
        play_stopping = 0;
        st_playback.set(t0 + 1, 0);
      end
    endfunction

    // Test-memory crossing of crossing x, in a run
    local function void play_crossing(longint unsigned t0, btp_ref_xing x);
      if (play_state != PLAY_RUNNING) return;
      x.played = 1;
      x.test_xing = run_loop ? run_index % run_length : run_index;
      run_index++;
      played_xings++;
      if (trace)
        $display(
            "MODEL TRACE: cycle %0d: crossing %0d plays test crossing %0d",
            t0,
            x.number,
            x.test_xing
        );
    endfunction

    // Start request of a START write (after = c + 2) or a test pulse
    // (after = T(t) + 3), with PLAYBACK_CFG as held in that cycle
    local function void play_request(longint unsigned after, longint unsigned status_from,
                                     int unsigned xings, bit loop);
      play_state = PLAY_STARTING;
      play_start_after = after;
      play_stopping = 0;
      run_length = xings + 1;
      run_loop = loop;
      st_playback.set(status_from, 1);
    endfunction

    // A START or pulse is refused while the status shows a run in the given cycles
    local function bit play_status_set(longint unsigned first, longint unsigned last);
      longint value;
      for (longint unsigned t = first; t <= last; t++) begin
        if (!st_playback.steady(t, t, value) || value != 0) return 1;
      end
      return 0;
    endfunction

    local function void play_command(longint unsigned cycle, logic [31:0] w);
      if (w[2]) begin
        if (play_state != PLAY_IDLE && !play_stopping) begin
          play_stopping   = 1;
          play_stop_after = cycle + PLAY_CMD_LEAD;
        end
        play_armed = 0;
        st_armed.set(cycle + 1, 0);
        return;
      end
      if (w[1] && !play_status_set(cycle, cycle + 1))
        play_request(cycle + PLAY_CMD_LEAD, cycle + START_STATUS_LEAD, play_xings, play_loop);
      if (w[0]) begin
        play_armed = 1;
        st_armed.set(cycle + 1, 1);
      end
    endfunction

    // The clear of PLAYBACK_ARMED by a pulse has no stated cycle, so reads of
    // the two cycles after the pulse may see either value.
    // A START of this crossing has already asked for a run, so the pulse
    // joins it and clears ARMED. A START in the pulse cycle itself starts as
    // for the pulse, which moves it past a re-lock one or two cycles later.
    // The pulse takes PLAYBACK_CFG as held before the writes of its cycle.
    local function void play_pulse(longint unsigned cycle);
      if (!play_armed || play_status_set(cycle + 1, cycle + 1)) return;
      play_armed = 0;
      st_armed.set(cycle + 1, 0, 0);
      st_armed.set(cycle + 3, 0);
      if (play_state == PLAY_STARTING && !play_stopping && play_start_after <= cycle + PHASES) begin
        if (play_start_after == cycle + PLAY_CMD_LEAD) play_start_after = cycle + PULSE_START_LEAD;
        return;
      end
      play_request(cycle + PULSE_START_LEAD, cycle + PULSE_STATUS_LEAD, cfg_xings_held,
                   cfg_loop_held);
    endfunction

    function bit playback_running();
      return play_state != PLAY_IDLE;
    endfunction

    function bit playback_armed();
      return play_armed;
    endfunction

    function void set_test_word(int unsigned x, int unsigned k, int unsigned w, logic [31:0] value);
      test_mem[x][k][w]   = value;
      test_known[x][k][w] = 1;
    endfunction

    local function void prune(longint unsigned cycle);
      fl_misaligned.prune(cycle);
      fl_input_error.prune(cycle);
      fl_cmd_error.prune(cycle);
      foreach (counters[i]) counters[i].settle(cycle);
      frames = frames.find(f) with (f.start + FRAME_BEATS > cycle);
      if (cycle % 256 == 0) begin
        int unsigned stale[$];
        foreach (lut_writes[key]) begin
          if (lut_writes[key][$].done + 200 < cycle) stale.push_back(key);
        end
        foreach (stale[i]) lut_writes.delete(stale[i]);
        foreach (by_number[n]) begin
          if (by_number[n].t0 + 200000 < cycle) by_number.delete(n);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Crossing timer and commands
    // -------------------------------------------------------------------------
    local function void step_timer(longint unsigned cycle, btp_port_sample_t in,
                                   int unsigned orbit_before, int unsigned offset_before);
      bit was_locked;
      bit was_pending;
      int unsigned old_phase;
      bit start;
      bit lock_now;
      bit relock;
      int unsigned command_count;
      bit bcr_ok;
      bit cmd_error;
      bit resync_ok;
      bit input_error;

      was_locked = locked;
      was_pending = resync_pending;
      old_phase = was_locked ? (phase + 1) % PHASES : 0;
      start = 0;
      lock_now = 0;
      relock = 0;

      // Lock, free run and re-lock
      if (!was_locked) begin
        if (in.adc_strobe) begin
          locked = 1;
          lock_now = 1;
          phase = 0;
          start = 1;
          st_locked.set(cycle + STATUS_LEAD, 1);
        end
      end else begin
        phase = old_phase;
        if (was_pending && in.adc_strobe) begin
          resync_pending = 0;
          st_resync.set(cycle, 0);
          if (old_phase != 0) begin
            relock = 1;
            phase  = 0;
          end
        end
        start = (phase == 0);
      end
      if (!locked) return;
      if (start) play_boundary(cycle);

      // Commands
      command_count = in.cmd_bcr + in.cmd_l1a + in.cmd_test_pulse + in.cmd_resync;
      bcr_ok = 0;
      cmd_error = 0;
      resync_ok = 0;
      if (command_count > 1) cmd_error = 1;
      else if (command_count == 1) begin
        if (in.cmd_resync) resync_ok = 1;
        else if (phase != 0) cmd_error = 1;
        else if (in.cmd_bcr) bcr_ok = 1;
        else if (in.cmd_l1a) begin
          counters[4].increment(cycle);
          raw_facts.accept = 1;
        end else if (in.cmd_test_pulse) play_pulse(cycle);
      end
      if (cmd_error) begin
        counters[2].increment(cycle);
        fl_cmd_error.add(cycle + 2, 1);
      end

      // Input errors
      input_error = 0;
      if (was_locked && !was_pending) begin
        if (in.adc_strobe && old_phase != 0) input_error = 1;
        if (!in.adc_strobe && old_phase == 0) input_error = 1;
        if (!in.adc_valid && old_phase <= LAST_BEAT) input_error = 1;
        if (in.adc_valid && old_phase > LAST_BEAT) input_error = 1;
      end
      // The resync cycle itself still belongs to the old timing
      if (input_error) begin
        counters[1].increment(cycle);
        fl_input_error.add(cycle + 2, 1);
      end
      if (trace && (input_error || resync_ok || relock || cmd_error))
        $display(
            "MODEL TRACE: cycle %0d: phase %0d strobe %b valid %b%s%s%s%s",
            cycle,
            old_phase,
            in.adc_strobe,
            in.adc_valid,
            input_error ? " input-error" : "",
            resync_ok ? " resync" : "",
            relock ? " re-lock" : "",
            cmd_error ? " command-error" : ""
        );

      raw_facts.resync = resync_ok;
      raw_facts.relock = relock;
      if (resync_ok) begin
        resync_pending = 1;
        st_resync.set(cycle, 1);
      end

      if (relock) do_relock(cycle);

      // New crossing
      if (start) begin
        int unsigned number;
        int unsigned would;
        btp_ref_xing x;
        would = (xing_num == orbit_before - 1 || xing_num == (1 << XING_W) - 1) ? 0 : xing_num + 1;
        if (lock_now) would = 0;
        number = bcr_ok ? offset_before : would;
        if (bcr_ok && !lock_now && number != would) begin
          counters[0].increment(cycle);
          fl_misaligned.add(cycle + 2, 1);
        end
        xing_num = number;
        raw_facts.start = 1;
        raw_facts.number = number;
        st_xing.set(cycle + STATUS_LEAD, number);
        xing_count++;
        x = new(cycle, number, xing_count % DELAY_XINGS);
        play_crossing(cycle, x);
        current_xing = x;
        xings.push_back(x);
        by_number[number] = x;
        xing_t0[number]   = cycle;
        xing_seen[number] = 1;
        start_t0.push_back(cycle);
        start_number.push_back(number);
        if (start_t0.size() > START_HISTORY) begin
          void'(start_t0.pop_front());
          void'(start_number.pop_front());
        end
      end
    endfunction

    // Frames starting up to three cycles after the re-lock are already in the
    // framer and are sent whole, and every later frame of the old timing is
    // dropped. A crossing whose FIR schedule has ended still reaches the spy
    // history. Its peak decisions come before those of the re-locking
    // crossing, which are the first to see the cleared channel state.
    local function void do_relock(longint unsigned cycle);
      foreach (xings[i]) if (xings[i].frame_cycle() > cycle + RELOCK_KEEP) xings[i].frame_dropped = 1;

      // A strobe in T(n) + 4 keeps crossing n from the FIR engines, but n
      // still takes the swap meant for it, in T(n) + 5. An earlier strobe
      // leaves that swap to the re-locking crossing.
      foreach (xings[i]) begin
        if (cycle == xings[i].t0 + X_BANK && xings[i].frame_dropped) take_bank(cycle, xings[i]);
      end
      xings = xings.find(x) with (!x.frame_dropped || x.t0 + RELOCK_SCHED_DONE <= cycle);
      relock_state_pending = 1;
      relock_state_at = cycle + X_SCALE;
    endfunction

    local function void relock_channel_state();
      relock_state_pending = 0;
      foreach (used[c]) begin
        used[c]   = 0;
        warmup[c] = WARMUP_XINGS;
      end
    endfunction

    local function void retire_xings(longint unsigned cycle);
      xings = xings.find(x) with (x.frame_cycle() > cycle);
    endfunction

    // -------------------------------------------------------------------------
    // Trigger chain of one crossing
    // -------------------------------------------------------------------------
    local function void step_xing(longint unsigned cycle, btp_ref_xing x, btp_port_sample_t in);
      int unsigned age;
      age = int'(cycle - x.t0);

      if (age <= LAST_BEAT) take_beat(x, age, in);
      if (age == X_BANK) take_bank(cycle, x);
      if (age >= X_JOBS && age < X_JOBS + SCHED_CYCLES) run_jobs(x, age - X_JOBS);
      if (age >= X_SCALE && age < X_SCALE + SCHED_CYCLES) decide_energies(x, age - X_SCALE);
      if (age >= X_LUT && age < X_LUT + SCHED_CYCLES) read_luts(cycle, x, age - X_LUT);
      if (RAW_PATH_BUILT && age == X_LUT + SCHED_CYCLES - 1)
        raw.record_spy(x.t0, x.fir, x.enabled, x.spy_scale, x.energy, x.energy_care,
                       x.spy_fir_open);
      if (age == X_FRAME - 4) begin
        foreach (lane_mode[l]) begin
          x.lane_mode[l]  = lane_mode[l];
          x.lane_const[l] = lane_const[l];
        end
      end
      if (age == X_FRAME - 1 && !x.frame_dropped) build_frame(x);
    endfunction

    // A swap requested at or before T(n) + 3 applies to crossing n. An APB
    // reset up to T(n) + 4 has already made bank 0 active and dropped the
    // request. A request in T(n) + 4 is already pending for crossing n + 1.
    local function void take_bank(longint unsigned cycle, btp_ref_xing x);
      if (swap_pending && swap_access <= x.t0 + SWAP_LEAD) begin
        bank = !bank;
        swap_pending = 0;
        st_bank.set(x.t0 + X_BANK_ACTIVE, bank);
        if (!swap_next) st_swap.set(x.t0 + X_BANK_ACTIVE, 0);
      end
      if (swap_next) begin
        swap_next = 0;
        swap_pending = 1;
        swap_access = swap_next_access;
      end
      x.bank = bank;
    endfunction

    // A request whose access cycle is past T(n) + 3 of the crossing that the
    // pending one applies to is a request of its own. The write is seen
    // before that crossing takes its bank in T(n) + 4.
    local function bit swap_past_boundary(longint unsigned cycle);
      foreach (xings[i]) begin
        if (cycle == xings[i].t0 + X_BANK && swap_access <= xings[i].t0 + SWAP_LEAD) return 1;
      end
      return 0;
    endfunction

    local function void take_beat(btp_ref_xing x, int unsigned beat, btp_port_sample_t in);
      for (int i = 0; i < CH_PER_BEAT; i++) begin
        int unsigned c;
        logic [ADC_W-1:0] raw[SAMPLES_PER_CH];
        int unsigned read_slot;
        c = beat * CH_PER_BEAT + i;
        x.enabled[c] = !mask[c];
        if (!x.enabled[c]) continue;
        for (int s = 0; s < SAMPLES_PER_CH; s++) begin
          raw[s] = in.adc_valid ? in.adc_data[CH_BEAT_W*i+ADC_W*s+:ADC_W] : '0;
          if ($isunknown(raw[s])) raw[s] = '0;
        end
        for (int h = 0; h < HALVES; h++) begin
          logic [ADC_W-1:0] kept;
          kept = raw[2*h+phase_sel[c]];
          delay_line[c][x.pointer][h] = longint'(kept) - longint'(pedestal[c]);
          delay_sat[c][x.pointer][h] = (kept == ADC_MAX);
        end
        read_slot = (x.pointer + DELAY_XINGS - delay[c]) % DELAY_XINGS;
        for (int k = WINDOW - 1; k >= 2; k--) begin
          window[c][k] = window[c][k-2];
          window_sat[c][k] = window_sat[c][k-2];
        end
        window[c][1] = delay_line[c][read_slot][0];
        window_sat[c][1] = delay_sat[c][read_slot][0];
        window[c][0] = delay_line[c][read_slot][1];
        window_sat[c][0] = delay_sat[c][read_slot][1];
        for (int k = 0; k < WINDOW; k++) begin
          x.window[c][k] = window[c][k];
          x.window_sat[c][k] = window_sat[c][k];
        end
      end
    endfunction

    local function void run_jobs(btp_ref_xing x, int unsigned sched);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int unsigned job;
        int unsigned c;
        int unsigned h;
        int unsigned first;
        longint sum;
        bit sat;
        job = sched * NUM_ENGINES + e;
        if (job >= JOBS) continue;
        c = job / HALVES;
        h = job % HALVES;
        if (!x.enabled[c]) continue;
        first = (h == 1) ? 0 : 1;
        sum   = 0;
        sat   = 0;
        for (int k = 0; k < TAPS; k++) begin
          sum += longint'(coef[x.bank][c][k]) * x.window[c][first+k];
          sat |= x.window_sat[c][first+k];
        end
        x.fir[c][h] = sum;
        x.fir_sat[c][h] = sat;
      end
    endfunction

    local function int unsigned lut_address(longint f, int unsigned shift);
      longint v;
      v = (f < 0) ? 0 : f;
      v = v >>> shift;
      return (v > LUT_MAX_ADDR) ? LUT_MAX_ADDR : int'(v);
    endfunction

    local function void decide_energies(btp_ref_xing x, int unsigned sched);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        longint f[4];
        bit f_sat[2];
        bit fire[2];
        int unsigned addr[2];
        bit forced;
        int unsigned chosen;
        bit any;
        if (job_sched(HALVES * c + 1) != sched) continue;
        x.spy_scale[c] = scale[c];
        x.spy_fir_open[c] = reset_warmup[c];
        if (!x.enabled[c]) begin
          x.energy[c] = '0;
          x.energy_care[c] = 1;
          used[c] = 0;
          warmup[c] = WARMUP_XINGS;
          continue;
        end

        // Peak decision on outputs 2n-1 and 2n
        f[0] = peak_fir[c][0];
        f[1] = peak_fir[c][1];
        f[2] = x.fir[c][0];
        f[3] = x.fir[c][1];
        f_sat[0] = peak_sat[c][1];
        f_sat[1] = x.fir_sat[c][0];
        fire[0] = (f[1] > f[0]) && (f[1] >= f[2]);
        fire[1] = (f[2] > f[1]) && (f[2] >= f[3]);
        addr[0] = lut_address(f[1], scale[c]);
        addr[1] = lut_address(f[2], scale[c]);
        peak_fir[c][0] = x.fir[c][0];
        peak_fir[c][1] = x.fir[c][1];
        peak_sat[c][0] = x.fir_sat[c][0];
        peak_sat[c][1] = x.fir_sat[c][1];

        // Saturation override
        forced = 0;
        for (int o = 0; o < 2; o++) begin
          if (!f_sat[o]) used[c] = 0;
          else if (fire[o] && addr[o] != 0 && !used[c]) begin
            forced  = 1;
            used[c] = 1;
          end
        end
        any = fire[0] || fire[1];
        chosen = fire[0] ? addr[0] : addr[1];

        // Energy and warm-up
        x.energy_care[c] = 1;
        x.needs_lut[c] = 0;
        if (warmup[c] != 0) begin
          warmup[c]--;
          if (warmup[c] == 0) reset_warmup[c] = 0;
          x.warm_flag = 1;
          x.energy[c] = '0;
          if (forced) x.sat_unsure = 1;
        end else if (forced) begin
          x.energy[c] = ENERGY_W'(ENERGY_SAT);
          x.sat_flag  = 1;
        end else if (!any || chosen == 0) begin
          x.energy[c] = '0;
        end else begin
          x.needs_lut[c] = 1;
          x.lut_addr[c]  = chosen;
        end
      end
    endfunction

    local function void read_luts(longint unsigned cycle, btp_ref_xing x, int unsigned sched);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned a;
        int unsigned key;
        if (job_sched(HALVES * c + 1) != sched || !x.needs_lut[c]) continue;
        a = x.lut_addr[c];
        key = c * LUT_DEPTH + a;
        x.energy[c] = lut[c][a];
        x.energy_care[c] = lut_known[c][a];

        // The read is evaluated at T(n) + 14 + s, so a write whose pready is
        // in this cycle came too late and the energy takes the old value. A
        // write cut by presetn may land until the end of its access.
        if (lut_writes.exists(key)) begin
          foreach (lut_writes[key][i]) begin
            lut_write_t record;
            record = lut_writes[key][i];
            if (!record.cut && record.done == cycle) begin
              x.energy[c] = record.old_value;
              x.energy_care[c] = record.old_known;
            end else if (record.cut && record.done >= cycle &&
                         (!record.old_known || record.old_value !== lut[c][a])) begin
              x.energy_care[c] = 0;
            end
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Frames
    // -------------------------------------------------------------------------
    local function void build_frame(btp_ref_xing x);
      btp_ref_frame fr;
      logic misaligned;
      logic input_error;
      logic cmd_error;
      longint unsigned flag_cycle;

      fr = new();
      fr.start = x.frame_cycle();
      fr.cut = 64'hFFFF_FFFF_FFFF_FFFF;
      fr.number = x.number;
      flag_cycle = fr.start - 3;
      misaligned = fl_misaligned.at(flag_cycle);
      input_error = fl_input_error.at(flag_cycle);
      cmd_error = fl_cmd_error.at(flag_cycle);

      for (int l = 0; l < NUM_LANES; l++) begin
        logic [FRAME_W-1:0] data;
        logic [FRAME_W-1:0] care;
        data = '0;
        care = '1;
        fr.framed[l] = 0;
        fr.energies[l] = 0;
        case (x.lane_mode[l])
          LANE_FILTERED, LANE_RAW_ONLY: begin
            logic [HEADER_W-1:0] header;
            logic [HEADER_W-1:0] header_care;
            int unsigned pos;
            logic [CRC_W-1:0] crc;
            bit crc_care;
            fr.framed[l] = 1;
            header = '0;
            header_care = '1;
            header[31:20] = XING_W'(x.number);
            header[19:18] = x.lane_mode[l];
            header[17:16] = 2'(l);
            header[H_PLAYBACK] = x.played;
            header[9] = x.bank;
            header[8] = x.warm_flag;
            header[7] = x.sat_flag;
            if (x.sat_unsure && !x.sat_flag) header_care[7] = 0;
            header[6] = misaligned;
            header[5] = input_error;
            header[4] = cmd_error;
            for (int b = 4; b <= 6; b++) if ($isunknown(header[b])) header_care[b] = 0;
            data[FRAME_W-1-:HEADER_W] = header;
            care[FRAME_W-1-:HEADER_W] = header_care;
            pos = FRAME_W - HEADER_W;
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              if (x.lane_mode[l] == LANE_FILTERED) begin
                data[pos-1-:ENERGY_W] = x.energy[c];
                care[pos-1-:ENERGY_W] = {ENERGY_W{x.energy_care[c]}};
                if (x.energy_care[c]) fr.energies[l]++;
              end
              pos -= ENERGY_W;
            end
            // The raw slot and its flags are checked by the event monitor, and
            // the lane monitor checks the CRC over the bits sent.
            if (RAW_PATH_BUILT) begin
              header_care[15:11] = '0;
              care[FRAME_W-1-:HEADER_W] = header_care;
              care[CRC_W+:RAW_SLOT_W] = '0;
            end
            crc = CRC_INIT;
            crc_care = 1;
            for (int b = FRAME_W - 1; b >= CRC_W; b--) begin
              crc = crc_step(crc, data[b]);
              if (!care[b]) crc_care = 0;
            end
            data[CRC_W-1:0] = crc;
            care[CRC_W-1:0] = {CRC_W{crc_care}};
          end
          LANE_CONSTANT: begin
            for (int b = 0; b < FRAME_W / LANE_CONST_W; b++)
            data[b*LANE_CONST_W+:LANE_CONST_W] = x.lane_const[l];
          end
          default: begin
            for (int b = FRAME_W - 1; b >= 0; b--) begin
              logic next;
              next = prbs[l][30] ^ prbs[l][27];
              prbs[l] = {prbs[l][29:0], next};
              data[b] = next;
            end
          end
        endcase
        fr.data[l] = data;
        fr.care[l] = care;
      end
      frames.push_back(fr);
    endfunction

    // Predicted lane outputs of a cycle, with open bits as zero
    function void predict_lanes(longint unsigned cycle, output btp_lane_sample_t out);
      out.frame_start = 0;
      out.lane_data   = '0;
      foreach (frames[i]) begin
        int unsigned beat;
        if (frames[i].start > cycle || cycle >= frames[i].start + FRAME_BEATS ||
            cycle > frames[i].cut)
          continue;
        beat = int'(cycle - frames[i].start);
        out.frame_start = (beat == 0);
        for (int l = 0; l < NUM_LANES; l++) begin
          out.lane_data[l*LANE_WIDTH+:LANE_WIDTH] = fr_beat(frames[i], l, beat);
        end
      end
    endfunction

    local function logic [LANE_WIDTH-1:0] fr_beat(btp_ref_frame fr, int unsigned lane,
                                                  int unsigned beat);
      return fr.data[lane][FRAME_W-1-LANE_WIDTH*beat-:LANE_WIDTH] &
          fr.care[lane][FRAME_W-1-LANE_WIDTH*beat-:LANE_WIDTH];
    endfunction

    function int unsigned check_lanes(longint unsigned cycle, btp_lane_sample_t out);
      int unsigned  found;
      btp_ref_frame fr;
      int unsigned  errors_before;
      errors_before = errors;
      if (!seen_core_reset || cycle <= first_core_reset) return 0;
      fr = null;
      foreach (frames[i]) begin
        if (frames[i].start <= cycle && cycle < frames[i].start + FRAME_BEATS &&
            cycle <= frames[i].cut)
          fr = frames[i];
      end

      if (fr == null) begin
        if (out.frame_start !== 1'b0 || out.lane_data !== '0)
          report($sformatf(
                 "cycle %0d: lanes not idle (frame_start %b, lane_data %h)",
                 cycle,
                 out.frame_start,
                 out.lane_data
                 ));
        return errors - errors_before;
      end

      found = int'(cycle - fr.start);
      if (out.frame_start !== (found == 0))
        report($sformatf(
               "cycle %0d: frame_start %b, expected %b (crossing %0d beat %0d)",
               cycle,
               out.frame_start,
               found == 0,
               fr.number,
               found
               ));
      for (int l = 0; l < NUM_LANES; l++) begin
        logic [LANE_WIDTH-1:0] expected;
        logic [LANE_WIDTH-1:0] care;
        logic [LANE_WIDTH-1:0] seen;
        expected = fr.data[l][FRAME_W-1-LANE_WIDTH*found-:LANE_WIDTH];
        care = fr.care[l][FRAME_W-1-LANE_WIDTH*found-:LANE_WIDTH];
        seen = out.lane_data[l*LANE_WIDTH+:LANE_WIDTH];
        if (((seen ^ expected) & care) !== '0)
          report($sformatf(
                 "cycle %0d: lane %0d beat %0d of crossing %0d: expected %h, seen %h, care %h",
                 cycle,
                 l,
                 found,
                 fr.number,
                 expected,
                 seen,
                 care
                 ));
      end
      if (found == FRAME_BEATS - 1) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (fr.framed[l]) begin
            frames_checked++;
            energies_checked += fr.energies[l];
          end
        end
      end
      return errors - errors_before;
    endfunction

    // -------------------------------------------------------------------------
    // APB transfers
    // -------------------------------------------------------------------------
    local function void observe_transfer(longint unsigned cycle, btp_port_sample_t in);
      reg_decode_t d;
      logic [31:0] expected;
      logic [31:0] care;
      longint unsigned low;
      longint unsigned high;
      bit use_range;
      bit expected_error;
      bit error_care;
      bit check_data;
      bit recheck;
      bit write_open;
      bit reset_refusal;
      bit zero_data;
      longint unsigned refused_at;
      int unsigned tracked[$];
      longint unsigned first;
      longint unsigned last;
      longint value;

      if (!seen_apb_reset) return;
      first = apb_open ? apb_setup_cycle + 1 : cycle;
      apb_open = 0;
      if (preset_low_before) begin
        report($sformatf("cycle %0d: APB transfer completed while presetn was low", cycle));
        return;
      end
      // A transfer that completes in the cycle presetn falls is left open.
      if (!in.presetn) return;
      apb_checked++;

      d = decode_address(in.apb_addr);
      // Raw-path registers and windows are checked by the raw-path model
      if (RAW_PATH_BUILT && (d.kind == REG_RAW_PATH || d.kind == REG_RAW_MEM)) return;
      expected = '0;
      care = '1;
      use_range = 0;
      low = 0;
      high = 0;
      expected_error = 1'b0;
      error_care = 1'b1;
      check_data = !in.apb_write;
      recheck = 0;
      write_open = 0;
      zero_data = 0;
      reset_refusal = 0;
      refused_at = first;
      if (d.kind == REG_LUT || d.kind == REG_TEST_MEM)
        reset_refusal = core_refusal(first, cycle, refused_at, zero_data);
      last = cuts.deadline(first, in.apb_addr);

      // Access time
      if (d.kind == REG_RAW_MEM) begin
        // History reads wait up to 16 cycles, checked by the raw-path model
      end else if (d.kind == REG_LUT || d.kind == REG_LUT_UNMAPPED) begin
        if (cycle > last)
          report(
              $sformatf(
              "cycle %0d: LUT access at %h took %0d cycles", cycle, in.apb_addr, cycle - first + 1
              ));
      end else if (in.apb_addr >= A_TEST_MEM && in.apb_addr < A_RAW_MEM) begin
        // Checked below for accesses that complete normally
      end else if (cycle != first + register_wait(in.apb_addr, in.apb_write)) begin
        report($sformatf(
               "cycle %0d: register access at %h took %0d cycles",
               cycle,
               in.apb_addr,
               cycle - first + 1
               ));
      end

      // Expected read data and error
      case (d.kind)
        REG_ID: begin
          expected = ID_VALUE;
          expected_error = in.apb_write;
        end
        REG_BUILD: begin
          expected = BUILD_VALUE;
          expected_error = in.apb_write;
        end
        REG_LATENCY: begin
          expected = LATENCY_CYCLES;
          expected_error = in.apb_write;
        end
        REG_XING_NUM: begin
          expected_error = in.apb_write;
          if (st_xing.steady(cycle, cycle, value)) expected = 32'(value);
          else care = '0;
        end
        REG_STATUS: begin
          logic flag;
          if (st_locked.steady(cycle, cycle, value)) expected[ST_LOCKED] = 1'(value);
          else care[ST_LOCKED] = 0;
          st_resync.candidates(cycle, tracked);
          expected[ST_RESYNC] = tracked[0][0];
          if (tracked.size() > 1) care[ST_RESYNC] = 0;
          if (st_bank.steady(cycle, cycle, value)) expected[ST_BANK] = 1'(value);
          else care[ST_BANK] = 0;
          if (st_swap.steady(cycle, cycle, value)) expected[ST_SWAP] = 1'(value);
          else care[ST_SWAP] = 0;
          flag = fl_misaligned.at(cycle);
          expected[ST_MISALIGNED] = flag;
          if ($isunknown(flag)) care[ST_MISALIGNED] = 0;
          flag = fl_input_error.at(cycle);
          expected[ST_INPUT_ERROR] = flag;
          if ($isunknown(flag)) care[ST_INPUT_ERROR] = 0;
          flag = fl_cmd_error.at(cycle);
          expected[ST_CMD_ERROR] = flag;
          if (RAW_PATH_BUILT) begin
            care[11] = 0;
            care[17:16] = '0;
          end
          if ($isunknown(flag)) care[ST_CMD_ERROR] = 0;
          expected[ST_PLAYBACK] = 1'(st_playback.latest());
          if (!st_playback.steady(cycle, cycle, value)) care[ST_PLAYBACK] = 0;
          else expected[ST_PLAYBACK] = 1'(value);
          if (!st_armed.steady(cycle, cycle, value)) care[ST_PLAYBACK_ARMED] = 0;
          else expected[ST_PLAYBACK_ARMED] = 1'(value);
        end
        REG_BANK_SWAP:    expected = '0;
        REG_ORBIT_LEN: begin
          expected = orbit_len;
          expected_error = in.apb_write && in.apb_wdata[XING_W-1:0] == '0;
        end
        REG_BCR_OFFSET:   expected = bcr_offset;
        REG_MASK0:        expected = 32'(mask) & MASK0_BITS;
        REG_MASK1:        expected = 32'(mask >> 32);
        REG_LANE_MODE: begin
          for (int l = 0; l < NUM_LANES; l++) expected[2*l+:2] = lane_mode[l];
        end
        REG_LANE_CONST:   expected = lane_const[d.index];
        REG_COUNTER: begin
          counters[d.index].settle(cycle);
          use_range = 1;
          low = counters[d.index].low;
          high = counters[d.index].high_at(cycle);
        end
        REG_CH_CFG: begin
          expected[11:0] = pedestal[d.index];
          expected[12] = phase_sel[d.index];
          expected[18:16] = 3'(delay[d.index]);
          expected[23:20] = 4'(scale[d.index]);
        end
        REG_COEF:         expected = 32'(coef[d.bank][d.index][d.tap]) & 32'h3FF;
        REG_LUT: begin
          for (int i = 0; i < LUT_WORD_ENTRIES; i++) begin
            expected[8*i+:8] = lut[d.index][LUT_WORD_ENTRIES*d.tap+i];
            if (!lut_known[d.index][LUT_WORD_ENTRIES*d.tap+i]) care[8*i+:8] = '0;
          end

          // The specification does not say whether a LUT write refused for
          // rst_n is done
          if (reset_refusal) begin
            expected_error = 1'b1;
            write_open = 1;
          end
        end
        REG_PLAYBACK_CFG: expected = {23'd0, play_loop, 3'd0, 5'(play_xings)};
        REG_PLAYBACK_CMD: begin
          expected = '0;
          if (rst_history.exists(cycle) && !rst_history[cycle]) expected_error = in.apb_write;
        end
        REG_TEST_MEM: begin
          bit run_known;
          longint later;
          run_known = st_playback.steady(first, first, value);
          expected  = test_mem[d.index][d.bank][d.tap];
          if (!test_known[d.index][d.bank][d.tap]) care = '0;

          // Behind a cut access the transfer is checked again when it starts
          // the memory, in a cycle the ports do not show
          if (run_known && value == 0 && cuts.behind(first, in.apb_addr))
            recheck = !st_playback.steady(first, cycle, later);
          // Refused in the first access cycle with STATUS.PLAYBACK set. A
          // write refused for rst_n changes nothing when rst_n is low in its
          // first access cycle, and may be done or not otherwise.
          if (reset_refusal && (refused_at == first || !(run_known && value != 0))) begin
            expected_error = 1'b1;
            write_open = !core_low(first);
          end else if (run_known && value != 0) begin
            expected_error = 1'b1;
            reset_refusal = 0;
            refused_at = first;
          end else if (!run_known) begin
            error_care = 1'b0;
            care = '0;
          end else if (recheck) begin
            error_care = 1'b0;
            if (in.apb_slverr) begin
              care = '0;
              if (st_playback.steady(cycle, cycle, later) && later == 0)
                report($sformatf(
                       "cycle %0d: test-memory access at %h refused while PLAYBACK was clear",
                       cycle,
                       in.apb_addr
                       ));
            end
          end
          if (expected_error && !reset_refusal && cycle != first)
            report($sformatf(
                   "cycle %0d: test-memory access at %h refused %0d cycles after its first access cycle",
                   cycle,
                   in.apb_addr,
                   cycle - first
                   ));
          if (!expected_error && (error_care || recheck) && cycle > last)
            report($sformatf(
                   "cycle %0d: test-memory access at %h took %0d cycles",
                   cycle,
                   in.apb_addr,
                   cycle - first + 1
                   ));
        end
        REG_RAW_PATH, REG_RAW_MEM: begin
          if (RAW_PATH_BUILT) begin
            error_care = 1'b0;
            care = '0;
          end else expected_error = 1'b1;
        end
        REG_UNALIGNED:    expected_error = 1'b1;
        default:          expected_error = 1'b1;
      endcase

      // A core-memory access refused for rst_n completes in the first access
      // cycle, or in the first cycle of a reset that meets it later
      if (reset_refusal && expected_error && cycle != refused_at)
        report($sformatf(
               "cycle %0d: APB %s %h refused for rst_n %0d cycles after its first access cycle, expected %0d",
               cycle,
               in.apb_write ? "write" : "read",
               in.apb_addr,
               cycle - first,
               refused_at - first
               ));
      if (reset_refusal && zero_data && check_data && in.apb_rdata !== '0)
        report($sformatf(
               "cycle %0d: APB read %h cut by rst_n returned %h", cycle, in.apb_addr, in.apb_rdata
               ));

      // Compare
      if (error_care && in.apb_slverr !== expected_error)
        report($sformatf(
               "cycle %0d: APB %s %h: pslverr %b, expected %b",
               cycle,
               in.apb_write ? "write" : "read",
               in.apb_addr,
               in.apb_slverr,
               expected_error
               ));
      if (check_data && error_care && !expected_error) begin
        if (use_range) begin
          if ($isunknown(in.apb_rdata) || in.apb_rdata < low || in.apb_rdata > high)
            report($sformatf(
                   "cycle %0d: APB read %h: %0d, expected %0d to %0d",
                   cycle,
                   in.apb_addr,
                   in.apb_rdata,
                   low,
                   high
                   ));
        end else if (((in.apb_rdata ^ expected) & care) !== '0) begin
          report($sformatf(
                 "cycle %0d: APB read %h: %h, expected %h, care %h",
                 cycle,
                 in.apb_addr,
                 in.apb_rdata,
                 expected,
                 care
                 ));
        end
      end

      if (recheck && in.apb_slverr) undo_test_write(first, d);
      else if (in.apb_write && write_open) apply_write(cycle, first, d, in, 0);
      else if (in.apb_write && !(error_care && expected_error))
        apply_write(cycle, first, d, in, error_care || recheck);
    endfunction

    // rst_n as sampled in a cycle, high before the model saw the cycle
    local function bit core_low(longint unsigned at);
      return rst_history.exists(at) && !rst_history[at];
    endfunction

    // A core-memory access with rst_n low in its setup cycle is refused in
    // its first access cycle. One that rst_n meets later is cut: it is
    // refused in the first cycle with rst_n low, and a read returns zero.
    local function bit core_refusal(longint unsigned first, longint unsigned cycle,
                                    output longint unsigned at, output bit cut);
      at  = first;
      cut = 0;
      if (core_low(first - 1)) return 1;
      for (longint unsigned t = first; t <= cycle; t++) begin
        if (core_low(t)) begin
          at  = t;
          cut = 1;
          return 1;
        end
      end
      return 0;
    endfunction

    local function void apply_write(longint unsigned cycle, longint unsigned first, reg_decode_t d,
                                    btp_port_sample_t in, bit error_known);
      logic [31:0] w;
      w = in.apb_wdata;
      case (d.kind)
        REG_STATUS: begin
          if (w[ST_MISALIGNED]) fl_misaligned.add(cycle + 1, 0);
          if (w[ST_INPUT_ERROR]) fl_input_error.add(cycle + 1, 0);
          if (w[ST_CMD_ERROR]) fl_cmd_error.add(cycle + 1, 0);
        end
        REG_BANK_SWAP: begin
          if (w[0] && !swap_pending) begin
            swap_pending = 1;
            swap_access  = cycle;
            st_swap.set(cycle + 1, 1);
          end else if (w[0] && !swap_next && swap_past_boundary(cycle)) begin
            swap_next = 1;
            swap_next_access = cycle;
          end
        end
        REG_ORBIT_LEN:  orbit_len = w[XING_W-1:0];
        REG_BCR_OFFSET: bcr_offset = w[XING_W-1:0];
        REG_MASK0: begin
          for (int c = 0; c < 32 && c < NUM_CHANNELS; c++) mask[c] = w[c];
        end
        REG_MASK1: begin
          for (int c = 32; c < NUM_CHANNELS; c++) mask[c] = w[c-32];
        end
        REG_LANE_MODE: begin
          for (int l = 0; l < NUM_LANES; l++) lane_mode[l] = w[2*l+:2];
        end
        REG_LANE_CONST: lane_const[d.index] = w;
        REG_COUNTER:    counters[d.index].clear(cycle);
        REG_CH_CFG: begin
          pedestal[d.index] = w[11:0];
          phase_sel[d.index] = w[12];
          delay[d.index] = w[18:16];
          scale[d.index] = w[23:20];
        end
        REG_COEF: coef[d.bank][d.index][d.tap] = int'($signed(w[COEF_W-1:0]));
        REG_PLAYBACK_CFG: begin
          play_xings = w[4:0];
          play_loop  = w[8];
        end
        REG_PLAYBACK_CMD: play_command(cycle, w);
        REG_TEST_MEM: begin
          logic [31:0] old_value;
          old_value = test_mem[d.index][d.bank][d.tap];
          if (tm_early && tm_first == first && tm_target.index == d.index && tm_target.bank == d.bank &&
              tm_target.tap == d.tap)
            old_value = tm_old;
          tm_early = 0;
          test_mem[d.index][d.bank][d.tap] = w;
          if (!error_known && old_value !== w) test_known[d.index][d.bank][d.tap] = 0;
          else if (error_known) test_known[d.index][d.bank][d.tap] = 1;
        end
        REG_LUT: lut_store(d, w, first, cycle, error_known, 0);
        default: ;
      endcase
    endfunction

    // LUT write of the four entries of a word, with its span kept for the
    // chain reads that meet it. When `certain` is clear each entry holds its
    // old or its new value.
    local function void lut_store(reg_decode_t d, logic [31:0] w, longint unsigned first,
                                  longint unsigned done, bit certain, bit cut);
      for (int i = 0; i < LUT_WORD_ENTRIES; i++) begin
        int unsigned entry;
        lut_write_t  record;
        entry = LUT_WORD_ENTRIES * d.tap + i;
        record.first = first;
        record.done = done;
        record.old_value = lut[d.index][entry];
        record.old_known = lut_known[d.index][entry];
        record.cut = cut;
        lut_writes[d.index*LUT_DEPTH+entry].push_back(record);
        lut[d.index][entry] = w[8*i+:8];
        lut_known[d.index][entry] = certain || (record.old_known && record.old_value === w[8*i+:8]);
      end
    endfunction
  endclass

endpackage
