// Slice testbench reference and memory model

package frb_tb_slice_pkg;
  import frb_pkg::*;

  typedef logic [LA_W-1:0] la_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_STRB_W-1:0] line_strb_t;

  // Lines with this address bit set may fail their fills and write-backs
  localparam int ERR_LA_BIT = 30;

  // Line values and strobes. Static methods keep the simulator from copying
  // these loops into every caller.
  class frb_tb_data;
    static function logic [31:0] mix32(input la_t la, input int word);
      logic [31:0] x;
      x = la[31:0] ^ {la[LA_W-1:32], 30'd0} ^ (32'h9e37_79b9 * (word + 1));
      x = x ^ (x >> 16);
      x = x * 32'h85eb_ca6b;
      x = x ^ (x >> 13);
      x = x * 32'hc2b2_ae35;
      x = x ^ (x >> 16);
      return x;
    endfunction

    static function line_t init_line(input la_t la);
      line_t value;
      for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = mix32(la, word);
      return value;
    endfunction

    static function line_t random_line();
      line_t value;
      for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom;
      return value;
    endfunction

    static function line_strb_t random_strb();
      line_strb_t strb;
      int pick;
      pick = $urandom_range(99);
      if (pick < 30) return '1;
      if (pick < 45) return {{STRB_W{1'b0}}, {STRB_W{1'b1}}};
      if (pick < 55) return {{STRB_W{1'b1}}, {STRB_W{1'b0}}};
      if (pick < 57) return '0;
      for (int b = 0; b < LINE_STRB_W; b++) begin
        strb[b] = (pick < 80) ? ($urandom_range(1) == 1) : ($urandom_range(15) == 0);
      end
      return strb;
    endfunction

    // Line address of a set and tag in a slice
    static function la_t make_la(input int set_bits, input int slice_id, input int set,
                                 input longint tag);
      la_t la;
      la = (la_t'(tag) << (2 + set_bits)) | (la_t'(set) << 2);
      la[SLICE_W-1:0] = slice_of(la) ^ SLICE_W'(slice_id);
      return la;
    endfunction
  endclass

  // Memory contents before any write-back
  function automatic line_t init_line(input la_t la);
    return frb_tb_data::init_line(la);
  endfunction

  function automatic line_t random_line();
    return frb_tb_data::random_line();
  endfunction

  // One line op as the testbench sees it
  class frb_tb_op;
    op_kind_e kind;
    src_e src;
    int seq;
    la_t la;
    logic [PART_W-1:0] part;
    logic [RD_TAG_W-1:0] rd_tag;
    logic [WR_TAG_W-1:0] wr_tag;
    logic full;
    logic [ARG_W-1:0] arg;
    line_t data;
    line_strb_t strb;
    longint first_time = -1;
    longint in_time = -1;
    longint rsp_time = -1;
    longint ack_time = -1;
    int beats;
    line_t rdata;
    axi_resp_e resp;
    bit done;
    bit err;

    function req_flit_t flit(input int half);
      req_flit_t value;
      int h;
      h = half;
      if (kind == OP_ATOMIC || kind == OP_SKETCH) h = int'(offset()) / (LINE_BYTES / HALVES);
      value.hdr.kind = kind;
      value.hdr.la = la;
      value.hdr.part = part;
      value.hdr.rd_tag = rd_tag;
      value.hdr.wr_tag = wr_tag;
      value.hdr.full = full;
      value.hdr.arg = arg;
      value.half = h[0];
      value.last = (flits() == 1) || (half == 1);
      value.data = (kind == OP_SKETCH) ? '0 : data[h*DATA_W+:DATA_W];
      value.strb = (kind == OP_SKETCH) ? '0 : strb[h*STRB_W+:STRB_W];
      return value;
    endfunction

    function int flits();
      return (kind == OP_WRITE || kind == OP_STASH) ? 2 : 1;
    endfunction

    function logic [LINE_OFF_W-1:0] offset();
      amo_arg_t amo;
      sketch_arg_t sketch;
      amo = amo_arg_t'(arg);
      sketch = sketch_arg_t'(arg);
      return (kind == OP_SKETCH) ? sketch.offset : amo.offset;
    endfunction

    // An AtomicLoad takes a read tag for its data beat and a write tag
    function bit wants_data();
      amo_arg_t amo;
      amo = amo_arg_t'(arg);
      return kind == OP_READ || (kind == OP_ATOMIC && amo.load);
    endfunction

    function string describe();
      return $sformatf(
          "%s src %0d seq %0d la %h part %0d rd_tag %0d wr_tag %0d full %0d",
          kind.name(),
          src,
          seq,
          la,
          part,
          rd_tag,
          wr_tag,
          full
      );
    endfunction
  endclass

  // Reference state of one line
  class frb_tb_line;
    la_t la;
    // Byte b may hold byte b of any of these values
    line_t base[$];
    frb_tb_op writes[$];
    frb_tb_op reads[$];
    frb_tb_op open[$];
    longint fill_err_time[$];
    bit poisoned;
  endclass

  // Fill reads and write-backs in flight at the memory
  class frb_tb_rd;
    la_t la;
    logic [MSHR_W-1:0] id;
    longint due;
    line_t data;
    logic [1:0] err;
    int beat;
  endclass

  class frb_tb_wb;
    la_t la;
    logic [WBB_W-1:0] id;
    int beats;
    line_t data;
    longint due;
    bit err;
  endclass

  // Memory model on the fill and write-back ports
  class frb_tb_mem;
    line_t image[la_t];
    frb_tb_rd rds[$];
    frb_tb_wb aws[$];
    frb_tb_wb bq[$];
    wb_beat_t early_w[$];

    int lat_min = 1;
    int lat_max = 30;
    int ar_ready_pct = 80;
    int aw_ready_pct = 80;
    int w_ready_pct = 80;
    int gap_pct = 10;
    int interleave_pct = 0;
    int fill_err_pct = 0;
    int wb_err_pct = 0;
    bit hold_r;
    bit hold_b;
    bit hold_b_line[la_t];
    int fill_err_n[la_t];
    int wb_err_n[la_t];

    int errors;
    int n_ar;
    int n_aw;
    int n_fill_err;
    int n_wb_err;
    int ar_per_line[la_t];
    longint ar_first_time[la_t];
    longint fill_last_time[la_t];
    int release_b;
    int max_rd_inflight;
    int max_wb_inflight;

    function void report(input string msg);
      errors++;
      $error("memory: %s", msg);
    endfunction

    function line_t peek(input la_t la);
      if (image.exists(la)) return image[la];
      return init_line(la);
    endfunction

    function int latency();
      return $urandom_range(lat_max, lat_min);
    endfunction

    function bit rd_busy_line(input la_t la);
      foreach (rds[i]) if (rds[i].la == la) return 1;
      return 0;
    endfunction

    function bit wb_busy_line(input la_t la);
      foreach (aws[i]) if (aws[i].la == la) return 1;
      foreach (bq[i]) if (bq[i].la == la) return 1;
      return 0;
    endfunction

    function bit wb_busy_id(input logic [WBB_W-1:0] id);
      foreach (aws[i]) if (aws[i].id == id) return 1;
      foreach (bq[i]) if (bq[i].id == id) return 1;
      return 0;
    endfunction

    function int wb_inflight();
      return aws.size() + bq.size();
    endfunction

    // Take a fill read; its data is the image at this cycle
    function void ar_accept(input fill_req_t req, input longint now);
      frb_tb_rd rd;
      foreach (rds[i]) begin
        if (rds[i].id == req.id) report($sformatf("fill id %0d reused while in flight", req.id));
      end
      if (rd_busy_line(req.la))
        report($sformatf("second fill of line %h while one is in flight", req.la));
      if (wb_busy_line(req.la)) begin
        report($sformatf("fill of line %h before the B of its write-back", req.la));
      end
      rd = new();
      rd.la = req.la;
      rd.id = req.id;
      rd.due = now + longint'(latency());
      rd.data = peek(req.la);
      rd.err = 2'b00;
      if (fill_err_n.exists(req.la) && fill_err_n[req.la] > 0) begin
        fill_err_n[req.la]--;
        rd.err = 2'($urandom_range(3, 1));
      end else if (req.la[ERR_LA_BIT] && $urandom_range(99) < fill_err_pct) begin
        rd.err = 2'($urandom_range(3, 1));
      end
      rds.push_back(rd);
      n_ar++;
      if (!ar_first_time.exists(req.la)) ar_first_time[req.la] = now;
      if (ar_per_line.exists(req.la)) ar_per_line[req.la]++;
      else ar_per_line[req.la] = 1;
      if (rds.size() > max_rd_inflight) max_rd_inflight = rds.size();
    endfunction

    function void aw_accept(input wb_req_t req, input longint now);
      frb_tb_wb wb;
      if (wb_busy_id(req.id)) report($sformatf("write-back id %0d reused before its B", req.id));
      if (wb_busy_line(req.la)) begin
        report($sformatf("write-back AW of line %h while an older one is outstanding", req.la));
      end
      if (rd_busy_line(req.la)) begin
        report($sformatf("write-back AW of line %h while a fill of it is in flight", req.la));
      end
      wb = new();
      wb.la = req.la;
      wb.id = req.id;
      wb.beats = 0;
      wb.err = 0;
      if (wb_err_n.exists(req.la) && wb_err_n[req.la] > 0) begin
        wb_err_n[req.la]--;
        wb.err = 1;
      end else if (req.la[ERR_LA_BIT] && $urandom_range(99) < wb_err_pct) begin
        wb.err = 1;
      end
      aws.push_back(wb);
      n_aw++;
      while (early_w.size() > 0 && aws.size() > 0) begin
        w_beat(early_w.pop_front(), now);
      end
      if (wb_inflight() > max_wb_inflight) max_wb_inflight = wb_inflight();
    endfunction

    function void w_accept(input wb_beat_t beat, input longint now);
      if (aws.size() == 0) early_w.push_back(beat);
      else w_beat(beat, now);
    endfunction

    function void w_beat(input wb_beat_t beat, input longint now);
      frb_tb_wb wb;
      wb = aws[0];
      wb.data[wb.beats*DATA_W+:DATA_W] = beat.data;
      wb.beats++;
      if (beat.last != (wb.beats == HALVES)) begin
        report($sformatf("W beat %0d of line %h has last %0d", wb.beats - 1, wb.la, beat.last));
      end
      if (wb.beats == HALVES) begin
        void'(aws.pop_front());
        wb.due = now + longint'(latency());
        bq.push_back(wb);
      end
    endfunction

    // Pick the next fill beat, if any
    function bit next_r(input longint now, output fill_beat_t beat, output frb_tb_rd picked);
      int candidates[$];
      int open_index;
      int choice;
      frb_tb_rd rd;
      line_t garbage;
      beat   = '0;
      picked = null;
      if (hold_r) return 0;
      if ($urandom_range(99) < gap_pct) return 0;
      open_index = -1;
      foreach (rds[i]) begin
        if (rds[i].beat > 0) open_index = i;
        else if (rds[i].due <= now) candidates.push_back(i);
      end
      if (open_index >= 0 && (candidates.size() == 0 || $urandom_range(99) >= interleave_pct)) begin
        choice = open_index;
      end else if (candidates.size() > 0) begin
        choice = candidates[$urandom_range(candidates.size()-1)];
      end else begin
        return 0;
      end
      rd = rds[choice];
      beat.id = rd.id;
      beat.last = (rd.beat == HALVES - 1);
      beat.resp = rd.err[rd.beat] ? RESP_SLVERR : RESP_OKAY;
      garbage = random_line();
      beat.data = rd.err[rd.beat] ? garbage[DATA_W-1:0] : rd.data[rd.beat*DATA_W+:DATA_W];
      rd.beat++;
      picked = rd;
      if (rd.beat == HALVES) begin
        rds.delete(choice);
        fill_last_time[rd.la] = now;
        if (rd.err != 0) n_fill_err++;
      end
      return 1;
    endfunction

    // Pick the next write response, if any, and apply its data
    function bit next_b(input longint now, output wb_rsp_t rsp, output frb_tb_wb picked);
      int candidates[$];
      int choice;
      frb_tb_wb wb;
      rsp = '0;
      picked = null;
      if (hold_b && release_b == 0) return 0;
      foreach (bq[i]) begin
        if (bq[i].due <= now && !(hold_b_line.exists(bq[i].la) && hold_b_line[bq[i].la])) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return 0;
      choice = candidates[$urandom_range(candidates.size()-1)];
      wb = bq[choice];
      bq.delete(choice);
      if (hold_b) release_b--;
      rsp.id   = wb.id;
      rsp.resp = wb.err ? RESP_SLVERR : RESP_OKAY;
      if (wb.err) n_wb_err++;
      else image[wb.la] = wb.data;
      picked = wb;
      return 1;
    endfunction

    function bit idle();
      return rds.size() == 0 && aws.size() == 0 && bq.size() == 0 && early_w.size() == 0;
    endfunction

    // Memory is reset with the block: drop every transfer in flight
    function void reset();
      rds.delete();
      aws.delete();
      bq.delete();
      early_w.delete();
    endfunction
  endclass

  // Line-level reference: memory image plus the ops seen at the ports
  class frb_tb_ref;
    frb_tb_line lines[la_t];
    frb_tb_mem mem;
    longint mask_empty_last[NUM_PARTS];
    int errors;
    int reads_checked;
    int bytes_ambiguous;

    function new(input frb_tb_mem memory);
      mem = memory;
      foreach (mask_empty_last[p]) mask_empty_last[p] = -1;
    endfunction

    function void report(input string msg);
      errors++;
      $error("reference: %s", msg);
    endfunction

    function frb_tb_line get(input la_t la);
      if (!lines.exists(la)) begin
        lines[la] = new();
        lines[la].la = la;
        lines[la].base.push_back(mem.peek(la));
      end
      return lines[la];
    endfunction

    // True when every execution puts a after b
    function bit after(input frb_tb_op a, input frb_tb_op b);
      if (a.src == b.src) return a.seq > b.seq;
      return b.ack_time >= 0 && b.ack_time < a.first_time;
    endfunction

    // Writes that every execution applies before the read, for byte b
    function void must_writes(input frb_tb_line ln, input frb_tb_op rd, input int b,
                              ref frb_tb_op must[$]);
      frb_tb_op w;
      must.delete();
      foreach (ln.writes[i]) begin
        w = ln.writes[i];
        if (!w.strb[b] || w.err) continue;
        if ((w.src == rd.src && w.seq < rd.seq) || (w.ack_time >= 0 && w.ack_time < rd.in_time)) begin
          must.push_back(w);
        end
      end
    endfunction

    // A write whose byte b the read may see
    function bit may_see(input frb_tb_op rd, input frb_tb_op w, input int b, ref frb_tb_op must[$]);
      if (!w.strb[b] || w.err) return 0;
      if (w.in_time >= rd.rsp_time) return 0;
      if (w.src == rd.src && w.seq > rd.seq) return 0;
      foreach (must[j]) if (must[j] != w && after(must[j], w)) return 0;
      return 1;
    endfunction

    // Number of sources, base or writes, that can give byte b this value
    function int sources(input frb_tb_line ln, input frb_tb_op rd, input int b,
                         input logic [7:0] got, output frb_tb_op only);
      frb_tb_op must[$];
      int count;
      bit base_hit;
      count = 0;
      only  = null;
      must_writes(ln, rd, b, must);
      if (must.size() == 0) begin
        base_hit = 0;
        foreach (ln.base[k]) if (ln.base[k][b*8+:8] == got) base_hit = 1;
        if (base_hit) count++;
      end
      foreach (ln.writes[i]) begin
        if (may_see(rd, ln.writes[i], b, must) && ln.writes[i].data[b*8+:8] == got) begin
          count++;
          only = ln.writes[i];
        end
      end
      return count;
    endfunction

    // A write seen on one byte must be seen, or overwritten by a write that may follow it, on all
    function void check_atomic(input frb_tb_line ln, input frb_tb_op rd);
      frb_tb_op only;
      frb_tb_op w;
      frb_tb_op must[$];
      bit ok;
      foreach (ln.writes[i]) begin
        w = ln.writes[i];
        if (w.err || w.in_time >= rd.rsp_time || (w.src == rd.src && w.seq > rd.seq)) continue;
        if (w.src == rd.src && w.seq < rd.seq) continue;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (!w.strb[b] || w.data[b*8+:8] != rd.rdata[b*8+:8]) continue;
          if (sources(ln, rd, b, rd.rdata[b*8+:8], only) != 1 || only != w) continue;
          for (int c = 0; c < LINE_BYTES; c++) begin
            if (!w.strb[c] || w.data[c*8+:8] == rd.rdata[c*8+:8]) continue;
            ok = 0;
            must_writes(ln, rd, c, must);
            foreach (ln.writes[j]) begin
              if (ln.writes[j] != w && may_see(
                      rd, ln.writes[j], c, must
                  ) && !after(
                      w, ln.writes[j]
                  ) && ln.writes[j].data[c*8+:8] == rd.rdata[c*8+:8]) begin
                ok = 1;
              end
            end
            if (!ok) begin
              report($sformatf(
                     "%s saw byte %0d of %s but not byte %0d", rd.describe(), b, w.describe(), c));
              return;
            end
          end
          break;
        end
      end
    endfunction

    function void check_read(input frb_tb_line ln, input frb_tb_op rd);
      int bad;
      int first_bad;
      frb_tb_op only;
      bad = 0;
      first_bad = -1;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (sources(ln, rd, b, rd.rdata[b*8+:8], only) == 0) begin
          bad++;
          if (first_bad < 0) first_bad = b;
        end
      end
      reads_checked++;
      if (bad > 0) begin
        report($sformatf(
               "%s answered at %0d: %0d bytes not allowed, first byte %0d = %h, memory image %h",
               rd.describe(),
               rd.rsp_time,
               bad,
               first_bad,
               rd.rdata[first_bad*8+:8],
               ln.base[0][first_bad*8+:8]
               ));
      end else begin
        check_atomic(ln, rd);
      end
    endfunction

    // Check answered reads once every write that could reach them is acknowledged
    function void try_check(input frb_tb_line ln);
      bit ready;
      for (int i = 0; i < ln.reads.size(); i++) begin
        ready = 1;
        foreach (ln.writes[j]) begin
          if (ln.writes[j].in_time < ln.reads[i].rsp_time && ln.writes[j].ack_time < 0) ready = 0;
        end
        if (ready) begin
          check_read(ln, ln.reads[i]);
          ln.reads.delete(i);
          i--;
        end
      end
    endfunction

    // Fold the writes into the base once the line is quiet
    function void settle(input frb_tb_line ln);
      line_t next_base[$];
      logic [7:0] values[$];
      frb_tb_op w;
      bit superseded;
      bit seen;
      next_base.push_back(ln.base[0]);
      for (int b = 0; b < LINE_BYTES; b++) begin
        values.delete();
        foreach (ln.writes[i]) begin
          w = ln.writes[i];
          if (!w.strb[b] || w.err) continue;
          superseded = 0;
          foreach (ln.writes[j]) begin
            if (ln.writes[j].strb[b] && !ln.writes[j].err && ln.writes[j] != w && after(
                    ln.writes[j], w
                )) begin
              superseded = 1;
            end
          end
          if (superseded) continue;
          seen = 0;
          foreach (values[k]) if (values[k] == w.data[b*8+:8]) seen = 1;
          if (!seen) values.push_back(w.data[b*8+:8]);
        end
        if (values.size() == 0) begin
          foreach (ln.base[k]) begin
            seen = 0;
            foreach (values[m]) if (values[m] == ln.base[k][b*8+:8]) seen = 1;
            if (!seen) values.push_back(ln.base[k][b*8+:8]);
          end
        end
        if (values.size() > 1) bytes_ambiguous++;
        while (next_base.size() < values.size()) next_base.push_back(next_base[next_base.size()-1]);
        foreach (next_base[k]) begin
          next_base[k][b*8+:8] = values[(k<values.size())?k : values.size()-1];
        end
      end
      ln.base = next_base;
      ln.writes.delete();
    endfunction

    // Op fully accepted by the slice
    function void op_in(input frb_tb_op op);
      frb_tb_line ln;
      ln = get(op.la);
      ln.open.push_back(op);
      if (op.kind == OP_WRITE) ln.writes.push_back(op);
    endfunction

    function bit error_allowed(input frb_tb_line ln, input frb_tb_op op, input longint now);
      if (mask_empty_last[op.part] >= op.first_time) return 1;
      foreach (ln.fill_err_time[i]) begin
        if (ln.fill_err_time[i] >= op.first_time && ln.fill_err_time[i] <= now) return 1;
      end
      return 0;
    endfunction

    function void op_done(input frb_tb_op op, input longint now);
      frb_tb_line ln;
      ln = get(op.la);
      foreach (ln.open[i]) begin
        if (ln.open[i] == op) begin
          ln.open.delete(i);
          break;
        end
      end
      if (op.resp != RESP_OKAY) begin
        if (op.resp != RESP_SLVERR)
          report($sformatf("%s answered %s", op.describe(), op.resp.name()));
        else if (!error_allowed(ln, op, now)) begin
          report($sformatf(
                 "%s answered SLVERR with no failed fill and a non-empty mask", op.describe()));
        end
        op.err = 1;
      end
      if (op.kind == OP_WRITE) op.ack_time = now;
      else if (op.resp == RESP_OKAY && !ln.poisoned) ln.reads.push_back(op);
      try_check(ln);
      if (ln.open.size() == 0) begin
        if (ln.reads.size() != 0) report($sformatf("line %h quiet with unchecked reads", ln.la));
        settle(ln);
      end
    endfunction

    function void fill_error(input la_t la, input longint now);
      frb_tb_line ln;
      ln = get(la);
      ln.fill_err_time.push_back(now);
    endfunction

    function void poison(input la_t la);
      frb_tb_line ln;
      ln = get(la);
      ln.poisoned = 1;
    endfunction

    // An op of this line that may need a fill: a READ or a partial WRITE
    function bit fill_wanted(input la_t la);
      if (!lines.exists(la)) return 0;
      foreach (lines[la].open[i]) begin
        if (lines[la].open[i].kind == OP_READ) return 1;
        if (lines[la].open[i].kind == OP_WRITE && !lines[la].open[i].full) return 1;
      end
      return 0;
    endfunction

    // After a reset the cache is empty, so every line is what memory holds
    function void reset();
      foreach (lines[la]) begin
        lines[la].base.delete();
        lines[la].base.push_back(mem.peek(la));
        lines[la].writes.delete();
        lines[la].reads.delete();
        lines[la].open.delete();
      end
    endfunction

    // Compare memory with the reference for every quiet line
    function int check_memory();
      int bad_lines;
      bit ok;
      line_t value;
      bad_lines = 0;
      foreach (lines[la]) begin
        if (lines[la].poisoned) continue;
        if (lines[la].open.size() != 0) begin
          report($sformatf("line %h still has %0d open ops", la, lines[la].open.size()));
          continue;
        end
        value = mem.peek(la);
        for (int b = 0; b < LINE_BYTES; b++) begin
          ok = 0;
          foreach (lines[la].base[k]) if (lines[la].base[k][b*8+:8] == value[b*8+:8]) ok = 1;
          if (!ok) begin
            report($sformatf(
                   "memory line %h byte %0d is %h, expected %h",
                   la,
                   b,
                   value[b*8+:8],
                   lines[la].base[0][b*8+:8]
                   ));
            bad_lines++;
            break;
          end
        end
      end
      return bad_lines;
    endfunction
  endclass

  // Lane arithmetic written from the specification: one lane of w bits
  function automatic longint lane_limit_max(input int w, input bit is_signed);
    return is_signed ? ((64'sd1 <<< (w - 1)) - 1) : ((64'sd1 <<< w) - 1);
  endfunction

  function automatic longint lane_limit_min(input int w, input bit is_signed);
    return is_signed ? -(64'sd1 <<< (w - 1)) : 64'sd0;
  endfunction

  function automatic longint lane_value(input longint raw, input int w, input bit is_signed);
    longint v;
    v = raw & ((64'sd1 <<< w) - 1);
    if (is_signed && v[w-1]) v = v - (64'sd1 <<< w);
    return v;
  endfunction

  // New value of a lane: o and a are the raw lane bits, d a sketch increment
  function automatic longint ref_lane(input op_kind_e kind, input amo_op_e amo, input add_mode_e mode,
                                      input int w, input longint o_raw, input longint a_raw,
                                      input longint d);
    bit sat_signed;
    longint o;
    longint a;
    longint sum;
    longint hi;
    longint lo;
    longint mask;
    mask = (64'sd1 <<< w) - 1;
    sat_signed = (mode == ADD_SSAT);
    if (kind == OP_ATOMIC && amo == AMO_SMAX) begin
      return (lane_value(o_raw, w, 1) >= lane_value(a_raw, w, 1)) ? o_raw : a_raw;
    end
    if (kind == OP_ATOMIC && amo == AMO_UMAX) begin
      return (lane_value(o_raw, w, 0) >= lane_value(a_raw, w, 0)) ? o_raw : a_raw;
    end
    o = lane_value(o_raw, w, sat_signed);
    a = (kind == OP_SKETCH) ? d : lane_value(a_raw, w, sat_signed);
    sum = o + a;
    if (mode == ADD_WRAP) return sum & mask;
    hi = lane_limit_max(w, sat_signed);
    lo = lane_limit_min(w, sat_signed);
    if (o == hi || (sat_signed && o == lo)) return o_raw;
    if (sum > hi) sum = hi;
    if (sum < lo) sum = lo;
    return sum & mask;
  endfunction

  // Line after an ATOMIC or SKETCH op, in the mode that the op carries
  function automatic line_t ref_update(input line_t old, input frb_tb_op op);
    amo_arg_t amo;
    sketch_arg_t sk;
    part_mode_t mode;
    int lane_bytes;
    int first;
    int count;
    line_t result;
    longint o_raw;
    longint a_raw;
    amo = amo_arg_t'(op.arg);
    sk = sketch_arg_t'(op.arg);
    mode = (op.kind == OP_SKETCH) ? sk.mode : amo.mode;
    lane_bytes = 1 << int'(mode.lane_w);
    first = int'(op.offset());
    count = (op.kind == OP_SKETCH) ? lane_bytes : (1 << int'(amo.size));
    result = old;
    for (int b = first; b < first + count; b += lane_bytes) begin
      o_raw = 0;
      a_raw = 0;
      for (int k = 0; k < lane_bytes; k++) begin
        o_raw |= longint'(old[(b+k)*8+:8]) << (8 * k);
        a_raw |= longint'(op.data[(b+k)*8+:8]) << (8 * k);
      end
      o_raw = ref_lane(op.kind, amo.op, mode.add_mode, 8 * lane_bytes, o_raw, a_raw,
                       longint'(sk.incr));
      for (int k = 0; k < lane_bytes; k++) result[(b+k)*8+:8] = 8'(o_raw >> (8 * k));
    end
    return result;
  endfunction

  // Exact reference for lines that one source updates with ATOMIC, SKETCH,
  // READ, WRITE, STASH and ZERO. Ops of one source on one line are answered
  // in their order, so the reference applies them as the answers come.
  // CLEAN and CLEAN_INVALIDATE from any source leave the value alone. An
  // INVALIDATE drops dirty data, so the line then holds what memory holds. A
  // test that invalidates a line must not leave a write-back of it open.
  class frb_tb_exact;
    line_t value[la_t];
    int open[la_t];
    bit poisoned[la_t];
    longint fill_err_time[la_t][$];
    frb_tb_mem mem;
    int errors;
    int reads_checked;
    int updates_checked;
    int sketch_drops;
    int amo_errors;
    longint mask_empty_last[NUM_PARTS];

    function new(input frb_tb_mem memory);
      mem = memory;
      foreach (mask_empty_last[p]) mask_empty_last[p] = -1;
    endfunction

    function void report(input string msg);
      errors++;
      $error("exact reference: %s", msg);
    endfunction

    function void add(input la_t la);
      if (value.exists(la)) return;
      value[la] = mem.peek(la);
      open[la] = 0;
      poisoned[la] = 0;
    endfunction

    function bit owns(input la_t la);
      return value.exists(la);
    endfunction

    function void op_in(input frb_tb_op op);
      open[op.la]++;
    endfunction

    function bit fill_wanted(input la_t la);
      return owns(la) && open[la] > 0;
    endfunction

    function void fill_error(input la_t la, input longint now);
      fill_err_time[la].push_back(now);
    endfunction

    function bit error_allowed(input frb_tb_op op, input longint now);
      if (mask_empty_last[op.part] >= op.first_time) return 1;
      if (fill_err_time.exists(op.la)) begin
        for (int i = 0; i < fill_err_time[op.la].size(); i++) begin
          if (fill_err_time[op.la][i] >= op.first_time && fill_err_time[op.la][i] <= now) return 1;
        end
      end
      return 0;
    endfunction

    function void op_done(input frb_tb_op op, input longint now);
      line_t old;
      line_t expect_line;
      maint_arg_t mnt;
      int h;
      open[op.la]--;
      old = value[op.la];
      if (op.resp != RESP_OKAY) begin
        if (op.resp != RESP_SLVERR) report($sformatf("%s answered %s", op.describe(), op.resp.name()));
        else if (!error_allowed(op, now)) begin
          report($sformatf("%s answered SLVERR with no failed fill and a non-empty mask",
                           op.describe()));
        end
        if (op.kind == OP_SKETCH) sketch_drops++;
        if (op.kind == OP_ATOMIC) amo_errors++;
        return;
      end
      case (op.kind)
        OP_READ: begin
          reads_checked++;
          if (!poisoned[op.la] && op.rdata !== old) begin
            report($sformatf("%s returned %h, expected %h", op.describe(), op.rdata, old));
          end
        end
        OP_WRITE, OP_STASH: begin
          for (int b = 0; b < LINE_BYTES; b++) if (op.strb[b]) value[op.la][b*8+:8] = op.data[b*8+:8];
        end
        OP_MAINT: begin
          mnt = maint_arg_t'(op.arg);
          if (mnt.op == MNT_ZERO) value[op.la] = '0;
          if (mnt.op == MNT_INVAL) begin
            if (mem.wb_busy_line(op.la)) begin
              report($sformatf("%s with a write-back of its line open", op.describe()));
            end
            value[op.la] = mem.peek(op.la);
          end
        end
        OP_ATOMIC, OP_SKETCH: begin
          value[op.la] = ref_update(old, op);
          updates_checked++;
          if (op.wants_data()) begin
            h = int'(op.offset()) / (LINE_BYTES / HALVES);
            expect_line = old;
            if (!poisoned[op.la] && op.rdata[h*DATA_W+:DATA_W] !== expect_line[h*DATA_W+:DATA_W]) begin
              report($sformatf("%s returned old half %h, expected %h", op.describe(),
                               op.rdata[h*DATA_W+:DATA_W], expect_line[h*DATA_W+:DATA_W]));
            end
          end
        end
        default: ;
      endcase
    endfunction

    function void poison(input la_t la);
      poisoned[la] = 1;
    endfunction

    // After a reset the cache is empty, so every line is what memory holds
    function void reset();
      foreach (value[la]) begin
        value[la] = mem.peek(la);
        open[la] = 0;
      end
    endfunction

    function int check_memory();
      int bad;
      bad = 0;
      foreach (value[la]) begin
        if (poisoned[la]) continue;
        if (open[la] != 0) report($sformatf("line %h still has %0d open ops", la, open[la]));
        if (mem.peek(la) !== value[la]) begin
          report($sformatf("memory line %h is %h, expected %h", la, mem.peek(la), value[la]));
          bad++;
        end
      end
      return bad;
    endfunction
  endclass

  // Tags of the open ops of every source
  class frb_tb_book;
    frb_tb_op rd_out[NUM_SRC][1<<RD_TAG_W];
    frb_tb_op wr_out[NUM_SRC][1<<WR_TAG_W];
    int seq_next[NUM_SRC];
    int queued_ops;

    function frb_tb_op make_op(input int src, input op_kind_e kind, input la_t la, input int part,
                               input line_t data, input line_strb_t strb);
      frb_tb_op op;
      op = new();
      op.kind = kind;
      op.src = src_e'(src);
      op.seq = seq_next[src]++;
      op.la = la;
      op.part = PART_W'(part);
      op.data = data;
      op.arg = '0;
      op.strb = (kind == OP_WRITE) ? strb : '0;
      if (kind == OP_STASH) op.strb = '1;
      op.full = (kind == OP_STASH) || ((kind == OP_WRITE) && (&strb));
      queued_ops++;
      return op;
    endfunction

    // Give the op a free tag of its source when it is about to be sent
    function bit assign_tag(input frb_tb_op op);
      int tag;
      tag = -1;
      if (op.kind == OP_ATOMIC && op.wants_data()) begin
        int wtag;
        wtag = -1;
        for (int t = 0; t < (1 << RD_TAG_W); t++) if (tag < 0 && rd_out[op.src][t] == null) tag = t;
        for (int t = 0; t < (1 << WR_TAG_W); t++)
          if (wtag < 0 && wr_out[op.src][t] == null) wtag = t;
        if (tag < 0 || wtag < 0) return 0;
        op.rd_tag = RD_TAG_W'(tag);
        op.wr_tag = WR_TAG_W'(wtag);
        rd_out[op.src][tag] = op;
        wr_out[op.src][wtag] = op;
      end else if (op.kind == OP_READ) begin
        for (int t = 0; t < (1 << RD_TAG_W); t++) if (tag < 0 && rd_out[op.src][t] == null) tag = t;
        if (tag < 0) return 0;
        op.rd_tag = RD_TAG_W'(tag);
        op.wr_tag = WR_TAG_W'($urandom);
        rd_out[op.src][tag] = op;
      end else begin
        for (int t = 0; t < (1 << WR_TAG_W); t++) if (tag < 0 && wr_out[op.src][t] == null) tag = t;
        if (tag < 0) return 0;
        op.wr_tag = WR_TAG_W'(tag);
        op.rd_tag = RD_TAG_W'($urandom);
        wr_out[op.src][tag] = op;
      end
      return 1;
    endfunction

    function frb_tb_op lookup(input rsp_t rsp);
      if (int'(rsp.dst) >= NUM_SRC) return null;
      return rsp.is_data ? rd_out[rsp.dst][rsp.rd_tag] : wr_out[rsp.dst][rsp.wr_tag];
    endfunction

    function void release_op(input frb_tb_op op);
      if (op.wants_data()) rd_out[op.src][op.rd_tag] = null;
      if (op.kind != OP_READ) wr_out[op.src][op.wr_tag] = null;
      queued_ops--;
    endfunction

    function void clear();
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int t = 0; t < (1 << RD_TAG_W); t++) rd_out[s][t] = null;
        for (int t = 0; t < (1 << WR_TAG_W); t++) wr_out[s][t] = null;
      end
      queued_ops = 0;
    endfunction
  endclass

endpackage

