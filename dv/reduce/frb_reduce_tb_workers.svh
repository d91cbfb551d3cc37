// Workers of a job and the network between them and the engine

typedef class frb_reduce_tb_job;

class frb_reduce_tb_network;
  frb_reduce_tb_in_driver in_drv;
  frb_reduce_tb_job agent[JOBS];
  int drop_in_percent;
  int drop_out_percent;
  int dup_percent;
  int damage_percent;
  bit header_noise;
  int sent;
  int dropped_in;
  int dropped_out;
  int duplicated;
  int damaged;
  int delivered;
  int unclaimed;

  function new(frb_reduce_tb_in_driver in_drv);
    this.in_drv = in_drv;
  endfunction

  // Spoil a part so that the engine must drop it as malformed
  function frb_reduce_tb_packet spoil(frb_reduce_tb_packet pkt, int how);
    frb_reduce_tb_packet bad = pkt.copy();
    int keep;
    case (how)
      0: bad.user[$urandom_range(bad.beat.size()-1)] = 1;
      1: begin
        keep = $urandom_range(bad.beat.size() - 2);
        while (bad.beat.size() > keep + 1) begin
          void'(bad.beat.pop_back());
          void'(bad.last.pop_back());
          void'(bad.user.pop_back());
        end
        bad.last[keep] = 1;
      end
      default: begin
        bad.last[bad.beat.size()-1] = 0;
        repeat ($urandom_range(3, 1)) bad.add(make_beat($urandom, 0, 2));
        bad.last[bad.beat.size()-1] = 1;
      end
    endcase
    return bad;
  endfunction

  function void send(frb_reduce_tb_packet pkt);
    sent++;
    if ($urandom_range(99) < drop_in_percent) begin
      dropped_in++;
      return;
    end
    if ($urandom_range(99) < damage_percent) begin
      damaged++;
      in_drv.queue.push_back(spoil(pkt, $urandom_range(2)));
      return;
    end
    in_drv.queue.push_back(pkt);
    if ($urandom_range(99) < dup_percent) begin
      duplicated++;
      in_drv.queue.push_back(pkt.copy());
    end
  endfunction

  function void deliver(frb_reduce_tb_packet pkt);
    frb_reduce_tb_job owner = agent[pkt.job()];
    if (owner == null || !owner.running) begin
      unclaimed++;
      return;
    end
    if (pkt.kind() == KIND_RESULT) begin
      for (int r = 0; r < owner.workers; r++) begin
        if ($urandom_range(99) < drop_out_percent) dropped_out++;
        else begin
          delivered++;
          owner.receive(r, pkt);
        end
      end
    end else if ($urandom_range(99) < drop_out_percent) begin
      dropped_out++;
    end else begin
      delivered++;
      owner.receive(pkt.rank(), pkt);
    end
  endfunction
endclass

