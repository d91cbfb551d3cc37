// Register block checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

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
    input logic                                      regs_skt_acc_valid,
    input reg_acc_t                                  regs_skt_acc,
    input logic                                      skt_regs_acc_ready,
    input logic                                      regs_stash_acc_valid,
    input reg_acc_t                                  regs_stash_acc,
    input logic                                      stash_regs_acc_ready,
    input logic                                      regs_mnt_acc_valid,
    input reg_acc_t                                  regs_mnt_acc,
    input logic                                      mnt_regs_acc_ready,
    input logic                                      stash_regs_ring_en,
    input logic       [    PART_W-1:0]               stash_regs_ring_part,
    input logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,
    input part_mode_t [ NUM_PARTS-1:0]               regs_slc_part_mode,
    input logic       [     IRQ_W-1:0]               irq_status_q,
    input logic       [     IRQ_W-1:0]               irq_enable_q,
    input logic                                      irq,
    input logic       [     IRQ_W-1:0]               irq_set,
    input logic       [     IRQ_W-1:0]               irq_clear
);

  logic     access;
  reg_acc_t bus_acc;

  assign bus_acc = '{write: apb_pwrite, addr: apb_paddr, wdata: apb_pwdata, strb: apb_pstrb};

  assign access  = apb_psel && apb_penable && apb_pready;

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
  // than a clock leaves it low for one cycle with no transfer open. Only SLOT_DATA
  // may insert wait states.
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      rst_n
  ) && !regs_skt_acc_valid |-> apb_pready);

  a_wait_only_slot_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid && !skt_regs_acc_ready |->
      regs_skt_acc.addr[APB_ADDR_W-1:2] == REG_SLOT_DATA[APB_ADDR_W-1:2]);

  a_stash_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_stash_acc_valid |-> stash_regs_acc_ready);

  a_maint_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mnt_acc_valid |-> mnt_regs_acc_ready);

  // Window accesses
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_skt_acc_valid, regs_stash_acc_valid, regs_mnt_acc_valid}
  ));

  a_window_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid || regs_stash_acc_valid || regs_mnt_acc_valid |-> apb_psel && apb_penable);

  a_window_matches_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid || regs_stash_acc_valid || regs_mnt_acc_valid |->
      (bus_acc == regs_skt_acc) && (bus_acc == regs_stash_acc) && (bus_acc == regs_mnt_acc));

  a_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid && !skt_regs_acc_ready |=> !rst_n ||
      (regs_skt_acc_valid && $stable(
      regs_skt_acc
  )));

  // The enabled ring's partition never loses its last way through this block
  a_ring_mask_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_regs_ring_en && (regs_slc_way_mask[stash_regs_ring_part] != '0) ##1
      stash_regs_ring_en && $stable(
      stash_regs_ring_part
  ) |-> regs_slc_way_mask[stash_regs_ring_part] != '0);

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

  // cover points

  c_irq_event_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_set & irq_clear) != '0);

endmodule

bind frb_regs frb_regs_chk u_frb_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pready          (apb_pready),
    .apb_prdata          (apb_prdata),
    .apb_pslverr         (apb_pslverr),
    .regs_skt_acc_valid  (regs_skt_acc_valid),
    .regs_skt_acc        (regs_skt_acc),
    .skt_regs_acc_ready  (skt_regs_acc_ready),
    .regs_stash_acc_valid(regs_stash_acc_valid),
    .regs_stash_acc      (regs_stash_acc),
    .stash_regs_acc_ready(stash_regs_acc_ready),
    .regs_mnt_acc_valid  (regs_mnt_acc_valid),
    .regs_mnt_acc        (regs_mnt_acc),
    .mnt_regs_acc_ready  (mnt_regs_acc_ready),
    .stash_regs_ring_en  (stash_regs_ring_en),
    .stash_regs_ring_part(stash_regs_ring_part),
    .regs_slc_way_mask   (regs_slc_way_mask),
    .regs_slc_part_mode  (regs_slc_part_mode),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .irq                 (irq),
    .irq_set             (irq_set),
    .irq_clear           (irq_clear)
);
