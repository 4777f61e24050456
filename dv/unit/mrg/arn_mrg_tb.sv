// Merge unit testbench wrapper

module arn_mrg_tb (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Completion ring 0
    input  logic [       arn_pkg::ADDR_W-1:0]       cq_base_i,
    // Job header
    input  logic                                    job_valid_i,
    output logic                                    job_ready_o,
    input  logic [        arn_pkg::JOB_W-1:0]       job_slot_i,
    input  logic [        arn_pkg::SEQ_W-1:0]       job_seq_i,
    input  logic [        arn_pkg::POS_W-1:0]       job_pos_i,
    input  logic [      arn_pkg::HEADS_W-1:0]       job_heads_i,
    input  logic [  arn_pkg::CHUNK_LEN_W-1:0]       job_chunk_i,
    input  logic [      arn_pkg::EPOCH_W-1:0]       job_epoch_i,
    input  logic [       arn_pkg::ADDR_W-1:0]       job_out_addr_i,
    input  logic [                      31:0]       job_tag_i,
    // Slot partials
    input  logic                                    part_valid_i,
    output logic                                    part_ready_o,
    input  logic [                       1:0]       part_kind_i,
    input  logic [        arn_pkg::JOB_W-1:0]       part_job_i,
    input  logic [       arn_pkg::PASS_W-1:0]       part_num_i,
    input  logic                                    part_last_i,
    input  logic [     arn_pkg::STATUS_W-1:0]       part_status_i,
    input  logic [   arn_pkg::PASS_HEADS-1:0]       part_empty_i,
    input  logic [arn_pkg::PASS_HEADS*16-1:0]       part_max_i,
    input  logic [arn_pkg::PASS_HEADS*32-1:0]       part_sum_i,
    // Accumulator banks, each holding the rows from its first row on
    input  logic                                    bank_valid_i,
    output logic                                    bank_ready_o,
    input  logic [        arn_pkg::JOB_W-1:0]       bank_job_i,
    input  logic [       arn_pkg::PASS_W-1:0]       bank_num_i,
    input  logic                                    bank_last_i,
    input  logic                                    bank_id_i,
    input  logic [     arn_pkg::STATUS_W-1:0]       bank_status_i,
    input  logic [                       1:0][11:0] bank_row0_i,
    output logic                                    bank_release_o,
    output logic                                    pv_rd_valid_o,
    // Job outcomes
    input  logic [   (1<<arn_pkg::JOB_W)-1:0]       cancel_i,
    input  logic                                    app_sts_valid_i,
    output logic                                    app_sts_ready_o,
    input  logic [        arn_pkg::JOB_W-1:0]       app_sts_job_i,
    input  logic [     arn_pkg::STATUS_W-1:0]       app_sts_status_i,
    input  logic                                    bt_sts_valid_i,
    output logic                                    bt_sts_ready_o,
    input  logic [        arn_pkg::JOB_W-1:0]       bt_sts_job_i,
    input  logic [     arn_pkg::STATUS_W-1:0]       bt_sts_status_i,
    input  logic [                      31:0]       bt_sts_read_i,
    // Write port
    output logic                                    aw_valid_o,
    input  logic                                    aw_ready_i,
    output logic [       arn_pkg::ADDR_W-1:0]       aw_addr_o,
    output logic [                       7:0]       aw_len_o,
    output logic                                    w_valid_o,
    input  logic                                    w_ready_i,
    output logic [   arn_pkg::SYS_DATA_W-1:0]       w_data_o,
    output logic                                    w_last_o,
    input  logic                                    b_valid_i,
    output logic                                    b_ready_o,
    input  logic [                       1:0]       b_resp_i,
    // Reports
    output logic                                    cpl_done_valid_o,
    output logic [        arn_pkg::JOB_W-1:0]       cpl_done_job_o,
    output logic [     arn_pkg::STATUS_W-1:0]       cpl_done_status_o,
    output logic                                    hz_job_done_o
);

  import arn_pkg::*;

  localparam int unsigned RINGS = 4;

  // Assemble the structs
  ring_cfg_t [RINGS-1:0] ring_cfg;
  job_t job;
  part_t part;
  pv_bank_t bank;
  app_sts_t app_sts;
  bt_sts_t bt_sts;
  pv_rd_req_t pv_rd_req;
  pv_rd_rsp_t pv_rd_rsp;
  sys_wr_req_t sys_wr_req;
  sys_wr_rsp_t sys_wr_rsp;
  cpl_done_t cpl_done;

  always_comb begin
    ring_cfg = '0;
    for (int r = 0; r < RINGS; r++) begin
      ring_cfg[r].enable = 1'b1;
      ring_cfg[r].size_log2 = 4'd6;
      ring_cfg[r].cq_base = cq_base_i + ADDR_W'(r) * ADDR_W'(32'h1_0000);
    end
  end

  always_comb begin
    job = '0;
    job.slot = job_slot_i;
    job.seq = job_seq_i;
    job.pos = job_pos_i;
    job.num_heads = job_heads_i;
    job.chunk = job_chunk_i;
    job.epoch = job_epoch_i;
    job.out_addr = job_out_addr_i;
    job.tag = job_tag_i;
    job.snap.fmt = FMT_BF16;
  end

  // Same layout as part_t, with field names the formatter can parse
  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [PASS_HEADS-1:0] lane_empty;
    logic [PASS_HEADS-1:0][15:0] peak;
    logic [PASS_HEADS-1:0][31:0] total;
  } part_view_t;

  part_view_t part_view;

  always_comb begin
    part_view.kind = tok_kind_e'(part_kind_i);
    part_view.job = part_job_i;
    part_view.pass.num = part_num_i;
    part_view.pass.last = part_last_i;
    part_view.status = part_status_i;
    part_view.lane_empty = part_empty_i;
    part_view.peak = part_max_i;
    part_view.total = part_sum_i;
  end

  assign part = part_t'(part_view);

  always_comb begin
    bank.job = bank_job_i;
    bank.pass.num = bank_num_i;
    bank.pass.last = bank_last_i;
    bank.bank = bank_id_i;
    bank.status = bank_status_i;
    app_sts.job = app_sts_job_i;
    app_sts.status = app_sts_status_i;
    bt_sts = '0;
    bt_sts.job = bt_sts_job_i;
    bt_sts.status = bt_sts_status_i;
    bt_sts.pages_read = bt_sts_read_i;
    bt_sts.pages_new = 16'(bt_sts_read_i[3:0]);
    bt_sts.pages_freed = 16'(bt_sts_read_i[7:4]);
  end

  // Answer bank reads after PV_RD_LAT cycles. Row r, group g, dimension d holds
  // (-1)^d * (128 + r mod 128) * 2^(g + r/128 - 30), exact in BF16.
  logic [PV_RD_LAT-1:0] rd_valid_q;
  logic [PV_RD_LAT-1:0][11:0] rd_row_q;
  logic [PV_RD_LAT-1:0][3:0] rd_group_q;
  logic [11:0] rd_row;

  assign rd_row = bank_row0_i[pv_rd_req.bank] + 12'(pv_rd_req.head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[PV_RD_LAT-2:0], pv_rd_valid_o};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_row_q   <= {rd_row_q[PV_RD_LAT-2:0], rd_row};
    rd_group_q <= {rd_group_q[PV_RD_LAT-2:0], pv_rd_req.group};
  end

  always_comb begin
    logic [ACC_W-1:0] magnitude;
    magnitude = ACC_W'(12'd128 + 12'(rd_row_q[PV_RD_LAT-1][6:0])) << rd_group_q[PV_RD_LAT-1];
    pv_rd_rsp = '0;
    pv_rd_rsp.exp = 16'(signed'({11'd0, rd_row_q[PV_RD_LAT-1][11:7]}) - 16'sd30);
    for (int d = 0; d < PV_RD_DIMS; d++) begin
      pv_rd_rsp.acc[d] = d[0] ? (~magnitude + ACC_W'(1)) : magnitude;
    end
  end

  arn_mrg #(
      .CFG(CFG_SIM)
  ) u_mrg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_cfg_i      (ring_cfg),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job),
      .rec_valid_i     (1'b0),
      .rec_ready_o     (),
      .rec_i           ('0),
      .part_valid_i    (part_valid_i),
      .part_ready_o    (part_ready_o),
      .part_i          (part),
      .bank_valid_i    (bank_valid_i),
      .bank_ready_o    (bank_ready_o),
      .bank_i          (bank),
      .pv_rd_valid_o   (pv_rd_valid_o),
      .pv_rd_req_o     (pv_rd_req),
      .pv_rd_rsp_i     (pv_rd_rsp),
      .bank_release_o  (bank_release_o),
      .app_sts_valid_i (app_sts_valid_i),
      .cancel_i        (cancel_i),
      .app_sts_ready_o (app_sts_ready_o),
      .app_sts_i       (app_sts),
      .bt_sts_valid_i  (bt_sts_valid_i),
      .bt_sts_ready_o  (bt_sts_ready_o),
      .bt_sts_i        (bt_sts),
      .sys_wr_req_o    (sys_wr_req),
      .sys_wr_rsp_i    (sys_wr_rsp),
      .cpl_done_valid_o(cpl_done_valid_o),
      .cpl_done_o      (cpl_done),
      .hz_job_done_o   (hz_job_done_o),
      .hz_job_epoch_o  (),
      .err_evt_valid_o (),
      .err_evt_o       ()
  );

  // Flatten the write port
  assign aw_valid_o = sys_wr_req.aw_valid;
  assign aw_addr_o = sys_wr_req.aw.addr;
  assign aw_len_o = sys_wr_req.aw.len;
  assign w_valid_o = sys_wr_req.w_valid;
  assign w_data_o = sys_wr_req.w.data;
  assign w_last_o = sys_wr_req.w.last;
  assign b_ready_o = sys_wr_req.b_ready;
  assign sys_wr_rsp.aw_ready = aw_ready_i;
  assign sys_wr_rsp.w_ready = w_ready_i;
  assign sys_wr_rsp.b_valid = b_valid_i;
  assign sys_wr_rsp.b_resp = b_resp_i;
  assign cpl_done_job_o = cpl_done.job;
  assign cpl_done_status_o = cpl_done.status;

endmodule
