// Register block checker

module frb_regs_chk
  import frb_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      apb_psel,
    input logic                                      apb_penable,
    input logic                                      apb_pwrite,
    input logic       [APB_ADDR_W-1:0]               apb_paddr,
    input logic       [APB_DATA_W-1:0]               apb_pwdata,
    input logic       [           3:0]               apb_pstrb,
    input logic                                      apb_pready,
    input logic       [APB_DATA_W-1:0]               apb_prdata,
    input logic                                      apb_pslverr,
    input logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,
    input part_mode_t [ NUM_PARTS-1:0]               regs_slc_part_mode,
    input logic       [     IRQ_W-1:0]               irq_status_q,
    input logic       [     IRQ_W-1:0]               irq_enable_q,
    input logic                                      irq
);

  logic access;

  assign access = apb_psel && apb_penable && apb_pready;

  // Requester side of APB
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  a_held_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !apb_penable);

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_pwrite |-> apb_pstrb == '0);

  // Completer side; PREADY matters only in the access phase, and a reset shorter
  // than a clock leaves it low for one cycle with no transfer open
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      rst_n
  ) |-> apb_pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> access);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pwrite && apb_pslverr |-> apb_prdata == '0);

  a_refused_write_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pwrite && apb_pslverr |=>
      $stable(
      regs_slc_way_mask
  ) && $stable(
      regs_slc_part_mode
  ) && $stable(
      irq_enable_q
  ));

  // Invariants
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    a_mode_encoded :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_slc_part_mode[p].lane_w != 2'd3) && (regs_slc_part_mode[p].add_mode != 2'd3));
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

endmodule

bind frb_regs frb_regs_chk u_frb_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pready        (apb_pready),
    .apb_prdata        (apb_prdata),
    .apb_pslverr       (apb_pslverr),
    .regs_slc_way_mask (regs_slc_way_mask),
    .regs_slc_part_mode(regs_slc_part_mode),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q),
    .irq               (irq)
);
