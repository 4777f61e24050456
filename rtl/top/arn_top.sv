// Arneb-ATTN top level

module arn_top #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [15:0]        s_axil_awaddr,
    input  logic [2:0]         s_axil_awprot,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [31:0]        s_axil_wdata,
    input  logic [3:0]         s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [1:0]         s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [15:0]        s_axil_araddr,
    input  logic [2:0]         s_axil_arprot,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [31:0]        s_axil_rdata,
    output logic [1:0]         s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready,
    output logic [3:0]         m_axi_sys_awid,
    output logic [47:0]        m_axi_sys_awaddr,
    output logic [7:0]         m_axi_sys_awlen,
    output logic [2:0]         m_axi_sys_awsize,
    output logic [1:0]         m_axi_sys_awburst,
    output logic               m_axi_sys_awlock,
    output logic [3:0]         m_axi_sys_awcache,
    output logic [2:0]         m_axi_sys_awprot,
    output logic               m_axi_sys_awvalid,
    input  logic               m_axi_sys_awready,
    output logic [127:0]       m_axi_sys_wdata,
    output logic [15:0]        m_axi_sys_wstrb,
    output logic               m_axi_sys_wlast,
    output logic               m_axi_sys_wvalid,
    input  logic               m_axi_sys_wready,
    input  logic [3:0]         m_axi_sys_bid,
    input  logic [1:0]         m_axi_sys_bresp,
    input  logic               m_axi_sys_bvalid,
    output logic               m_axi_sys_bready,
    output logic [3:0]         m_axi_sys_arid,
    output logic [47:0]        m_axi_sys_araddr,
    output logic [7:0]         m_axi_sys_arlen,
    output logic [2:0]         m_axi_sys_arsize,
    output logic [1:0]         m_axi_sys_arburst,
    output logic               m_axi_sys_arlock,
    output logic [3:0]         m_axi_sys_arcache,
    output logic [2:0]         m_axi_sys_arprot,
    output logic               m_axi_sys_arvalid,
    input  logic               m_axi_sys_arready,
    input  logic [3:0]         m_axi_sys_rid,
    input  logic [127:0]       m_axi_sys_rdata,
    input  logic [1:0]         m_axi_sys_rresp,
    input  logic               m_axi_sys_rlast,
    input  logic               m_axi_sys_rvalid,
    output logic               m_axi_sys_rready,
    output logic [5:0]         m_axi_kv0_awid,
    output logic [47:0]        m_axi_kv0_awaddr,
    output logic [7:0]         m_axi_kv0_awlen,
    output logic [2:0]         m_axi_kv0_awsize,
    output logic [1:0]         m_axi_kv0_awburst,
    output logic               m_axi_kv0_awlock,
    output logic [3:0]         m_axi_kv0_awcache,
    output logic [2:0]         m_axi_kv0_awprot,
    output logic               m_axi_kv0_awvalid,
    input  logic               m_axi_kv0_awready,
    output logic [511:0]       m_axi_kv0_wdata,
    output logic [63:0]        m_axi_kv0_wstrb,
    output logic               m_axi_kv0_wlast,
    output logic               m_axi_kv0_wvalid,
    input  logic               m_axi_kv0_wready,
    input  logic [5:0]         m_axi_kv0_bid,
    input  logic [1:0]         m_axi_kv0_bresp,
    input  logic               m_axi_kv0_bvalid,
    output logic               m_axi_kv0_bready,
    output logic [5:0]         m_axi_kv0_arid,
    output logic [47:0]        m_axi_kv0_araddr,
    output logic [7:0]         m_axi_kv0_arlen,
    output logic [2:0]         m_axi_kv0_arsize,
    output logic [1:0]         m_axi_kv0_arburst,
    output logic               m_axi_kv0_arlock,
    output logic [3:0]         m_axi_kv0_arcache,
    output logic [2:0]         m_axi_kv0_arprot,
    output logic               m_axi_kv0_arvalid,
    input  logic               m_axi_kv0_arready,
    input  logic [5:0]         m_axi_kv0_rid,
    input  logic [511:0]       m_axi_kv0_rdata,
    input  logic [1:0]         m_axi_kv0_rresp,
    input  logic               m_axi_kv0_rlast,
    input  logic               m_axi_kv0_rvalid,
    output logic               m_axi_kv0_rready,
    output logic [5:0]         m_axi_kv1_awid,
    output logic [47:0]        m_axi_kv1_awaddr,
    output logic [7:0]         m_axi_kv1_awlen,
    output logic [2:0]         m_axi_kv1_awsize,
    output logic [1:0]         m_axi_kv1_awburst,
    output logic               m_axi_kv1_awlock,
    output logic [3:0]         m_axi_kv1_awcache,
    output logic [2:0]         m_axi_kv1_awprot,
    output logic               m_axi_kv1_awvalid,
    input  logic               m_axi_kv1_awready,
    output logic [511:0]       m_axi_kv1_wdata,
    output logic [63:0]        m_axi_kv1_wstrb,
    output logic               m_axi_kv1_wlast,
    output logic               m_axi_kv1_wvalid,
    input  logic               m_axi_kv1_wready,
    input  logic [5:0]         m_axi_kv1_bid,
    input  logic [1:0]         m_axi_kv1_bresp,
    input  logic               m_axi_kv1_bvalid,
    output logic               m_axi_kv1_bready,
    output logic [5:0]         m_axi_kv1_arid,
    output logic [47:0]        m_axi_kv1_araddr,
    output logic [7:0]         m_axi_kv1_arlen,
    output logic [2:0]         m_axi_kv1_arsize,
    output logic [1:0]         m_axi_kv1_arburst,
    output logic               m_axi_kv1_arlock,
    output logic [3:0]         m_axi_kv1_arcache,
    output logic [2:0]         m_axi_kv1_arprot,
    output logic               m_axi_kv1_arvalid,
    input  logic               m_axi_kv1_arready,
    input  logic [5:0]         m_axi_kv1_rid,
    input  logic [511:0]       m_axi_kv1_rdata,
    input  logic [1:0]         m_axi_kv1_rresp,
    input  logic               m_axi_kv1_rlast,
    input  logic               m_axi_kv1_rvalid,
    output logic               m_axi_kv1_rready,
    output logic [3:0]         irq_ring,
    output logic               irq_error
);
  import arn_pkg::*;

  localparam int unsigned GATES = CFG.JOB_SLOTS;

  // Reset
  logic rst_n;

  arn_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register bus
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;

  assign axil_req.aw_valid = s_axil_awvalid;
  assign axil_req.aw_addr = s_axil_awaddr;
  assign axil_req.w_valid = s_axil_wvalid;
  assign axil_req.w_data = s_axil_wdata;
  assign axil_req.w_strb = s_axil_wstrb;
  assign axil_req.b_ready = s_axil_bready;
  assign axil_req.ar_valid = s_axil_arvalid;
  assign axil_req.ar_addr = s_axil_araddr;
  assign axil_req.r_ready = s_axil_rready;
  assign s_axil_awready = axil_rsp.aw_ready;
  assign s_axil_wready = axil_rsp.w_ready;
  assign s_axil_bvalid = axil_rsp.b_valid;
  assign s_axil_bresp = axil_rsp.b_resp;
  assign s_axil_arready = axil_rsp.ar_ready;
  assign s_axil_rvalid = axil_rsp.r_valid;
  assign s_axil_rdata = axil_rsp.r_data;
  assign s_axil_rresp = axil_rsp.r_resp;

  // Protection bits carry nothing for this block
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Sys port
  sys_axi_req_t sys_req;
  sys_axi_rsp_t sys_rsp;

  assign m_axi_sys_awid = sys_req.aw.id;
  assign m_axi_sys_awaddr = sys_req.aw.addr;
  assign m_axi_sys_awlen = sys_req.aw.len;
  assign m_axi_sys_awsize = sys_req.aw.size;
  assign m_axi_sys_awburst = sys_req.aw.burst;
  assign m_axi_sys_awlock = 1'b0;
  assign m_axi_sys_awcache = 4'b0011;
  assign m_axi_sys_awprot = 3'b000;
  assign m_axi_sys_awvalid = sys_req.aw_valid;
  assign m_axi_sys_wdata = sys_req.w.data;
  assign m_axi_sys_wstrb = sys_req.w.strb;
  assign m_axi_sys_wlast = sys_req.w.last;
  assign m_axi_sys_wvalid = sys_req.w_valid;
  assign m_axi_sys_bready = sys_req.b_ready;
  assign m_axi_sys_arid = sys_req.ar.id;
  assign m_axi_sys_araddr = sys_req.ar.addr;
  assign m_axi_sys_arlen = sys_req.ar.len;
  assign m_axi_sys_arsize = sys_req.ar.size;
  assign m_axi_sys_arburst = sys_req.ar.burst;
  assign m_axi_sys_arlock = 1'b0;
  assign m_axi_sys_arcache = 4'b0011;
  assign m_axi_sys_arprot = 3'b000;
  assign m_axi_sys_arvalid = sys_req.ar_valid;
  assign m_axi_sys_rready = sys_req.r_ready;
  assign sys_rsp.aw_ready = m_axi_sys_awready;
  assign sys_rsp.w_ready = m_axi_sys_wready;
  assign sys_rsp.b_valid = m_axi_sys_bvalid;
  assign sys_rsp.b.id = m_axi_sys_bid;
  assign sys_rsp.b.resp = m_axi_sys_bresp;
  assign sys_rsp.ar_ready = m_axi_sys_arready;
  assign sys_rsp.r_valid = m_axi_sys_rvalid;
  assign sys_rsp.r.id = m_axi_sys_rid;
  assign sys_rsp.r.data = m_axi_sys_rdata;
  assign sys_rsp.r.resp = m_axi_sys_rresp;
  assign sys_rsp.r.last = m_axi_sys_rlast;

  // KV ports, reads from fch and writes from app
  kv_rd_req_t kv0_rd_req;
  kv_rd_rsp_t kv0_rd_rsp;
  kv_wr_req_t kv0_wr_req;
  kv_wr_rsp_t kv0_wr_rsp;
  kv_rd_req_t kv1_rd_req;
  kv_rd_rsp_t kv1_rd_rsp;
  kv_wr_req_t kv1_wr_req;
  kv_wr_rsp_t kv1_wr_rsp;

  assign m_axi_kv0_awid = kv0_wr_req.aw.id;
  assign m_axi_kv0_awaddr = kv0_wr_req.aw.addr;
  assign m_axi_kv0_awlen = kv0_wr_req.aw.len;
  assign m_axi_kv0_awsize = kv0_wr_req.aw.size;
  assign m_axi_kv0_awburst = kv0_wr_req.aw.burst;
  assign m_axi_kv0_awlock = 1'b0;
  assign m_axi_kv0_awcache = 4'b0011;
  assign m_axi_kv0_awprot = 3'b000;
  assign m_axi_kv0_awvalid = kv0_wr_req.aw_valid;
  assign m_axi_kv0_wdata = kv0_wr_req.w.data;
  assign m_axi_kv0_wstrb = kv0_wr_req.w.strb;
  assign m_axi_kv0_wlast = kv0_wr_req.w.last;
  assign m_axi_kv0_wvalid = kv0_wr_req.w_valid;
  assign m_axi_kv0_bready = kv0_wr_req.b_ready;
  assign kv0_wr_rsp.aw_ready = m_axi_kv0_awready;
  assign kv0_wr_rsp.w_ready = m_axi_kv0_wready;
  assign kv0_wr_rsp.b_valid = m_axi_kv0_bvalid;
  assign kv0_wr_rsp.b.id = m_axi_kv0_bid;
  assign kv0_wr_rsp.b.resp = m_axi_kv0_bresp;
  assign m_axi_kv0_arid = kv0_rd_req.ar.id;
  assign m_axi_kv0_araddr = kv0_rd_req.ar.addr;
  assign m_axi_kv0_arlen = kv0_rd_req.ar.len;
  assign m_axi_kv0_arsize = kv0_rd_req.ar.size;
  assign m_axi_kv0_arburst = kv0_rd_req.ar.burst;
  assign m_axi_kv0_arlock = 1'b0;
  assign m_axi_kv0_arcache = 4'b0011;
  assign m_axi_kv0_arprot = 3'b000;
  assign m_axi_kv0_arvalid = kv0_rd_req.ar_valid;
  assign m_axi_kv0_rready = kv0_rd_req.r_ready;
  assign kv0_rd_rsp.ar_ready = m_axi_kv0_arready;
  assign kv0_rd_rsp.r_valid = m_axi_kv0_rvalid;
  assign kv0_rd_rsp.r.id = m_axi_kv0_rid;
  assign kv0_rd_rsp.r.data = m_axi_kv0_rdata;
  assign kv0_rd_rsp.r.resp = m_axi_kv0_rresp;
  assign kv0_rd_rsp.r.last = m_axi_kv0_rlast;

  assign m_axi_kv1_awid = kv1_wr_req.aw.id;
  assign m_axi_kv1_awaddr = kv1_wr_req.aw.addr;
  assign m_axi_kv1_awlen = kv1_wr_req.aw.len;
  assign m_axi_kv1_awsize = kv1_wr_req.aw.size;
  assign m_axi_kv1_awburst = kv1_wr_req.aw.burst;
  assign m_axi_kv1_awlock = 1'b0;
  assign m_axi_kv1_awcache = 4'b0011;
  assign m_axi_kv1_awprot = 3'b000;
  assign m_axi_kv1_awvalid = kv1_wr_req.aw_valid;
  assign m_axi_kv1_wdata = kv1_wr_req.w.data;
  assign m_axi_kv1_wstrb = kv1_wr_req.w.strb;
  assign m_axi_kv1_wlast = kv1_wr_req.w.last;
  assign m_axi_kv1_wvalid = kv1_wr_req.w_valid;
  assign m_axi_kv1_bready = kv1_wr_req.b_ready;
  assign kv1_wr_rsp.aw_ready = m_axi_kv1_awready;
  assign kv1_wr_rsp.w_ready = m_axi_kv1_wready;
  assign kv1_wr_rsp.b_valid = m_axi_kv1_bvalid;
  assign kv1_wr_rsp.b.id = m_axi_kv1_bid;
  assign kv1_wr_rsp.b.resp = m_axi_kv1_bresp;
  assign m_axi_kv1_arid = kv1_rd_req.ar.id;
  assign m_axi_kv1_araddr = kv1_rd_req.ar.addr;
  assign m_axi_kv1_arlen = kv1_rd_req.ar.len;
  assign m_axi_kv1_arsize = kv1_rd_req.ar.size;
  assign m_axi_kv1_arburst = kv1_rd_req.ar.burst;
  assign m_axi_kv1_arlock = 1'b0;
  assign m_axi_kv1_arcache = 4'b0011;
  assign m_axi_kv1_arprot = 3'b000;
  assign m_axi_kv1_arvalid = kv1_rd_req.ar_valid;
  assign m_axi_kv1_rready = kv1_rd_req.r_ready;
  assign kv1_rd_rsp.ar_ready = m_axi_kv1_arready;
  assign kv1_rd_rsp.r_valid = m_axi_kv1_rvalid;
  assign kv1_rd_rsp.r.id = m_axi_kv1_rid;
  assign kv1_rd_rsp.r.data = m_axi_kv1_rdata;
  assign kv1_rd_rsp.r.resp = m_axi_kv1_rresp;
  assign kv1_rd_rsp.r.last = m_axi_kv1_rlast;

  // Sys clients
  sys_rd_req_t [SYS_RD_CLIENTS-1:0] sys_rd_req;
  sys_rd_rsp_t [SYS_RD_CLIENTS-1:0] sys_rd_rsp;
  sys_wr_req_t [SYS_WR_CLIENTS-1:0] sys_wr_req;
  sys_wr_rsp_t [SYS_WR_CLIENTS-1:0] sys_wr_rsp;

  // Query prefetch yields to app and bt, and both wait for a job's table reads
  logic table_hold;

  arn_sys u_sys (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .rd_hold_i(table_hold),
      .rd_req_i (sys_rd_req),
      .rd_rsp_o (sys_rd_rsp),
      .wr_req_i (sys_wr_req),
      .wr_rsp_o (sys_wr_rsp),
      .axi_req_o(sys_req),
      .axi_rsp_i(sys_rsp)
  );

  // Settings and status
  glb_cfg_t glb_cfg;
  ring_cfg_t [3:0] ring_cfg;
  ring_sts_t [3:0] ring_sts;
  pool_sts_t pool_sts;
  logic pool_init;
  logic engine_idle;
  logic [EPOCH_W-1:0] epoch;

  // Snapshot, layer look-up and commit
  logic snap_req_valid;
  logic snap_req_ready;
  snap_req_t snap_req;
  logic snap_rsp_valid;
  snap_rsp_t snap_rsp;
  logic lcfg_req_valid;
  logic lcfg_req_ready;
  logic [LAYER_W-1:0] lcfg_req_layer;
  logic lcfg_rsp_valid;
  layer_cfg_t lcfg_rsp;
  logic commit_req_valid;
  logic commit_req_ready;
  commit_req_t commit_req;
  logic commit_rsp_valid;
  commit_rsp_t commit_rsp;
  logic commit_go_valid;
  commit_go_t commit_go;
  logic remap_busy;
  logic remap_pending;

  // Errors
  logic [2:0] err_evt_valid;
  err_evt_t [2:0] err_evt;

  // Allocator clients
  logic cmd_alloc_req_valid;
  logic cmd_alloc_req_ready;
  alloc_req_t cmd_alloc_req;
  logic cmd_alloc_rsp_valid;
  logic cmd_alloc_rsp_ready;
  alloc_rsp_t cmd_alloc_rsp;
  logic bt_alloc_req_valid;
  logic bt_alloc_req_ready;
  alloc_req_t bt_alloc_req;
  logic bt_alloc_rsp_valid;
  logic bt_alloc_rsp_ready;
  alloc_rsp_t bt_alloc_rsp;
  logic free_req_valid;
  logic free_req_ready;
  hz_free_t free_req;
  logic free_push_valid;
  logic free_push_ready;
  hz_free_t free_push;

  // Dispatch
  logic bt_req_valid;
  logic bt_req_ready;
  bt_req_t bt_req;
  logic app_job_valid;
  logic app_job_ready;
  job_t app_job;
  logic qk_job_valid;
  logic qk_job_ready;
  job_t qk_job;
  logic mrg_job_valid;
  logic mrg_job_ready;
  job_t mrg_job;
  logic rec_valid;
  logic rec_ready;
  rec_req_t rec;
  logic ctrl_done_valid;
  ctrl_done_t ctrl_done;
  logic cpl_done_valid;
  cpl_done_t cpl_done;

  // In-flight tracking
  logic hz_job_start;
  logic hz_job_start_epoch;
  logic hz_job_done;
  logic hz_job_done_epoch;
  logic [1:0] hz_epoch_busy;
  logic hz_reg_valid;
  logic hz_reg_ready;
  hz_page_t hz_reg;
  logic fch_ret_valid;
  logic fch_ret_ready;
  hz_page_t fch_ret;
  logic app_ret_valid;
  logic app_ret_ready;
  hz_page_t app_ret;

  // Appends and the gate
  logic app_req_valid;
  logic app_req_ready;
  app_req_t app_req;
  gate_t [GATES-1:0] gate;
  logic [1:0] copy_rd_valid;
  logic [1:0] copy_rd_ready;
  copy_rd_t [1:0] copy_rd;
  logic [1:0] copy_beat_valid;
  copy_beat_t [1:0] copy_beat;
  logic app_sts_valid;
  logic app_sts_ready;
  app_sts_t app_sts;

  // Page list and staging
  logic ref_valid;
  logic ref_ready;
  page_ref_t page_ref;
  logic bt_sts_valid;
  logic bt_sts_ready;
  bt_sts_t bt_sts;
  logic slot_valid;
  logic slot_ready;
  slot_t slot;
  logic k_rd_en;
  logic [STG_ADDR_W-1:0] k_rd_addr;
  logic [STG_WORD_W-1:0] k_rd_data;
  logic k_rd_hold;
  logic v_rd_en;
  logic [STG_ADDR_W-1:0] v_rd_addr;
  logic [STG_WORD_W-1:0] v_rd_data;
  logic v_rd_hold;
  logic slot_free_valid;
  logic [STG_W-1:0] slot_free;

  // Compute streams
  logic score_valid;
  logic score_ready;
  score_t score;
  logic prob_valid;
  logic prob_ready;
  prob_t prob;
  logic part_valid;
  logic part_ready;
  part_t part;
  logic bank_valid;
  logic bank_ready;
  pv_bank_t bank;
  logic pv_rd_valid;
  pv_rd_req_t pv_rd_req;
  pv_rd_rsp_t pv_rd_rsp;
  logic bank_release;
  seq_need_t seq_need;
  logic [(1 << JOB_W)-1:0] job_cancel;

  arn_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .axil_req_i        (axil_req),
      .axil_rsp_o        (axil_rsp),
      .glb_cfg_o         (glb_cfg),
      .ring_cfg_o        (ring_cfg),
      .ring_sts_i        (ring_sts),
      .pool_init_o       (pool_init),
      .pool_sts_i        (pool_sts),
      .engine_idle_i     (engine_idle),
      .snap_req_valid_i  (snap_req_valid),
      .snap_req_ready_o  (snap_req_ready),
      .snap_req_i        (snap_req),
      .snap_rsp_valid_o  (snap_rsp_valid),
      .snap_rsp_o        (snap_rsp),
      .lcfg_req_valid_i  (lcfg_req_valid),
      .lcfg_req_ready_o  (lcfg_req_ready),
      .lcfg_req_layer_i  (lcfg_req_layer),
      .lcfg_rsp_valid_o  (lcfg_rsp_valid),
      .lcfg_rsp_o        (lcfg_rsp),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid),
      .commit_rsp_o      (commit_rsp),
      .commit_go_valid_i (commit_go_valid),
      .commit_go_i       (commit_go),
      .remap_busy_i      (remap_busy),
      .remap_pending_i   (remap_pending),
      .epoch_o           (epoch),
      .seq_need_o        (seq_need),
      .err_evt_valid_i   (err_evt_valid),
      .err_evt_i         (err_evt),
      .irq_error_o       (irq_error)
  );

  arn_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .glb_cfg_i         (glb_cfg),
      .ring_cfg_i        (ring_cfg),
      .ring_sts_o        (ring_sts),
      .pool_ready_i      (pool_sts.ready),
      .engine_idle_o     (engine_idle),
      .sys_rd_req_o      (sys_rd_req[SYS_RD_CMD]),
      .sys_rd_rsp_i      (sys_rd_rsp[SYS_RD_CMD]),
      .snap_req_valid_o  (snap_req_valid),
      .snap_req_ready_i  (snap_req_ready),
      .snap_req_o        (snap_req),
      .snap_rsp_valid_i  (snap_rsp_valid),
      .snap_rsp_i        (snap_rsp),
      .commit_req_valid_o(commit_req_valid),
      .commit_req_ready_i(commit_req_ready),
      .commit_req_o      (commit_req),
      .commit_rsp_valid_i(commit_rsp_valid),
      .commit_rsp_i      (commit_rsp),
      .commit_go_valid_o (commit_go_valid),
      .commit_go_o       (commit_go),
      .remap_busy_i      (remap_busy),
      .remap_pending_o   (remap_pending),
      .epoch_i           (epoch),
      .seq_need_i        (seq_need),
      .alloc_req_valid_o (cmd_alloc_req_valid),
      .alloc_req_ready_i (cmd_alloc_req_ready),
      .alloc_req_o       (cmd_alloc_req),
      .alloc_rsp_valid_i (cmd_alloc_rsp_valid),
      .alloc_rsp_ready_o (cmd_alloc_rsp_ready),
      .alloc_rsp_i       (cmd_alloc_rsp),
      .bt_valid_o        (bt_req_valid),
      .bt_ready_i        (bt_req_ready),
      .bt_req_o          (bt_req),
      .app_valid_o       (app_job_valid),
      .app_ready_i       (app_job_ready),
      .app_job_o         (app_job),
      .qk_valid_o        (qk_job_valid),
      .qk_ready_i        (qk_job_ready),
      .qk_job_o          (qk_job),
      .mrg_valid_o       (mrg_job_valid),
      .mrg_ready_i       (mrg_job_ready),
      .mrg_job_o         (mrg_job),
      .rec_valid_o       (rec_valid),
      .rec_ready_i       (rec_ready),
      .rec_o             (rec),
      .ctrl_done_valid_i (ctrl_done_valid),
      .ctrl_done_i       (ctrl_done),
      .remap_fault_i     (err_evt_valid[2]),
      .remap_fault_seq_i (err_evt[2].seq),
      .cpl_done_valid_i  (cpl_done_valid),
      .cpl_done_i        (cpl_done),
      .cancel_o          (job_cancel),
      .hz_job_start_o    (hz_job_start),
      .hz_job_epoch_o    (hz_job_start_epoch),
      .hz_epoch_busy_i   (hz_epoch_busy),
      .err_evt_valid_o   (err_evt_valid[0]),
      .err_evt_o         (err_evt[0]),
      .irq_ring_o        (irq_ring)
  );

  arn_bt #(
      .CFG(CFG)
  ) u_bt (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .glb_cfg_i        (glb_cfg),
      .req_valid_i      (bt_req_valid),
      .req_ready_o      (bt_req_ready),
      .req_i            (bt_req),
      .ctrl_done_valid_o(ctrl_done_valid),
      .ctrl_done_o      (ctrl_done),
      .epoch_busy_i     (hz_epoch_busy),
      .remap_busy_o     (remap_busy),
      .lcfg_req_valid_o (lcfg_req_valid),
      .lcfg_req_ready_i (lcfg_req_ready),
      .lcfg_req_layer_o (lcfg_req_layer),
      .lcfg_rsp_valid_i (lcfg_rsp_valid),
      .lcfg_rsp_i       (lcfg_rsp),
      .sys_rd_req_o     (sys_rd_req[SYS_RD_BT]),
      .sys_rd_rsp_i     (sys_rd_rsp[SYS_RD_BT]),
      .sys_wr_req_o     (sys_wr_req[SYS_WR_BT]),
      .sys_wr_rsp_i     (sys_wr_rsp[SYS_WR_BT]),
      .alloc_req_valid_o(bt_alloc_req_valid),
      .alloc_req_ready_i(bt_alloc_req_ready),
      .alloc_req_o      (bt_alloc_req),
      .alloc_rsp_valid_i(bt_alloc_rsp_valid),
      .alloc_rsp_ready_o(bt_alloc_rsp_ready),
      .alloc_rsp_i      (bt_alloc_rsp),
      .hz_reg_valid_o   (hz_reg_valid),
      .hz_reg_ready_i   (hz_reg_ready),
      .hz_reg_o         (hz_reg),
      .app_valid_o      (app_req_valid),
      .app_ready_i      (app_req_ready),
      .app_req_o        (app_req),
      .ref_valid_o      (ref_valid),
      .ref_ready_i      (ref_ready),
      .ref_o            (page_ref),
      .table_hold_o     (table_hold),
      .sts_valid_o      (bt_sts_valid),
      .sts_ready_i      (bt_sts_ready),
      .sts_o            (bt_sts),
      .err_evt_valid_o  (err_evt_valid[2]),
      .err_evt_o        (err_evt[2])
  );

  arn_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .glb_cfg_i        (glb_cfg),
      .init_i           (pool_init),
      .pool_sts_o       (pool_sts),
      .cmd_req_valid_i  (cmd_alloc_req_valid),
      .cmd_req_ready_o  (cmd_alloc_req_ready),
      .cmd_req_i        (cmd_alloc_req),
      .cmd_rsp_valid_o  (cmd_alloc_rsp_valid),
      .cmd_rsp_ready_i  (cmd_alloc_rsp_ready),
      .cmd_rsp_o        (cmd_alloc_rsp),
      .bt_req_valid_i   (bt_alloc_req_valid),
      .bt_req_ready_o   (bt_alloc_req_ready),
      .bt_req_i         (bt_alloc_req),
      .bt_rsp_valid_o   (bt_alloc_rsp_valid),
      .bt_rsp_ready_i   (bt_alloc_rsp_ready),
      .bt_rsp_o         (bt_alloc_rsp),
      .free_req_valid_o (free_req_valid),
      .free_req_ready_i (free_req_ready),
      .free_req_o       (free_req),
      .free_push_valid_i(free_push_valid),
      .free_push_ready_o(free_push_ready),
      .free_push_i      (free_push)
  );

  arn_hz #(
      .CFG(CFG)
  ) u_hz (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .reg_valid_i      (hz_reg_valid),
      .reg_ready_o      (hz_reg_ready),
      .reg_i            (hz_reg),
      .fch_ret_valid_i  (fch_ret_valid),
      .fch_ret_ready_o  (fch_ret_ready),
      .fch_ret_i        (fch_ret),
      .app_ret_valid_i  (app_ret_valid),
      .app_ret_ready_o  (app_ret_ready),
      .app_ret_i        (app_ret),
      .free_req_valid_i (free_req_valid),
      .free_req_ready_o (free_req_ready),
      .free_req_i       (free_req),
      .free_push_valid_o(free_push_valid),
      .free_push_ready_i(free_push_ready),
      .free_push_o      (free_push),
      .job_start_i      (hz_job_start),
      .job_start_epoch_i(hz_job_start_epoch),
      .job_done_i       (hz_job_done),
      .job_done_epoch_i (hz_job_done_epoch),
      .epoch_busy_o     (hz_epoch_busy)
  );

  arn_app #(
      .CFG(CFG)
  ) u_app (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .glb_cfg_i        (glb_cfg),
      .job_valid_i      (app_job_valid),
      .job_ready_o      (app_job_ready),
      .job_i            (app_job),
      .sys_rd_req_o     (sys_rd_req[SYS_RD_APP]),
      .sys_rd_rsp_i     (sys_rd_rsp[SYS_RD_APP]),
      .req_valid_i      (app_req_valid),
      .req_ready_o      (app_req_ready),
      .req_i            (app_req),
      .kv0_wr_req_o     (kv0_wr_req),
      .kv0_wr_rsp_i     (kv0_wr_rsp),
      .kv1_wr_req_o     (kv1_wr_req),
      .kv1_wr_rsp_i     (kv1_wr_rsp),
      .gate_o           (gate),
      .copy_rd_valid_o  (copy_rd_valid),
      .copy_rd_ready_i  (copy_rd_ready),
      .copy_rd_o        (copy_rd),
      .copy_beat_valid_i(copy_beat_valid),
      .copy_beat_i      (copy_beat),
      .hz_ret_valid_o   (app_ret_valid),
      .hz_ret_ready_i   (app_ret_ready),
      .hz_ret_o         (app_ret),
      .sts_valid_o      (app_sts_valid),
      .sts_ready_i      (app_sts_ready),
      .sts_o            (app_sts)
  );

  arn_fch #(
      .CFG(CFG)
  ) u_fch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .glb_cfg_i        (glb_cfg),
      .ref_valid_i      (ref_valid),
      .ref_ready_o      (ref_ready),
      .ref_i            (page_ref),
      .gate_i           (gate),
      .kv0_rd_req_o     (kv0_rd_req),
      .kv0_rd_rsp_i     (kv0_rd_rsp),
      .kv1_rd_req_o     (kv1_rd_req),
      .kv1_rd_rsp_i     (kv1_rd_rsp),
      .hz_ret_valid_o   (fch_ret_valid),
      .hz_ret_ready_i   (fch_ret_ready),
      .hz_ret_o         (fch_ret),
      .copy_rd_valid_i  (copy_rd_valid),
      .copy_rd_ready_o  (copy_rd_ready),
      .copy_rd_i        (copy_rd),
      .copy_beat_valid_o(copy_beat_valid),
      .copy_beat_o      (copy_beat),
      .slot_valid_o     (slot_valid),
      .slot_ready_i     (slot_ready),
      .slot_o           (slot),
      .k_rd_en_i        (k_rd_en),
      .k_rd_addr_i      (k_rd_addr),
      .k_rd_data_o      (k_rd_data),
      .k_rd_hold_o      (k_rd_hold),
      .v_rd_en_i        (v_rd_en),
      .v_rd_addr_i      (v_rd_addr),
      .v_rd_data_o      (v_rd_data),
      .v_rd_hold_o      (v_rd_hold),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free)
  );

  arn_qk #(
      .CFG(CFG)
  ) u_qk (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .job_valid_i  (qk_job_valid),
      .job_ready_o  (qk_job_ready),
      .job_i        (qk_job),
      .sys_rd_req_o (sys_rd_req[SYS_RD_QK]),
      .sys_rd_rsp_i (sys_rd_rsp[SYS_RD_QK]),
      .slot_valid_i (slot_valid),
      .slot_ready_o (slot_ready),
      .slot_i       (slot),
      .k_rd_en_o    (k_rd_en),
      .k_rd_addr_o  (k_rd_addr),
      .k_rd_data_i  (k_rd_data),
      .k_rd_hold_i  (k_rd_hold),
      .score_valid_o(score_valid),
      .score_ready_i(score_ready),
      .score_o      (score)
  );

  arn_smx #(
      .CFG(CFG)
  ) u_smx (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .score_valid_i(score_valid),
      .score_ready_o(score_ready),
      .score_i      (score),
      .prob_valid_o (prob_valid),
      .prob_ready_i (prob_ready),
      .prob_o       (prob),
      .part_valid_o (part_valid),
      .part_ready_i (part_ready),
      .part_o       (part)
  );

  arn_pv #(
      .CFG(CFG)
  ) u_pv (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .prob_valid_i     (prob_valid),
      .prob_ready_o     (prob_ready),
      .prob_i           (prob),
      .v_rd_en_o        (v_rd_en),
      .v_rd_addr_o      (v_rd_addr),
      .v_rd_data_i      (v_rd_data),
      .v_rd_hold_i      (v_rd_hold),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free),
      .bank_valid_o     (bank_valid),
      .bank_ready_i     (bank_ready),
      .bank_o           (bank),
      .rd_valid_i       (pv_rd_valid),
      .rd_req_i         (pv_rd_req),
      .rd_rsp_o         (pv_rd_rsp),
      .bank_release_i   (bank_release)
  );

  arn_mrg #(
      .CFG(CFG)
  ) u_mrg (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ring_cfg_i      (ring_cfg),
      .job_valid_i     (mrg_job_valid),
      .job_ready_o     (mrg_job_ready),
      .job_i           (mrg_job),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .part_valid_i    (part_valid),
      .part_ready_o    (part_ready),
      .part_i          (part),
      .bank_valid_i    (bank_valid),
      .bank_ready_o    (bank_ready),
      .bank_i          (bank),
      .pv_rd_valid_o   (pv_rd_valid),
      .pv_rd_req_o     (pv_rd_req),
      .pv_rd_rsp_i     (pv_rd_rsp),
      .bank_release_o  (bank_release),
      .app_sts_valid_i (app_sts_valid),
      .cancel_i        (job_cancel),
      .app_sts_ready_o (app_sts_ready),
      .app_sts_i       (app_sts),
      .bt_sts_valid_i  (bt_sts_valid),
      .bt_sts_ready_o  (bt_sts_ready),
      .bt_sts_i        (bt_sts),
      .sys_wr_req_o    (sys_wr_req[SYS_WR_MRG]),
      .sys_wr_rsp_i    (sys_wr_rsp[SYS_WR_MRG]),
      .cpl_done_valid_o(cpl_done_valid),
      .cpl_done_o      (cpl_done),
      .hz_job_done_o   (hz_job_done),
      .hz_job_epoch_o  (hz_job_done_epoch),
      .err_evt_valid_o (err_evt_valid[1]),
      .err_evt_o       (err_evt[1])
  );

