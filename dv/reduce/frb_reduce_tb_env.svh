// Environment and helpers shared by the tests

class frb_reduce_tb_env;
  virtual frb_reduce_tb_if vif;
  frb_reduce_tb_in_driver in_drv;
  frb_reduce_tb_out_monitor out_mon;
  frb_reduce_tb_apb apb;
  frb_reduce_tb_network net;
  frb_reduce_tb_job agent[JOBS];
  string test_name;
  int errors;
  int checks;
  int min_checks;
  int next_out;

  function new(virtual frb_reduce_tb_if vif);
    this.vif = vif;
    in_drv = new(vif);
    out_mon = new(vif);
    apb = new(vif);
    net = new(in_drv);
    out_mon.net = net;
    for (int j = 0; j < JOBS; j++) agent[j] = new(vif, net, j);
    min_checks = 100;
  endfunction

  function void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s", test_name, message);
    end
  endfunction

  function int total_errors();
    int total = errors + frb_reduce_model_errors();
    for (int j = 0; j < JOBS; j++) total += agent[j].errors;
    return total;
  endfunction

  function int total_checks();
    int total = checks + frb_reduce_model_exact_checks();
    for (int j = 0; j < JOBS; j++) total += agent[j].checks;
    return total;
  endfunction

  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Reset at a random point of a cycle, released on a clock edge
  task pulse_reset(int low_cycles);
    #($urandom_range(CLK_PERIOD - 2, 1));
    vif.rst_n = 1'b0;
    in_drv.queue.delete();
    repeat (low_cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
    next_out = out_mon.received.size();
  endtask

  task start_up();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    frb_reduce_model_init();
    apb.start();
    in_drv.start();
    out_mon.start();
    repeat (8) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
  endtask

  // Register access with the expected answer
  task write_expect(logic [11:0] addr, logic [31:0] data, bit refuse, string what,
                    logic [3:0] strb = 4'hf);
    bit slverr;
    apb.write(addr, data, slverr, strb);
    expect_true(slverr == refuse, $sformatf(
                "%s: write of %08h to %03h %s", what, data, addr, slverr ? "refused" : "taken"));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    read(addr, data);
    expect_true((data & mask) == (value & mask), $sformatf(
                "%s: %03h reads %08h, expected %08h under mask %08h", what, addr, data, value, mask
                ));
  endtask

  task job_status(int job, output logic [31:0] status);
    read(job_reg(job, REG_JOB_STATUS), status);
  endtask

  // Poll until the job's walk has ended
  task wait_clear_done(int job, int limit = 20000);
    logic [31:0] status;
    longint start = now();
    do begin
      job_status(job, status);
      if (now() - start > limit) begin
        expect_true(0, $sformatf("job %0d still CLEARING after %0d cycles", job, limit));
        return;
      end
    end while (status[2]);
  endtask

  task wait_not_busy(int job, int limit = 20000);
    logic [31:0] status;
    longint start = now();
    do begin
      job_status(job, status);
      if (now() - start > limit) begin
        expect_true(0, $sformatf("job %0d still BUSY after %0d cycles", job, limit));
        return;
      end
    end while (status[3]);
  endtask

  // Wait until the model knows that the engine holds nothing
  task wait_quiet(int limit = 50000);
    longint start = now();
    while (!frb_reduce_model_quiet(
        now()
    )) begin
      @(posedge vif.clk);
      if (now() - start > limit) begin
        expect_true(0, $sformatf(
                    "engine not idle after %0d cycles, %0d output packets missing",
                    limit,
                    frb_reduce_model_pending_outputs()
                    ));
        return;
      end
    end
  endtask

  task wait_in_idle();
    while (!in_drv.idle()) @(posedge vif.clk);
  endtask

  // Program, clear and enable a job
  task setup_job(int job, int base, int count, int workers, int beats, int op, int lane);
    write_expect(job_reg(job, REG_JOB_CFG), cfg_word(base, count, workers, beats), 0, "JOB_CFG");
    write_expect(job_reg(job, REG_JOB_OP), op_word(op, lane), 0, "JOB_OP");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h2, 0, "CLEAR");
    wait_clear_done(job);
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "ENABLE");
  endtask

  task setup_agent(frb_reduce_tb_job job);
    $display("[%0d] %s", now(), job.describe());
    setup_job(job.id, job.base, job.count, job.workers, job.beats, job.op, job.lane);
  endtask

  // Send one part straight to the input, past the network
  task send_part(int job, int slot, int version, int rank, const ref chunk_t data, input int beats);
    in_drv.queue.push_back(make_part(job, slot, version, rank, data, beats, 1));
  endtask

  // Take the next output packet, waiting for it
  task next_output(output frb_reduce_tb_packet pkt, input int limit = 5000);
    longint start = now();
    while (out_mon.received.size() <= next_out) begin
      @(posedge vif.clk);
      if (now() - start > limit) begin
        expect_true(0, $sformatf("no output packet within %0d cycles", limit));
        pkt = null;
        return;
      end
    end
    pkt = out_mon.received[next_out];
    next_out++;
  endtask

  // Check the next output packet, field by field and beat by beat
  task expect_output(int kind, int job, int slot, int version, int rank, const ref chunk_t data,
                     input int beats, input string what);
    frb_reduce_tb_packet pkt;
    next_output(pkt);
    if (pkt == null) begin
      expect_true(0, $sformatf("%s: output missing", what));
      return;
    end
    expect_true(pkt.beat[0] === out_header(kind, job, slot, version, rank), $sformatf(
                "%s: header %s, expected kind %0d job %0d slot %0d version %0d rank %0d",
                what,
                pkt.describe(),
                kind,
                job,
                slot,
                version,
                rank
                ));
    expect_true(pkt.beat.size() == beats + 1, $sformatf("%s: %0d beats", what, pkt.beat.size()));
    for (int b = 0; b < beats && b + 1 < pkt.beat.size(); b++) begin
      expect_true(pkt.beat[b+1] === data[b], $sformatf(
                  "%s: beat %0d is %h, expected %h", what, b, pkt.beat[b+1], data[b]));
    end
  endtask

  task expect_no_output(int wait_cycles, string what);
    cycles(wait_cycles);
    expect_true(out_mon.received.size() == next_out, $sformatf(
                "%s: %0d unexpected output packets", what, out_mon.received.size() - next_out));
    next_out = out_mon.received.size();
  endtask

  // Read every register the model knows, once the engine is idle
  task final_check();
    logic [31:0] data;
    wait_quiet();
    expect_true(frb_reduce_model_pending_outputs() == 0, $sformatf(
                "%0d expected output packets never came", frb_reduce_model_pending_outputs()));
    for (int i = 0; i < 6; i++) read(REG_CNT_ACCEPTED + 12'(4 * i), data);
    read(REG_IRQ_STATUS, data);
    read(REG_IRQ_ENABLE, data);
    for (int j = 0; j < JOBS; j++) begin
      read(job_reg(j, REG_JOB_STATUS), data);
      read(job_reg(j, REG_JOB_CTRL), data);
      read(job_reg(j, REG_JOB_CFG), data);
      read(job_reg(j, REG_JOB_OP), data);
    end
    $display(
        "[%0d] counters: accepted %0d, results %0d, resends %0d, duplicates %0d, malformed %0d, disabled %0d",
        now(), frb_reduce_model_counter(0), frb_reduce_model_counter(1), frb_reduce_model_counter(2
        ), frb_reduce_model_counter(3), frb_reduce_model_counter(4), frb_reduce_model_counter(5));
  endtask

  function void report_network();
    $display(
        "network: %0d parts sent, %0d dropped, %0d damaged, %0d duplicated; %0d results delivered, %0d dropped, %0d unclaimed",
        net.sent, net.dropped_in, net.damaged, net.duplicated, net.delivered, net.dropped_out,
        net.unclaimed);
  endfunction
endclass
