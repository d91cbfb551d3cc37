// Directed tests of registers, reset, errors and the rate table

class frb_cc_tb_directed extends frb_cc_tb_env;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  // Every register at its reset value
  task check_reset_values(string what, bit all_flows = 1);
    logic [11:0] globals[$] = '{
        REG_ID,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_PERIOD,
        REG_RATE_MIN,
        REG_LINE_RATE,
        REG_BURST,
        REG_RATE_AI,
        REG_RATE_HAI,
        REG_RATE_INIT,
        REG_ALPHA_SHIFT,
        REG_RECOVERY_STEPS,
        REG_BYTE_SHIFT,
        REG_HOLD_TICKS,
        REG_STATE_SELECT
    };
    logic [31:0] values[$] = '{
        ID_VALUE,
        32'h0,
        32'h0,
        32'(PERIOD_RESET),
        32'(RATE_MIN_RESET),
        32'(LINE_RATE_RESET),
        32'(BURST_RESET),
        32'(RATE_AI_RESET),
        32'(RATE_HAI_RESET),
        32'(RATE_INIT_RESET),
        32'(ALPHA_SHIFT_RESET),
        32'(RECOVERY_RESET),
        32'(BYTE_SHIFT_RESET),
        32'(HOLD_RESET),
        32'h0
    };
    foreach (globals[i]) read_expect(globals[i], values[i], '1, what);
    for (int i = 0; i < 10; i++) read_expect(REG_CNT_DOORBELLS + 12'(4 * i), 0, '1, what);
    for (int f = 0; f < FLOWS; f++) begin
      if (!all_flows && f % 9 != 0 && f != FLOWS - 1) continue;
      read_expect(flow_reg(f, REG_FLOW_CONFIG), 32'h0400_0001, '1, what);
      read_expect(flow_reg(f, REG_FLOW_MAX_RATE), 32'(MAX_RATE_RESET), '1, what);
      read_expect(flow_reg(f, REG_FLOW_CONTROL), 0, '1, what);
      read_expect(flow_reg(f, REG_FLOW_STATUS), 0, '1, what);
    end
    for (int i = 0; i < 3; i++) begin
      int f = i == 0 ? 0 : (i == 1 ? 33 : 63);
      int p = i == 0 ? 0 : (i == 1 ? 2 : 3);
      for (int s = 0; s < 8; s++) begin
        logic [31:0] data;
        if (s == 0) read_state(f, p, REG_STATE_UNSENT, data);
        else read_value(REG_STATE_UNSENT + 12'(4 * s), data);
        expect_true(data == 0, $sformatf("%s: state %03h of flow %0d path %0d reads %08h", what,
                                         REG_STATE_UNSENT + 12'(4 * s), f, p, data));
      end
    end
    write_expect(REG_STATE_SELECT, 0, 0, "STATE_SELECT back to zero");
  endtask

  // Whether a merged value is taken and what it reads back as, for the
  // registers that the strobe walk visits. Flow registers are those of a
  // disabled flow.
  function bit legal(logic [11:0] addr, logic [31:0] value, output logic [31:0] stored);
    longint rate_min = score.get(REG_RATE_MIN);
    longint line = score.get(REG_LINE_RATE);
    stored = value;
    case (addr)
      REG_PERIOD: return value >= 10 && value <= 17;
      REG_ALPHA_SHIFT: return value >= 1 && value <= 10;
      REG_RECOVERY_STEPS: return value >= 1 && value <= 14;
      REG_BYTE_SHIFT: return value >= 6 && value <= 24;
      REG_BURST: begin
        stored = value & 32'hFFFF;
        return stored >= 64;
      end
      REG_HOLD_TICKS: begin
        stored = value & 32'hFF;
        return stored >= 1;
      end
      REG_RATE_MIN: begin
        stored = value & 32'hF_FFFF;
        return stored >= 1 && stored <= line;
      end
      REG_LINE_RATE: begin
        stored = value & 32'hF_FFFF;
        return stored >= rate_min;
      end
      REG_RATE_AI, REG_RATE_HAI: begin
        stored = value & 32'hF_FFFF;
        return 1;
      end
      REG_RATE_INIT: begin
        stored = value & 32'hF_FFFF;
        return stored >= 1;
      end
      REG_IRQ_ENABLE: begin
        stored = value & 32'h7;
        return 1;
      end
      REG_STATE_SELECT: begin
        stored = value & 32'h33F;
        return 1;
      end
      default: begin
        int f = int'((addr - REG_FLOW_BASE) / REG_FLOW_STRIDE);
        if (addr[3:0] == REG_FLOW_CONFIG) begin
          longint paths = longint'(value[2:0]);
          longint mss = longint'(value[29:16]);
          stored = value & 32'h3FFF_0017;
          return paths >= 1 && paths <= 4 && mss >= 64 && mss <= 9216 &&
              longint'(score.flow[f].max_value[19:0]) >= paths * rate_min;
        end
        stored = value & 32'hF_FFFF;
        return longint'(stored) >= longint'(score.flow[f].config_value[2:0]) * rate_min;
      end
    endcase
  endfunction

  // Write a target one byte lane at a time, each write judged on its merged
  // value. Lanes above the first carry zeros where the field's width is not
  // given, since a one there may be out of range or reserved.
  task strobe_walk(logic [11:0] addr, logic [31:0] target, bit narrow = 0);
    logic [31:0] old;
    logic [31:0] stored;
    read_value(addr, old);
    for (int lane = 0; lane < 4; lane++) begin
      logic [3:0] strb = 4'(1 << lane);
      logic [31:0] data = narrow && lane > 0 ? 32'h0 : target;
      logic [31:0] merged = (old & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      bit taken = legal(addr, merged, stored);
      write_expect(addr, data, !taken, $sformatf("lane %0d of %03h", lane, addr), strb);
      if (taken) old = stored;
      read_expect(addr, old, '1, $sformatf("%03h after a write of lane %0d", addr, lane));
    end
  endtask

  // ------------------------------------------------------------------
  // Smoke
  // ------------------------------------------------------------------

  task test_smoke();
    int flows[3] = '{0, 5, 9};
    score.lateness_limit = LATENESS_LIMIT;
    set_param(REG_PERIOD, 10);
    start_flow(0, 1, 0, 1024, 'hFFFFF);
    start_flow(5, 2, 1, 512, 'h20000);
    start_flow(9, 4, 1, 64, 'h40000);
    repeat (30) doorbell(flows[$urandom_range(2)], $urandom_range(6000, 1));
    wait_drained();
    check_rates(0, "smoke");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  task test_registers();
    logic [31:0] data;
    bit slverr, done;
    longint setup;
    logic [11:0] read_only[$] = '{
        REG_ID,
        REG_TIME,
        REG_CNT_DOORBELLS,
        REG_CNT_GRANTED_BYTES,
        REG_CNT_PATHS_DOWN,
        REG_STATE_UNSENT,
        REG_STATE_TOKENS,
        REG_STATE_BYTES,
        flow_reg(0, REG_FLOW_STATUS),
        flow_reg(63, REG_FLOW_STATUS)
    };
    logic [11:0] unmapped[$] = '{
        12'h038,
        12'h03C,
        12'h06C,
        12'h070,
        12'h07C,
        12'h0A4,
        12'h0FC,
        12'h100,
        12'h200,
        12'h3FC,
        12'h800,
        12'hA04,
        12'hFFC
    };
    // Parameters: address, least and greatest value, and whether the bits
    // above the greatest value are reserved
    logic [11:0] params[$] = '{
        REG_PERIOD,
        REG_RATE_MIN,
        REG_LINE_RATE,
        REG_BURST,
        REG_RATE_AI,
        REG_RATE_HAI,
        REG_RATE_INIT,
        REG_ALPHA_SHIFT,
        REG_RECOVERY_STEPS,
        REG_BYTE_SHIFT,
        REG_HOLD_TICKS
    };
    longint lows[$] = '{10, 1, 256, 64, 0, 0, 1, 1, 1, 6, 1};
    longint highs[$] = '{17, 'hFFFFF, 'hFFFFF, 65535, 'hFFFFF, 'hFFFFF, 'hFFFFF, 10, 14, 24, 255};
    logic [31:0] resets[$] = '{
        32'(PERIOD_RESET),
        32'(RATE_MIN_RESET),
        32'(LINE_RATE_RESET),
        32'(BURST_RESET),
        32'(RATE_AI_RESET),
        32'(RATE_HAI_RESET),
        32'(RATE_INIT_RESET),
        32'(ALPHA_SHIFT_RESET),
        32'(RECOVERY_RESET),
        32'(BYTE_SHIFT_RESET),
        32'(HOLD_RESET)
    };

    $display("[%0d] reset values", now());
    check_reset_values("reset value");

    // TIME returns the counter of the setup cycle
    for (int i = 0; i < 4; i++) begin
      cycles($urandom_range(20));
      apb.transfer(0, REG_TIME, '0, 4'h0, data, slverr, done, setup);
      expect_true(!slverr && longint'(data) == setup, $sformatf(
                  "TIME reads %0d, set up in cycle %0d", data, setup));
    end

    // Read-only registers refuse writes and keep their value
    $display("[%0d] read-only registers", now());
    foreach (read_only[i]) write_expect(read_only[i], 32'hFFFF_FFFF, 1, "read-only register");
    read_expect(REG_ID, ID_VALUE, '1, "ID after a refused write");
    read_expect(REG_CNT_DOORBELLS, 0, '1, "CNT_DOORBELLS after a refused write");

    // Unmapped addresses
    $display("[%0d] unmapped addresses", now());
    foreach (unmapped[i]) begin
      read(unmapped[i], data, slverr);
      expect_true(slverr && data == 0, $sformatf("read of unmapped %03h: %08h, PSLVERR %b",
                                                 unmapped[i], data, slverr));
      write_expect(unmapped[i], 32'h1234_5678, 1, "unmapped address");
    end

    // Address bits 1:0 are ignored
    read_expect(12'h001, ID_VALUE, '1, "ID at byte address 1");
    read_expect(12'h403, 32'h0400_0001, '1, "FLOW_CONFIG0 at byte address 403");

    // Ranges of every parameter
    $display("[%0d] parameter ranges", now());
    foreach (params[i]) begin
      string name = $sformatf("parameter %03h", params[i]);
      if (lows[i] > 0) write_expect(params[i], 32'(lows[i] - 1), 1, {name, " below its range"});
      write_expect(params[i], 32'(lows[i]), 0, {name, " at its least value"});
      read_expect(params[i], 32'(lows[i]), '1, name);
      write_expect(params[i], 32'(highs[i]), 0, {name, " at its greatest value"});
      read_expect(params[i], 32'(highs[i]), '1, name);
      if (params[i] inside {REG_PERIOD, REG_ALPHA_SHIFT, REG_RECOVERY_STEPS, REG_BYTE_SHIFT})
        write_expect(params[i], 32'(highs[i] + 1), 1, {name, " above its range"});
      write_expect(params[i], resets[i], 0, {name, " back to reset"});
    end
    write_expect(REG_PERIOD, 0, 1, "PERIOD of zero");
    write_expect(REG_ALPHA_SHIFT, 15, 1, "ALPHA_SHIFT of 15");
    write_expect(REG_RECOVERY_STEPS, 0, 1, "RECOVERY_STEPS of zero");
    write_expect(REG_RECOVERY_STEPS, 15, 1, "RECOVERY_STEPS of 15");
    write_expect(REG_BYTE_SHIFT, 31, 1, "BYTE_SHIFT of 31");

    // RATE_MIN and LINE_RATE bound each other
    write_expect(REG_LINE_RATE, 32'h1000, 0, "LINE_RATE");
    write_expect(REG_RATE_MIN, 32'h1001, 1, "RATE_MIN above LINE_RATE");
    write_expect(REG_RATE_MIN, 32'h1000, 0, "RATE_MIN at LINE_RATE");
    write_expect(REG_LINE_RATE, 32'hFFF, 1, "LINE_RATE below RATE_MIN");
    write_expect(REG_RATE_MIN, 32'(RATE_MIN_RESET), 0, "RATE_MIN back");
    write_expect(REG_LINE_RATE, 32'(LINE_RATE_RESET), 0, "LINE_RATE back");

    // Reserved bits read zero and ignore writes
    $display("[%0d] reserved bits", now());
    write_expect(REG_RATE_AI, 32'hFFF1_2345, 0, "RATE_AI with reserved bits");
    read_expect(REG_RATE_AI, 32'h0001_2345, '1, "RATE_AI reserved bits");
    write_expect(REG_BURST, 32'hABCD_0100, 0, "BURST with reserved bits");
    read_expect(REG_BURST, 32'h0000_0100, '1, "BURST reserved bits");
    write_expect(REG_HOLD_TICKS, 32'hFFFF_FF07, 0, "HOLD_TICKS with reserved bits");
    read_expect(REG_HOLD_TICKS, 32'h7, '1, "HOLD_TICKS reserved bits");
    write_expect(flow_reg(2, REG_FLOW_CONFIG), config_word(3, 1, 2048) | 32'hC000_FFE8, 0,
                 "FLOW_CONFIG2 with reserved bits");
    read_expect(flow_reg(2, REG_FLOW_CONFIG), config_word(3, 1, 2048), '1,
                "FLOW_CONFIG2 reserved bits");
    write_expect(flow_reg(2, REG_FLOW_MAX_RATE), 32'hFFF1_2345, 0, "FLOW_MAX_RATE2 reserved");
    read_expect(flow_reg(2, REG_FLOW_MAX_RATE), 32'h0001_2345, '1, "FLOW_MAX_RATE2 reserved");
    write_expect(flow_reg(2, REG_FLOW_CONTROL), 32'hFFFF_FFFE, 0, "FLOW_CONTROL2 reserved");
    read_expect(flow_reg(2, REG_FLOW_CONTROL), 0, '1, "FLOW_CONTROL2 reserved bits");
    write_expect(REG_STATE_SELECT, 32'hFFFF_FCC0 | 32'h205, 0, "STATE_SELECT reserved");
    read_expect(REG_STATE_SELECT, 32'h205, '1, "STATE_SELECT reserved bits");
    write_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFD, 0, "IRQ_ENABLE reserved");
    read_expect(REG_IRQ_ENABLE, 32'h5, '1, "IRQ_ENABLE reserved bits");
    write_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS clear");
    read_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clearing nothing");

    // Byte strobes merge with the old value before the checks
    $display("[%0d] byte strobes", now());
    write_expect(REG_RATE_AI, 32'h400, 0, "RATE_AI");
    write_expect(REG_RATE_AI, 32'hAABB_CCDD, 0, "RATE_AI byte 0", 4'b0001);
    read_expect(REG_RATE_AI, 32'h0000_04DD, '1, "RATE_AI after byte 0");
    write_expect(REG_RATE_AI, 32'h1122_BB44, 0, "RATE_AI byte 1", 4'b0010);
    read_expect(REG_RATE_AI, 32'h0000_BBDD, '1, "RATE_AI after byte 1");
    write_expect(REG_RATE_AI, 32'h110F_3344, 0, "RATE_AI byte 2", 4'b0100);
    read_expect(REG_RATE_AI, 32'h000F_BBDD, '1, "RATE_AI after byte 2");
    write_expect(REG_RATE_AI, 32'hFF00_0000, 0, "RATE_AI byte 3", 4'b1000);
    read_expect(REG_RATE_AI, 32'h000F_BBDD, '1, "RATE_AI after byte 3");
    write_expect(REG_RATE_AI, 32'h0, 0, "RATE_AI with no strobe", 4'b0000);
    read_expect(REG_RATE_AI, 32'h000F_BBDD, '1, "RATE_AI after no strobe");
    write_expect(REG_RATE_AI, 32'(RATE_AI_RESET), 0, "RATE_AI back");
    write_expect(REG_RATE_MIN, 32'h800, 0, "RATE_MIN");
    write_expect(REG_LINE_RATE, 32'h0, 0, "LINE_RATE byte 2 cleared", 4'b0100);
    read_expect(REG_LINE_RATE, 32'h0000_FFFF, '1, "LINE_RATE after byte 2");
    write_expect(REG_LINE_RATE, 32'h0, 1, "LINE_RATE byte 1 cleared below RATE_MIN", 4'b0010);
    read_expect(REG_LINE_RATE, 32'h0000_FFFF, '1, "LINE_RATE after a refused strobe write");
    write_expect(REG_LINE_RATE, 32'(LINE_RATE_RESET), 0, "LINE_RATE back");
    write_expect(REG_RATE_MIN, 32'(RATE_MIN_RESET), 0, "RATE_MIN back");
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(2, 1, 9216), 0, "FLOW_CONFIG4");
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(0, 0, 600), 0, "FLOW_CONFIG4 MSS",
                 4'b1100);
    read_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(2, 1, 600), '1, "FLOW_CONFIG4 MSS");
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(0, 0, 63), 1, "FLOW_CONFIG4 MSS 63",
                 4'b1100);
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(0, 0, 9217), 1,
                 "FLOW_CONFIG4 MSS 9217", 4'b1100);
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(0, 0, 0), 1, "FLOW_CONFIG4 K = 0",
                 4'b0001);
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(5, 0, 0), 1, "FLOW_CONFIG4 K = 5",
                 4'b0001);
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(7, 0, 64), 1, "FLOW_CONFIG4 K = 7");
    write_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(4, 0, 0), 0, "FLOW_CONFIG4 K = 4",
                 4'b0001);
    read_expect(flow_reg(4, REG_FLOW_CONFIG), config_word(4, 0, 600), '1, "FLOW_CONFIG4 K");
    write_expect(flow_reg(4, REG_FLOW_MAX_RATE), 32'h0001_0000, 0, "FLOW_MAX_RATE4 byte 2",
                 4'b0100);
    read_expect(flow_reg(4, REG_FLOW_MAX_RATE), 32'h0001_FFFF, '1, "FLOW_MAX_RATE4 byte 2");

    // Every lane of every writable register, some lanes refused
    strobe_walk(REG_PERIOD, 32'h0000_000B, 1);
    strobe_walk(REG_ALPHA_SHIFT, 32'h0000_0007, 1);
    strobe_walk(REG_RECOVERY_STEPS, 32'h0000_000D, 1);
    strobe_walk(REG_BYTE_SHIFT, 32'h0000_0015, 1);
    strobe_walk(REG_BURST, 32'hFF5A_0020);
    strobe_walk(REG_BURST, 32'h0000_1234);
    strobe_walk(REG_HOLD_TICKS, 32'hFFFF_FF00);
    strobe_walk(REG_HOLD_TICKS, 32'h1234_56C3);
    strobe_walk(REG_RATE_AI, 32'hA5A5_A5A5);
    strobe_walk(REG_RATE_HAI, 32'h5A5A_5A5A);
    strobe_walk(REG_RATE_INIT, 32'hFF00_0000);
    strobe_walk(REG_RATE_INIT, 32'h0003_0201);
    strobe_walk(REG_LINE_RATE, 32'h0000_0080);
    strobe_walk(REG_RATE_MIN, 32'h0007_3FFF);
    strobe_walk(REG_RATE_MIN, 32'h0000_0100);
    strobe_walk(REG_LINE_RATE, 32'h000F_FFFF);
    strobe_walk(REG_IRQ_ENABLE, 32'hFFFF_FF05);
    strobe_walk(REG_STATE_SELECT, 32'hFFFF_FFFF);
    strobe_walk(flow_reg(5, REG_FLOW_CONFIG), config_word(3, 1, 4000) | 32'hC000_FFE8);
    strobe_walk(flow_reg(5, REG_FLOW_CONFIG), config_word(0, 0, 9300));
    strobe_walk(flow_reg(5, REG_FLOW_MAX_RATE), 32'h00F0_0200);
    strobe_walk(flow_reg(5, REG_FLOW_MAX_RATE), 32'h0000_0100);
    foreach (params[i]) write_expect(params[i], resets[i], 0, "parameter back to reset");
    write_expect(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE back");

    // Parameters that an enabled flow relies on
    $display("[%0d] rules of enabled flows", now());
    start_flow(1, 4, 1, 1024, 'h40000);
    write_expect(REG_PERIOD, 32'(PERIOD_RESET), 1, "PERIOD with a flow enabled");
    write_expect(REG_RATE_MIN, 32'(RATE_MIN_RESET), 1, "RATE_MIN with a flow enabled");
    write_expect(REG_LINE_RATE, 32'h80000, 1, "LINE_RATE with a flow enabled");
    write_expect(REG_BURST, 32'h1000, 1, "BURST with a flow enabled");
    write_expect(REG_RATE_AI, 32'h800, 0, "RATE_AI with a flow enabled");
    write_expect(REG_RATE_HAI, 32'h3000, 0, "RATE_HAI with a flow enabled");
    write_expect(REG_RATE_INIT, 32'h30000, 0, "RATE_INIT with a flow enabled");
    write_expect(REG_ALPHA_SHIFT, 3, 0, "ALPHA_SHIFT with a flow enabled");
    write_expect(REG_RECOVERY_STEPS, 4, 0, "RECOVERY_STEPS with a flow enabled");
    write_expect(REG_BYTE_SHIFT, 12, 0, "BYTE_SHIFT with a flow enabled");
    write_expect(REG_HOLD_TICKS, 2, 0, "HOLD_TICKS with a flow enabled");
    write_expect(flow_reg(1, REG_FLOW_CONFIG), config_word(2, 1, 1024), 1, "FLOW_CONFIG1 enabled");
    write_expect(flow_reg(1, REG_FLOW_MAX_RATE), 32'h30000, 1, "FLOW_MAX_RATE1 enabled");
    write_expect(flow_reg(1, REG_FLOW_CONTROL), 32'h1, 1, "enable of enabled flow 1");
    write_expect(flow_reg(1, REG_FLOW_CONTROL), 32'h0, 1, "FLOW_CONTROL1 byte 1 only", 4'b0010);
    read_expect(flow_reg(1, REG_FLOW_CONTROL), 1, '1, "FLOW_CONTROL1");
    read_expect(flow_reg(1, REG_FLOW_STATUS), 32'h0000_0F01, '1, "FLOW_STATUS1 enabled, idle");
    write_expect(flow_reg(1, REG_FLOW_CONTROL), 32'h0, 0, "disable of flow 1");
    write_expect(flow_reg(1, REG_FLOW_CONTROL), 32'h0, 0, "disable of disabled flow 1");
    wait_not_busy(1);
    write_expect(REG_BURST, 32'h1000, 0, "BURST with every flow disabled");
    write_expect(flow_reg(1, REG_FLOW_CONFIG), config_word(2, 1, 1024), 0, "FLOW_CONFIG1 disabled");

    // A maximum below K x RATE_MIN
    write_expect(flow_reg(2, REG_FLOW_CONFIG), config_word(1, 0, 1024), 0, "FLOW_CONFIG2 K = 1");
    write_expect(flow_reg(2, REG_FLOW_MAX_RATE), 32'h2FF, 0, "FLOW_MAX_RATE2 of 2FF");
    write_expect(flow_reg(2, REG_FLOW_CONFIG), config_word(3, 0, 1024), 1, "FLOW_CONFIG2 K = 3");
    write_expect(flow_reg(2, REG_FLOW_CONFIG), config_word(2, 0, 1024), 0, "FLOW_CONFIG2 K = 2");
    write_expect(flow_reg(2, REG_FLOW_MAX_RATE), 32'h1FF, 1, "FLOW_MAX_RATE2 below 2 x RATE_MIN");
    write_expect(REG_RATE_MIN, 32'h180, 0, "RATE_MIN above half of flow 2's maximum");
    write_expect(flow_reg(2, REG_FLOW_CONTROL), 32'h1, 1, "enable with M below K x RATE_MIN");
    read_expect(flow_reg(2, REG_FLOW_STATUS), 0, '1, "FLOW_STATUS2 after a refused enable");
    write_expect(REG_RATE_MIN, 32'(RATE_MIN_RESET), 0, "RATE_MIN back");
    enable(2);
    disable_flow(2);

    // Interrupt bits, their enables and the level
    $display("[%0d] interrupt", now());
    write_expect(REG_IRQ_ENABLE, 32'h2, 0, "IRQ_ENABLE feedback drops only");
    doorbell(10, 100);
    wait_streams_idle();
    cycles(16);
    read_expect(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS after a doorbell drop");
    expect_true(vif.irq === 1'b0, "irq high with the cause not enabled");
    write_expect(REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE all");
    cycles(2);
    expect_true(vif.irq === 1'b1, "irq low with an enabled cause set");
    write_expect(REG_IRQ_STATUS, 32'h6, 0, "IRQ_STATUS clear of other bits");
    read_expect(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS keeps its bit");
    write_expect(REG_IRQ_STATUS, 32'h1, 0, "IRQ_STATUS clear");
    read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS cleared");
    cycles(2);
    expect_true(vif.irq === 1'b0, "irq high after clearing");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------

  // Start an access, a doorbell and a feedback in cycle 0 and check them
  task first_cycle(int round);
    logic [31:0] data;
    bit slverr, done;
    longint setup;
    int access = round % 5;
    int f = round % 3;
    bit write = access == 1 || access == 3;
    logic [11:0] addr;
    logic [31:0] wdata = 0;
    case (access)
      0: addr = REG_ID;
      1: begin
        addr = REG_IRQ_ENABLE;
        wdata = 32'h3;
      end
      2: addr = flow_reg(f, REG_FLOW_STATUS);
      3: begin
        addr = flow_reg(f, REG_FLOW_CONFIG);
        wdata = config_word(2, 1, 128);
      end
      default: addr = REG_TIME;
    endcase
    doorbell(f, 1000, 0);
    feedback(f, 0, 1, 0);
    release_reset($urandom_range(6, 2));
    apb.transfer(write, addr, wdata, 4'hf, data, slverr, done, setup);
    expect_true(done && setup == 0 && !slverr, $sformatf(
                "access to %03h set up in cycle %0d, PSLVERR %b", addr, setup, slverr));
    expect_true(db.taken_cycle == 0 && fb.taken_cycle == 0, $sformatf(
                "doorbell taken in cycle %0d and feedback in %0d, expected both in cycle 0",
                db.taken_cycle, fb.taken_cycle));
    case (access)
      0: expect_true(data == ID_VALUE, $sformatf("ID in cycle 0 reads %08h", data));
      2: expect_true(data == 0, $sformatf("FLOW_STATUS in cycle 0 reads %08h", data));
      4: expect_true(data == 0, $sformatf("TIME set up in cycle 0 reads %0d", data));
      default: ;
    endcase
    if (write) read_expect(addr, wdata, '1, "write made in cycle 0");
    cycles(16);
    read_expect(REG_CNT_DOORBELL_DROPS, 1, '1, "doorbell of cycle 0 dropped");
    read_expect(REG_CNT_FEEDBACK_DROPS, 1, '1, "feedback of cycle 0 dropped");
    read_expect(REG_IRQ_STATUS, 3, '1, "IRQ_STATUS after the drops of cycle 0");
  endtask

  task test_reset();
    // Reset while idle after programming
    set_param(REG_PERIOD, 11);
    set_param(REG_RATE_AI, 'h777);
    set_param(REG_IRQ_ENABLE, 7);
    start_flow(3, 4, 0, 2000, 'h80000);
    start_flow(7, 2, 1, 64, 'h8000);
    doorbell(3, 5000);
    doorbell(7, 640);
    doorbell(12, 10);
    wait_drained();
    cycles(40);
    $display("[%0d] reset while idle", now());
    pulse_reset(3);
    check_reset_values("after reset");

    // An access, a doorbell and a feedback in cycle 0
    for (int round = 0; round < 5; round++) begin
      $display("[%0d] reset with stimulus in its first cycle, round %0d", now(), round);
      assert_reset();
      first_cycle(round);
    end
    final_check();
  endtask

  // Traffic of several flows with feedback, cut by reset at random points
  task test_reset_traffic();
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] round %0d: traffic before reset", now(), round);
      set_param(REG_PERIOD, 10);
      set_param(REG_HOLD_TICKS, 1);
      for (int f = 0; f < 6; f++)
        start_flow(f * 7, f % 4 + 1, f % 2, 64 << f, 'h20000 + 'h8000 * f);
      sink.mode = round % 3;
      for (int i = 0; i < 60; i++) begin
        doorbell($urandom_range(5) * 7, $urandom_range(20000, 1));
        if (i % 3 == 0) feedback($urandom_range(5) * 7, $urandom_range(3), $urandom_range(3, 1));
      end
      if (round == 3) sink.stall = 1;
      cycles($urandom_range(3000, 300));
      $display("[%0d] reset under traffic, %0d bytes ungranted", now(), score.bytes_left());
      assert_reset();
      sink.stall = 0;
      sink.mode = 0;
      if (round % 2 == 0) begin
        first_cycle(round + 2);
      end else begin
        release_reset(4);
        check_reset_values("after reset under traffic", 0);
      end
      cycles(200);
    end

    // Traffic to the end after the last reset
    for (int f = 0; f < 4; f++) start_flow(f + 20, f + 1, 1, 256, 'h40000);
    for (int i = 0; i < 40; i++) doorbell($urandom_range(23, 20), $urandom_range(3000, 1));
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------

  task test_errors();
    logic [31:0] data;
    set_param(REG_IRQ_ENABLE, 7);
    set_param(REG_PERIOD, 10);
    set_param(REG_HOLD_TICKS, 1);
    set_param(REG_RATE_MIN, 1);

    // Doorbells of zero bytes and for disabled flows
    $display("[%0d] doorbell drops", now());
    start_flow(1, 2, 1, 1500, 'h10000);
    doorbell(1, 0);
    doorbell(2, 500);
    doorbell(63, 'hFFFF_FFFF);
    doorbell(1, 3000);
    wait_drained();
    cycles(20);
    read_expect(REG_CNT_DOORBELL_DROPS, 3, '1, "three doorbells dropped");
    read_expect(REG_IRQ_STATUS, 1, '1, "DOORBELL_DROP set");
    expect_true(vif.irq === 1'b1, "irq low after a doorbell drop");
    write_expect(REG_IRQ_STATUS, 1, 0, "clear DOORBELL_DROP");

    // Overflow of the unsent bytes at application. At one rate unit a grant
    // of 64 bytes takes 2^18 cycles to pay back, so no grant can pass while
    // the doorbells below are applied.
    $display("[%0d] unsent overflow", now());
    start_flow(4, 1, 1, 64, 1);
    doorbell(4, 'hFFFF_FFFF);
    wait_streams_idle();
    while (score.flow[4].grants == 0) cycles(1);
    cycles(20);
    score.flow[4].frozen = 1;
    read_state(4, 0, REG_STATE_UNSENT, data);
    expect_true(data == 32'hFFFF_FFBF, $sformatf("unsent %08h after one grant of 64", data));
    doorbell(4, 65);
    wait_streams_idle();
    cycles(20);
    read_expect(REG_STATE_UNSENT, 32'hFFFF_FFBF, '1, "unsent after an overflowing doorbell");
    read_expect(REG_IRQ_STATUS, 1, '1, "DOORBELL_DROP set by overflow");
    doorbell(4, 64);
    wait_streams_idle();
    cycles(20);
    read_expect(REG_STATE_UNSENT, 32'hFFFF_FFFF, '1, "unsent at its top");
    doorbell(4, 1);
    wait_streams_idle();
    cycles(20);
    read_expect(REG_STATE_UNSENT, 32'hFFFF_FFFF, '1, "unsent after a one-byte overflow");
    read_expect(REG_CNT_DOORBELL_DROPS, 5, '1, "two overflow drops");

    // Overflow drops in the pipeline beside drops at the intake
    for (int i = 0; i < 12; i++) doorbell(i % 2 ? 2 : 4, i + 1);
    wait_streams_idle();
    cycles(120);
    read_expect(REG_CNT_DOORBELL_DROPS, 17, '1, "overflow and intake drops back to back");
    read_expect(REG_STATE_UNSENT, 32'hFFFF_FFFF, '1, "unsent still at its top");
    disable_flow(4);
    wait_not_busy(4);
    write_expect(REG_IRQ_STATUS, 7, 0, "clear IRQ_STATUS");

    // Feedback for a disabled flow, a path at or above K, and kind 0
    $display("[%0d] feedback drops", now());
    feedback(2, 0, 1);
    feedback(1, 2, 1);
    feedback(1, 3, 3);
    feedback(1, 0, 0);
    feedback(1, 1, 2);
    wait_streams_idle();
    cycles(20);
    read_expect(REG_CNT_FEEDBACK_DROPS, 4, '1, "four feedback drops");
    read_expect(REG_CNT_LOSSES, 1, '1, "one LOSS accepted");
    read_expect(REG_IRQ_STATUS, 2, '1, "FEEDBACK_DROP set");
    write_expect(REG_IRQ_STATUS, 2, 0, "clear FEEDBACK_DROP");

    // A time-out sets PATH_DOWN at the tick
    clear_of_tick(1, 40);
    feedback(1, 0, 3);
    wait_streams_idle();
    wait_tick(1);
    read_expect(REG_CNT_PATHS_DOWN, 1, '1, "path taken down");
    read_expect(REG_IRQ_STATUS, 4, '1, "PATH_DOWN set");
    read_expect(flow_reg(1, REG_FLOW_STATUS), 32'h0000_0201, '1, "path 0 of flow 1 down");
    write_expect(REG_IRQ_STATUS, 4, 0, "clear PATH_DOWN");
    wait_tick(1);
    wait_tick(1);
    read_expect(flow_reg(1, REG_FLOW_STATUS), 32'h0000_0301, '1, "path 0 of flow 1 back");

    // A doorbell drop and a feedback drop up to four cycles apart, then one
    // doorbell drop against a clearing write completing 0 to 12 cycles
    // later. The
    // drop's event follows it by a latency that the ports do not show, so
    // the bit must read set up to some offset and clear after it.
    begin
      logic [31:0] status;
      bit set_seen[13];
      int last_set = -1;
      longint x;
      for (int k = -4; k <= 4; k++) begin
        x = now() + 20;
        doorbell(2, 10, x);
        feedback(2, 0, 1, x + k);
        wait_streams_idle();
        cycles(30);
        read_expect(REG_IRQ_STATUS, 3, '1, "both drop bits after drops close together");
        write_expect(REG_IRQ_STATUS, 3, 0, "clear both drop bits");
      end
      for (int d = 0; d <= 12; d++) begin
        bit slverr, done;
        logic [31:0] unused;
        longint setup;
        x = now() + 20;
        doorbell(2, 10, x);
        wait_until(x + d - 1);
        apb.transfer(1, REG_IRQ_STATUS, 32'h1, 4'hf, unused, slverr, done, setup);
        expect_true(setup + 1 == x + d, $sformatf("clearing write completed in cycle %0d, meant %0d",
                                                  setup + 1, x + d));
        cycles(30);
        read_value(REG_IRQ_STATUS, status);
        set_seen[d] = status[0];
        if (status[0]) last_set = d;
        write_expect(REG_IRQ_STATUS, 1, 0, "clear DOORBELL_DROP");
      end
      for (int d = 0; d <= 12; d++)
        expect_true(set_seen[d] == (d <= last_set), $sformatf(
                    "DOORBELL_DROP after a clear %0d cycles after the doorbell reads %b, but %0d cycles left it set",
                    d, set_seen[d], last_set));
      expect_true(last_set >= 0 && last_set < 12, $sformatf(
                  "DOORBELL_DROP set up to a clear %0d cycles after the doorbell", last_set));
      $display("[%0d] DOORBELL_DROP survives a clear completing up to %0d cycles after its doorbell",
               now(), last_set);
    end

    // Doorbells and feedback in every cycle across an enable and a disable
    $display("[%0d] streams across enable and disable", now());
    configure(6, 3, 1, 256, 'h30000);
    for (int i = 0; i < 150; i++) begin
      doorbell(6, $urandom_range(300, 1), now() + i);
      feedback(6, i % 4, i % 4);
    end
    cycles(20);
    enable(6);
    cycles(30);
    disable_flow(6);
    wait_streams_idle();
    wait_not_busy(6);
    $display("[%0d] flow 6: %0d bytes accepted, %0d granted", now(), score.flow[6].accepted,
             score.flow[6].granted);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Rate table
  // ------------------------------------------------------------------

  task test_rate_table();
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_INIT, 'h20000);
    set_param(REG_HOLD_TICKS, 2);
    set_param(REG_ALPHA_SHIFT, 3);
    rates.tracked[3] = 1;
    rates.tracked[8] = 1;
    start_flow(3, 4, 0, 1024, 'hFFFFF);
    start_flow(8, 2, 1, 1024, 'h30000);
    check_rates(3, "enable", 1);
    check_rates(8, "enable", 1);

    // CNP, LOSS, TIMEOUT and nothing on the four paths
    feedback(3, 0, 1);
    feedback(3, 1, 2);
    feedback(3, 2, 3);
    wait_streams_idle();
    ticks(3, 1);
    check_rates(3, "CNP, LOSS, TIMEOUT, quiet", 1);
    read_expect(flow_reg(3, REG_FLOW_STATUS), 32'h0000_0B01, '1, "path 2 of flow 3 down");

    // A second cut with alpha below one, a LOSS beside a CNP, a time-out of
    // a path that is down
    feedback(3, 0, 1);
    feedback(3, 1, 1);
    feedback(3, 1, 2);
    feedback(3, 1, 1);
    feedback(3, 2, 3);
    wait_streams_idle();
    ticks(3, 1);
    check_rates(3, "second cut, LOSS over CNP, hold", 1);

    // Path 2 comes back at RATE_MIN with its old Rt
    ticks(3, 1);
    check_rates(3, "come back", 1);
    read_expect(flow_reg(3, REG_FLOW_STATUS), 32'h0000_0F01, '1, "every path of flow 3 up");
    ticks(3, 3);
    check_rates(3, "quiet steps", 1);

    // Fixed rate: CNP and LOSS counted only, TIMEOUT and hold keep the rates
    feedback(8, 0, 1);
    feedback(8, 1, 2);
    wait_streams_idle();
    ticks(8, 1);
    check_rates(8, "fixed CNP and LOSS", 1);
    feedback(8, 1, 3);
    wait_streams_idle();
    ticks(8, 1);
    check_rates(8, "fixed time-out", 1);
    ticks(8, 2);
    check_rates(8, "fixed come back", 1);
    doorbell(8, 20000);
    wait_drained();
    check_rates(8, "fixed after traffic");
    read_expect(REG_CNT_CUTS, 32'(rates.cuts), '1, "CNT_CUTS");
    read_expect(REG_CNT_PATHS_DOWN, 32'(rates.downs), '1, "CNT_PATHS_DOWN");
    final_check();
  endtask

  // Fast recovery, additive and hyper increase
  task test_increase();
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_INIT, 'h4000);
    set_param(REG_RECOVERY_STEPS, 2);
    set_param(REG_BYTE_SHIFT, 6);
    set_param(REG_RATE_AI, 'h1000);
    set_param(REG_RATE_HAI, 'h5000);
    rates.tracked[2] = 1;
    rates.tracked[11] = 1;
    start_flow(2, 1, 0, 1024, 'hFFFFF);
    start_flow(11, 3, 0, 512, 'hC0000);

    // Without traffic j stays at zero: fast, then additive
    for (int i = 0; i < 4; i++) begin
      ticks(2, 1);
      check_rates(2, $sformatf("idle quiet step %0d", i + 1), 1);
      check_rates(11, $sformatf("idle quiet step %0d", i + 1), 1);
    end

    // A cut starts over. Doorbells keep the path far above 2^BYTE_SHIFT
    // bytes a period, so j climbs with i and hyper increase follows.
    feedback(2, 0, 1);
    wait_streams_idle();
    ticks(2, 1);
    check_rates(2, "cut", 1);
    doorbell(2, 400000);
    cycles(200);
    rates.busy[2][0] = 1;
    for (int i = 0; i < 5; i++) begin
      ticks(2, 1);
      check_rates(2, $sformatf("busy quiet step %0d", i + 1), 1);
    end
    rates.busy[2][0] = 0;
    rates.tracked[2] = 0;
    disable_flow(2);
    for (int i = 0; i < 3; i++) doorbell(11, 100000);
    ticks(11, 4);
    check_rates(11, "three busy paths");
    wait_drained();
    final_check();
  endtask

  // Feedback two cycles before a tick is applied by it, one cycle before
  // by the next
  task test_feedback_timing();
    int offsets[7] = '{-3, -2, -1, 0, 1, -2, -1};
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_INIT, 'h40000);
    set_param(REG_HOLD_TICKS, 1);
    rates.tracked[5] = 1;
    start_flow(5, 1, 0, 1024, 'hFFFFF);
    start_flow(40, 2, 0, 1024, 'hFFFFF);
    foreach (offsets[i]) begin
      longint tau = score.next_tick(5, now() + 40);
      int kind = i >= 5 ? 3 : 1;
      $display("[%0d] %s taken at tick %0d plus %0d", now(), kind_name(kind), tau, offsets[i]);
      feedback(5, 0, kind, tau + offsets[i]);
      feedback(40, i % 2, 2, score.next_tick(40, now() + 40) + offsets[i]);
      wait_until(tau + 4);
      check_rates(5, $sformatf("feedback at tick plus %0d", offsets[i]), 1);
      ticks(5, 1);
      check_rates(5, "following tick", 1);
      check_rates(40, "flow 40");
      if (kind == 3) ticks(5, 2);
    end
    final_check();
  endtask
endclass