`ifndef SYNTHESIS
  // Hold a manager address or data channel until it is taken
  property p_hold(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_sys_aw_hold :
  assert property (p_hold(
      m_axi_sys_awvalid,
      m_axi_sys_awready,
      {
        m_axi_sys_awid,
        m_axi_sys_awaddr,
        m_axi_sys_awlen,
        m_axi_sys_awsize,
        m_axi_sys_awburst,
        m_axi_sys_awlock,
        m_axi_sys_awcache,
        m_axi_sys_awprot
      }
  ));
  a_sys_w_hold :
  assert property (p_hold(
      m_axi_sys_wvalid, m_axi_sys_wready, {m_axi_sys_wdata, m_axi_sys_wstrb, m_axi_sys_wlast}
  ));
  a_sys_ar_hold :
  assert property (p_hold(
      m_axi_sys_arvalid,
      m_axi_sys_arready,
      {
        m_axi_sys_arid,
        m_axi_sys_araddr,
        m_axi_sys_arlen,
        m_axi_sys_arsize,
        m_axi_sys_arburst,
        m_axi_sys_arlock,
        m_axi_sys_arcache,
        m_axi_sys_arprot
      }
  ));

  a_kv0_aw_hold :
  assert property (p_hold(
      m_axi_kv0_awvalid,
      m_axi_kv0_awready,
      {
        m_axi_kv0_awid,
        m_axi_kv0_awaddr,
        m_axi_kv0_awlen,
        m_axi_kv0_awsize,
        m_axi_kv0_awburst,
        m_axi_kv0_awlock,
        m_axi_kv0_awcache,
        m_axi_kv0_awprot
      }
  ));
  a_kv0_w_hold :
  assert property (p_hold(
      m_axi_kv0_wvalid, m_axi_kv0_wready, {m_axi_kv0_wdata, m_axi_kv0_wstrb, m_axi_kv0_wlast}
  ));
  a_kv0_ar_hold :
  assert property (p_hold(
      m_axi_kv0_arvalid,
      m_axi_kv0_arready,
      {
        m_axi_kv0_arid,
        m_axi_kv0_araddr,
        m_axi_kv0_arlen,
        m_axi_kv0_arsize,
        m_axi_kv0_arburst,
        m_axi_kv0_arlock,
        m_axi_kv0_arcache,
        m_axi_kv0_arprot
      }
  ));

  a_kv1_aw_hold :
  assert property (p_hold(
      m_axi_kv1_awvalid,
      m_axi_kv1_awready,
      {
        m_axi_kv1_awid,
        m_axi_kv1_awaddr,
        m_axi_kv1_awlen,
        m_axi_kv1_awsize,
        m_axi_kv1_awburst,
        m_axi_kv1_awlock,
        m_axi_kv1_awcache,
        m_axi_kv1_awprot
      }
  ));
  a_kv1_w_hold :
  assert property (p_hold(
      m_axi_kv1_wvalid, m_axi_kv1_wready, {m_axi_kv1_wdata, m_axi_kv1_wstrb, m_axi_kv1_wlast}
  ));
  a_kv1_ar_hold :
  assert property (p_hold(
      m_axi_kv1_arvalid,
      m_axi_kv1_arready,
      {
        m_axi_kv1_arid,
        m_axi_kv1_araddr,
        m_axi_kv1_arlen,
        m_axi_kv1_arsize,
        m_axi_kv1_arburst,
        m_axi_kv1_arlock,
        m_axi_kv1_arcache,
        m_axi_kv1_arprot
      }
  ));

  // Hold register responses until they are taken
  a_axil_b_hold :
  assert property (p_hold(s_axil_bvalid, s_axil_bready, s_axil_bresp));
  a_axil_r_hold :
  assert property (p_hold(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}));

  // Keep read data ready on the KV ports outside reset. The read ports raise
  // RREADY one cycle after the engine leaves reset, so the check starts then.
  a_kv_rready :
  assert property (@(posedge clk_i) rst_n && $past(rst_n) |-> m_axi_kv0_rready && m_axi_kv1_rready);

  // Keep every driven VALID and READY and the interrupts low in reset
  property p_quiet_in_reset(driven);
    @(posedge clk_i) !rst_n |-> !driven;
  endproperty

  a_axil_quiet_in_reset :
  assert property (p_quiet_in_reset(
      s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid
  ));
  a_sys_quiet_in_reset :
  assert property (p_quiet_in_reset(
      m_axi_sys_awvalid || m_axi_sys_wvalid || m_axi_sys_bready || m_axi_sys_arvalid ||
      m_axi_sys_rready
  ));
  a_kv0_quiet_in_reset :
  assert property (p_quiet_in_reset(
      m_axi_kv0_awvalid || m_axi_kv0_wvalid || m_axi_kv0_bready || m_axi_kv0_arvalid ||
      m_axi_kv0_rready
  ));
  a_kv1_quiet_in_reset :
  assert property (p_quiet_in_reset(
      m_axi_kv1_awvalid || m_axi_kv1_wvalid || m_axi_kv1_bready || m_axi_kv1_arvalid ||
      m_axi_kv1_rready
  ));
  a_irq_quiet_in_reset :
  assert property (p_quiet_in_reset(irq_ring != '0 || irq_error));

  // Outside reset every driven VALID, READY and interrupt is known
  a_handshakes_known :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown({
      s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
      m_axi_sys_awvalid, m_axi_sys_wvalid, m_axi_sys_bready, m_axi_sys_arvalid, m_axi_sys_rready,
      m_axi_kv0_awvalid, m_axi_kv0_wvalid, m_axi_kv0_bready, m_axi_kv0_arvalid, m_axi_kv0_rready,
      m_axi_kv1_awvalid, m_axi_kv1_wvalid, m_axi_kv1_bready, m_axi_kv1_arvalid, m_axi_kv1_rready,
      irq_ring, irq_error
  }));
`endif

endmodule