class frb_reduce_tb_job;
  virtual frb_reduce_tb_if vif;
  frb_reduce_tb_network net;
  string name;
  int id;
  int base;
  int count;
  int workers;
  int beats;
  int op;
  int lane;
  int slots_used;
  int chunks;
  int mode;
  int unsigned key;
  int timeout_base;
  int pace;

  // Per worker and slot, at index rank * slots_used + slot
  int chunk[];
  bit waiting[];
  longint sent_at[];
  longint timeout[];

  logic [DATA_W-1:0] result_cache[int];
  bit sat_cache[int];
  bit running;
  bit abort;
  int finished;
  int completed;
  int resends;
  int stale;
  int errors;
  int checks;
  int saturated_chunks;

  function new(virtual frb_reduce_tb_if vif, frb_reduce_tb_network net, int id);
    this.vif = vif;
    this.net = net;
    this.id = id;
    name = $sformatf("job %0d", id);
    timeout_base = 300;
    pace = 4;
    key = $urandom;
  endfunction

  function void configure(int base, int count, int workers, int beats, int op, int lane,
                          int slots_used, int chunks, int mode);
    this.base = base;
    this.count = count;
    this.workers = workers;
    this.beats = beats;
    this.op = op;
    this.lane = lane;
    this.slots_used = slots_used;
    this.chunks = chunks;
    this.mode = mode;
    key = $urandom;
    result_cache.delete();
    sat_cache.delete();
  endfunction

  function string describe();
    return $sformatf(
        "%s: slots %0d..%0d, N %0d, P %0d, op %0d, lane %0d bits, %0d slots x %0d chunks",
        name,
        base,
        base + count - 1,
        workers,
        beats,
        op,
        lane_width(
            lane
        ),
        slots_used,
        chunks
    );
  endfunction

  function logic [DATA_W-1:0] part_beat(int slot, int chunk_index, int rank, int beat);
    return make_beat(mix32(key ^ mix32(slot * 65536 + chunk_index * 256 + rank * 8 + beat)), mode,
                     lane);
  endfunction

  function void part(int slot, int chunk_index, int rank, output chunk_t data);
    for (int b = 0; b < MAX_BEATS; b++)
    data[b] = b < beats ? part_beat(slot, chunk_index, rank, b) : '0;
  endfunction

  // Exact reduction of every worker's part, in rank order
  function void expected(int slot, int chunk_index, output chunk_t data, output bit sat);
    int index = slot * 100000 + chunk_index;
    if (!sat_cache.exists(index)) begin
      chunk_t acc;
      bit clamped = 0;
      logic [DATA_W-1:0] lanes[$];
      part(slot, chunk_index, 0, acc);
      for (int r = 1; r < workers; r++) begin
        chunk_t other;
        part(slot, chunk_index, r, other);
        for (int b = 0; b < beats; b++) acc[b] = beat_op(op, lane, acc[b], other[b], clamped);
      end
      for (int b = 0; b < MAX_BEATS; b++) result_cache[index*MAX_BEATS+b] = acc[b];
      sat = 0;
      if (op == OP_SUM_SAT) begin
        for (int b = 0; b < beats; b++) begin
          lanes.delete();
          for (int r = 0; r < workers; r++) lanes.push_back(part_beat(slot, chunk_index, r, b));
          sat |= exact_sum_exceeds(lane, lanes);
        end
      end
      sat_cache[index] = sat;
    end
    for (int b = 0; b < MAX_BEATS; b++) data[b] = result_cache[index*MAX_BEATS+b];
    sat = sat_cache[index];
  endfunction

  function void fail(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  function void send_part(int rank, int slot);
    chunk_t data;
    int c = chunk[rank*slots_used+slot];
    part(slot, c, rank, data);
    net.send(make_part(id, slot, c % 2, rank, data, beats, net.header_noise && $urandom_range(1)));
  endfunction

  // A RESULT or RESEND that reached worker rank
  function void receive(int rank, frb_reduce_tb_packet pkt);
    int slot = pkt.slot();
    int index;
    int c;
    chunk_t want;
    bit sat;
    bit current;
    if (slot >= slots_used) begin
      fail(
          $sformatf(
          "worker %0d got a packet for slot %0d that no worker uses: %s", rank, slot, pkt.describe()
          ));
      return;
    end
    index = rank * slots_used + slot;
    c = chunk[index];
    current = waiting[index] && pkt.version() == c % 2;
    checks++;
    if (!current && !(c > 0 && pkt.version() == (c - 1) % 2)) begin
      fail($sformatf("worker %0d at chunk %0d of slot %0d got %s", rank, c, slot, pkt.describe()));
      return;
    end
    if (!current) begin
      stale++;
      c--;
    end

    // Check the whole packet against the exact reduction
    expected(slot, c, want, sat);
    checks++;
    if (pkt.beat.size() != beats + 1) begin
      fail($sformatf("worker %0d: %0d beats in %s", rank, pkt.beat.size(), pkt.describe()));
      return;
    end
    if (pkt.kind() == KIND_RESEND && pkt.rank() != rank)
      fail($sformatf("worker %0d got a RESEND for rank %0d", rank, pkt.rank()));
    if (pkt.kind() == KIND_RESULT && pkt.rank() >= workers)
      fail($sformatf("worker %0d got a RESULT naming rank %0d of %0d", rank, pkt.rank(), workers));
    for (int b = 0; b < beats; b++) begin
      checks++;
      if (pkt.beat[b+1] !== want[b]) begin
        fail($sformatf(
             "worker %0d slot %0d chunk %0d beat %0d: got %h, expected %h",
             rank,
             slot,
             c,
             b,
             pkt.beat[b+1],
             want[b]
             ));
        break;
      end
    end
    if (!current) return;
    if (rank == 0 && sat) saturated_chunks++;
    waiting[index] = 0;
    chunk[index]++;
    completed++;
    last_progress = now();
  endfunction

  task run_worker(int rank);
    while (!abort) begin
      bit all_done = 1;
      for (int slot = 0; slot < slots_used; slot++) begin
        int index = rank * slots_used + slot;
        if (chunk[index] >= chunks) continue;
        all_done = 0;
        if (!waiting[index]) begin
          send_part(rank, slot);
          waiting[index] = 1;
          sent_at[index] = now();
          timeout[index] = timeout_base + $urandom_range(timeout_base) +
              2 * net.in_drv.queued_beats();
        end else if (now() - sent_at[index] > timeout[index]) begin
          send_part(rank, slot);
          resends++;
          sent_at[index] = now();
          timeout[index] = timeout[index] * 2 > 20000 ? 20000 : timeout[index] * 2;
        end
      end
      if (all_done) break;
      repeat ($urandom_range(pace, 1)) @(posedge vif.clk);
    end
    finished++;
  endtask

  // Start every worker at chunk 0 on version 0
  task start();
    chunk   = new[workers * slots_used];
    waiting = new[workers * slots_used];
    sent_at = new[workers * slots_used];
    timeout = new[workers * slots_used];
    foreach (chunk[i]) begin
      chunk[i]   = 0;
      waiting[i] = 0;
    end
    abort = 0;
    finished = 0;
    running = 1;
    net.agent[id] = this;
    for (int r = 0; r < workers; r++) begin
      automatic int rank = r;
      fork
        run_worker(rank);
      join_none
    end
  endtask

  task wait_done();
    wait (finished == workers);
    running = 0;
  endtask

  task stop();
    abort = 1;
    wait (finished == workers);
    running = 0;
  endtask

  function bit done();
    return finished == workers;
  endfunction
endclass
