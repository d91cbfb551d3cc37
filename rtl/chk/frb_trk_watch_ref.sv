// Order tracker read-beat reference

module frb_trk_watch_ref
  import frb_pkg::*;
#(
    // IDs and data are compared on their low ID_W and CHECK_W bits
    parameter  int ID_W    = AXI_ID_W,
    parameter  int CHECK_W = DATA_W,
    parameter  int COUNT_W = 12,
    localparam int NUM_IDS = 1 << ID_W
) (
    input logic clk,
    input logic rst_n,

    // Watch the visit allocated in this cycle, if none is watched
    input logic pick,

    // Read visits as they are given a slot
    input logic                  alloc,
    input logic [  RD_TAG_W-1:0] alloc_slot,
    input logic [      ID_W-1:0] alloc_id,
    input logic [LINE_OFF_W-1:0] alloc_offset,
    input logic [           2:0] alloc_size,
    input logic [LINE_OFF_W-1:0] alloc_wrap_mask,
    input logic [           6:0] alloc_beats,
    input logic                  alloc_last,
    input logic                  alloc_err,

    // Slice data beats
    input logic                     rsp_valid,
    input logic      [RD_TAG_W-1:0] rsp_slot,
    input logic                     rsp_half,
    input axi_resp_e                rsp_resp,
    input logic      [ CHECK_W-1:0] rsp_data,

    // R beats taken
    input logic                    r_fire,
    input logic      [   ID_W-1:0] r_id,
    input axi_resp_e               r_resp,
    input logic                    r_last,
    input logic      [CHECK_W-1:0] r_data,

    output logic beat_wrong
);

  // Beats owed to each ID
  logic [NUM_IDS-1:0][COUNT_W-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        owed_q[i] <= owed_q[i] + ((alloc && (alloc_id == ID_W'(i))) ? COUNT_W'(alloc_beats) : '0)
            - COUNT_W'(r_fire && (r_id == ID_W'(i)));
      end
    end
  end

  // The watched visit: beats of its ID still ahead of it, and its own beats
  logic                               watch_q;
  logic [  RD_TAG_W-1:0]              slot_q;
  logic [      ID_W-1:0]              id_q;
  logic [   COUNT_W-1:0]              ahead_q;
  logic [           6:0]              left_q;
  logic [LINE_OFF_W-1:0]              offset_q;
  logic [           2:0]              size_q;
  logic [LINE_OFF_W-1:0]              wrap_mask_q;
  logic                               last_q;
  logic                               err_q;
  logic [    HALVES-1:0]              half_in_q;
  logic [    HALVES-1:0]              half_err_q;
  logic [    HALVES-1:0][CHECK_W-1:0] half_data_q;
  logic                               slot_open_q;
  logic                               capture;
  logic                               start;
  logic                               own_beat;
  logic                               half;
  logic [LINE_OFF_W-1:0]              step;
  logic [LINE_OFF_W-1:0]              aligned;
  logic [LINE_OFF_W-1:0]              next_offset;

  assign start       = pick && alloc && !watch_q;
  assign own_beat    = watch_q && r_fire && (r_id == id_q) && (ahead_q == '0);

  // The slot may be given to a new visit while the last beats wait for R
  assign capture     = watch_q && slot_open_q && rsp_valid && (rsp_slot == slot_q);

  // Step the beat address as AXI does, wrapping inside the mask
  assign half        = offset_q[LINE_OFF_W-1];
  assign step        = LINE_OFF_W'(7'd1 << size_q);
  assign aligned     = offset_q & ~(step - 1'b1);
  assign next_offset = (offset_q & ~wrap_mask_q) | ((aligned + step) & wrap_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q     <= 1'b0;
      slot_open_q <= 1'b0;
      half_in_q   <= '0;
      half_err_q  <= '0;
    end else begin
      if (start) begin
        watch_q     <= 1'b1;
        slot_open_q <= 1'b1;
        half_in_q   <= '0;
        half_err_q  <= '0;
      end else begin
        if (own_beat && (left_q == 7'd1)) begin
          watch_q <= 1'b0;
        end
        if (alloc && (alloc_slot == slot_q)) begin
          slot_open_q <= 1'b0;
        end
      end
      if (capture) begin
        half_in_q[rsp_half]  <= 1'b1;
        half_err_q[rsp_half] <= (rsp_resp != RESP_OKAY);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_q      <= alloc_slot;
      id_q        <= alloc_id;
      ahead_q     <= owed_q[alloc_id] - COUNT_W'(r_fire && (r_id == alloc_id));
      left_q      <= alloc_beats;
      offset_q    <= alloc_offset;
      size_q      <= alloc_size;
      wrap_mask_q <= alloc_wrap_mask;
      last_q      <= alloc_last;
      err_q       <= alloc_err;
    end else if (watch_q && r_fire && (r_id == id_q)) begin
      if (ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end else begin
        left_q   <= left_q - 1'b1;
        offset_q <= next_offset;
      end
    end
    if (capture) begin
      half_data_q[rsp_half] <= rsp_data;
    end
  end

  // Each own beat carries its half, its error and LAST on the visit's final beat
  always_comb begin
    beat_wrong = 1'b0;
    if (own_beat) begin
      if (r_last != ((left_q == 7'd1) && last_q)) begin
        beat_wrong = 1'b1;
      end
      if (err_q) begin
        beat_wrong = beat_wrong || (r_resp != RESP_SLVERR) || (r_data != '0);
      end else begin
        beat_wrong = beat_wrong || !half_in_q[half] || (r_data != half_data_q[half]);
        if (half_err_q[half] && (r_resp == RESP_OKAY)) begin
          beat_wrong = 1'b1;
        end
        if ((half_err_q == '0) && (r_resp != RESP_OKAY)) begin
          beat_wrong = 1'b1;
        end
      end
    end
  end

endmodule
