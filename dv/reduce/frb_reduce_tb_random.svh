// Random tests and the test list

class frb_reduce_tb_tests extends frb_reduce_tb_rules;
  bit background_stop;
  int background_running;
  int active[$];
  int pauses;
  int noise_packets;
  int noise_accesses;

  function new(virtual frb_reduce_tb_if vif);
    super.new(vif);
  endfunction

  // Draw two to four jobs on ranges apart from each other
  function void pick_jobs();
    int ids[$] = '{0, 1, 2, 3, 4, 5, 6};
    int jobs = $urandom_range(4, 2);
    int region = SLOTS / jobs;
    ids.shuffle();
    active.delete();
    for (int i = 0; i < jobs; i++) begin
      int count = $urandom_range(region > 32 ? 32 : region, 1);
      int base = i * region + $urandom_range(region - count);
      int workers = $urandom_range(99) < 20 ? $urandom_range(31, 17) : $urandom_range(16, 1);
      int beats = $urandom_range(MAX_BEATS, 1);
      int slots_used = $urandom_range(count < 4 ? count : 4, 1);
      frb_reduce_tb_job job = agent[ids[i]];
      job.configure(base, count, workers, beats, $urandom_range(5), $urandom_range(2), slots_used,
                    $urandom_range(6, 3), $urandom_range(3));
      job.timeout_base = 200 + 20 * workers + 20 * beats;
      job.pace = $urandom_range(8, 1);
      active.push_back(ids[i]);
    end
  endfunction

  task setup_random(int job);
    frb_reduce_tb_job a = agent[job];
    $display("[%0d] %s", now(), a.describe());
    write_expect(job_reg(job, REG_JOB_CFG), cfg_word(a.base, a.count, a.workers, a.beats), 0,
                 "JOB_CFG");
    write_expect(job_reg(job, REG_JOB_OP), op_word(a.op, a.lane), 0, "JOB_OP");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 1, "enable of an unclean job");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h2, 0, "CLEAR");
    wait_clear_done(job);
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "enable");
  endtask

  // Pause a job and resume it while its workers keep sending
  task pause_process();
    while (!background_stop) begin
      int job;
      cycles($urandom_range(4000, 1500));
      if (background_stop) break;
      job = active[$urandom_range(active.size()-1)];
      if (agent[job].done()) continue;
      write_expect(job_reg(job, REG_JOB_CTRL), 32'h0, 0, "pause");
      cycles($urandom_range(1200, 100));
      write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "resume");
      pauses++;
    end
    background_running--;
  endtask

  // Packets that the engine must drop
  task noise_process();
    while (!background_stop) begin
      frb_reduce_tb_packet pkt = new();
      int job = active[$urandom_range(active.size()-1)];
      int beats = agent[job].beats;
      int length;
      cycles($urandom_range(900, 200));
      case ($urandom_range(
          3
      ))
        0: begin
          length = $urandom_range(12, 1);
          pkt.add(in_header(7, $urandom, 1'($urandom), $urandom, 1), length == 1, 1'($urandom));
          for (int i = 1; i < length; i++)
          pkt.add(make_beat($urandom, 0, 2), i == length - 1, $urandom_range(9) == 0);
        end
        1: begin
          pkt.add(in_header(job, 63, 1'($urandom), $urandom_range(31), 1));
          for (int i = 0; i < beats; i++) pkt.add(make_beat($urandom, 0, 2), i == beats - 1);
        end
        2: begin
          int bad = $urandom_range(beats);
          pkt.add(in_header(job, 0, 1'($urandom), 0, 1), 0, bad == 0);
          for (int i = 1; i <= beats; i++) pkt.add(make_beat($urandom, 0, 2), i == beats, i == bad);
        end
        default: pkt.add(in_header(job, 0, 0, 0, 1), 1);
      endcase
      in_drv.queue.push_back(pkt);
      noise_packets++;
    end
    background_running--;
  endtask

  // Reads of any register and writes that must be refused
  task apb_noise_process();
    logic [11:0] reads[$] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00c,
        12'h010,
        12'h014,
        12'h018,
        12'h01c,
        12'h020,
        12'h024,
        12'h028,
        12'h200
    };
    while (!background_stop) begin
      logic [31:0] data;
      int job = $urandom_range(JOBS - 1);
      cycles($urandom_range(300, 50));
      noise_accesses++;
      case ($urandom_range(
          7
      ))
        0: read(reads[$urandom_range(reads.size()-1)], data);
        1, 2: read(job_reg(job, 4'($urandom_range(3) * 4)), data);
        3: write_expect(12'($urandom_range(5) * 4 + 12'h10), $urandom, 1, "counter write");
        4:
        write_expect(job_reg(job, REG_JOB_CFG), cfg_word($urandom_range(63), 0, 1, 1), 1,
                     "JOB_CFG with COUNT 0");
        5:
        write_expect(job_reg(job, REG_JOB_OP), op_word($urandom_range(7, 6), 0), 1,
                     "JOB_OP out of range");
        6: write_expect(job_reg(job, REG_JOB_CTRL), 32'h3, 1, "ENABLE and CLEAR");
        default: write_expect(REG_IRQ_STATUS, $urandom_range(7), 0, "IRQ_STATUS clear");
      endcase
    end
    background_running--;
  endtask

  task start_background();
    background_stop = 0;
    background_running = 3;
    fork
      pause_process();
      noise_process();
      apb_noise_process();
    join_none
  endtask

  task stop_background();
    background_stop = 1;
    wait (background_running == 0);
  endtask

  function bit all_done();
    foreach (active[i]) if (!agent[active[i]].done()) return 0;
    return 1;
  endfunction

  task test_random();
    int reset_round = $urandom_range(2);
    net.header_noise = 1;
    write_expect(REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
    for (int round = 0; round < 3; round++) begin
      pick_jobs();
      net.drop_in_percent = $urandom_range(10);
      net.drop_out_percent = $urandom_range(10);
      net.dup_percent = $urandom_range(5);
      net.damage_percent = $urandom_range(5);
      out_mon.mode = $urandom_range(2);
      out_mon.ready_percent = $urandom_range(90, 40);
      in_drv.gap_percent = $urandom_range(30);
      $display(
          "[%0d] round %0d: drops in %0d%% out %0d%%, duplicates %0d%%, damage %0d%%, ready mode %0d, gaps %0d%%",
          now(), round, net.drop_in_percent, net.drop_out_percent, net.dup_percent,
          net.damage_percent, out_mon.mode, in_drv.gap_percent);
      foreach (active[i]) setup_random(active[i]);
      foreach (active[i]) agent[active[i]].start();
      start_background();

      // Reset under traffic, then start the round again
      if (round == reset_round) begin
        int delay = $urandom_range(6000, 1000);
        for (int i = 0; i < delay && !all_done(); i++) @(posedge vif.clk);
        stop_background();

        // Let results pile up behind a stalled output, then cut them off
        out_mon.stall = 1;
        cycles($urandom_range(800, 300));
        foreach (active[i]) agent[active[i]].abort = 1;
        foreach (active[i]) agent[active[i]].stop();
        $display(
            "[%0d] round %0d: reset under traffic, %0d output packets expected and not yet seen",
            now(), round, frb_reduce_model_pending_outputs());
        pulse_reset($urandom_range(10, 2));
        out_mon.stall = 0;
        write_expect(REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
        foreach (active[i]) begin
          agent[active[i]].key = $urandom;
          agent[active[i]].result_cache.delete();
          agent[active[i]].sat_cache.delete();
          setup_random(active[i]);
        end
        foreach (active[i]) agent[active[i]].start();
        start_background();
      end

      foreach (active[i]) agent[active[i]].wait_done();
      stop_background();
      wait_in_idle();
      foreach (active[i]) begin
        $display("[%0d] %s: %0d chunks, %0d resends, %0d stale results", now(),
                 agent[active[i]].name, agent[active[i]].completed, agent[active[i]].resends,
                 agent[active[i]].stale);
        write_expect(job_reg(active[i], REG_JOB_CTRL), 32'h0, 0, "disable at the end of the round");
      end
      wait_quiet();
      report_network();
    end
    $display(
        "background: %0d pauses, %0d noise packets, %0d register accesses, %0d output stall cycles",
        pauses, noise_packets, noise_accesses, out_mon.stall_cycles);
    final_check();
  endtask

  task run(string name);
    test_name = name;
    start_up();
    $display("[%0d] %s: start", now(), name);
    if (name == "reduce_random") min_checks = 20000;
    else if (name == "reduce_perf_n1" || name == "reduce_perf_n32") min_checks = 5000;
    else min_checks = 300;
    case (name)
      "reduce_smoke": test_smoke();
      "reduce_n1": test_workers(1);
      "reduce_n32": test_workers(32);
      "reduce_ops": test_ops();
      "reduce_r1_stale_resend": test_r1();
      "reduce_r2_busy_overlap": test_r2();
      "reduce_r3_pause_clear": test_r3();
      "reduce_r4_sat_orders": test_r4();
      "reduce_malformed": test_malformed();
      "reduce_registers": test_registers();
      "reduce_reset": test_reset();
      "reduce_perf_n1": test_perf_n1();
      "reduce_perf_n32": test_perf_n32();
      "reduce_latency": test_latency();
      "reduce_clean_overlap": test_clean_overlap();
      "reduce_unordered_restart": test_unordered_restart();
      "reduce_walk_order": test_walk_order();
      "reduce_walk_beside_traffic": test_walk_beside_traffic();
      "reduce_backlog_drain": test_backlog_drain();
      "reduce_random": test_random();
      default: expect_true(0, $sformatf("no test named %s", name));
    endcase
  endtask
endclass
