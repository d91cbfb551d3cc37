// Fribourg-LLC top level

module frb_top
  import frb_pkg::*;
#(
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,

    // AXI5 subordinate port 0
    input  logic                  s0_axi_awvalid,
    output logic                  s0_axi_awready,
    input  logic [  AXI_ID_W-1:0] s0_axi_awid,
    input  logic [    ADDR_W-1:0] s0_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s0_axi_awlen,
    input  logic [           2:0] s0_axi_awsize,
    input  logic [           1:0] s0_axi_awburst,
    input  logic                  s0_axi_awlock,
    input  logic [           3:0] s0_axi_awcache,
    input  logic [           2:0] s0_axi_awprot,
    input  logic [           3:0] s0_axi_awqos,
    input  logic [AXI_USER_W-1:0] s0_axi_awuser,
    input  logic [    ATOP_W-1:0] s0_axi_awatop,
    input  logic                  s0_axi_wvalid,
    output logic                  s0_axi_wready,
    input  logic [    DATA_W-1:0] s0_axi_wdata,
    input  logic [    STRB_W-1:0] s0_axi_wstrb,
    input  logic                  s0_axi_wlast,
    output logic                  s0_axi_bvalid,
    input  logic                  s0_axi_bready,
    output logic [  AXI_ID_W-1:0] s0_axi_bid,
    output logic [           1:0] s0_axi_bresp,
    input  logic                  s0_axi_arvalid,
    output logic                  s0_axi_arready,
    input  logic [  AXI_ID_W-1:0] s0_axi_arid,
    input  logic [    ADDR_W-1:0] s0_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s0_axi_arlen,
    input  logic [           2:0] s0_axi_arsize,
    input  logic [           1:0] s0_axi_arburst,
    input  logic                  s0_axi_arlock,
    input  logic [           3:0] s0_axi_arcache,
    input  logic [           2:0] s0_axi_arprot,
    input  logic [           3:0] s0_axi_arqos,
    input  logic [AXI_USER_W-1:0] s0_axi_aruser,
    output logic                  s0_axi_rvalid,
    input  logic                  s0_axi_rready,
    output logic [  AXI_ID_W-1:0] s0_axi_rid,
    output logic [    DATA_W-1:0] s0_axi_rdata,
    output logic [           1:0] s0_axi_rresp,
    output logic                  s0_axi_rlast,

    // AXI5 subordinate port 1
    input  logic                  s1_axi_awvalid,
    output logic                  s1_axi_awready,
    input  logic [  AXI_ID_W-1:0] s1_axi_awid,
    input  logic [    ADDR_W-1:0] s1_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s1_axi_awlen,
    input  logic [           2:0] s1_axi_awsize,
    input  logic [           1:0] s1_axi_awburst,
    input  logic                  s1_axi_awlock,
    input  logic [           3:0] s1_axi_awcache,
    input  logic [           2:0] s1_axi_awprot,
    input  logic [           3:0] s1_axi_awqos,
    input  logic [AXI_USER_W-1:0] s1_axi_awuser,
    input  logic [    ATOP_W-1:0] s1_axi_awatop,
    input  logic                  s1_axi_wvalid,
    output logic                  s1_axi_wready,
    input  logic [    DATA_W-1:0] s1_axi_wdata,
    input  logic [    STRB_W-1:0] s1_axi_wstrb,
    input  logic                  s1_axi_wlast,
    output logic                  s1_axi_bvalid,
    input  logic                  s1_axi_bready,
    output logic [  AXI_ID_W-1:0] s1_axi_bid,
    output logic [           1:0] s1_axi_bresp,
    input  logic                  s1_axi_arvalid,
    output logic                  s1_axi_arready,
    input  logic [  AXI_ID_W-1:0] s1_axi_arid,
    input  logic [    ADDR_W-1:0] s1_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s1_axi_arlen,
    input  logic [           2:0] s1_axi_arsize,
    input  logic [           1:0] s1_axi_arburst,
    input  logic                  s1_axi_arlock,
    input  logic [           3:0] s1_axi_arcache,
    input  logic [           2:0] s1_axi_arprot,
    input  logic [           3:0] s1_axi_arqos,
    input  logic [AXI_USER_W-1:0] s1_axi_aruser,
    output logic                  s1_axi_rvalid,
    input  logic                  s1_axi_rready,
    output logic [  AXI_ID_W-1:0] s1_axi_rid,
    output logic [    DATA_W-1:0] s1_axi_rdata,
    output logic [           1:0] s1_axi_rresp,
    output logic                  s1_axi_rlast,

    // AXI4 memory manager
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [ MEM_ID_W-1:0] m_axi_awid,
    output logic [   ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output logic [   DATA_W-1:0] m_axi_wdata,
    output logic [   STRB_W-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  logic [ MEM_ID_W-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [ MEM_ID_W-1:0] m_axi_arid,
    output logic [   ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [ MEM_ID_W-1:0] m_axi_rid,
    input  logic [   DATA_W-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,

    // Digest stream
    input  logic             dig_tvalid,
    output logic             dig_tready,
    input  logic [DIG_W-1:0] dig_tdata,

    // Stash stream
    input  logic              stash_tvalid,
    output logic              stash_tready,
    input  logic [DATA_W-1:0] stash_tdata,
    input  logic              stash_tlast,

    // APB4 completer
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    output logic irq
);

  // AXI subordinate channels, packed per port
  logic       [ NUM_PORTS-1:0]               axi_ing_aw_valid;
  logic       [ NUM_PORTS-1:0]               ing_axi_aw_ready;
  axi_aw_t    [ NUM_PORTS-1:0]               axi_ing_aw;
  logic       [ NUM_PORTS-1:0]               axi_ing_w_valid;
  logic       [ NUM_PORTS-1:0]               ing_axi_w_ready;
  axi_w_t     [ NUM_PORTS-1:0]               axi_ing_w;
  logic       [ NUM_PORTS-1:0]               axi_ing_ar_valid;
  logic       [ NUM_PORTS-1:0]               ing_axi_ar_ready;
  axi_ar_t    [ NUM_PORTS-1:0]               axi_ing_ar;
  logic       [ NUM_PORTS-1:0]               trk_axi_r_valid;
  logic       [ NUM_PORTS-1:0]               axi_trk_r_ready;
  axi_r_t     [ NUM_PORTS-1:0]               trk_axi_r;
  logic       [ NUM_PORTS-1:0]               trk_axi_b_valid;
  logic       [ NUM_PORTS-1:0]               axi_trk_b_ready;
  axi_b_t     [ NUM_PORTS-1:0]               trk_axi_b;

  // Ingress to order tracker
  logic       [ NUM_PORTS-1:0]               ing_trk_rd_valid;
  logic       [ NUM_PORTS-1:0]               trk_ing_rd_ready;
  logic       [ NUM_PORTS-1:0][RD_TAG_W-1:0] trk_ing_rd_slot;
  rd_visit_t  [ NUM_PORTS-1:0]               ing_trk_rd;
  logic       [ NUM_PORTS-1:0]               ing_trk_wr_valid;
  logic       [ NUM_PORTS-1:0]               trk_ing_wr_ready;
  logic       [ NUM_PORTS-1:0][WR_TAG_W-1:0] trk_ing_wr_entry;
  wr_burst_t  [ NUM_PORTS-1:0]               ing_trk_wr;
  logic       [ NUM_PORTS-1:0]               ing_trk_wvisit_valid;
  wr_visit_t  [ NUM_PORTS-1:0]               ing_trk_wvisit;

  // Sources to crossbar
  logic       [ NUM_PORTS-1:0]               ing_xbar_req_valid;
  logic       [ NUM_PORTS-1:0]               xbar_ing_req_ready;
  logic       [ NUM_PORTS-1:0][ SLICE_W-1:0] ing_xbar_req_slice;
  req_flit_t  [ NUM_PORTS-1:0]               ing_xbar_req_flit;
  logic       [ NUM_PORTS-1:0]               xbar_ing_rsp_valid;
  rsp_t       [ NUM_PORTS-1:0]               xbar_ing_rsp;
  logic                                      stash_xbar_req_valid;
  logic                                      xbar_stash_req_ready;
  logic       [   SLICE_W-1:0]               stash_xbar_req_slice;
  req_flit_t                                 stash_xbar_req_flit;
  logic                                      stash_xbar_req_hint;
  logic       [   SLICE_W-1:0]               stash_xbar_req_hint_slice;
  logic       [NUM_SLICES-1:0]               skt_xbar_req_valid;
  logic       [NUM_SLICES-1:0]               xbar_skt_req_ready;
  req_flit_t  [NUM_SLICES-1:0]               skt_xbar_req_flit;
  logic       [NUM_SLICES-1:0]               mnt_xbar_req_valid;
  logic       [NUM_SLICES-1:0]               xbar_mnt_req_ready;
  req_flit_t  [NUM_SLICES-1:0]               mnt_xbar_req_flit;
  logic       [NUM_SLICES-1:0]               xbar_skt_rsp_valid;
  rsp_t       [NUM_SLICES-1:0]               xbar_skt_rsp;
  logic       [NUM_SLICES-1:0]               xbar_stash_rsp_valid;
  rsp_t       [NUM_SLICES-1:0]               xbar_stash_rsp;
  logic       [NUM_SLICES-1:0]               xbar_mnt_rsp_valid;
  rsp_t       [NUM_SLICES-1:0]               xbar_mnt_rsp;

  // Crossbar to slices
  logic       [NUM_SLICES-1:0][ NUM_SRC-1:0] xbar_slc_req_valid;
  logic       [NUM_SLICES-1:0][ NUM_SRC-1:0] slc_xbar_req_ready;
  req_flit_t  [NUM_SLICES-1:0][ NUM_SRC-1:0] xbar_slc_req_flit;
  logic       [NUM_SLICES-1:0][ NUM_SRC-1:0] xbar_slc_req_hint;
  logic       [NUM_SLICES-1:0]               slc_xbar_rsp_valid;
  logic       [NUM_SLICES-1:0]               xbar_slc_rsp_ready;
  rsp_t       [NUM_SLICES-1:0]               slc_xbar_rsp;

  // Slices to memory interface
  logic       [NUM_SLICES-1:0]               slc_mif_ar_valid;
  logic       [NUM_SLICES-1:0]               mif_slc_ar_ready;
  fill_req_t  [NUM_SLICES-1:0]               slc_mif_ar;
  logic       [NUM_SLICES-1:0]               mif_slc_r_valid;
  fill_beat_t                                mif_slc_r;
  logic       [NUM_SLICES-1:0]               slc_mif_aw_valid;
  logic       [NUM_SLICES-1:0]               mif_slc_aw_ready;
  wb_req_t    [NUM_SLICES-1:0]               slc_mif_aw;
  logic       [NUM_SLICES-1:0]               slc_mif_w_valid;
  logic       [NUM_SLICES-1:0]               mif_slc_w_ready;
  wb_beat_t   [NUM_SLICES-1:0]               slc_mif_w;
  logic       [NUM_SLICES-1:0]               mif_slc_b_valid;
  wb_rsp_t                                   mif_slc_b;

  // Memory interface to the manager port
  maxi_a_t                                   mif_axi_aw;
  axi_w_t                                    mif_axi_w;
  maxi_a_t                                   mif_axi_ar;
  maxi_b_t                                   axi_mif_b;
  maxi_r_t                                   axi_mif_r;

  // Configuration, status and reset walk
  logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask;
  part_mode_t [ NUM_PARTS-1:0]               regs_slc_part_mode;
  slice_evt_t [NUM_SLICES-1:0]               slc_regs_evt;
  logic       [NUM_SLICES-1:0]               slc_top_init_done;
  logic       [NUM_SLICES-1:0][ NUM_WBB-1:0] slc_mnt_wbb_busy;
  logic                                      top_init_done_q;

  // Engines, maintenance and register windows
  logic       [NUM_MNT_ORG-1:0]              org_mnt_cmd_valid;
  logic       [NUM_MNT_ORG-1:0]              mnt_org_cmd_ready;
  maint_cmd_t [NUM_MNT_ORG-1:0]              org_mnt_cmd;
  logic       [NUM_MNT_ORG-1:0]              mnt_org_cmd_done;
  logic                                      regs_skt_acc_valid;
  reg_acc_t                                  regs_skt_acc;
  logic                                      skt_regs_acc_ready;
  logic       [ APB_DATA_W-1:0]              skt_regs_acc_rdata;
  logic                                      skt_regs_acc_err;
  logic                                      regs_stash_acc_valid;
  reg_acc_t                                  regs_stash_acc;
  logic                                      stash_regs_acc_ready;
  logic       [ APB_DATA_W-1:0]              stash_regs_acc_rdata;
  logic                                      stash_regs_acc_err;
  logic                                      regs_mnt_acc_valid;
  reg_acc_t                                  regs_mnt_acc;
  logic                                      mnt_regs_acc_ready;
  logic       [ APB_DATA_W-1:0]              mnt_regs_acc_rdata;
  logic                                      mnt_regs_acc_err;
  logic                                      stash_regs_ring_en;
  logic       [     PART_W-1:0]              stash_regs_ring_part;
  logic                                      stash_regs_work_busy;
  logic       [     PART_W-1:0]              stash_regs_work_part;
  logic       [  NUM_PARTS-1:0]              skt_regs_part_busy;
  logic                                      stash_regs_ready;
  logic                                      mnt_regs_busy;
  logic                                      skt_regs_digest_drop;
  logic                                      skt_regs_slot_idle;
  logic                                      skt_regs_slot_ready;
  logic                                      stash_regs_drop;
  logic                                      stash_regs_malformed;
  logic                                      mnt_regs_done;

  // Pack port 0
  assign axi_ing_aw_valid[0] = s0_axi_awvalid;
  assign axi_ing_aw[0].id    = s0_axi_awid;
  assign axi_ing_aw[0].addr  = s0_axi_awaddr;
  assign axi_ing_aw[0].len   = s0_axi_awlen;
  assign axi_ing_aw[0].size  = s0_axi_awsize;
  assign axi_ing_aw[0].burst = s0_axi_awburst;
  assign axi_ing_aw[0].lock  = s0_axi_awlock;
  assign axi_ing_aw[0].cache = s0_axi_awcache;
  assign axi_ing_aw[0].prot  = s0_axi_awprot;
  assign axi_ing_aw[0].qos   = s0_axi_awqos;
  assign axi_ing_aw[0].user  = s0_axi_awuser;
  assign axi_ing_aw[0].atop  = s0_axi_awatop;
  assign s0_axi_awready      = ing_axi_aw_ready[0];

  assign axi_ing_w_valid[0]  = s0_axi_wvalid;
  assign axi_ing_w[0].data   = s0_axi_wdata;
  assign axi_ing_w[0].strb   = s0_axi_wstrb;
  assign axi_ing_w[0].last   = s0_axi_wlast;
  assign s0_axi_wready       = ing_axi_w_ready[0];

  assign axi_ing_ar_valid[0] = s0_axi_arvalid;
  assign axi_ing_ar[0].id    = s0_axi_arid;
  assign axi_ing_ar[0].addr  = s0_axi_araddr;
  assign axi_ing_ar[0].len   = s0_axi_arlen;
  assign axi_ing_ar[0].size  = s0_axi_arsize;
  assign axi_ing_ar[0].burst = s0_axi_arburst;
  assign axi_ing_ar[0].lock  = s0_axi_arlock;
  assign axi_ing_ar[0].cache = s0_axi_arcache;
  assign axi_ing_ar[0].prot  = s0_axi_arprot;
  assign axi_ing_ar[0].qos   = s0_axi_arqos;
  assign axi_ing_ar[0].user  = s0_axi_aruser;
  assign s0_axi_arready      = ing_axi_ar_ready[0];

  assign s0_axi_bvalid       = trk_axi_b_valid[0];
  assign s0_axi_bid          = trk_axi_b[0].id;
  assign s0_axi_bresp        = trk_axi_b[0].resp;
  assign axi_trk_b_ready[0]  = s0_axi_bready;

  assign s0_axi_rvalid       = trk_axi_r_valid[0];
  assign s0_axi_rid          = trk_axi_r[0].id;
  assign s0_axi_rdata        = trk_axi_r[0].data;
  assign s0_axi_rresp        = trk_axi_r[0].resp;
  assign s0_axi_rlast        = trk_axi_r[0].last;
  assign axi_trk_r_ready[0]  = s0_axi_rready;

  // Pack port 1
  assign axi_ing_aw_valid[1] = s1_axi_awvalid;
  assign axi_ing_aw[1].id    = s1_axi_awid;
  assign axi_ing_aw[1].addr  = s1_axi_awaddr;
  assign axi_ing_aw[1].len   = s1_axi_awlen;
  assign axi_ing_aw[1].size  = s1_axi_awsize;
  assign axi_ing_aw[1].burst = s1_axi_awburst;
  assign axi_ing_aw[1].lock  = s1_axi_awlock;
  assign axi_ing_aw[1].cache = s1_axi_awcache;
  assign axi_ing_aw[1].prot  = s1_axi_awprot;
  assign axi_ing_aw[1].qos   = s1_axi_awqos;
  assign axi_ing_aw[1].user  = s1_axi_awuser;
  assign axi_ing_aw[1].atop  = s1_axi_awatop;
  assign s1_axi_awready      = ing_axi_aw_ready[1];

  assign axi_ing_w_valid[1]  = s1_axi_wvalid;
  assign axi_ing_w[1].data   = s1_axi_wdata;
  assign axi_ing_w[1].strb   = s1_axi_wstrb;
  assign axi_ing_w[1].last   = s1_axi_wlast;
  assign s1_axi_wready       = ing_axi_w_ready[1];

  assign axi_ing_ar_valid[1] = s1_axi_arvalid;
  assign axi_ing_ar[1].id    = s1_axi_arid;
  assign axi_ing_ar[1].addr  = s1_axi_araddr;
  assign axi_ing_ar[1].len   = s1_axi_arlen;
  assign axi_ing_ar[1].size  = s1_axi_arsize;
  assign axi_ing_ar[1].burst = s1_axi_arburst;
  assign axi_ing_ar[1].lock  = s1_axi_arlock;
  assign axi_ing_ar[1].cache = s1_axi_arcache;
  assign axi_ing_ar[1].prot  = s1_axi_arprot;
  assign axi_ing_ar[1].qos   = s1_axi_arqos;
  assign axi_ing_ar[1].user  = s1_axi_aruser;
  assign s1_axi_arready      = ing_axi_ar_ready[1];

  assign s1_axi_bvalid       = trk_axi_b_valid[1];
  assign s1_axi_bid          = trk_axi_b[1].id;
  assign s1_axi_bresp        = trk_axi_b[1].resp;
  assign axi_trk_b_ready[1]  = s1_axi_bready;

  assign s1_axi_rvalid       = trk_axi_r_valid[1];
  assign s1_axi_rid          = trk_axi_r[1].id;
  assign s1_axi_rdata        = trk_axi_r[1].data;
  assign s1_axi_rresp        = trk_axi_r[1].resp;
  assign s1_axi_rlast        = trk_axi_r[1].last;
  assign axi_trk_r_ready[1]  = s1_axi_rready;

  // Register the end of the reset walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_init_done_q <= 1'b0;
    end else begin
      top_init_done_q <= &slc_top_init_done;
    end
  end

  // Ingress units and order trackers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    frb_axi_ingress #(
        .PORT(p)
    ) u_ingress (
        .clk                 (clk),
        .rst_n               (rst_n),
        .top_ing_ready_en    (top_init_done_q),
        .axi_ing_aw_valid    (axi_ing_aw_valid[p]),
        .ing_axi_aw_ready    (ing_axi_aw_ready[p]),
        .axi_ing_aw          (axi_ing_aw[p]),
        .axi_ing_w_valid     (axi_ing_w_valid[p]),
        .ing_axi_w_ready     (ing_axi_w_ready[p]),
        .axi_ing_w           (axi_ing_w[p]),
        .axi_ing_ar_valid    (axi_ing_ar_valid[p]),
        .ing_axi_ar_ready    (ing_axi_ar_ready[p]),
        .axi_ing_ar          (axi_ing_ar[p]),
        .ing_trk_rd_valid    (ing_trk_rd_valid[p]),
        .trk_ing_rd_ready    (trk_ing_rd_ready[p]),
        .trk_ing_rd_slot     (trk_ing_rd_slot[p]),
        .ing_trk_rd          (ing_trk_rd[p]),
        .ing_trk_wr_valid    (ing_trk_wr_valid[p]),
        .trk_ing_wr_ready    (trk_ing_wr_ready[p]),
        .trk_ing_wr_entry    (trk_ing_wr_entry[p]),
        .ing_trk_wr          (ing_trk_wr[p]),
        .ing_trk_wvisit_valid(ing_trk_wvisit_valid[p]),
        .ing_trk_wvisit      (ing_trk_wvisit[p]),
        .ing_xbar_req_valid  (ing_xbar_req_valid[p]),
        .xbar_ing_req_ready  (xbar_ing_req_ready[p]),
        .ing_xbar_req_slice  (ing_xbar_req_slice[p]),
        .ing_xbar_req_flit   (ing_xbar_req_flit[p]),
        .regs_ing_part_mode  (regs_slc_part_mode)
    );

    frb_order_tracker u_tracker (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ing_trk_rd_valid    (ing_trk_rd_valid[p]),
        .trk_ing_rd_ready    (trk_ing_rd_ready[p]),
        .trk_ing_rd_slot     (trk_ing_rd_slot[p]),
        .ing_trk_rd          (ing_trk_rd[p]),
        .ing_trk_wr_valid    (ing_trk_wr_valid[p]),
        .trk_ing_wr_ready    (trk_ing_wr_ready[p]),
        .trk_ing_wr_entry    (trk_ing_wr_entry[p]),
        .ing_trk_wr          (ing_trk_wr[p]),
        .ing_trk_wvisit_valid(ing_trk_wvisit_valid[p]),
        .ing_trk_wvisit      (ing_trk_wvisit[p]),
        .xbar_trk_rsp_valid  (xbar_ing_rsp_valid[p]),
        .xbar_trk_rsp        (xbar_ing_rsp[p]),
        .trk_axi_r_valid     (trk_axi_r_valid[p]),
        .axi_trk_r_ready     (axi_trk_r_ready[p]),
        .trk_axi_r           (trk_axi_r[p]),
        .trk_axi_b_valid     (trk_axi_b_valid[p]),
        .axi_trk_b_ready     (axi_trk_b_ready[p]),
        .trk_axi_b           (trk_axi_b[p])
    );
  end

  // Sketch engine
  frb_sketch u_sketch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_skt_en          (top_init_done_q),
      .dig_tvalid          (dig_tvalid),
      .dig_tready          (dig_tready),
      .dig_tdata           (dig_tdata),
      .skt_slc_req_valid   (skt_xbar_req_valid),
      .slc_skt_req_ready   (xbar_skt_req_ready),
      .skt_slc_req_flit    (skt_xbar_req_flit),
      .slc_skt_rsp_valid   (xbar_skt_rsp_valid),
      .slc_skt_rsp         (xbar_skt_rsp),
      .skt_mnt_cmd_valid   (org_mnt_cmd_valid[ORG_SLOT1:ORG_SLOT0]),
      .mnt_skt_cmd_ready   (mnt_org_cmd_ready[ORG_SLOT1:ORG_SLOT0]),
      .skt_mnt_cmd         (org_mnt_cmd[ORG_SLOT1:ORG_SLOT0]),
      .mnt_skt_cmd_done    (mnt_org_cmd_done[ORG_SLOT1:ORG_SLOT0]),
      .regs_skt_acc_valid  (regs_skt_acc_valid),
      .regs_skt_acc        (regs_skt_acc),
      .skt_regs_acc_ready  (skt_regs_acc_ready),
      .skt_regs_acc_rdata  (skt_regs_acc_rdata),
      .skt_regs_acc_err    (skt_regs_acc_err),
      .regs_skt_way_mask   (regs_slc_way_mask),
      .regs_skt_part_mode  (regs_slc_part_mode),
      .skt_regs_part_busy  (skt_regs_part_busy),
      .skt_regs_digest_drop(skt_regs_digest_drop),
      .skt_regs_slot_idle  (skt_regs_slot_idle),
      .skt_regs_slot_ready (skt_regs_slot_ready)
  );

  // Stash engine
  frb_stash u_stash (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_stash_en             (top_init_done_q),
      .stash_tvalid             (stash_tvalid),
      .stash_tready             (stash_tready),
      .stash_tdata              (stash_tdata),
      .stash_tlast              (stash_tlast),
      .stash_xbar_req_valid     (stash_xbar_req_valid),
      .xbar_stash_req_ready     (xbar_stash_req_ready),
      .stash_xbar_req_slice     (stash_xbar_req_slice),
      .stash_xbar_req_flit      (stash_xbar_req_flit),
      .stash_xbar_req_hint      (stash_xbar_req_hint),
      .stash_xbar_req_hint_slice(stash_xbar_req_hint_slice),
      .slc_stash_rsp_valid      (xbar_stash_rsp_valid),
      .slc_stash_rsp            (xbar_stash_rsp),
      .stash_mnt_cmd_valid      (org_mnt_cmd_valid[ORG_STASH]),
      .mnt_stash_cmd_ready      (mnt_org_cmd_ready[ORG_STASH]),
      .stash_mnt_cmd            (org_mnt_cmd[ORG_STASH]),
      .mnt_stash_cmd_done       (mnt_org_cmd_done[ORG_STASH]),
      .regs_stash_acc_valid     (regs_stash_acc_valid),
      .regs_stash_acc           (regs_stash_acc),
      .stash_regs_acc_ready     (stash_regs_acc_ready),
      .stash_regs_acc_rdata     (stash_regs_acc_rdata),
      .stash_regs_acc_err       (stash_regs_acc_err),
      .regs_stash_way_mask      (regs_slc_way_mask),
      .stash_regs_ring_en       (stash_regs_ring_en),
      .stash_regs_ring_part     (stash_regs_ring_part),
      .stash_regs_work_busy     (stash_regs_work_busy),
      .stash_regs_work_part     (stash_regs_work_part),
      .stash_regs_ready         (stash_regs_ready),
      .stash_regs_drop          (stash_regs_drop),
      .stash_regs_malformed     (stash_regs_malformed)
  );

  // Maintenance controller and walkers
  frb_maint #(
      .SETS(SETS)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .top_mnt_en        (top_init_done_q),
      .org_mnt_cmd_valid (org_mnt_cmd_valid),
      .mnt_org_cmd_ready (mnt_org_cmd_ready),
      .org_mnt_cmd       (org_mnt_cmd),
      .mnt_org_cmd_done  (mnt_org_cmd_done),
      .mnt_slc_req_valid (mnt_xbar_req_valid),
      .slc_mnt_req_ready (xbar_mnt_req_ready),
      .mnt_slc_req_flit  (mnt_xbar_req_flit),
      .slc_mnt_rsp_valid (xbar_mnt_rsp_valid),
      .slc_mnt_rsp       (xbar_mnt_rsp),
      .slc_mnt_wbb_busy  (slc_mnt_wbb_busy),
      .regs_mnt_acc_valid(regs_mnt_acc_valid),
      .regs_mnt_acc      (regs_mnt_acc),
      .mnt_regs_acc_ready(mnt_regs_acc_ready),
      .mnt_regs_acc_rdata(mnt_regs_acc_rdata),
      .mnt_regs_acc_err  (mnt_regs_acc_err),
      .mnt_regs_busy     (mnt_regs_busy),
      .mnt_regs_done     (mnt_regs_done)
  );

  // Crossbar
  frb_xbar u_xbar (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_xbar_req_valid       (ing_xbar_req_valid),
      .xbar_ing_req_ready       (xbar_ing_req_ready),
      .ing_xbar_req_slice       (ing_xbar_req_slice),
      .ing_xbar_req_flit        (ing_xbar_req_flit),
      .stash_xbar_req_valid     (stash_xbar_req_valid),
      .xbar_stash_req_ready     (xbar_stash_req_ready),
      .stash_xbar_req_slice     (stash_xbar_req_slice),
      .stash_xbar_req_flit      (stash_xbar_req_flit),
      .stash_xbar_req_hint      (stash_xbar_req_hint),
      .stash_xbar_req_hint_slice(stash_xbar_req_hint_slice),
      .skt_xbar_req_valid       (skt_xbar_req_valid),
      .xbar_skt_req_ready       (xbar_skt_req_ready),
      .skt_xbar_req_flit        (skt_xbar_req_flit),
      .mnt_xbar_req_valid       (mnt_xbar_req_valid),
      .xbar_mnt_req_ready       (xbar_mnt_req_ready),
      .mnt_xbar_req_flit        (mnt_xbar_req_flit),
      .xbar_slc_req_valid       (xbar_slc_req_valid),
      .slc_xbar_req_ready       (slc_xbar_req_ready),
      .xbar_slc_req_flit        (xbar_slc_req_flit),
      .xbar_slc_req_hint        (xbar_slc_req_hint),
      .slc_xbar_rsp_valid       (slc_xbar_rsp_valid),
      .xbar_slc_rsp_ready       (xbar_slc_rsp_ready),
      .slc_xbar_rsp             (slc_xbar_rsp),
      .xbar_ing_rsp_valid       (xbar_ing_rsp_valid),
      .xbar_ing_rsp             (xbar_ing_rsp),
      .xbar_skt_rsp_valid       (xbar_skt_rsp_valid),
      .xbar_skt_rsp             (xbar_skt_rsp),
      .xbar_stash_rsp_valid     (xbar_stash_rsp_valid),
      .xbar_stash_rsp           (xbar_stash_rsp),
      .xbar_mnt_rsp_valid       (xbar_mnt_rsp_valid),
      .xbar_mnt_rsp             (xbar_mnt_rsp)
  );

  // Slices
  for (genvar i = 0; i < NUM_SLICES; i++) begin : g_slice
    frb_slice #(
        .SLICE_ID(i),
        .SETS    (SETS)
    ) u_slice (
        .clk               (clk),
        .rst_n             (rst_n),
        .xbar_slc_req_valid(xbar_slc_req_valid[i]),
        .slc_xbar_req_ready(slc_xbar_req_ready[i]),
        .xbar_slc_req_flit (xbar_slc_req_flit[i]),
        .xbar_slc_req_hint (xbar_slc_req_hint[i]),
        .slc_xbar_rsp_valid(slc_xbar_rsp_valid[i]),
        .xbar_slc_rsp_ready(xbar_slc_rsp_ready[i]),
        .slc_xbar_rsp      (slc_xbar_rsp[i]),
        .slc_mif_ar_valid  (slc_mif_ar_valid[i]),
        .mif_slc_ar_ready  (mif_slc_ar_ready[i]),
        .slc_mif_ar        (slc_mif_ar[i]),
        .mif_slc_r_valid   (mif_slc_r_valid[i]),
        .mif_slc_r         (mif_slc_r),
        .slc_mif_aw_valid  (slc_mif_aw_valid[i]),
        .mif_slc_aw_ready  (mif_slc_aw_ready[i]),
        .slc_mif_aw        (slc_mif_aw[i]),
        .slc_mif_w_valid   (slc_mif_w_valid[i]),
        .mif_slc_w_ready   (mif_slc_w_ready[i]),
        .slc_mif_w         (slc_mif_w[i]),
        .mif_slc_b_valid   (mif_slc_b_valid[i]),
        .mif_slc_b         (mif_slc_b),
        .regs_slc_way_mask (regs_slc_way_mask),
        .slc_top_init_done (slc_top_init_done[i]),
        .top_slc_issue_en  (top_init_done_q),
        .slc_mnt_wbb_busy  (slc_mnt_wbb_busy[i]),
        .slc_regs_evt      (slc_regs_evt[i])
    );
  end

  // Memory interface
  frb_mem_if u_mem_if (
      .clk             (clk),
      .rst_n           (rst_n),
      .slc_mif_ar_valid(slc_mif_ar_valid),
      .mif_slc_ar_ready(mif_slc_ar_ready),
      .slc_mif_ar      (slc_mif_ar),
      .mif_slc_r_valid (mif_slc_r_valid),
      .mif_slc_r       (mif_slc_r),
      .slc_mif_aw_valid(slc_mif_aw_valid),
      .mif_slc_aw_ready(mif_slc_aw_ready),
      .slc_mif_aw      (slc_mif_aw),
      .slc_mif_w_valid (slc_mif_w_valid),
      .mif_slc_w_ready (mif_slc_w_ready),
      .slc_mif_w       (slc_mif_w),
      .mif_slc_b_valid (mif_slc_b_valid),
      .mif_slc_b       (mif_slc_b),
      .mif_axi_aw_valid(m_axi_awvalid),
      .axi_mif_aw_ready(m_axi_awready),
      .mif_axi_aw      (mif_axi_aw),
      .mif_axi_w_valid (m_axi_wvalid),
      .axi_mif_w_ready (m_axi_wready),
      .mif_axi_w       (mif_axi_w),
      .axi_mif_b_valid (m_axi_bvalid),
      .mif_axi_b_ready (m_axi_bready),
      .axi_mif_b       (axi_mif_b),
      .mif_axi_ar_valid(m_axi_arvalid),
      .axi_mif_ar_ready(m_axi_arready),
      .mif_axi_ar      (mif_axi_ar),
      .axi_mif_r_valid (m_axi_rvalid),
      .mif_axi_r_ready (m_axi_rready),
      .axi_mif_r       (axi_mif_r)
  );

  // Unpack the manager port
  assign m_axi_awid    = mif_axi_aw.id;
  assign m_axi_awaddr  = mif_axi_aw.addr;
  assign m_axi_awlen   = mif_axi_aw.len;
  assign m_axi_awsize  = mif_axi_aw.size;
  assign m_axi_awburst = mif_axi_aw.burst;
  assign m_axi_awcache = mif_axi_aw.cache;
  assign m_axi_awprot  = mif_axi_aw.prot;

  assign m_axi_wdata   = mif_axi_w.data;
  assign m_axi_wstrb   = mif_axi_w.strb;
  assign m_axi_wlast   = mif_axi_w.last;

  assign axi_mif_b.id   = m_axi_bid;
  assign axi_mif_b.resp = axi_resp_e'(m_axi_bresp);

  assign m_axi_arid    = mif_axi_ar.id;
  assign m_axi_araddr  = mif_axi_ar.addr;
  assign m_axi_arlen   = mif_axi_ar.len;
  assign m_axi_arsize  = mif_axi_ar.size;
  assign m_axi_arburst = mif_axi_ar.burst;
  assign m_axi_arcache = mif_axi_ar.cache;
  assign m_axi_arprot  = mif_axi_ar.prot;

  assign axi_mif_r.id   = m_axi_rid;
  assign axi_mif_r.data = m_axi_rdata;
  assign axi_mif_r.resp = axi_resp_e'(m_axi_rresp);
  assign axi_mif_r.last = m_axi_rlast;

  // Registers
  frb_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .regs_slc_way_mask   (regs_slc_way_mask),
      .regs_slc_part_mode  (regs_slc_part_mode),
      .top_regs_init_done  (top_init_done_q),
      .slc_regs_evt        (slc_regs_evt),
      .regs_skt_acc_valid  (regs_skt_acc_valid),
      .regs_skt_acc        (regs_skt_acc),
      .skt_regs_acc_ready  (skt_regs_acc_ready),
      .skt_regs_acc_rdata  (skt_regs_acc_rdata),
      .skt_regs_acc_err    (skt_regs_acc_err),
      .regs_stash_acc_valid(regs_stash_acc_valid),
      .regs_stash_acc      (regs_stash_acc),
      .stash_regs_acc_ready(stash_regs_acc_ready),
      .stash_regs_acc_rdata(stash_regs_acc_rdata),
      .stash_regs_acc_err  (stash_regs_acc_err),
      .regs_mnt_acc_valid  (regs_mnt_acc_valid),
      .regs_mnt_acc        (regs_mnt_acc),
      .mnt_regs_acc_ready  (mnt_regs_acc_ready),
      .mnt_regs_acc_rdata  (mnt_regs_acc_rdata),
      .mnt_regs_acc_err    (mnt_regs_acc_err),
      .stash_regs_ring_en  (stash_regs_ring_en),
      .stash_regs_ring_part(stash_regs_ring_part),
      .stash_regs_work_busy(stash_regs_work_busy),
      .stash_regs_work_part(stash_regs_work_part),
      .skt_regs_part_busy  (skt_regs_part_busy),
      .stash_regs_ready    (stash_regs_ready),
      .mnt_regs_busy       (mnt_regs_busy),
      .skt_regs_digest_drop(skt_regs_digest_drop),
      .skt_regs_slot_idle  (skt_regs_slot_idle),
      .skt_regs_slot_ready (skt_regs_slot_ready),
      .stash_regs_drop     (stash_regs_drop),
      .stash_regs_malformed(stash_regs_malformed),
      .mnt_regs_done       (mnt_regs_done),
      .irq                 (irq)
  );

endmodule
