// Write-back buffer

module frb_wbb
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry allocation in T2
    input  logic             tp_wbb_alloc_valid,
    input  logic [ LA_W-1:0] tp_wbb_alloc_la,
    output logic             wbb_tp_has_free,
    output logic [WBB_W-1:0] wbb_tp_alloc_id,
    output logic             wbb_tp_freed,

    // Line data from the data array
    input  logic              da_wbb_line_valid,
    output logic              wbb_da_line_ready,
    input  logic [ WBB_W-1:0] da_wbb_line_id,
    input  logic [LINE_W-1:0] da_wbb_line_data,

    // MSHR read check: an entry holds this line
    input  logic [LA_W-1:0] mshr_wbb_lookup_la,
    output logic            wbb_mshr_lookup_hit,

    // Memory
    output logic     wbb_mif_aw_valid,
    input  logic     mif_wbb_aw_ready,
    output wb_req_t  wbb_mif_aw,
    output logic     wbb_mif_w_valid,
    input  logic     mif_wbb_w_ready,
    output wb_beat_t wbb_mif_w,
    input  logic     mif_wbb_b_valid,
    input  wb_rsp_t  mif_wbb_b,

    // Entries in use
    output logic [NUM_WBB-1:0] wbb_busy,

    output logic wbb_evt_wb,
    output logic wbb_evt_wb_err
);

  localparam int BEAT_ROWS = NUM_WBB * HALVES;
  localparam int ROW_W = $clog2(BEAT_ROWS);
  localparam int W_CNT_W = $clog2(NUM_WBB + 1);

  typedef enum logic [2:0] {
    WB_FREE,
    WB_WAIT_LINE,
    WB_HAVE_LINE,
    WB_SEND_AW,
    WB_WAIT_B
  } wb_state_e;

  typedef logic [WBB_W-1:0] entry_t;
  typedef logic [NUM_WBB-1:0] entry_vec_t;

  // Entries
  wb_state_e                state_q            [NUM_WBB];
  logic       [   LA_W-1:0] la_q               [NUM_WBB];
  entry_vec_t               older_q            [NUM_WBB];
  entry_vec_t               busy;
  entry_vec_t               free_vec;
  entry_vec_t               alloc_vec;
  entry_vec_t               same_line;
  entry_vec_t               lookup_match;
  entry_vec_t               aw_eligible;
  entry_vec_t               aw_grant;
  entry_t                   aw_grant_id;
  logic                     aw_load;
  logic                     aw_fire;
  logic                     b_fire;
  logic                     b_error;
  logic                     evt_wb_q;
  logic                     evt_wb_err_q;

  // Line staging
  logic                     stage_valid_q;
  entry_t                   stage_id_q;
  logic       [ DATA_W-1:0] stage_data_q;
  logic                     line_fire;
  logic                     ram_we;
  logic       [  ROW_W-1:0] ram_waddr;
  logic       [ DATA_W-1:0] ram_wdata;

  // AW register
  logic                     aw_valid_q;
  entry_t                   aw_id_q;

  // W beats
  logic                     w_queue_valid;
  logic                     w_queue_pop;
  entry_t                   w_queue_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue has a place for every entry, so it cannot be full
  logic                     w_queue_push_ready;
  logic       [W_CNT_W-1:0] w_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     w_valid_q;
  logic                     w_beat_q;
  entry_t                   w_id_q;
  logic                     w_fire;
  logic                     w_hold;
  logic                     w_next_beat;
  logic                     w_next_entry;
  logic                     ram_re;
  logic       [  ROW_W-1:0] ram_raddr;
  logic       [ DATA_W-1:0] ram_rdata;

  assign line_fire = da_wbb_line_valid && wbb_da_line_ready;
  assign aw_fire   = aw_valid_q && mif_wbb_aw_ready;
  assign w_fire    = w_valid_q && mif_wbb_w_ready;
  assign b_fire    = mif_wbb_b_valid;

  // Decode entry state
  always_comb begin
    for (int entry = 0; entry < NUM_WBB; entry++) begin
      busy[entry]         = (state_q[entry] != WB_FREE);
      free_vec[entry]     = b_fire && (mif_wbb_b.id == WBB_W'(entry));
      alloc_vec[entry]    = tp_wbb_alloc_valid && (wbb_tp_alloc_id == WBB_W'(entry));
      same_line[entry]    = busy[entry] && (la_q[entry] == tp_wbb_alloc_la);
      lookup_match[entry] = busy[entry] && (la_q[entry] == mshr_wbb_lookup_la);
      aw_eligible[entry]  = (state_q[entry] == WB_HAVE_LINE) && (older_q[entry] == '0);
    end
  end

  // Offer the lowest free entry
  always_comb begin
    wbb_tp_alloc_id = '0;
    for (int entry = NUM_WBB - 1; entry >= 0; entry--) begin
      if (!busy[entry]) begin
        wbb_tp_alloc_id = WBB_W'(entry);
      end
    end
  end

  // Count SLVERR and DECERR as errors, and EXOKAY as a success
  assign b_error             = (mif_wbb_b.resp == RESP_SLVERR) || (mif_wbb_b.resp == RESP_DECERR);

  assign wbb_tp_has_free     = (busy != '1);
  assign wbb_tp_freed        = b_fire;
  assign wbb_mshr_lookup_hit = (lookup_match != '0);
  assign wbb_busy            = busy;

  // Register the write-back events to keep the B channel's ports off the slice's outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_wb_q     <= 1'b0;
      evt_wb_err_q <= 1'b0;
    end else begin
      evt_wb_q     <= b_fire;
      evt_wb_err_q <= b_fire && b_error;
    end
  end

  assign wbb_evt_wb     = evt_wb_q;
  assign wbb_evt_wb_err = evt_wb_err_q;

  // Step each entry through its write-back
  for (genvar entry = 0; entry < NUM_WBB; entry++) begin : g_entry
    logic line_done;

    assign line_done = stage_valid_q && (stage_id_q == WBB_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[entry] <= WB_FREE;
        older_q[entry] <= '0;
      end else begin
        unique case (state_q[entry])
          WB_FREE: begin
            if (alloc_vec[entry]) begin
              state_q[entry] <= WB_WAIT_LINE;
            end
          end
          WB_WAIT_LINE: begin
            if (line_done) begin
              state_q[entry] <= WB_HAVE_LINE;
            end
          end
          WB_HAVE_LINE: begin
            if (aw_load && aw_grant[entry]) begin
              state_q[entry] <= WB_SEND_AW;
            end
          end
          WB_SEND_AW: begin
            if (aw_fire && (aw_id_q == WBB_W'(entry))) begin
              state_q[entry] <= WB_WAIT_B;
            end
          end
          WB_WAIT_B: begin
            if (free_vec[entry]) begin
              state_q[entry] <= WB_FREE;
            end
          end
        endcase

        // An entry waits for every older entry of its line to be freed
        if (alloc_vec[entry]) begin
          older_q[entry] <= same_line & ~free_vec;
        end else if (b_fire) begin
          older_q[entry] <= older_q[entry] & ~free_vec;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_vec[entry]) begin
        la_q[entry] <= tp_wbb_alloc_la;
      end
    end
  end

  // Take a line: half 0 now, half 1 from the stage next cycle
  assign wbb_da_line_ready = !stage_valid_q;
  assign ram_we            = line_fire || stage_valid_q;
  assign ram_waddr         = stage_valid_q ? {stage_id_q, 1'b1} : {da_wbb_line_id, 1'b0};
  assign ram_wdata         = stage_valid_q ? stage_data_q : da_wbb_line_data[DATA_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (line_fire || stage_valid_q) begin
      stage_valid_q <= line_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (line_fire) begin
      stage_id_q   <= da_wbb_line_id;
      stage_data_q <= da_wbb_line_data[DATA_W+:DATA_W];
    end
  end

  // Pick an entry for the AW register
  assign aw_load = (!aw_valid_q || aw_fire) && (aw_eligible != '0);

  frb_rr_arb #(
      .N(NUM_WBB)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (aw_eligible),
      .advance(aw_load),
      .grant  (aw_grant)
  );

  always_comb begin
    aw_grant_id = '0;
    for (int entry = 0; entry < NUM_WBB; entry++) begin
      if (aw_grant[entry]) begin
        aw_grant_id = WBB_W'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
    end else if (!aw_valid_q || aw_fire) begin
      aw_valid_q <= aw_load;
      if (aw_load) begin
        aw_id_q <= aw_grant_id;
      end
    end
  end

  assign wbb_mif_aw_valid = aw_valid_q;
  assign wbb_mif_aw.la    = la_q[aw_id_q];
  assign wbb_mif_aw.id    = aw_id_q;

  // Queue entries for their W beats in AW order
  frb_fifo #(
      .T    (entry_t),
      .DEPTH(NUM_WBB)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(w_queue_push_ready),
      .push_data (aw_id_q),
      .pop_valid (w_queue_valid),
      .pop_ready (w_queue_pop),
      .pop_data  (w_queue_id),
      .count     (w_queue_count)
  );

  // Read each beat into the RAM output. A beat that waits for W ready is read
  // again in every cycle, because the macro keeps read data for one cycle only.
  assign w_next_beat  = w_fire && !w_beat_q;
  assign w_next_entry = (!w_valid_q || (w_fire && w_beat_q)) && w_queue_valid;
  assign w_hold       = w_valid_q && !w_fire;
  assign w_queue_pop  = w_next_entry;
  assign ram_re       = w_next_beat || w_next_entry || w_hold;

  always_comb begin
    if (w_hold) begin
      ram_raddr = {w_id_q, w_beat_q};
    end else if (w_next_beat) begin
      ram_raddr = {w_id_q, 1'b1};
    end else begin
      ram_raddr = {w_queue_id, 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= 1'b0;
      w_id_q    <= '0;
    end else if (w_next_beat) begin
      w_beat_q <= 1'b1;
    end else if (w_next_entry) begin
      w_valid_q <= 1'b1;
      w_beat_q  <= 1'b0;
      w_id_q    <= w_queue_id;
    end else if (w_fire) begin
      w_valid_q <= 1'b0;
    end
  end

  assign wbb_mif_w_valid = w_valid_q;
  assign wbb_mif_w.last  = w_beat_q;
  assign wbb_mif_w.data  = ram_rdata;

  frb_ram_1r1w #(
      .DEPTH(BEAT_ROWS),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask('1)
  );

endmodule
