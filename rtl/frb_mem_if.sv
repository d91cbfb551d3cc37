// Memory interface

module frb_mem_if
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fills
    input  logic       [NUM_SLICES-1:0] slc_mif_ar_valid,
    output logic       [NUM_SLICES-1:0] mif_slc_ar_ready,
    input  fill_req_t  [NUM_SLICES-1:0] slc_mif_ar,
    output logic       [NUM_SLICES-1:0] mif_slc_r_valid,
    output fill_beat_t                  mif_slc_r,

    // Write-backs
    input  logic     [NUM_SLICES-1:0] slc_mif_aw_valid,
    output logic     [NUM_SLICES-1:0] mif_slc_aw_ready,
    input  wb_req_t  [NUM_SLICES-1:0] slc_mif_aw,
    input  logic     [NUM_SLICES-1:0] slc_mif_w_valid,
    output logic     [NUM_SLICES-1:0] mif_slc_w_ready,
    input  wb_beat_t [NUM_SLICES-1:0] slc_mif_w,
    output logic     [NUM_SLICES-1:0] mif_slc_b_valid,
    output wb_rsp_t                   mif_slc_b,

    // AXI4 manager
    output logic    mif_axi_aw_valid,
    input  logic    axi_mif_aw_ready,
    output maxi_a_t mif_axi_aw,
    output logic    mif_axi_w_valid,
    input  logic    axi_mif_w_ready,
    output axi_w_t  mif_axi_w,
    input  logic    axi_mif_b_valid,
    output logic    mif_axi_b_ready,
    input  maxi_b_t axi_mif_b,
    output logic    mif_axi_ar_valid,
    input  logic    axi_mif_ar_ready,
    output maxi_a_t mif_axi_ar,
    input  logic    axi_mif_r_valid,
    output logic    mif_axi_r_ready,
    input  maxi_r_t axi_mif_r
);

  localparam int W_OWNERS = 4;
  localparam int W_OWNER_CNT_W = $clog2(W_OWNERS + 1);
  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(HALVES - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(STRB_W));
  localparam logic [3:0] MEM_CACHE = 4'b0011;

  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [NUM_SLICES-1:0] slice_vec_t;

  // Read address
  slice_vec_t                     ar_grant;
  slice_t                         ar_slice;
  logic                           ar_load;
  logic                           ar_valid_q;
  maxi_a_t                        ar_q;

  // Read data
  logic                           r_valid_q;
  maxi_r_t                        r_q;

  // Write address
  slice_vec_t                     aw_grant;
  slice_t                         aw_slice;
  logic                           aw_load;
  logic                           aw_valid_q;
  maxi_a_t                        aw_q;
  logic                           aw_fire;

  // Write data
  logic                           w_owner_valid;
  slice_t                         w_owner;
  /* verilator lint_off UNUSEDSIGNAL */
  // The AW side reserves an owner slot before it loads, so the queue has room
  logic                           w_owner_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [W_OWNER_CNT_W-1:0] w_owner_count;
  logic                           w_owner_pop;
  logic                           w_load;
  logic                           w_valid_q;
  axi_w_t                         w_q;

  // Write response
  logic                           b_valid_q;
  maxi_b_t                        b_q;

  // Accept responses whenever out of reset, because memory is reset with the block
  assign mif_axi_r_ready = rst_n;
  assign mif_axi_b_ready = rst_n;

  // Arbitrate fills
  frb_rr_arb #(
      .N(NUM_SLICES)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slc_mif_ar_valid),
      .advance(ar_load),
      .grant  (ar_grant)
  );

  always_comb begin
    ar_slice = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (ar_grant[slice]) begin
        ar_slice = SLICE_W'(slice);
      end
    end
  end

  assign ar_load          = (!ar_valid_q || axi_mif_ar_ready) && (slc_mif_ar_valid != '0);
  assign mif_slc_ar_ready = ar_load ? ar_grant : '0;

  // Hold the read address for the AXI port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || axi_mif_ar_ready) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_q.id    <= {ar_slice, slc_mif_ar[ar_slice].id};
      ar_q.addr  <= {slc_mif_ar[ar_slice].la, LINE_OFF_W'(0)};
      ar_q.len   <= LINE_LEN;
      ar_q.size  <= BEAT_SIZE;
      ar_q.burst <= BURST_INCR;
      ar_q.cache <= MEM_CACHE;
      ar_q.prot  <= '0;
    end
  end

  assign mif_axi_ar_valid = ar_valid_q;
  assign mif_axi_ar       = ar_q;

  // Register fill beats and route them by ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_mif_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_mif_r_valid) begin
      r_q <= axi_mif_r;
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      mif_slc_r_valid[slice] = r_valid_q && (r_q.id[MSHR_W+:SLICE_W] == SLICE_W'(slice));
    end
  end

  assign mif_slc_r.id   = r_q.id[MSHR_W-1:0];
  assign mif_slc_r.resp = r_q.resp;
  assign mif_slc_r.last = r_q.last;
  assign mif_slc_r.data = r_q.data;

  // Arbitrate write-backs
  frb_rr_arb #(
      .N(NUM_SLICES)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slc_mif_aw_valid),
      .advance(aw_load),
      .grant  (aw_grant)
  );

  always_comb begin
    aw_slice = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (aw_grant[slice]) begin
        aw_slice = SLICE_W'(slice);
      end
    end
  end

  // Take a new AW only while the AW held and the new one both have an owner slot
  assign aw_fire = aw_valid_q && axi_mif_aw_ready;
  assign aw_load          = (!aw_valid_q || aw_fire) && (slc_mif_aw_valid != '0)
      && ((w_owner_count + W_OWNER_CNT_W'(aw_valid_q)) < W_OWNER_CNT_W'(W_OWNERS));
  assign mif_slc_aw_ready = aw_load ? aw_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (!aw_valid_q || aw_fire) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q.id    <= {1'b0, aw_slice, slc_mif_aw[aw_slice].id};
      aw_q.addr  <= {slc_mif_aw[aw_slice].la, LINE_OFF_W'(0)};
      aw_q.len   <= LINE_LEN;
      aw_q.size  <= BEAT_SIZE;
      aw_q.burst <= BURST_INCR;
      aw_q.cache <= MEM_CACHE;
      aw_q.prot  <= '0;
    end
  end

  assign mif_axi_aw_valid = aw_valid_q;
  assign mif_axi_aw       = aw_q;

  // Remember whose W beats follow each AW sent
  frb_fifo #(
      .T    (slice_t),
      .DEPTH(W_OWNERS)
  ) u_w_owner (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(w_owner_push_ready),
      .push_data (aw_q.id[WBB_W+:SLICE_W]),
      .pop_valid (w_owner_valid),
      .pop_ready (w_owner_pop),
      .pop_data  (w_owner),
      .count     (w_owner_count)
  );

  // Pass the owner's W beats, popping it after the last
  assign w_load      = (!w_valid_q || axi_mif_w_ready) && w_owner_valid && slc_mif_w_valid[w_owner];
  assign w_owner_pop = w_load && slc_mif_w[w_owner].last;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      mif_slc_w_ready[slice] = w_load && (w_owner == SLICE_W'(slice));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (!w_valid_q || axi_mif_w_ready) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_q.data <= slc_mif_w[w_owner].data;
      w_q.strb <= '1;
      w_q.last <= slc_mif_w[w_owner].last;
    end
  end

  // Drive WLAST low while no beat is offered, because the W register has no reset
  always_comb begin
    mif_axi_w      = w_q;
    mif_axi_w.last = w_valid_q && w_q.last;
  end

  assign mif_axi_w_valid = w_valid_q;

  // Register write responses and route them by ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi_mif_b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_mif_b_valid) begin
      b_q <= axi_mif_b;
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      mif_slc_b_valid[slice] = b_valid_q && (b_q.id[WBB_W+:SLICE_W] == SLICE_W'(slice));
    end
  end

  assign mif_slc_b.id   = b_q.id[WBB_W-1:0];
  assign mif_slc_b.resp = b_q.resp;

endmodule
