// Append unit testbench wrapper

module arn_app_tb
  import arn_pkg::*;
#(
    localparam int unsigned GATES = CFG_SIM.JOB_SLOTS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [             ADDR_W-1:0] kv_base_i,
    input  logic                           page_16k_i,
    // Jobs at dispatch
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  logic [              JOB_W-1:0] job_slot_i,
    input  logic [        CHUNK_LEN_W-1:0] job_chunk_i,
    input  logic                           job_fp8_i,
    input  logic [                   31:0] job_k_scale_i,
    input  logic [                   31:0] job_v_scale_i,
    input  logic [             ADDR_W-1:0] job_k_addr_i,
    input  logic [             ADDR_W-1:0] job_v_addr_i,
    // Append requests
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  logic [              JOB_W-1:0] req_job_i,
    input  logic [          PAGE_ID_W-1:0] req_page_i,
    input  logic [              ROW_W-1:0] req_row_i,
    input  logic [         SEG_ROWS_W-1:0] req_rows_i,
    input  logic [        CHUNK_LEN_W-1:0] req_tok_i,
    input  logic                           req_last_i,
    input  logic                           req_fp8_i,
    input  logic                           req_drop_i,
    // Sys reads
    output logic                           ar_valid_o,
    input  logic                           ar_ready_i,
    output logic [             ADDR_W-1:0] ar_addr_o,
    output logic [                    7:0] ar_len_o,
    input  logic                           r_valid_i,
    output logic                           r_ready_o,
    input  logic [         SYS_DATA_W-1:0] r_data_i,
    input  logic [                    1:0] r_resp_i,
    input  logic                           r_last_i,
    // KV writes
    output logic [                    1:0] aw_valid_o,
    input  logic [                    1:0] aw_ready_i,
    output logic [             ADDR_W-1:0] aw0_addr_o,
    output logic [             ADDR_W-1:0] aw1_addr_o,
    output logic [                    7:0] aw0_len_o,
    output logic [                    7:0] aw1_len_o,
    output logic [            KV_ID_W-1:0] aw0_id_o,
    output logic [            KV_ID_W-1:0] aw1_id_o,
    output logic [                    1:0] w_valid_o,
    input  logic [                    1:0] w_ready_i,
    output logic [          KV_DATA_W-1:0] w0_data_o,
    output logic [          KV_DATA_W-1:0] w1_data_o,
    output logic [                    1:0] w_last_o,
    input  logic [                    1:0] b_valid_i,
    output logic [                    1:0] b_ready_o,
    input  logic [            KV_ID_W-1:0] b0_id_i,
    input  logic [            KV_ID_W-1:0] b1_id_i,
    input  logic [                    1:0] b_resp_i,
    // Gate table, entry k at bits [k*W +: W] with W = $bits(gate_t)
    output logic [GATES*$bits(gate_t)-1:0] gate_o,
    // Outcome
    output logic                           sts_valid_o,
    input  logic                           sts_ready_i,
    output logic [              JOB_W-1:0] sts_job_o,
    output logic [           STATUS_W-1:0] sts_status_o
);

  glb_cfg_t glb_cfg;
  job_t job;
  app_req_t req;
  sys_rd_req_t sys_rd_req;
  sys_rd_rsp_t sys_rd_rsp;
  kv_wr_req_t kv0_wr_req;
  kv_wr_rsp_t kv0_wr_rsp;
  kv_wr_req_t kv1_wr_req;
  kv_wr_rsp_t kv1_wr_rsp;
  gate_t [GATES-1:0] gate;
  app_sts_t sts;

  // Drive the structs from the flat ports
  always_comb begin
    glb_cfg = '0;
    glb_cfg.kv_base = kv_base_i;
    glb_cfg.page_16k = page_16k_i;

    job = '0;
    job.slot = job_slot_i;
    job.chunk = job_chunk_i;
    job.snap.fmt = job_fp8_i ? FMT_FP8 : FMT_BF16;
    job.snap.k_scale = job_k_scale_i;
    job.snap.v_scale = job_v_scale_i;
    job.k_addr = job_k_addr_i;
    job.v_addr = job_v_addr_i;

    req = '0;
    req.job = req_job_i;
    req.page = req_page_i;
    req.row = req_row_i;
    req.rows = req_rows_i;
    req.tok = req_tok_i;
    req.last = req_last_i;
    req.fmt = req_fp8_i ? FMT_FP8 : FMT_BF16;
    req.drop = req_drop_i;

    sys_rd_rsp = '0;
    sys_rd_rsp.ar_ready = ar_ready_i;
    sys_rd_rsp.r_valid = r_valid_i;
    sys_rd_rsp.r.data = r_data_i;
    sys_rd_rsp.r.resp = r_resp_i;
    sys_rd_rsp.r.last = r_last_i;

    kv0_wr_rsp = '0;
    kv0_wr_rsp.aw_ready = aw_ready_i[0];
    kv0_wr_rsp.w_ready = w_ready_i[0];
    kv0_wr_rsp.b_valid = b_valid_i[0];
    kv0_wr_rsp.b.id = b0_id_i;
    kv0_wr_rsp.b.resp = {b_resp_i[0], 1'b0};
    kv1_wr_rsp = '0;
    kv1_wr_rsp.aw_ready = aw_ready_i[1];
    kv1_wr_rsp.w_ready = w_ready_i[1];
    kv1_wr_rsp.b_valid = b_valid_i[1];
    kv1_wr_rsp.b.id = b1_id_i;
    kv1_wr_rsp.b.resp = {b_resp_i[1], 1'b0};
  end

  arn_app #(
      .CFG(CFG_SIM)
  ) u_app (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glb_cfg_i        (glb_cfg),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_i            (job),
      .sys_rd_req_o     (sys_rd_req),
      .sys_rd_rsp_i     (sys_rd_rsp),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req),
      .kv0_wr_req_o     (kv0_wr_req),
      .kv0_wr_rsp_i     (kv0_wr_rsp),
      .kv1_wr_req_o     (kv1_wr_req),
      .kv1_wr_rsp_i     (kv1_wr_rsp),
      .gate_o           (gate),
      .copy_rd_valid_o  (),
      .copy_rd_ready_i  (2'b00),
      .copy_rd_o        (),
      .copy_beat_valid_i(2'b00),
      .copy_beat_i      ('0),
      .hz_ret_valid_o   (),
      .hz_ret_ready_i   (1'b1),
      .hz_ret_o         (),
      .sts_valid_o      (sts_valid_o),
      .sts_ready_i      (sts_ready_i),
      .sts_o            (sts)
  );

  assign ar_valid_o = sys_rd_req.ar_valid;
  assign ar_addr_o = sys_rd_req.ar.addr;
  assign ar_len_o = sys_rd_req.ar.len;
  assign r_ready_o = sys_rd_req.r_ready;

  assign aw_valid_o = {kv1_wr_req.aw_valid, kv0_wr_req.aw_valid};
  assign aw0_addr_o = kv0_wr_req.aw.addr;
  assign aw1_addr_o = kv1_wr_req.aw.addr;
  assign aw0_len_o = kv0_wr_req.aw.len;
  assign aw1_len_o = kv1_wr_req.aw.len;
  assign aw0_id_o = kv0_wr_req.aw.id;
  assign aw1_id_o = kv1_wr_req.aw.id;
  assign w_valid_o = {kv1_wr_req.w_valid, kv0_wr_req.w_valid};
  assign w0_data_o = kv0_wr_req.w.data;
  assign w1_data_o = kv1_wr_req.w.data;
  assign w_last_o = {kv1_wr_req.w.last, kv0_wr_req.w.last};
  assign b_ready_o = {kv1_wr_req.b_ready, kv0_wr_req.b_ready};

  assign gate_o = gate;
  assign sts_job_o = sts.job;
  assign sts_status_o = sts.status;

endmodule
