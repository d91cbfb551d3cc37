// One AXI transaction on a subordinate port

class frb_tb_txn;
  bit                      is_write;
  int                      port;
  logic   [  AXI_ID_W-1:0] id;
  logic   [    ADDR_W-1:0] addr;
  int                      len;
  int                      size;
  int                      burst;
  logic   [AXI_USER_W-1:0] user;
  logic                    lock;
  logic   [    ATOP_W-1:0] atop;
  logic   [    DATA_W-1:0] wdata     [$];
  logic   [    STRB_W-1:0] wstrb     [$];

  // Reads of lines that the stream engines write are checked by the test itself
  bit                      unchecked;

  // Results
  logic   [    DATA_W-1:0] rdata     [$];
  logic   [           1:0] rresp     [$];
  logic   [           1:0] bresp;
  int                      handle;
  int                      errors;
  longint                  t_request;
  longint                  t_first;
  longint                  t_done;
  bit                      got_b;
  bit                      got_r;
  bit                      done;

  function new();
    id = '0;
    addr = '0;
    user = '0;
    lock = 1'b0;
    atop = '0;
    burst = 1;
    bresp = '0;
    handle = -1;
  endfunction

  function bit needs_b();
    return is_write;
  endfunction

  function bit needs_r();
    return !is_write || atop[5:4] >= 2'd2;
  endfunction

  // Tell whether AXI forbids the burst, which the port then refuses whole
  function bit refused();
    if (burst == 3 || size > 5) return 1;
    if (burst == 2 && !(len inside {1, 3, 7, 15})) return 1;
    return burst == 2 && addr % (1 << size) != 0;
  endfunction

  function bit any_slverr();
    foreach (rresp[i]) if (rresp[i] == RESP_SLVERR) return 1;
    return is_write && got_b && bresp == RESP_SLVERR;
  endfunction

  function string describe();
    return $sformatf(
        "%s port %0d id %02h addr %010h len %0d size %0d burst %0d part %0d%s",
        is_write ? (atop != 0 ? "atomic" : "write") : "read",
        port,
        id,
        addr,
        len,
        size,
        burst,
        user,
        lock ? " excl" : ""
    );
  endfunction

  // Fill a write with random data and strobes in its active lanes
  function void fill_write(bit all_strobes, bit stray_strobes = 0);
    int low;
    int high;
    logic [STRB_W-1:0] lanes;
    wdata.delete();
    wstrb.delete();
    for (int beat = 0; beat <= len; beat++) begin
      beat_lanes(addr, len, size, burst, beat, low, high);
      lanes = '0;
      for (int lane = low; lane <= high; lane++) lanes[lane] = 1'b1;
      wdata.push_back(
          {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      if (all_strobes || $urandom_range(1) == 0) wstrb.push_back(lanes);
      else wstrb.push_back(lanes & {$urandom});

      // Strobes outside the active lanes must be ignored
      if (stray_strobes) wstrb[beat] = wstrb[beat] | (~lanes & {$urandom});
    end
  endfunction
endclass
