// Sketch slots, registers and seed RAM

module frb_sketch_slots
  import frb_pkg::*;
#(
    localparam int NUM_SLOTS = 2,
    localparam int EPOCH_W = 16,
    localparam int LOAD_W = 64,
    localparam int ROW_ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Register window
    input  logic                      regs_skt_acc_valid,
    input  reg_acc_t                  regs_skt_acc,
    output logic                      skt_regs_acc_ready,
    output logic     [APB_DATA_W-1:0] skt_regs_acc_rdata,
    output logic                      skt_regs_acc_err,

    // Partition configuration
    input logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_skt_way_mask,
    input part_mode_t [NUM_PARTS-1:0]               regs_skt_part_mode,

    // Clear and retire, one maintenance origin per slot
    output logic       [NUM_SLOTS-1:0] skt_mnt_cmd_valid,
    input  logic       [NUM_SLOTS-1:0] mnt_skt_cmd_ready,
    output maint_cmd_t [NUM_SLOTS-1:0] skt_mnt_cmd,
    input  logic       [NUM_SLOTS-1:0] mnt_skt_cmd_done,

    // Engine state for the digest pipeline
    output logic                                        slot_pipe_enable,
    output logic        [  EPOCH_W-1:0]                 slot_pipe_epoch,
    output logic                                        slot_pipe_active_valid,
    output logic                                        slot_pipe_active_slot,
    output logic                                        slot_pipe_next_ready,
    output logic                                        slot_pipe_loading,
    output logic                                        slot_pipe_retire,
    output logic                                        slot_pipe_epoch_write,
    output logic                                        slot_pipe_next_slot,
    output logic        [NUM_SLOTS-1:0]                 slot_pipe_marker_req,
    output sketch_cfg_t [NUM_SLOTS-1:0]                 slot_pipe_cfg,
    input  logic        [NUM_SLOTS-1:0]                 pipe_slot_marker_take,
    input  logic                                        pipe_slot_swap_go,
    input  logic        [  EPOCH_W-1:0]                 pipe_slot_swap_epoch,
    input  logic                                        pipe_slot_swap_wait,
    input  logic        [NUM_SLOTS-1:0][NUM_SLICES-1:0] pipe_slot_marker_ack,

    // Seed load into the hash flops
    output logic                  slot_hash_load_valid,
    output logic [ROW_ADDR_W-1:0] slot_hash_load_row,
    output logic [    LOAD_W-1:0] slot_hash_load_data,

    // Partitions of the slots that are not IDLE
    output logic [NUM_PARTS-1:0] skt_regs_part_busy,

    // Events
    output logic skt_regs_slot_idle,
    output logic skt_regs_slot_ready
);

  localparam int WORD_W = 6;
  localparam int RAM_DEPTH = 64;
  localparam int RAM_AW = $clog2(RAM_DEPTH);
  localparam int K_MIN = 6;
  localparam int K_MAX = 12;
  localparam int BASE_W = ADDR_W - 8;
  localparam logic [5:0] WINDOW = 6'h02;
  localparam sketch_cfg_t CFG_RESET = '{
      base: '0,
      k: 4'd6,
      count_sketch: 1'b0,
      part: '0,
      mode: '{add_mode: ADD_WRAP, lane_w: LANE_8}
  };

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_CLEARING = 3'd1,
    ST_READY    = 3'd2,
    ST_ACTIVE   = 3'd3,
    ST_RETIRING = 3'd4
  } slot_state_e;

  // Progress of a clear or a retire
  typedef enum logic [1:0] {
    PH_NONE,
    PH_MARKERS,
    PH_CMD,
    PH_DONE
  } slot_phase_e;

  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_CTRL,
    SEL_EPOCH,
    SEL_CMD,
    SEL_STATUS,
    SEL_INDEX,
    SEL_DATA
  } reg_sel_e;

  typedef enum logic [2:0] {
    WORD_BASE_LO,
    WORD_BASE_HI,
    WORD_GEOMETRY,
    WORD_RAM,
    WORD_RESERVED
  } word_kind_e;

  typedef enum logic [1:0] {
    CMD_NOP    = 2'd0,
    CMD_ARM    = 2'd1,
    CMD_RETIRE = 2'd2,
    CMD_BAD    = 2'd3
  } slot_cmd_e;

  // Control state
  logic                                         enable_q;
  logic        [   EPOCH_W-1:0]                 epoch_q;
  logic                                         next_q;
  logic                                         index_slot_q;
  logic        [    WORD_W-1:0]                 index_word_q;
  sketch_cfg_t [ NUM_SLOTS-1:0]                 cfg_q;
  slot_state_e [ NUM_SLOTS-1:0]                 state_q;
  slot_phase_e [ NUM_SLOTS-1:0]                 phase_q;
  logic        [ NUM_SLOTS-1:0][NUM_SLICES-1:0] marker_ack_q;
  logic        [ NUM_SLOTS-1:0]                 marker_req_q;
  logic                                         load_q;
  logic                                         load_slot_q;
  logic        [ROW_ADDR_W-1:0]                 load_row_q;
  logic                                         capture_q;
  logic        [ROW_ADDR_W-1:0]                 capture_row_q;
  logic                                         data_read_q;
  logic                                         slot_idle_q;
  logic                                         slot_ready_q;

  // Access decode
  reg_sel_e                                     sel;
  word_kind_e                                   word_kind;
  logic        [APB_DATA_W-1:0]                 byte_mask;
  logic        [APB_DATA_W-1:0]                 old_value;
  logic        [APB_DATA_W-1:0]                 merged;
  logic        [APB_DATA_W-1:0]                 read_value;
  logic        [APB_DATA_W-1:0]                 data_value;
  logic                                         write;
  logic                                         refused;
  logic                                         write_ok;
  logic                                         epoch_write;
  logic                                         access_done;
  logic                                         data_slot;
  logic                                         data_read_issue;
  slot_cmd_e                                    cmd;
  logic                                         cmd_slot;
  logic                                         arm_ok;
  logic                                         retire_ok;
  logic                                         bank_fits;
  part_mode_t                                   arm_mode;
  logic        [      BASE_W:0]                 bank_end;
  logic        [ NUM_SLOTS-1:0]                 arm_go;
  logic        [ NUM_SLOTS-1:0]                 retire_go;

  // RAM ports
  logic                                         ram_re;
  logic        [    RAM_AW-1:0]                 ram_raddr;
  logic        [    LOAD_W-1:0]                 ram_rdata;
  logic                                         ram_we;
  logic        [    RAM_AW-1:0]                 ram_waddr;
  logic        [    LOAD_W-1:0]                 ram_wdata;
  logic        [    LOAD_W-1:0]                 ram_wmask;

  // Slot summary
  logic        [ NUM_SLOTS-1:0]                 is_active;
  logic        [ NUM_SLOTS-1:0]                 to_idle;
  logic        [ NUM_SLOTS-1:0]                 to_ready;

  // Decode the register and the configuration word
  always_comb begin
    sel = SEL_NONE;
    if (regs_skt_acc.addr[APB_ADDR_W-1:6] == WINDOW) begin
      case (regs_skt_acc.addr[5:2])
        4'h0: sel = SEL_CTRL;
        4'h1: sel = SEL_EPOCH;
        4'h2: sel = SEL_CMD;
        4'h3: sel = SEL_STATUS;
        4'h4: sel = SEL_INDEX;
        4'h5: sel = SEL_DATA;
        default: sel = SEL_NONE;
      endcase
    end
  end

  always_comb begin
    if (index_word_q == 6'h00) begin
      word_kind = WORD_BASE_LO;
    end else if (index_word_q == 6'h01) begin
      word_kind = WORD_BASE_HI;
    end else if (index_word_q == 6'h02) begin
      word_kind = WORD_GEOMETRY;
    end else if ((index_word_q[5:2] == 4'h1) || (index_word_q[5:4] != 2'b00)) begin
      word_kind = WORD_RAM;
    end else begin
      word_kind = WORD_RESERVED;
    end
  end

  assign data_slot = index_slot_q;

  // Read the configuration words held in flops
  always_comb begin
    data_value = '0;
    case (word_kind)
      WORD_BASE_LO: data_value = {cfg_q[data_slot].base[23:0], 8'h00};
      WORD_BASE_HI: data_value = {24'h0, cfg_q[data_slot].base[BASE_W-1:24]};
      WORD_GEOMETRY: begin
        data_value[3:0]   = cfg_q[data_slot].k;
        data_value[4]     = cfg_q[data_slot].count_sketch;
        data_value[10:8]  = cfg_q[data_slot].part;
        data_value[17:16] = cfg_q[data_slot].mode.lane_w;
        data_value[19:18] = cfg_q[data_slot].mode.add_mode;
      end
      WORD_RAM:     data_value = index_word_q[0] ? ram_rdata[63:32] : ram_rdata[31:0];
      default:      data_value = '0;
    endcase
  end

  // Form the current value and the strobed write value
  always_comb begin
    old_value = '0;
    case (sel)
      SEL_CTRL:  old_value = {31'h0, enable_q};
      SEL_EPOCH: old_value = {16'h0, epoch_q};
      SEL_STATUS: begin
        old_value[2:0] = state_q[0];
        old_value[6:4] = state_q[1];
        old_value[8]   = next_q;
        old_value[9]   = pipe_slot_swap_wait;
      end
      SEL_INDEX: begin
        old_value[5:0] = index_word_q;
        old_value[8]   = index_slot_q;
      end
      SEL_DATA:  old_value = data_value;
      default:   old_value = '0;
    endcase
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_byte_mask
    assign byte_mask[lane*8+:8] = {8{regs_skt_acc.strb[lane]}};
  end

  assign merged = (old_value & ~byte_mask) | (regs_skt_acc.wdata & byte_mask);
  assign write = regs_skt_acc.write;

  // Check ARM and RETIRE against the slot and its partition
  assign cmd = slot_cmd_e'(merged[1:0]);
  assign cmd_slot = merged[4];
  assign arm_mode = regs_skt_part_mode[cfg_q[cmd_slot].part];
  assign bank_end = {1'b0, cfg_q[cmd_slot].base}
      + ((BASE_W + 1)'(1) << (cfg_q[cmd_slot].k + 4'(arm_mode.lane_w) - 4'(K_MIN)));
  // Take a bank that ends at or below 2^40
  assign bank_fits = !bank_end[BASE_W] || (bank_end[BASE_W-1:0] == '0);
  assign arm_ok = (state_q[cmd_slot] == ST_IDLE)
      && (regs_skt_way_mask[cfg_q[cmd_slot].part] != '0) && bank_fits
      && !(cfg_q[cmd_slot].count_sketch && (arm_mode.add_mode == ADD_USAT));
  assign retire_ok = (state_q[cmd_slot] == ST_ACTIVE) && !enable_q;

  // Refuse per register
  always_comb begin
    refused = 1'b0;
    case (sel)
      SEL_NONE: refused = 1'b1;
      SEL_EPOCH: refused = write && enable_q;
      SEL_CMD:
      refused = write && ((cmd == CMD_BAD) || ((cmd == CMD_ARM) && !arm_ok)
          || ((cmd == CMD_RETIRE) && !retire_ok));
      SEL_STATUS: refused = write;
      SEL_DATA: begin
        if (word_kind == WORD_RESERVED) begin
          refused = 1'b1;
        end else if (write) begin
          refused = (state_q[data_slot] != ST_IDLE) || ((word_kind == WORD_GEOMETRY)
              && ((merged[3:0] < 4'(K_MIN)) || (merged[3:0] > 4'(K_MAX))));
        end
      end
      default: refused = 1'b0;
    endcase
  end

  // Answer at once, except a RAM word read, which waits one cycle for the RAM
  assign data_read_issue = regs_skt_acc_valid && (sel == SEL_DATA) && !write
      && (word_kind == WORD_RAM) && !data_read_q && !load_q;

  always_comb begin
    skt_regs_acc_ready = 1'b1;
    if ((sel == SEL_DATA) && !write && (word_kind == WORD_RAM)) begin
      skt_regs_acc_ready = data_read_q;
    end
  end

  assign read_value = ((sel == SEL_CMD) || refused) ? '0 : old_value;
  assign skt_regs_acc_rdata = (regs_skt_acc_valid && !write) ? read_value : '0;
  assign skt_regs_acc_err = regs_skt_acc_valid && refused;
  assign access_done = regs_skt_acc_valid && skt_regs_acc_ready;
  assign write_ok = access_done && write && !refused;

  assign epoch_write = write_ok && (sel == SEL_EPOCH);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_cmd_go
    assign arm_go[slot] = write_ok && (sel == SEL_CMD) && (cmd == CMD_ARM)
        && (cmd_slot == 1'(slot));
    assign retire_go[slot] = write_ok && (sel == SEL_CMD) && (cmd == CMD_RETIRE)
        && (cmd_slot == 1'(slot));
  end

  // Update the engine registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      epoch_q      <= '0;
      index_slot_q <= 1'b0;
      index_word_q <= '0;
      data_read_q  <= 1'b0;
    end else begin
      if (write_ok && (sel == SEL_CTRL)) begin
        enable_q <= merged[0];
      end
      if (epoch_write) begin
        epoch_q <= merged[EPOCH_W-1:0];
      end else if (pipe_slot_swap_go) begin
        epoch_q <= pipe_slot_swap_epoch;
      end
      if (write_ok && (sel == SEL_INDEX)) begin
        index_word_q <= merged[5:0];
        index_slot_q <= merged[8];
      end else if (access_done && (sel == SEL_DATA)) begin
        index_word_q <= index_word_q + 1'b1;
      end
      if (data_read_issue) begin
        data_read_q <= 1'b1;
      end else if (access_done) begin
        data_read_q <= 1'b0;
      end
    end
  end

  // Write the configuration words kept in flops, and copy the mode at ARM
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_cfg
    logic data_write;

    assign data_write = write_ok && (sel == SEL_DATA) && (data_slot == 1'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[slot] <= CFG_RESET;
      end else begin
        if (data_write && (word_kind == WORD_BASE_LO)) begin
          cfg_q[slot].base[23:0] <= merged[31:8];
        end
        if (data_write && (word_kind == WORD_BASE_HI)) begin
          cfg_q[slot].base[BASE_W-1:24] <= merged[7:0];
        end
        if (data_write && (word_kind == WORD_GEOMETRY)) begin
          cfg_q[slot].k            <= merged[3:0];
          cfg_q[slot].count_sketch <= merged[4];
          cfg_q[slot].part         <= merged[10:8];
        end
        if (arm_go[slot]) begin
          cfg_q[slot].mode <= arm_mode;
        end
      end
    end
  end

  // Seeds and H3 words: row {slot, word[5:1]}, the odd word in the upper half
  assign ram_we    = write_ok && (sel == SEL_DATA) && (word_kind == WORD_RAM);
  assign ram_waddr = {data_slot, index_word_q[5:1]};
  assign ram_wdata = {regs_skt_acc.wdata, regs_skt_acc.wdata};
  assign ram_wmask = index_word_q[0] ? {byte_mask, 32'h0} : {32'h0, byte_mask};
  assign ram_re    = load_q || data_read_issue;
  assign ram_raddr = load_q ? {load_slot_q, load_row_q} : {data_slot, index_word_q[5:1]};

  frb_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(LOAD_W)
  ) u_seed_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask(ram_wmask)
  );

  // Copy the new active slot's 32 RAM rows into the hash flops after a swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q        <= 1'b0;
      load_slot_q   <= 1'b0;
      load_row_q    <= '0;
      capture_q     <= 1'b0;
      capture_row_q <= '0;
    end else begin
      if (pipe_slot_swap_go) begin
        load_q      <= 1'b1;
        load_slot_q <= next_q;
        load_row_q  <= '0;
      end else if (load_q) begin
        load_row_q <= load_row_q + 1'b1;
        if (load_row_q == '1) begin
          load_q <= 1'b0;
        end
      end
      capture_q <= load_q;
      if (load_q) begin
        capture_row_q <= load_row_q;
      end
    end
  end

  assign slot_hash_load_valid = capture_q;
  assign slot_hash_load_row   = capture_row_q;
  assign slot_hash_load_data  = ram_rdata;

  // Step each slot through its states
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic swap_in;
    logic swap_out;
    logic cmd_fire;
    logic done;

    assign swap_in = pipe_slot_swap_go && (next_q == 1'(slot));
    assign swap_out = pipe_slot_swap_go && (state_q[slot] == ST_ACTIVE);
    assign cmd_fire = skt_mnt_cmd_valid[slot] && mnt_skt_cmd_ready[slot];
    assign done = mnt_skt_cmd_done[slot]
        && ((phase_q[slot] == PH_DONE) || ((phase_q[slot] == PH_CMD) && cmd_fire));
    assign to_ready[slot] = done && (state_q[slot] == ST_CLEARING);
    assign to_idle[slot] = done && (state_q[slot] == ST_RETIRING);
    assign is_active[slot] = (state_q[slot] == ST_ACTIVE);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot]      <= ST_IDLE;
        phase_q[slot]      <= PH_NONE;
        marker_req_q[slot] <= 1'b0;
        marker_ack_q[slot] <= '0;
      end else begin
        if (arm_go[slot]) begin
          state_q[slot] <= ST_CLEARING;
          phase_q[slot] <= PH_CMD;
        end else if (swap_in) begin
          state_q[slot] <= ST_ACTIVE;
        end else if (swap_out || retire_go[slot]) begin
          state_q[slot] <= ST_RETIRING;
          phase_q[slot] <= PH_MARKERS;
        end else if (to_ready[slot]) begin
          state_q[slot] <= ST_READY;
          phase_q[slot] <= PH_NONE;
        end else if (to_idle[slot]) begin
          state_q[slot] <= ST_IDLE;
          phase_q[slot] <= PH_NONE;
        end else if ((phase_q[slot] == PH_MARKERS) && !marker_req_q[slot]
            && (marker_ack_q[slot] == '1)) begin
          phase_q[slot] <= PH_CMD;
        end else if (cmd_fire) begin
          phase_q[slot] <= PH_DONE;
        end

        // Send one EPOCH marker down every slice and collect the four acknowledgements
        if (swap_out || retire_go[slot]) begin
          marker_req_q[slot] <= 1'b1;
        end else if (pipe_slot_marker_take[slot]) begin
          marker_req_q[slot] <= 1'b0;
        end
        if (swap_out || retire_go[slot]) begin
          marker_ack_q[slot] <= '0;
        end else if (pipe_slot_marker_ack[slot] != '0) begin
          marker_ack_q[slot] <= marker_ack_q[slot] | pipe_slot_marker_ack[slot];
        end
      end
    end

    // Name the bank's line range for the controller
    logic [    LA_W-1:0] start_la;
    logic [END_LA_W-1:0] lines;

    assign start_la = {cfg_q[slot].base, 2'b00};
    assign lines = END_LA_W'(1) << (cfg_q[slot].k + 4'(cfg_q[slot].mode.lane_w) - 4'd4);

    always_comb begin
      skt_mnt_cmd_valid[slot] = (phase_q[slot] == PH_CMD);
      skt_mnt_cmd[slot].op = (state_q[slot] == ST_CLEARING) ? MNT_ZERO : MNT_CLEAN_INVAL;
      skt_mnt_cmd[slot].by_range = 1'b1;
      skt_mnt_cmd[slot].part = cfg_q[slot].part;
      skt_mnt_cmd[slot].start_la = start_la;
      skt_mnt_cmd[slot].end_la = {1'b0, start_la} + lines;
    end
  end

  // Toggle NEXT at every swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q       <= 1'b0;
      slot_idle_q  <= 1'b0;
      slot_ready_q <= 1'b0;
    end else begin
      if (pipe_slot_swap_go) begin
        next_q <= !next_q;
      end
      slot_idle_q  <= |to_idle;
      slot_ready_q <= |to_ready;
    end
  end

  assign skt_regs_slot_idle  = slot_idle_q;
  assign skt_regs_slot_ready = slot_ready_q;

  // Report the partitions that the slots' ZERO and CLEAN commands need
  always_comb begin
    skt_regs_part_busy = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (state_q[s] != ST_IDLE) begin
        skt_regs_part_busy[cfg_q[s].part] = 1'b1;
      end
    end
  end

  // Report the engine state to the pipeline
  assign slot_pipe_enable       = enable_q;
  assign slot_pipe_epoch        = epoch_q;
  assign slot_pipe_active_valid = |is_active;
  assign slot_pipe_active_slot  = is_active[1];
  assign slot_pipe_next_ready   = (state_q[next_q] == ST_READY);
  assign slot_pipe_loading      = load_q || capture_q;
  assign slot_pipe_retire       = (retire_go != '0);
  assign slot_pipe_epoch_write  = epoch_write;
  assign slot_pipe_next_slot    = next_q;
  assign slot_pipe_marker_req   = marker_req_q;
  assign slot_pipe_cfg          = cfg_q;

endmodule
