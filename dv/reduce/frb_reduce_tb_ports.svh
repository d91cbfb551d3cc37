// Packets and port agents

class frb_reduce_tb_packet;
  logic [DATA_W-1:0] beat[$];
  bit last[$];
  bit user[$];
  longint valid_at;
  longint taken_at;

  function void add(logic [DATA_W-1:0] data, bit is_last = 0, bit damaged = 0);
    beat.push_back(data);
    last.push_back(is_last);
    user.push_back(damaged);
  endfunction

  function frb_reduce_tb_packet copy();
    frb_reduce_tb_packet twin = new();
    twin.beat = beat;
    twin.last = last;
    twin.user = user;
    return twin;
  endfunction

  function int job();
    return int'(beat[0][HDR_JOB_LSB+:JOB_W]);
  endfunction

  function int slot();
    return int'(beat[0][HDR_SLOT_LSB+:SLOT_W]);
  endfunction

  function int version();
    return int'(beat[0][HDR_VERSION_BIT]);
  endfunction

  function int rank();
    return int'(beat[0][HDR_RANK_LSB+:RANK_W]);
  endfunction

  function int kind();
    return int'(beat[0][HDR_KIND_LSB+:2]);
  endfunction

  function string describe();
    return $sformatf(
        "job %0d slot %0d version %0d rank %0d kind %0d, %0d beats",
        job(),
        slot(),
        version(),
        rank(),
        kind(),
        beat.size()
    );
  endfunction
endclass

// Build a contribution from its header fields and payload
function automatic frb_reduce_tb_packet make_part(int job, int slot, int version, int rank,
                                                  const ref chunk_t payload, input int beats,
                                                  bit noise = 0);
  frb_reduce_tb_packet pkt = new();
  pkt.add(in_header(job, slot, version, rank, noise));
  for (int b = 0; b < beats; b++) pkt.add(payload[b], b == beats - 1);
  return pkt;
endfunction

class frb_reduce_tb_in_driver;
  virtual frb_reduce_tb_if vif;
  frb_reduce_tb_packet queue[$];
  int gap_percent;
  int gap_max;
  bit manual;
  bit busy;
  int packets;
  int beats;
  int aborted;

  function new(virtual frb_reduce_tb_if vif);
    this.vif = vif;
    gap_max  = 3;
  endfunction

  function int queued_beats();
    int total = 0;
    foreach (queue[i]) total += queue[i].beat.size();
    return total;
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  task start();
    vif.in_tvalid <= 1'b0;
    vif.in_tdata  <= '0;
    vif.in_tlast  <= 1'b0;
    vif.in_tuser  <= 1'b0;
    fork
      run();
    join_none
  endtask

  task run();
    frb_reduce_tb_packet pkt;
    forever begin
      if (manual || queue.size() == 0 || vif.rst_n !== 1'b1) begin
        if (!manual) begin
          vif.in_tvalid <= 1'b0;
          vif.in_tlast  <= 1'b0;
          vif.in_tuser  <= 1'b0;
        end
        @(posedge vif.clk);
        continue;
      end
      pkt  = queue.pop_front();
      busy = 1;
      for (int i = 0; i < pkt.beat.size(); i++) begin
        // Random gap
        if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
          vif.in_tvalid <= 1'b0;
          vif.in_tlast  <= 1'b0;
          repeat ($urandom_range(gap_max, 1)) @(posedge vif.clk);
        end

        // Hold the beat until taken
        vif.in_tvalid <= 1'b1;
        vif.in_tdata  <= pkt.beat[i];
        vif.in_tlast  <= pkt.last[i];
        vif.in_tuser  <= pkt.user[i];
        do @(posedge vif.clk); while (vif.rst_n === 1'b1 && vif.in_tready !== 1'b1);
        if (vif.rst_n !== 1'b1) begin
          aborted++;
          break;
        end
        beats++;
      end
      packets++;
      busy = 0;
    end
  endtask
endclass

typedef class frb_reduce_tb_network;

class frb_reduce_tb_out_monitor;
  virtual frb_reduce_tb_if vif;
  frb_reduce_tb_network net;
  frb_reduce_tb_packet received[$];
  frb_reduce_tb_packet current;

  // Ready modes: 0 always, 1 random, 2 bursts of ready and stall
  int mode;
  int ready_percent;
  bit stall;
  int run_left;
  bit run_ready;
  longint valid_at;
  bit valid_noted;
  int packets;
  int stall_cycles;

  function new(virtual frb_reduce_tb_if vif);
    this.vif = vif;
    ready_percent = 60;
    run_ready = 1;
  endfunction

  task start();
    vif.out_tready <= 1'b1;
    fork
      run();
    join_none
  endtask

  function bit next_ready();
    if (stall) return 0;
    case (mode)
      0: return 1;
      1: return $urandom_range(99) < ready_percent;
      default: begin
        if (run_left == 0) begin
          run_ready = !run_ready;
          run_left  = run_ready ? $urandom_range(40, 1) : $urandom_range(60, 1);
        end
        run_left--;
        return run_ready;
      end
    endcase
  endfunction

  task run();
    bit ready;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        current = null;
        valid_noted = 0;
      end else begin
        if (vif.out_tvalid === 1'b1 && current == null && !valid_noted) begin
          valid_at = now();
          valid_noted = 1;
        end
        if (vif.out_tvalid === 1'b1 && vif.out_tready !== 1'b1) stall_cycles++;
        if (vif.out_tvalid === 1'b1 && vif.out_tready === 1'b1) begin
          if (current == null) begin
            current = new();
            current.valid_at = valid_at;
          end
          current.add(vif.out_tdata, vif.out_tlast);
          last_progress = now();
          if (vif.out_tlast === 1'b1) begin
            current.taken_at = now();
            received.push_back(current);
            packets++;
            if (net != null) net.deliver(current);
            current = null;
            valid_noted = 0;
          end
        end
      end
      ready = next_ready();
      vif.out_tready <= ready;
    end
  endtask
endclass

class frb_reduce_tb_apb;
  virtual frb_reduce_tb_if vif;
  bit lock;
  bit back_to_back;
  longint last_end = -1;
  int transfers;
  int refused;

  function new(virtual frb_reduce_tb_if vif);
    this.vif = vif;
  endfunction

  task start();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // One transfer; done is low when reset cut it
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr, output bit done);
    while (lock || vif.rst_n !== 1'b1) @(posedge vif.clk);
    lock = 1;

    // Start the setup phase right after the last access phase when asked to
    if (!back_to_back || last_end != now()) @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (vif.pready !== 1'b1 && vif.rst_n === 1'b1);
    done   = vif.rst_n === 1'b1;
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
    if (slverr) refused++;
    last_progress = now();
    last_end = now();
    lock = 0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit slverr,
             input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit done;
    transfer(1, addr, data, strb, unused, slverr, done);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
    bit done;
    transfer(0, addr, '0, 4'h0, data, slverr, done);
  endtask
endclass
