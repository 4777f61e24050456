// Allocator and tracker testbench wrapper

module arn_alloc_hz_tb #(
    parameter int unsigned POOL_PAGES = 256,
    localparam int unsigned ID_W = arn_pkg::PAGE_ID_W,
    localparam int unsigned PAGES = arn_pkg::ADM_PAGES_MAX
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Pool settings
    input  logic [ ID_W-1:0]           local_size_i,
    input  logic [ ID_W-1:0]           global_size_i,
    input  logic                       init_i,
    output logic                       pool_ready_o,
    output logic                       pool_init_busy_o,
    output logic [ ID_W-1:0]           pool_local_free_o,
    output logic [ ID_W-1:0]           pool_global_free_o,
    output logic [ ID_W-1:0]           pool_local_committed_o,
    output logic [ ID_W-1:0]           pool_local_size_o,
    output logic [ ID_W-1:0]           pool_global_size_o,
    // Admission client
    input  logic                       cmd_req_valid_i,
    output logic                       cmd_req_ready_o,
    input  logic [      2:0]           cmd_req_op_i,
    input  logic                       cmd_req_pool_i,
    input  logic [      3:0]           cmd_req_count_i,
    input  logic [ ID_W-1:0]           cmd_req_page_i,
    input  logic [     19:0]           cmd_req_amount_i,
    input  logic                       cmd_req_from_hold_i,
    input  logic [     19:0]           cmd_req_hold_amount_i,
    output logic                       cmd_rsp_valid_o,
    input  logic                       cmd_rsp_ready_i,
    output logic                       cmd_rsp_ok_o,
    output logic                       cmd_rsp_released_o,
    output logic [PAGES-1:0][ID_W-1:0] cmd_rsp_pages_o,
    // Translation client
    input  logic                       bt_req_valid_i,
    output logic                       bt_req_ready_o,
    input  logic [      2:0]           bt_req_op_i,
    input  logic                       bt_req_pool_i,
    input  logic [      3:0]           bt_req_count_i,
    input  logic [ ID_W-1:0]           bt_req_page_i,
    input  logic [     19:0]           bt_req_amount_i,
    input  logic                       bt_req_from_hold_i,
    input  logic [     19:0]           bt_req_hold_amount_i,
    output logic                       bt_rsp_valid_o,
    input  logic                       bt_rsp_ready_i,
    output logic                       bt_rsp_ok_o,
    output logic                       bt_rsp_released_o,
    output logic [PAGES-1:0][ID_W-1:0] bt_rsp_pages_o,
    // Tracker ports
    input  logic                       reg_valid_i,
    output logic                       reg_ready_o,
    input  logic [ ID_W-1:0]           reg_page_i,
    input  logic                       fch_ret_valid_i,
    output logic                       fch_ret_ready_o,
    input  logic [ ID_W-1:0]           fch_ret_page_i,
    input  logic                       app_ret_valid_i,
    output logic                       app_ret_ready_o,
    input  logic [ ID_W-1:0]           app_ret_page_i,
    input  logic                       job_start_i,
    input  logic                       job_start_epoch_i,
    input  logic                       job_done_i,
    input  logic                       job_done_epoch_i,
    output logic [      1:0]           epoch_busy_o,
    // Free loop between the two, for the monitors
    output logic                       free_req_valid_o,
    output logic                       free_req_ready_o,
    output logic [ ID_W-1:0]           free_req_page_o,
    output logic                       free_req_pool_o,
    output logic                       free_push_valid_o,
    output logic                       free_push_ready_o,
    output logic [ ID_W-1:0]           free_push_page_o,
    output logic                       free_push_pool_o
);

  import arn_pkg::*;

  localparam cfg_t CFG = '{
      HEAD_DIM: 128,
      HEADS_PER_PASS: 8,
      NUM_SEQ: 256,
      NUM_RINGS: 4,
      MAX_LAYERS: 64,
      MAX_KV_HEADS: 16,
      POOL_PAGES: POOL_PAGES,
      STAGING_SLOTS: 32,
      TC_ENTRIES: 512,
      HZ_ENTRIES: 64,
      KV_OUTSTANDING: 32,
      JOB_SLOTS: 32,
      MAX_CHUNK: CHUNK_LIMIT
  };

  // Pack the flat ports
  glb_cfg_t glb_cfg;
  pool_sts_t pool_sts;
  alloc_req_t cmd_req;
  alloc_req_t bt_req;
  alloc_rsp_t cmd_rsp;
  alloc_rsp_t bt_rsp;
  hz_page_t reg_page;
  hz_page_t fch_ret_page;
  hz_page_t app_ret_page;
  hz_free_t free_req;
  hz_free_t free_push;
  logic free_req_valid;
  logic free_req_ready;
  logic free_push_valid;
  logic free_push_ready;

  always_comb begin
    glb_cfg = '0;
    glb_cfg.local_size = local_size_i;
    glb_cfg.global_size = global_size_i;
  end

  assign cmd_req.op = alloc_op_e'(cmd_req_op_i);
  assign cmd_req.pool = pool_e'(cmd_req_pool_i);
  assign cmd_req.count = cmd_req_count_i;
  assign cmd_req.page = cmd_req_page_i;
  assign cmd_req.amount = cmd_req_amount_i;
  assign cmd_req.from_hold = cmd_req_from_hold_i;
  assign cmd_req.hold_amount = cmd_req_hold_amount_i;
  assign bt_req.op = alloc_op_e'(bt_req_op_i);
  assign bt_req.pool = pool_e'(bt_req_pool_i);
  assign bt_req.count = bt_req_count_i;
  assign bt_req.page = bt_req_page_i;
  assign bt_req.amount = bt_req_amount_i;
  assign bt_req.from_hold = bt_req_from_hold_i;
  assign bt_req.hold_amount = bt_req_hold_amount_i;
  assign reg_page.page = reg_page_i;
  assign fch_ret_page.page = fch_ret_page_i;
  assign app_ret_page.page = app_ret_page_i;

  assign pool_ready_o = pool_sts.ready;
  assign pool_init_busy_o = pool_sts.init_busy;
  assign pool_local_free_o = pool_sts.local_free;
  assign pool_global_free_o = pool_sts.global_free;
  assign pool_local_committed_o = pool_sts.local_committed;
  assign pool_local_size_o = pool_sts.local_size;
  assign pool_global_size_o = pool_sts.global_size;
  assign cmd_rsp_ok_o = cmd_rsp.ok;
  assign cmd_rsp_released_o = cmd_rsp.released;
  assign cmd_rsp_pages_o = cmd_rsp.pages;
  assign bt_rsp_ok_o = bt_rsp.ok;
  assign bt_rsp_released_o = bt_rsp.released;
  assign bt_rsp_pages_o = bt_rsp.pages;
  assign free_req_valid_o = free_req_valid;
  assign free_req_ready_o = free_req_ready;
  assign free_req_page_o = free_req.page;
  assign free_req_pool_o = free_req.pool;
  assign free_push_valid_o = free_push_valid;
  assign free_push_ready_o = free_push_ready;
  assign free_push_page_o = free_push.page;
  assign free_push_pool_o = free_push.pool;

  arn_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glb_cfg_i        (glb_cfg),
      .init_i           (init_i),
      .pool_sts_o       (pool_sts),
      .cmd_req_valid_i  (cmd_req_valid_i),
      .cmd_req_ready_o  (cmd_req_ready_o),
      .cmd_req_i        (cmd_req),
      .cmd_rsp_valid_o  (cmd_rsp_valid_o),
      .cmd_rsp_ready_i  (cmd_rsp_ready_i),
      .cmd_rsp_o        (cmd_rsp),
      .bt_req_valid_i   (bt_req_valid_i),
      .bt_req_ready_o   (bt_req_ready_o),
      .bt_req_i         (bt_req),
      .bt_rsp_valid_o   (bt_rsp_valid_o),
      .bt_rsp_ready_i   (bt_rsp_ready_i),
      .bt_rsp_o         (bt_rsp),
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
      .rst_ni           (rst_ni),
      .reg_valid_i      (reg_valid_i),
      .reg_ready_o      (reg_ready_o),
      .reg_i            (reg_page),
      .fch_ret_valid_i  (fch_ret_valid_i),
      .fch_ret_ready_o  (fch_ret_ready_o),
      .fch_ret_i        (fch_ret_page),
      .app_ret_valid_i  (app_ret_valid_i),
      .app_ret_ready_o  (app_ret_ready_o),
      .app_ret_i        (app_ret_page),
      .free_req_valid_i (free_req_valid),
      .free_req_ready_o (free_req_ready),
      .free_req_i       (free_req),
      .free_push_valid_o(free_push_valid),
      .free_push_ready_i(free_push_ready),
      .free_push_o      (free_push),
      .job_start_i      (job_start_i),
      .job_start_epoch_i(job_start_epoch_i),
      .job_done_i       (job_done_i),
      .job_done_epoch_i (job_done_epoch_i),
      .epoch_busy_o     (epoch_busy_o)
  );

endmodule
