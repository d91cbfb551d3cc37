// Strobed register writes under traffic

class frb_cc_tb_mutant extends frb_cc_tb_tests;
  localparam logic [31:0] CONFIG_FIELDS = 32'h3FFF_0017;
  localparam logic [31:0] MAX_RATE_FIELDS = 32'h000F_FFFF;

  int spare[$];
  int flow_writes;
  int flow_writes_refused;
  int irq_clears;
  int irq_bits_kept;
  int spare_enables;
  int spare_drops;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  function logic [3:0] random_strobe();
    return $urandom_range(3) == 0 ? 4'hF : 4'($urandom_range(15));
  endfunction

  // Write FLOW_CONFIG or FLOW_MAX_RATE of a disabled flow with random
  // strobes, then read it back against the merged value that was taken
  task strobed_flow_write(int f);
    frb_cc_tb_flow fl = score.flow[f];
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] fields;
    logic [31:0] expected;
    logic [31:0] value;
    logic [3:0] strb = random_strobe();
    bit slverr;

    if ($urandom_range(1)) begin
      addr = flow_reg(f, REG_FLOW_CONFIG);
      data = config_word($urandom_range(4, 1), $urandom_range(1), $urandom_range(MSS_MAX, MSS_MIN));
      fields = CONFIG_FIELDS;
    end else begin
      addr = flow_reg(f, REG_FLOW_MAX_RATE);
      data = 32'($urandom_range('hFFFFF, 'h1000));
      fields = MAX_RATE_FIELDS;
    end
    if ($urandom_range(7) == 0) data = $urandom;

    write(addr, data, slverr, strb);
    flow_writes++;
    if (slverr) flow_writes_refused++;
    expected = (fields == CONFIG_FIELDS ? fl.config_value : fl.max_value) & fields;
    read_value(addr, value);
    expect_true(value == expected, $sformatf(
                "%03h reads %08h after a write of %08h with strobes %b (%s), expected %08h",
                addr, value, data, strb, slverr ? "refused" : "taken", expected));
  endtask

  // Clear random IRQ_STATUS bits with random strobes. A set bit that the
  // write does not clear must still read one right after it.
  task strobed_irq_clear();
    logic [31:0] old_status;
    logic [31:0] new_status;
    logic [31:0] clear;
    logic [31:0] kept;
    logic [3:0] strb = random_strobe();

    read_value(REG_IRQ_STATUS, old_status);
    clear = $urandom_range(3) == 0 ? $urandom : 32'($urandom_range(7));
    write_expect(REG_IRQ_STATUS, clear, 0, "IRQ_STATUS clear", strb);
    read_value(REG_IRQ_STATUS, new_status);
    kept = old_status & ~(clear & strobe_mask(strb)) & 32'h7;
    irq_clears++;
    if (kept != 0) irq_bits_kept++;
    expect_true((new_status & kept) == kept, $sformatf(
                "IRQ_STATUS reads %08h after a write of %08h with strobes %b to %08h", new_status, clear,
                strb, old_status));
  endtask

  // Enable a spare flow with what its registers hold, give it bytes for a
  // while, then disable it again
  task spare_run(int f);
    bit slverr;
    write(flow_reg(f, REG_FLOW_CONTROL), 32'h1, slverr);
    if (!score.flow[f].enabled) return;
    spare_enables++;
    doorbell(f, $urandom_range(4 * score.flow[f].mss, 1));
    cycles($urandom_range(1500, 300));
    disable_flow(f);
    wait_not_busy(f, 20000);
  endtask

  task test_random_strobes();
    int ids[$];
    db.gap_percent = 30;
    fb.gap_percent = 30;
    unsent_cap = 150000;
    for (int f = 0; f < FLOWS; f++) ids.push_back(f);
    ids.shuffle();

    // Set up traffic flows and disabled spare flows
    random_parameters();
    for (int i = 0; i < 8; i++) begin
      active.push_back(ids[i]);
      random_flow(ids[i]);
    end
    for (int i = 8; i < 14; i++) spare.push_back(ids[i]);
    start_background();

    // Mix strobed writes, interrupt clears and dropped doorbells
    for (int step = 0; step < 400; step++) begin
      int f = spare[$urandom_range(spare.size() - 1)];
      cycles($urandom_range(60, 5));
      case ($urandom_range(9))
        0: spare_run(f);
        1, 2: begin
          doorbell(f, $urandom_range(1000, 1));
          spare_drops++;
        end
        3, 4, 5: strobed_irq_clear();
        default: strobed_flow_write(f);
      endcase
      if (step % 100 == 99)
        $display("[%0d] step %0d: %0d flow writes (%0d refused), %0d IRQ clears (%0d keeping a bit), %0d spare enables",
                 now(), step + 1, flow_writes, flow_writes_refused, irq_clears, irq_bits_kept,
                 spare_enables);
    end

    // Drain and check
    stop_background();
    drain_round();
    foreach (active[i]) if (score.flow[active[i]].enabled) disable_flow(active[i]);
    foreach (active[i]) wait_not_busy(active[i], 20000);
    $display("[%0d] strobes: %0d flow writes (%0d refused), %0d IRQ clears (%0d keeping a bit), %0d spare enables, %0d doorbells to spare flows",
             now(), flow_writes, flow_writes_refused, irq_clears, irq_bits_kept, spare_enables,
             spare_drops);
    final_check();
  endtask

  task run(string name);
    case (name)
      "cc_random_strobes": begin
        test_name = name;
        start_up();
        $display("[%0d] %s starts", now(), name);
        min_checks = 1000;
        test_random_strobes();
      end
      default: super.run(name);
    endcase
  endtask
endclass
