// Random AXI traffic over a pool of lines

class frb_tb_traffic;
  longint lines[$];
  int parts[$];
  int id_max = 255;

  // Mix, in percent
  int write_pct = 50;
  int wrap_pct = 20;
  int fixed_pct = 10;
  int full_line_pct = 10;
  int exclusive_pct = 5;
  int long_pct = 10;
  int max_len = 63;
  int stray_strobe_pct = 10;

  function new();
  endfunction

  function void add_line(longint la);
    lines.push_back(la);
  endfunction

  function frb_tb_txn make();
    frb_tb_txn txn;
    int draw;
    longint base;
    longint bytes;
    longint aligned;
    longint last_byte;
    int total;

    txn = new();
    txn.is_write = $urandom_range(99) < write_pct;
    txn.id = AXI_ID_W'($urandom_range(id_max));
    txn.user = AXI_USER_W'(parts[$urandom_range(parts.size()-1)]);
    txn.lock = 1'b0;
    txn.atop = '0;
    base = lines[$urandom_range(lines.size()-1)] * LINE_BYTES;

    // Whole-line write, which allocates without a fill
    if (txn.is_write && $urandom_range(99) < full_line_pct) begin
      txn.addr  = ADDR_W'(base);
      txn.len   = 1;
      txn.size  = 5;
      txn.burst = 1;
      txn.fill_write(1);
      return txn;
    end

    // Exclusive access, aligned to its total size
    if ($urandom_range(99) < exclusive_pct) begin
      txn.lock = 1'b1;
      txn.burst = 1;
      txn.size = $urandom_range(5);
      bytes = longint'(1) << txn.size;
      draw = $urandom_range(4);
      txn.len = (1 << draw) - 1;
      while ((bytes * (txn.len + 1)) > 128) txn.len = (txn.len + 1) / 2 - 1;
      total = int'(bytes) * (txn.len + 1);
      txn.addr = ADDR_W'((base + $urandom_range(LINE_BYTES - 1)) / total * total);
      if (txn.is_write) txn.fill_write(0);
      return txn;
    end

    txn.size = $urandom_range(99) < 40 ? 5 : $urandom_range(5);
    bytes = longint'(1) << txn.size;
    draw = $urandom_range(99);
    if (draw < wrap_pct) begin
      txn.burst = 2;
      txn.len   = (2 << $urandom_range(3)) - 1;
      txn.addr  = ADDR_W'((base + $urandom_range(LINE_BYTES - 1)) / bytes * bytes);
    end else if (draw < wrap_pct + fixed_pct) begin
      txn.burst = 0;
      txn.len   = $urandom_range(99) < 60 ? 0 : $urandom_range(15);
      txn.addr  = ADDR_W'(base + $urandom_range(LINE_BYTES - 1));
    end else begin
      txn.burst = 1;
      draw = $urandom_range(99);
      if (draw < 30) txn.len = 0;
      else if (draw < 70) txn.len = $urandom_range(3, 1);
      else if (draw < 100 - long_pct) txn.len = $urandom_range(15, 4);
      else txn.len = $urandom_range(max_len, 16);
      txn.addr  = ADDR_W'(base + $urandom_range(LINE_BYTES - 1));

      // Keep the burst inside its 4 KiB page
      aligned   = longint'(txn.addr) / bytes * bytes;
      last_byte = aligned + bytes * (txn.len + 1) - 1;
      if ((last_byte >> 12) != (longint'(txn.addr) >> 12)) begin
        txn.len = int'((4096 - (aligned % 4096)) / bytes) - 1;
      end
    end
    if (txn.is_write) txn.fill_write($urandom_range(1), $urandom_range(99) < stray_strobe_pct);
    return txn;
  endfunction

endclass
