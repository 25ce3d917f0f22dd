// =============================================================================
// btp_test_config_timing.svh : channel settings written next to their capture cycle
// =============================================================================

typedef enum {
  CFG_PEDESTAL,
  CFG_PHASE_SEL,
  CFG_DELAY,
  CFG_SCALE,
  CFG_TAP,
  CFG_MASK
} cfg_field_e;

localparam int unsigned CFG_FIELDS = 6;
localparam int unsigned CFG_BASE_HEIGHT = 60;
localparam int unsigned CFG_ODD_HEIGHT = 140;

int unsigned cfg_channels[2];
bit [NUM_CHANNELS-1:0] cfg_enabled;
int unsigned cfg_run = 0;

// Sample 0 height of run crossing n, which the delay case needs to differ
function automatic int unsigned cfg_height(int unsigned n);
  return CFG_BASE_HEIGHT + 9 * (n % 7);
endfunction

// Every crossing fires on output 2n, so each energy shows the settings of its own crossing
function automatic btp_xing_data_t cfg_xing(int unsigned n);
  btp_xing_data_t x;
  x = flat_xing(adc.baseline);
  foreach (cfg_channels[i]) begin
    x.sample[cfg_channels[i]][0] = ADC_W'(adc.baseline + cfg_height(n));
    x.sample[cfg_channels[i]][1] = ADC_W'(adc.baseline + CFG_ODD_HEIGHT);
  end
  return x;
endfunction

// Energy of a crossing whose sample 0 is `height`, with the field at its old or new value
function automatic int unsigned cfg_energy(cfg_field_e field, bit changed, int unsigned height,
                                           int unsigned previous_height);
  if (!changed) return height;
  case (field)
    CFG_PEDESTAL:  return height - 20;
    CFG_PHASE_SEL: return CFG_ODD_HEIGHT;
    CFG_DELAY:     return previous_height;
    CFG_SCALE:     return height / 2;
    CFG_TAP:       return 2 * height;
    default:       return 0;
  endcase
endfunction

// Last access cycle, after T(n), that applies a write of the field to crossing n
function automatic int unsigned cfg_boundary(cfg_field_e field, int unsigned c);
  int unsigned job_even;
  int unsigned job_odd;
  job_even = (HALVES * c) / NUM_ENGINES;
  job_odd  = (HALVES * c + 1) / NUM_ENGINES;
  case (field)
    CFG_TAP:   return 4 + job_even;
    CFG_SCALE: return 10 + job_odd;
    default:   return c / CH_PER_BEAT;
  endcase
endfunction

task automatic cfg_write(cfg_field_e field, int unsigned c, bit changed, output logic [19:0] addr,
                         output logic [31:0] value);
  case (field)
    CFG_TAP: begin
      addr  = REG_COEF + 20'(32'h20 * c);
      value = changed ? 32'd2 : 32'd1;
    end
    CFG_MASK: begin
      bit [63:0] masked;
      masked = ~64'(cfg_enabled);
      if (changed) masked[c] = 1'b1;
      addr  = (c < 32) ? REG_MASK0 : REG_MASK1;
      value = (c < 32) ? masked[31:0] : masked[63:32];
    end
    default: begin
      addr = REG_CH_CFG + 20'(4 * c);
      value = ch_cfg_value(
          adc.baseline + ((changed && field == CFG_PEDESTAL) ? 20 : 0),
          changed && field == CFG_PHASE_SEL,
          (changed && field == CFG_DELAY) ? 1 : 0,
          (changed && field == CFG_SCALE) ? 1 : 0
      );
    end
  endcase
endtask

// Base CH_CFG, tap and mask of channel c
task automatic cfg_restore(int unsigned c);
  logic [19:0] addr;
  logic [31:0] value;
  cfg_write(CFG_PEDESTAL, c, 0, addr, value);
  apb.write_ok(addr, value);
  cfg_write(CFG_TAP, c, 0, addr, value);
  apb.write_ok(addr, value);
  cfg_write(CFG_MASK, c, 0, addr, value);
  apb.write_ok(addr, value);
endtask

task automatic test_config_timing();
  int unsigned cases;

  cfg_channels = '{0, NUM_CHANNELS - 1};
  cfg_enabled  = '0;
  foreach (cfg_channels[i]) cfg_enabled[cfg_channels[i]] = 1;
  setup_channels(cfg_enabled, adc.baseline, 0, 1);
  mon.keep_frames = 1;

  // Run crossings back to back for the whole test
  fork
    forever begin
      while (adc.xing_queue.size() < 4) begin
        adc.queue_crossing(cfg_xing(cfg_run));
        cfg_run++;
      end
      @(adc.xing_start);
    end
  join_none
  start_and_warm_up();
  cases = 0;

  foreach (cfg_channels[i]) begin
    int unsigned c;
    c = cfg_channels[i];
    for (int f = 0; f < CFG_FIELDS; f++) begin
      cfg_field_e field;
      field = cfg_field_e'(f);
      for (int d = -1; d <= 1; d++) begin
        logic [19:0] addr;
        logic [31:0] value;
        logic [31:0] unused;
        bit error;
        longint unsigned t0;
        longint unsigned access;
        int unsigned n_run;

        // Channel settings back to the base, and both channels enabled
        cfg_restore(c);
        wait_crossings((field == CFG_MASK) ? WARMUP_XINGS + 3 : 3);
        mon.frames.delete();

        // Crossing n starts at t0, and its run index is known from the queue
        next_crossing_t0(t0);
        n_run  = cfg_run - adc.xing_queue.size();
        access = t0 + cfg_boundary(field, c) + longint'(d);
        cfg_write(field, c, 1, addr, value);
        apb_at(access, 1'b1, addr, value, unused, error);
        expect_true(
            !error && apb.last_access_cycle == access, $sformatf(
            "field %0d channel %0d: write at %0d, wanted %0d", f, c, apb.last_access_cycle, access
            ));
        wait_crossings(7);

        // Crossing n takes the new value exactly when the write is at or before the boundary
        for (int k = -1; k <= 1; k++) begin
          btp_frame_t frame;
          bit changed;
          int unsigned expected;
          int unsigned n;
          n = n_run + k;
          changed = (k == 1) || (k == 0 && d <= 0);
          expected = cfg_energy(field, changed, cfg_height(n), cfg_height(n - 1));
          if (!frame_of(t0 + longint'(k * int'(PHASES)), 0, frame)) begin
            expect_true(0, $sformatf(
                        "field %0d channel %0d: no frame of crossing n + (%0d)", f, c, k));
            continue;
          end
          expect_true(frame.energy[c] == expected, $sformatf(
                      "field %0d channel %0d written at boundary + (%0d): crossing n + (%0d) energy %0d, expected %0d",
                      f,
                      c,
                      d,
                      k,
                      frame.energy[c],
                      expected
                      ));
        end
        compare_kept_energies();
        cases++;
      end
    end

    // Base settings again before the other channel
    cfg_restore(c);
    wait_crossings(WARMUP_XINGS + 3);
  end
  expect_true(cases == 2 * CFG_FIELDS * 3, $sformatf("%0d cases run", cases));
endtask
