// Stream drivers, grant sink and APB manager

typedef struct {
  logic [63:0] data;
  longint at;
} frb_cc_tb_item_t;

class frb_cc_tb_stream_driver;
  virtual frb_cc_tb_if vif;
  bit feedback;
  frb_cc_tb_item_t queue[$];
  int gap_percent;
  int gap_max;
  int sent;
  int aborted;
  int stall_cycles;
  longint taken_cycle = -1;
  bit presenting;
  int gap_left;

  function new(virtual frb_cc_tb_if vif, bit feedback);
    this.vif = vif;
    this.feedback = feedback;
    gap_max = 4;
  endfunction

  function bit idle();
    return queue.size() == 0 && !presenting;
  endfunction

  function void push(logic [63:0] data, longint at = -1);
    frb_cc_tb_item_t item;
    item.data = data;
    item.at = at;
    queue.push_back(item);
  endfunction

  function void flush();
    queue.delete();
  endfunction

  function void drive(bit valid, logic [63:0] data);
    if (feedback) begin
      vif.fb_tvalid = valid;
      if (valid) vif.fb_tdata = data[FB_W-1:0];
    end else begin
      vif.db_tvalid = valid;
      if (valid) vif.db_tdata = data;
    end
  endfunction

  function bit handshake();
    if (feedback) return vif.fb_tvalid === 1'b1 && vif.fb_tready === 1'b1;
    return vif.db_tvalid === 1'b1 && vif.db_tready === 1'b1;
  endfunction

  task start();
    drive(0, '0);
    if (feedback) vif.fb_tdata = '0;
    else vif.db_tdata = '0;
    fork
      run();
    join_none
  endtask

  // Sample the handshake at the rising edge and drive at the falling one.
  // A reset pulse may fall between two falling edges, so the rising edge
  // decides whether it cut the transfer.
  task run();
    bit taken;
    bit cut;
    forever begin
      @(posedge vif.clk);
      taken = vif.rst_n === 1'b1 && handshake();
      cut = vif.rst_n !== 1'b1;
      if (presenting && !taken && !cut) stall_cycles++;
      @(negedge vif.clk);
      if (cut && presenting) begin
        aborted++;
        presenting = 0;
        gap_left = 0;
      end
      if (vif.rst_n !== 1'b1) begin
        presenting = 0;
        gap_left = 0;
        drive(0, '0);
        continue;
      end
      if (presenting && taken) begin
        presenting = 0;
        sent++;
        taken_cycle = now() - 1;
        if (gap_percent > 0 && $urandom_range(99) < gap_percent)
          gap_left = $urandom_range(gap_max, 1);
      end
      if (presenting) continue;
      if (gap_left > 0) begin
        gap_left--;
        drive(0, '0);
      end else if (queue.size() > 0 && queue[0].at <= now()) begin
        frb_cc_tb_item_t item = queue.pop_front();
        drive(1, item.data);
        presenting = 1;
      end else begin
        drive(0, '0);
      end
    end
  endtask
endclass

class frb_cc_tb_grant_sink;
  virtual frb_cc_tb_if vif;

  // Ready modes: 0 always, 1 random, 2 bursts of ready and stall
  int mode;
  int ready_percent;
  bit stall;
  int run_left;
  bit run_ready;

  function new(virtual frb_cc_tb_if vif);
    this.vif = vif;
    ready_percent = 50;
    run_ready = 1;
  endfunction

  function bit next_ready();
    if (stall) return 0;
    case (mode)
      0: return 1;
      1: return $urandom_range(99) < ready_percent;
      default: begin
        if (run_left == 0) begin
          run_ready = !run_ready;
          run_left  = run_ready ? $urandom_range(30, 1) : $urandom_range(80, 1);
        end
        run_left--;
        return run_ready;
      end
    endcase
  endfunction

  task start();
    vif.gr_tready = 1'b1;
    fork
      forever begin
        @(negedge vif.clk);
        vif.gr_tready = next_ready();
      end
    join_none
  endtask
endclass

class frb_cc_tb_apb;
  virtual frb_cc_tb_if vif;
  bit lock;
  int transfers;
  int refused;
  int errors;
  int checks;
  int longest_wait;
  bit last_done;

  function new(virtual frb_cc_tb_if vif);
    this.vif = vif;
  endfunction

  task start();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endtask

  function void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("apb: %s", message);
    end
  endfunction

  // Accesses that pass through the event pipeline may take wait states
  function bit piped(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    logic [11:0] word = {addr[11:2], 2'b00};
    if (word >= REG_STATE_SELECT && word <= REG_STATE_BYTES) return 1;
    if (word >= REG_FLOW_BASE && word < REG_FLOW_BASE + 12'(FLOWS * REG_FLOW_STRIDE)) begin
      if (write && word[3:0] == REG_FLOW_CONTROL && strb[0] && !wdata[0]) return 0;
      return 1;
    end
    return 0;
  endfunction

  // One transfer, started at the falling edge the caller stands on; done
  // is low when reset cut it
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr, output bit done,
                output longint setup);
    int waits;
    longint limit;
    while (lock || vif.rst_n !== 1'b1) @(negedge vif.clk);
    lock = 1;

    // Setup phase
    setup = now();
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;

    // Access phase until apb_pready
    waits = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.pready === 1'b1) break;
      waits++;
    end
    done   = vif.rst_n === 1'b1;
    rdata  = vif.prdata;
    slverr = vif.pslverr === 1'b1;
    @(negedge vif.clk);
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.pstrb   = 4'h0;

    // Wait states within the bounds of the access kind
    if (done) begin
      if (waits > longest_wait) longest_wait = waits;
      if (piped(write, addr, wdata, strb)) begin
        limit = max2(setup, CLEAR_CYCLES) + PIPE_WAIT_MAX;
        expect_true(setup + 1 + waits <= limit, $sformatf(
                    "%s of %03h set up in cycle %0d completed in cycle %0d, after %0d",
                    write ? "write" : "read", addr, setup, setup + 1 + waits, limit));
      end else begin
        expect_true(waits == 0, $sformatf("%s of %03h took %0d wait states, expected none",
                                          write ? "write" : "read", addr, waits));
      end
    end
    last_done = done;
    transfers++;
    if (slverr) refused++;
    last_progress = now();
    lock = 0;
  endtask
endclass
