// Maintenance arrival-order reference

module frb_maint_order_ref #(
    parameter int NUM_ORG = 4
) (
    input logic clk,
    input logic rst_n,

    // Arrivals and completions, one bit per origin; same-cycle arrivals
    // count in origin order
    input logic [NUM_ORG-1:0] arrive,
    input logic [NUM_ORG-1:0] done,

    output logic done_in_order,
    output logic slot_overflow
);

  // Each origin holds up to two commands, slot 0 the older; before_q[a][b] is
  // set when the command in slot a arrived before the one in slot b
  localparam int SLOTS = 2 * NUM_ORG;
  localparam int SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0]                  held_q;
  logic [SLOTS-1:0][     SLOTS-1:0] before_q;
  logic [SLOTS-1:0]                  held_d;
  logic [SLOTS-1:0]                  is_new;
  logic [SLOTS-1:0][    SLOT_W-1:0] slot_src;
  logic [SLOTS-1:0][     SLOTS-1:0] before_d;

  always_comb begin
    done_in_order = 1'b1;
    slot_overflow = 1'b0;
    held_d        = '0;
    is_new        = '0;
    for (int o = 0; o < NUM_ORG; o++) begin
      // A completion takes the older command, which no held command may precede
      if (done[o]) begin
        if (!held_q[2*o]) begin
          done_in_order = 1'b0;
        end
        for (int x = 0; x < SLOTS; x++) begin
          if (held_q[x] && before_q[x][2*o]) begin
            done_in_order = 1'b0;
          end
        end
      end

      // Pop, then push behind
      slot_src[2*o]   = done[o] ? SLOT_W'(2 * o + 1) : SLOT_W'(2 * o);
      slot_src[2*o+1] = SLOT_W'(2 * o + 1);
      held_d[2*o]     = done[o] ? held_q[2*o+1] : held_q[2*o];
      held_d[2*o+1]   = done[o] ? 1'b0 : held_q[2*o+1];
      if (arrive[o]) begin
        if (!held_d[2*o]) begin
          held_d[2*o] = 1'b1;
          is_new[2*o] = 1'b1;
        end else if (!held_d[2*o+1]) begin
          held_d[2*o+1] = 1'b1;
          is_new[2*o+1] = 1'b1;
        end else begin
          slot_overflow = 1'b1;
        end
      end
    end

    // Order new commands behind every held one, and by origin among themselves
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = 0; b < SLOTS; b++) begin
        if (is_new[a] && is_new[b]) begin
          before_d[a][b] = (a / 2) < (b / 2);
        end else if (is_new[b]) begin
          before_d[a][b] = 1'b1;
        end else if (is_new[a]) begin
          before_d[a][b] = 1'b0;
        end else begin
          before_d[a][b] = before_q[slot_src[a]][slot_src[b]];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      before_q <= '0;
    end else begin
      held_q   <= held_d;
      before_q <= before_d;
    end
  end

endmodule
