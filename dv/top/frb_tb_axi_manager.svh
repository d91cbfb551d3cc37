// AXI5 manager agent

class frb_tb_axi_manager;
  virtual frb_tb_axi_if vif;
  string name;
  int port;

  // Backpressure and gaps, in percent
  int aw_gap_pct = 20;
  int w_gap_pct = 20;
  int ar_gap_pct = 20;
  int bready_pct = 80;
  int rready_pct = 80;
  int max_outstanding = 24;
  int aw_hold_pct = 20;

  frb_tb_txn aw_queue[$];
  frb_tb_txn w_queue[$];
  frb_tb_txn ar_queue[$];
  frb_tb_txn rd_list[$];
  frb_tb_txn wr_list[$];
  frb_tb_txn amo_list[$];

  int outstanding;
  int completed;
  int errors;
  int slverr_count;
  int w_ahead_count;
  int burst_count[4];
  int narrow_count;
  frb_tb_txn last_read;

  function new(string name, int port, virtual frb_tb_axi_if vif);
    this.name = name;
    this.port = port;
    this.vif  = vif;
  endfunction

  function void report_error(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  task start();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    fork
      aw_thread();
      w_thread();
      b_thread();
      ar_thread();
      r_thread();
      reset_thread();
    join_none
  endtask

  // Queue a transaction, waiting for room
  task send(frb_tb_txn txn);
    while (outstanding >= max_outstanding || !vif.rst_n) @(posedge vif.clk);
    txn.port = port;
    burst_count[txn.burst]++;
    if (txn.size < 5) narrow_count++;
    outstanding++;
    if (txn.is_write) begin
      txn.handle = frb_model_wr_begin(port, txn.id, txn.addr, txn.len, txn.size, txn.burst,
                                      txn.user, txn.lock, txn.atop);
      foreach (txn.wdata[i]) frb_model_wr_data(txn.handle, i, txn.wdata[i], txn.wstrb[i]);
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endtask

  task wait_idle();
    while (outstanding > 0) @(posedge vif.clk);
  endtask

  function void complete(frb_tb_txn txn);
    txn.done   = 1;
    txn.t_done = now();
    outstanding--;
    completed++;
    last_progress = now();
  endfunction

  // Drop everything in flight, and every valid at once, when reset is asserted
  task reset_thread();
    forever begin
      @(negedge vif.rst_n);
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      rd_list.delete();
      wr_list.delete();
      amo_list.delete();
      last_read   = null;
      outstanding = 0;
    end
  endtask

  task aw_thread();
    frb_tb_txn current;
    int hold;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        vif.awvalid <= 1'b0;
        continue;
      end

      // Take the handshake
      if (current != null && vif.awvalid && vif.awready) begin
        current.t_request = now();
        frb_model_wr_issue(current.handle, now());
        wr_list.push_back(current);
        if (current.needs_r()) amo_list.push_back(current);
        current = null;
        vif.awvalid <= 1'b0;
      end

      // Present the next address, sometimes holding it back so W runs ahead
      if (hold > 0) hold--;
      else if (current == null && aw_queue.size() > 0 && $urandom_range(99) < aw_hold_pct) begin
        hold = $urandom_range(8, 1);
      end
      if (current == null && hold == 0 && aw_queue.size() > 0 && $urandom_range(
              99
          ) >= aw_gap_pct) begin
        current = aw_queue.pop_front();
        vif.awid <= current.id;
        vif.awaddr <= current.addr;
        vif.awlen <= AXI_LEN_W'(current.len);
        vif.awsize <= 3'(current.size);
        vif.awburst <= 2'(current.burst);
        vif.awlock <= current.lock;
        vif.awcache <= 4'b0011;
        vif.awprot <= 3'b000;
        vif.awqos <= 4'b0000;
        vif.awuser <= current.user;
        vif.awatop <= current.atop;
        vif.awvalid <= 1'b1;
      end
    end
  endtask

  task w_thread();
    frb_tb_txn current;
    int beat;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        vif.wvalid <= 1'b0;
        continue;
      end

      // Take the handshake
      if (current != null && vif.wvalid && vif.wready) begin
        if (beat == 0 && current.t_request == 0) w_ahead_count++;
        beat++;
        if (beat > current.len) current = null;
        vif.wvalid <= 1'b0;
      end

      // Present the next beat, in address order, ahead of AW if it comes to that
      if (current == null && w_queue.size() > 0) begin
        current = w_queue.pop_front();
        beat = 0;
      end
      if (current != null && $urandom_range(99) >= w_gap_pct) begin
        vif.wdata  <= current.wdata[beat];
        vif.wstrb  <= current.wstrb[beat];
        vif.wlast  <= beat == current.len;
        vif.wvalid <= 1'b1;
      end
    end
  endtask

  task b_thread();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.bready <= 1'b0;
        continue;
      end
      if (vif.bvalid && vif.bready) take_b(vif.bid, vif.bresp);
      vif.bready <= $urandom_range(99) < bready_pct;
    end
  endtask

  function void take_b(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
    frb_tb_txn txn;
    int index;
    int bad;
    index = -1;
    foreach (wr_list[i]) begin
      if (wr_list[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      report_error($sformatf("B with id %02h and no write outstanding", id));
      return;
    end
    txn = wr_list[index];
    wr_list.delete(index);
    txn.bresp = resp;
    txn.got_b = 1;
    if (resp == RESP_SLVERR) slverr_count++;
    bad = frb_model_wr_resp(txn.handle, int'(resp), now());
    if (bad != 0) begin
      txn.errors += bad;
      report_error($sformatf("BRESP %0d wrong for %s", resp, txn.describe()));
    end
    last_progress = now();
    if (!txn.needs_r() || txn.got_r) complete(txn);
  endfunction

  task ar_thread();
    frb_tb_txn current;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        vif.arvalid <= 1'b0;
        continue;
      end

      // Take the handshake
      if (current != null && vif.arvalid && vif.arready) begin
        current.t_request = now();
        if (!current.unchecked) current.handle = frb_model_rd_begin(
            port,
            current.id,
            current.addr,
            current.len,
            current.size,
            current.burst,
            current.user,
            current.lock,
            now()
        );
        rd_list.push_back(current);
        current = null;
        vif.arvalid <= 1'b0;
      end

      // Present the next address
      if (current == null && ar_queue.size() > 0 && $urandom_range(99) >= ar_gap_pct) begin
        current = ar_queue.pop_front();
        vif.arid <= current.id;
        vif.araddr <= current.addr;
        vif.arlen <= AXI_LEN_W'(current.len);
        vif.arsize <= 3'(current.size);
        vif.arburst <= 2'(current.burst);
        vif.arlock <= current.lock;
        vif.arcache <= 4'b0011;
        vif.arprot <= 3'b000;
        vif.arqos <= 4'b0000;
        vif.aruser <= current.user;
        vif.arvalid <= 1'b1;
      end
    end
  endtask

  task r_thread();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.rready <= 1'b0;
        continue;
      end
      if (vif.rvalid && vif.rready) take_r(vif.rid, vif.rdata, vif.rresp, vif.rlast);
      vif.rready <= $urandom_range(99) < rready_pct;
    end
  endtask

  // Tell whether the next beat of a read falls in the line of its last beat
  function bit inside_visit(frb_tb_txn txn);
    int beat;
    int low;
    int high;
    longint this_line;
    longint next_line;
    beat = txn.rdata.size() - 1;
    if (beat < 0 || beat >= txn.len) return 0;
    if (txn.refused()) return 0;
    this_line = beat_line(txn, beat);
    next_line = beat_line(txn, beat + 1);
    return this_line == next_line;
  endfunction

  function longint beat_line(frb_tb_txn txn, int beat);
    longint bytes;
    longint aligned;
    longint address;
    longint total;
    bytes   = longint'(1) << txn.size;
    aligned = longint'(txn.addr) / bytes * bytes;
    if (txn.burst == 0 || beat == 0) return longint'(txn.addr) / LINE_BYTES;
    address = aligned + longint'(beat) * bytes;
    if (txn.burst == 2) begin
      total = bytes * longint'(txn.len + 1);
      if (address >= longint'(txn.addr) / total * total + total) address -= total;
    end
    return address / LINE_BYTES;
  endfunction

  function void take_r(logic [AXI_ID_W-1:0] id, logic [DATA_W-1:0] data, logic [1:0] resp,
                       logic last);
    frb_tb_txn txn;
    int index;
    int beat;
    int bad;

    // Serve an atomic waiting for its read data first
    index = -1;
    foreach (amo_list[i]) begin
      if (amo_list[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index >= 0) begin
      txn  = amo_list[index];
      beat = txn.rdata.size();
      if (beat == 0) txn.t_first = now();
      txn.rdata.push_back(data);
      txn.rresp.push_back(resp);
      if (resp == RESP_SLVERR) slverr_count++;
      bad = frb_model_amo_rdata(txn.handle, beat, data, int'(resp), int'(last));
      if (bad != 0) begin
        txn.errors += bad;
        report_error($sformatf("atomic read beat %0d wrong for %s", beat, txn.describe()));
      end
      last_progress = now();
      if (last) begin
        amo_list.delete(index);
        txn.got_r = 1;
        if (txn.got_b) complete(txn);
      end
      return;
    end

    index = -1;
    foreach (rd_list[i]) begin
      if (rd_list[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      report_error($sformatf("R with id %02h and no read outstanding", id));
      return;
    end
    txn  = rd_list[index];
    beat = txn.rdata.size();
    if (beat == 0) txn.t_first = now();

    // Switch bursts only at line-visit boundaries
    if (last_read != null && last_read != txn && !last_read.done && inside_visit(last_read)) begin
      report_error($sformatf("R beat of id %02h inside a line visit of %s", id, last_read.describe()
                   ));
    end
    last_read = txn;
    txn.rdata.push_back(data);
    txn.rresp.push_back(resp);
    if (resp == RESP_SLVERR) slverr_count++;
    bad = txn.unchecked ? 0 : frb_model_rd_beat(txn.handle, beat, data, int'(resp), now());
    if (bad != 0) begin
      txn.errors += bad;
      report_error($sformatf("beat %0d wrong for %s", beat, txn.describe()));
    end
    if (last != (beat == txn.len)) begin
      report_error($sformatf("RLAST %0d on beat %0d for %s", last, beat, txn.describe()));
    end
    last_progress = now();
    if (last || beat == txn.len) begin
      rd_list.delete(index);
      if (!txn.unchecked) frb_model_rd_end(txn.handle);
      complete(txn);
    end
  endfunction

endclass
