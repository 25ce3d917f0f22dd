// =============================================================================
// btp_test_status_clear.svh : W1C and RC clears meeting the events they count
// =============================================================================

typedef enum {
  CLEAR_INPUT,
  CLEAR_COMMAND,
  CLEAR_BCR
} clear_event_e;

// Status bit and counter of each event kind
function automatic int unsigned clear_bit(clear_event_e kind);
  case (kind)
    CLEAR_INPUT:   return 9;
    CLEAR_COMMAND: return 10;
    default:       return 8;
  endcase
endfunction

function automatic logic [19:0] clear_counter(clear_event_e kind);
  case (kind)
    CLEAR_INPUT:   return REG_INPUT_ERR_COUNT;
    CLEAR_COMMAND: return REG_CMD_ERR_COUNT;
    default:       return REG_MISALIGN_COUNT;
  endcase
endfunction

// Cycle t of the event at the ports, for crossing n starting at t0
function automatic longint unsigned clear_event_cycle(clear_event_e kind, longint unsigned t0);
  return (kind == CLEAR_COMMAND) ? t0 + 3 : t0;
endfunction

// Called in crossing n - 1: one event of the kind in crossing n
task automatic clear_event(clear_event_e kind);
  case (kind)
    CLEAR_INPUT:   adc.drop_strobe_next();
    CLEAR_COMMAND: cmd.send(CMD_L1A, 3);
    default:       cmd.send(CMD_BCR, 0);
  endcase
endtask

task automatic test_status_clear();
  logic [31:0] data;
  logic [31:0] unused;
  bit error;
  int unsigned rounds;

  setup_channels(1, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  apb.write_ok(REG_BCR_OFFSET, 5);
  start_and_warm_up();
  rounds = 0;

  for (int k = 0; k < 3; k++) begin
    clear_event_e kind;
    kind = clear_event_e'(k);
    for (int use_counter = 0; use_counter < 2; use_counter++) begin
      for (int d = -3; d <= 3; d++) begin
        longint unsigned t0;
        longint unsigned t;
        longint unsigned access;
        logic [19:0] addr;
        logic [31:0] value;

        // Flag and counter clear, then crossing n
        apb.write_ok(REG_STATUS, 32'(1) << clear_bit(kind));
        apb.write_ok(clear_counter(kind), 0);
        wait_crossings(2);
        next_crossing_t0(t0);
        t = clear_event_cycle(kind, t0);

        // Clear with its access cycle d cycles from the one in which it meets the event
        access = use_counter ? t + longint'(d) : t + 1 + longint'(d);
        addr = use_counter ? clear_counter(kind) : REG_STATUS;
        value = use_counter ? 32'h0 : 32'(1) << clear_bit(kind);
        fork
          clear_event(kind);
          apb_at(access, 1'b1, addr, value, unused, error);
        join
        expect_true(!error && apb.last_access_cycle == access, $sformatf(
                    "clear at %0d, wanted %0d", apb.last_access_cycle, access));
        wait_crossings(2);

        if (use_counter) begin
          apb.read_ok(clear_counter(kind), data);
          if (d <= 0)
            expect_true(data == 1, $sformatf(
                        "event %0d: counter cleared %0d cycles from the event reads %0d, expected 1",
                        k,
                        d,
                        data
                        ));
          else
            expect_true(
                data <= 1, $sformatf(
                "event %0d: counter cleared %0d cycles after the event reads %0d", k, d, data));
        end else begin
          apb.read_ok(REG_STATUS, data);
          expect_true(data[clear_bit(kind)] == (d <= 0), $sformatf(
                      "event %0d at %0d, W1C at %0d: STATUS bit %0d is %b, expected %b",
                      k,
                      t,
                      access,
                      clear_bit(
                          kind
                      ),
                      data[clear_bit(
                          kind
                      )],
                      d <= 0
                      ));
        end
        rounds++;
      end
    end
  end
  expect_true(rounds == 3 * 2 * 7, $sformatf("%0d rounds run", rounds));
endtask
