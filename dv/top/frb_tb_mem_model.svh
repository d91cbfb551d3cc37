// AXI4 memory behind the cache

class frb_tb_mem_read;
  logic   [MEM_ID_W-1:0] id;
  longint                la;
  longint                due;
  logic   [  DATA_W-1:0] data        [2];
  bit                    error;
  logic   [         1:0] error_beats;
  logic   [         1:0] error_resp;
  int                    beats_sent;
endclass

class frb_tb_mem_write;
  logic   [MEM_ID_W-1:0] id;
  longint                la;
  longint                t_aw;
  longint                due;
  logic   [  DATA_W-1:0] data       [2];
  logic   [  STRB_W-1:0] strb       [2];
  bit                    error;
  logic   [         1:0] error_resp;
  bit                    has_data;
endclass

class frb_tb_mem_model;
  virtual frb_tb_maxi_if vif;

  // Latency in cycles from the request to the response, drawn per burst
  int lat_min = 100;
  int lat_max = 100;

  // Backpressure and gaps, in percent
  int arready_pct = 100;
  int awready_pct = 100;
  int wready_pct = 100;
  int rgap_pct = 0;
  int bgap_pct = 0;
  int interleave_pct = 0;
  int exokay_pct = 0;

  bit rd_err[longint];
  bit wr_err[longint];
  int rd_count[longint];
  int wr_count[longint];
  int reads;
  int writes;
  int rd_err_count;
  int wr_err_count;
  int errors;

  frb_tb_mem_read read_list[$];
  frb_tb_mem_write aw_list[$];
  frb_tb_mem_write b_list[$];
  logic [DATA_W-1:0] w_data[$];
  logic [STRB_W-1:0] w_strb[$];
  logic w_last[$];
  int open_rd_la[longint];
  int open_wr_la[longint];
  longint wr_closed_at[longint];
  bit open_rd_id[int];
  bit open_wr_id[int];

  function new(virtual frb_tb_maxi_if vif);
    this.vif = vif;
  endfunction

  function void report_error(string message);
    errors++;
    $error("memory: %s", message);
  endfunction

  function int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function void set_rd_err(longint la, bit on);
    if (on) rd_err[la] = 1;
    else if (rd_err.exists(la)) rd_err.delete(la);
    frb_model_set_rd_err(la, int'(on));
  endfunction

  function void set_wr_err(longint la, bit on);
    if (on) wr_err[la] = 1;
    else if (wr_err.exists(la)) wr_err.delete(la);
  endfunction

  function void clear_errors();
    foreach (rd_err[la]) frb_model_set_rd_err(la, 0);
    rd_err.delete();
    wr_err.delete();
  endfunction

  function int reads_of(longint la);
    return rd_count.exists(la) ? rd_count[la] : 0;
  endfunction

  function int writes_of(longint la);
    return wr_count.exists(la) ? wr_count[la] : 0;
  endfunction

  function bit idle();
    return read_list.size() == 0 && aw_list.size() == 0 && b_list.size() == 0;
  endfunction

  task start();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
    fork
      ar_thread();
      aw_thread();
      w_thread();
      r_thread();
      b_thread();
      reset_thread();
    join_none
  endtask

  // Memory is reset with the block: requests in flight are dropped
  task reset_thread();
    forever begin
      @(negedge vif.rst_n);
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.bvalid  <= 1'b0;
      read_list.delete();
      aw_list.delete();
      b_list.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      open_rd_la.delete();
      open_wr_la.delete();
      open_rd_id.delete();
      open_wr_id.delete();
    end
  endtask

  task ar_thread();
    frb_tb_mem_read read;
    longint la;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.arready <= 1'b0;
        continue;
      end
      if (vif.arvalid && vif.arready) begin
        la = longint'(vif.araddr >> LINE_OFF_W);
        if (vif.araddr[LINE_OFF_W-1:0] != 0 || vif.arlen != 1 || vif.arsize != 3'd5 ||
            vif.arburst != BURST_INCR) begin
          report_error($sformatf(
                       "read %010h len %0d size %0d burst %0d is not one line",
                       vif.araddr,
                       vif.arlen,
                       vif.arsize,
                       vif.arburst
                       ));
        end
        if (vif.arcache != 4'b0011 || vif.arprot != 3'b000) begin
          report_error($sformatf(
                       "read %010h with ARCACHE %b ARPROT %b", vif.araddr, vif.arcache, vif.arprot
                       ));
        end
        if (vif.arid[MEM_ID_W-1-:SLICE_W] != slice_of(LA_W'(la))) begin
          report_error(
              $sformatf(
              "read of line %09h in slice %0d carries ARID %02h", la, slice_of(LA_W'(la)), vif.arid
              ));
        end
        if (open_rd_id.exists(int'(vif.arid))) begin
          report_error($sformatf("read id %02h reused before its data", vif.arid));
        end
        if (open_rd_la.exists(la)) begin
          report_error($sformatf("second read of line %09h while one is in flight", la));
        end
        if (open_wr_la.exists(la) || wr_closed_at.exists(la) && wr_closed_at[la] == now()) begin
          report_error($sformatf("read of line %09h while its write-back is in flight", la));
        end

        // Take the data now, so a read that passes a write sees the old line
        read = new();
        read.id = vif.arid;
        read.la = la;
        read.due = now() + latency();
        read.error = rd_err.exists(la);
        read.error_beats = 2'($urandom_range(3, 1));
        read.error_resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
        frb_model_mem_read(la, 0, read.data[0]);
        frb_model_mem_read(la, 1, read.data[1]);
        read_list.push_back(read);
        open_rd_la[la] = 1;
        open_rd_id[int'(vif.arid)] = 1;
        rd_count[la] = reads_of(la) + 1;
        reads++;
      end
      vif.arready <= $urandom_range(99) < arready_pct;
    end
  endtask

  task r_thread();
    frb_tb_mem_read current;
    int beat;
    int index;
    bit valid;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        valid   = 0;
        vif.rvalid <= 1'b0;
        continue;
      end

      // Take the handshake
      if (current != null && valid && vif.rready) begin
        beat++;
        current.beats_sent = beat;
        valid = 0;
        vif.rvalid <= 1'b0;
        if (beat == HALVES) begin
          open_rd_la.delete(current.la);
          open_rd_id.delete(int'(current.id));
          if (current.error) rd_err_count++;
          current = null;
        end
      end

      // Pick any due read, oldest first within an ID, and sometimes switch between bursts
      if (current != null && !valid && beat < HALVES && interleave_pct > 0 && $urandom_range(
              99
          ) < interleave_pct) begin
        read_list.push_front(current);
        current = null;
      end
      if (current == null) begin
        index = -1;
        foreach (read_list[i]) begin
          bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (read_list[j].id == read_list[i].id) older_same_id = 1;
          if (read_list[i].due <= now() && !older_same_id) begin
            index = i;
            if ($urandom_range(1) == 0) break;
          end
        end
        if (index >= 0) begin
          current = read_list[index];
          read_list.delete(index);
          beat = current.beats_sent;
        end
      end

      // Present the beat
      if (current != null && !valid && $urandom_range(99) >= rgap_pct) begin
        valid = 1;
        vif.rid   <= current.id;
        vif.rdata <= current.error ? '0 : current.data[beat];
        if (current.error && current.error_beats[beat]) vif.rresp <= current.error_resp;
        else vif.rresp <= $urandom_range(99) < exokay_pct ? RESP_EXOKAY : RESP_OKAY;
        vif.rlast  <= beat == HALVES - 1;
        vif.rvalid <= 1'b1;
      end
    end
  endtask

  task aw_thread();
    frb_tb_mem_write write;
    longint la;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.awready <= 1'b0;
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        la = longint'(vif.awaddr >> LINE_OFF_W);
        if (vif.awaddr[LINE_OFF_W-1:0] != 0 || vif.awlen != 1 || vif.awsize != 3'd5 ||
            vif.awburst != BURST_INCR) begin
          report_error($sformatf(
                       "write %010h len %0d size %0d burst %0d is not one line",
                       vif.awaddr,
                       vif.awlen,
                       vif.awsize,
                       vif.awburst
                       ));
        end
        if (vif.awcache != 4'b0011 || vif.awprot != 3'b000) begin
          report_error($sformatf(
                       "write %010h with AWCACHE %b AWPROT %b", vif.awaddr, vif.awcache, vif.awprot
                       ));
        end
        if (vif.awid[MEM_ID_W-1] != 1'b0 || vif.awid[MEM_ID_W-2-:SLICE_W] != slice_of(
                LA_W'(la)
            )) begin
          report_error(
              $sformatf(
              "write of line %09h in slice %0d carries AWID %02h", la, slice_of(LA_W'(la)), vif.awid
              ));
        end
        if (open_wr_id.exists(int'(vif.awid))) begin
          report_error($sformatf("write id %02h reused before its response", vif.awid));
        end
        if (open_wr_la.exists(la) || wr_closed_at.exists(la) && wr_closed_at[la] == now()) begin
          report_error($sformatf("second write of line %09h while one is in flight", la));
        end
        write = new();
        write.id = vif.awid;
        write.la = la;
        write.t_aw = now();
        write.error = wr_err.exists(la);
        write.error_resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
        aw_list.push_back(write);
        open_wr_la[la] = 1;
        open_wr_id[int'(vif.awid)] = 1;
        wr_count[la] = writes_of(la) + 1;
        writes++;
      end
      vif.awready <= $urandom_range(99) < awready_pct;
    end
  endtask

  task w_thread();
    frb_tb_mem_write write;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.wready <= 1'b0;
        continue;
      end
      if (vif.wvalid && vif.wready) begin
        if (aw_list.size() * HALVES <= w_data.size()) begin
          report_error("W beat ahead of its AW");
        end
        if (vif.wstrb != '1) report_error($sformatf("W beat with WSTRB %08h", vif.wstrb));
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_last.push_back(vif.wlast);
      end

      // Match beats to addresses in order
      while (aw_list.size() > 0 && w_data.size() >= HALVES) begin
        write = aw_list.pop_front();
        for (int half = 0; half < HALVES; half++) begin
          write.data[half] = w_data.pop_front();
          write.strb[half] = w_strb.pop_front();
          if (w_last.pop_front() != (half == HALVES - 1)) begin
            report_error($sformatf(
                         "WLAST wrong on beat %0d of the write of line %09h", half, write.la));
          end
        end
        write.has_data = 1;
        write.due = now() + latency();
        b_list.push_back(write);
      end
      vif.wready <= $urandom_range(99) < wready_pct;
    end
  endtask

  task b_thread();
    frb_tb_mem_write current;
    int index;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
        vif.bvalid <= 1'b0;
        continue;
      end

      // Take the handshake: write memory, or lose the line on an error
      if (current != null && vif.bvalid && vif.bready) begin
        if (current.error) begin
          frb_model_wb_lost(current.la, current.t_aw, now());
          wr_err_count++;
        end else begin
          for (int half = 0; half < HALVES; half++) begin
            frb_model_mem_write(current.la, half, current.data[half], current.strb[half]);
          end
        end
        open_wr_la.delete(current.la);
        open_wr_id.delete(int'(current.id));
        wr_closed_at[current.la] = now();
        current = null;
        vif.bvalid <= 1'b0;
      end

      // Pick any due response, oldest first within an ID
      if (current == null) begin
        index = -1;
        foreach (b_list[i]) begin
          bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (b_list[j].id == b_list[i].id) older_same_id = 1;
          if (b_list[i].due <= now() && !older_same_id) begin
            index = i;
            break;
          end
        end
        if (index >= 0 && $urandom_range(99) >= bgap_pct) begin
          current = b_list[index];
          b_list.delete(index);
          vif.bid <= current.id;
          if (current.error) vif.bresp <= current.error_resp;
          else vif.bresp <= $urandom_range(99) < exokay_pct ? RESP_EXOKAY : RESP_OKAY;
          vif.bvalid <= 1'b1;
        end
      end
    end
  endtask

endclass
