// Command unit testbench wrapper

module arn_cmd_tb #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_LAYOUT,
    localparam int unsigned ID_W = arn_pkg::PAGE_ID_W,
    localparam int unsigned NEW_MAX = arn_pkg::ADM_NEW_MAX
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Ring 0 settings
    input  logic                                      enable_i,
    input  logic [                     4:0]           table_log2_i,
    input  logic [     arn_pkg::ADDR_W-1:0]           sq_base_i,
    input  logic [                     3:0]           size_log2_i,
    input  logic [ arn_pkg::RING_IDX_W-1:0]           sq_tail_i,
    // Snapshot layer kind and sinks, and refusal of page requests
    input  logic                                      snap_local_i,
    input  logic [                     6:0]           snap_sinks_i,
    input  logic                                      alloc_refuse_i,
    // Page requests
    output logic                                      alloc_take_o,
    output logic [                     2:0]           alloc_op_o,
    output logic                                      alloc_pool_o,
    output logic [  arn_pkg::ADM_CNT_W-1:0]           alloc_count_o,
    // Descriptor reads
    output logic                                      ar_valid_o,
    input  logic                                      ar_ready_i,
    output logic [     arn_pkg::ADDR_W-1:0]           ar_addr_o,
    output logic [                     7:0]           ar_len_o,
    input  logic                                      r_valid_i,
    output logic                                      r_ready_o,
    input  logic [ arn_pkg::SYS_DATA_W-1:0]           r_data_i,
    input  logic                                      r_last_i,
    // Dispatch
    output logic                                      bt_valid_o,
    input  logic                                      bt_ready_i,
    output logic [                     2:0]           bt_op_o,
    output logic [      arn_pkg::SEQ_W-1:0]           bt_seq_o,
    output logic [      arn_pkg::JOB_W-1:0]           bt_slot_o,
    output logic [                    31:0]           bt_tag_o,
    output logic [      arn_pkg::POS_W-1:0]           bt_pos_o,
    output logic [arn_pkg::CHUNK_LEN_W-1:0]           bt_chunk_o,
    output logic [  arn_pkg::ADM_CNT_W-1:0]           bt_adm_count_o,
    output logic [             NEW_MAX-1:0][ID_W-1:0] bt_adm_pages_o,
    output logic                                      bt_adm_spare_valid_o,
    output logic [                ID_W-1:0]           bt_adm_spare_o,
    output logic                                      bt_shared_o,
    output logic                                      app_valid_o,
    output logic                                      qk_valid_o,
    output logic                                      mrg_valid_o,
    input  logic                                      job_ready_i,
    // Records that bypass the job path
    output logic                                      rec_valid_o,
    input  logic                                      rec_ready_i,
    output logic [                     1:0]           rec_kind_o,
    output logic [                     7:0]           rec_status_o,
    output logic [                     7:0]           rec_opcode_o,
    output logic [                    15:0]           rec_seq_o,
    output logic [                    31:0]           rec_tag_o,
    // Completions
    input  logic                                      ctrl_done_valid_i,
    input  logic [                     7:0]           ctrl_done_status_i,
    input  logic                                      cpl_valid_i,
    input  logic                                      cpl_has_job_i,
    input  logic [      arn_pkg::JOB_W-1:0]           cpl_job_i,
    input  logic [      arn_pkg::SEQ_W-1:0]           cpl_seq_i,
    output logic [ (1<<arn_pkg::JOB_W)-1:0]           cancel_o,
    output logic                                      engine_idle_o,
    output logic                                      halted_o
);

  import arn_pkg::*;

  logic unit_clk;

`ifdef VERILATOR
  // Hold the unit's clock low until the first falling edge after time 0
  // A Verilator model starts from random two-state values and can see a false rising edge at
  // time 0, where the assertions would sample state that no reset has reached.
  logic clock_started = 1'b0;

  always @(negedge clk_i) begin
    if ($realtime > 0) clock_started <= 1'b1;
  end

  assign unit_clk = clk_i && clock_started;
`else
  assign unit_clk = clk_i;
`endif

  glb_cfg_t glb_cfg;
  ring_cfg_t [3:0] ring_cfg;
  ring_sts_t [3:0] ring_sts;
  sys_rd_req_t sys_rd_req;
  sys_rd_rsp_t sys_rd_rsp;
  logic snap_req_valid;
  snap_rsp_t snap_rsp;
  logic snap_rsp_valid_q;
  seq_need_t seq_need;
  logic alloc_req_valid;
  alloc_req_t alloc_req;
  logic alloc_rsp_ready;
  logic alloc_rsp_valid_q;
  logic alloc_ok_q;
  logic [ADM_CNT_W-1:0] alloc_count_q;
  logic [PAGE_ID_W-1:0] alloc_page_q;
  logic [PAGE_ID_W-1:0] alloc_next_q;
  alloc_rsp_t alloc_rsp;
  bt_req_t bt_req;
  rec_req_t rec;
  ctrl_done_t ctrl_done;
  cpl_done_t cpl_done;
  logic [3:0] irq_ring;

  // Ring 0 only, its records consumed as they land
  always_comb begin
    glb_cfg = '0;
    glb_cfg.enable = enable_i;
    glb_cfg.bt_table_log2 = table_log2_i;
    ring_cfg = '0;
    ring_cfg[0].enable = enable_i;
    ring_cfg[0].weight = 4'd1;
    ring_cfg[0].size_log2 = size_log2_i;
    ring_cfg[0].sq_base = sq_base_i;
    ring_cfg[0].sq_tail = sq_tail_i;
    ring_cfg[0].cq_head = ring_sts[0].cq_tail;
  end

  always_comb begin
    sys_rd_rsp = '0;
    sys_rd_rsp.ar_ready = ar_ready_i;
    sys_rd_rsp.r_valid = r_valid_i;
    sys_rd_rsp.r.data = r_data_i;
    sys_rd_rsp.r.resp = RESP_OKAY;
    sys_rd_rsp.r.last = r_last_i;
  end

  assign ar_valid_o = sys_rd_req.ar_valid;
  assign ar_addr_o  = sys_rd_req.ar.addr;
  assign ar_len_o   = sys_rd_req.ar.len;
  assign r_ready_o  = sys_rd_req.r_ready;

  // Answer snapshots with the layer the test sets, and page requests with fresh pages
  // Pages are numbered from 1 in the order they are handed out, and a refused request takes none.
  logic alloc_take;

  assign alloc_take = alloc_req_valid && !alloc_rsp_valid_q;

  always_ff @(posedge unit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_rsp_valid_q <= 1'b0;
      alloc_rsp_valid_q <= 1'b0;
      alloc_ok_q <= 1'b0;
      alloc_count_q <= '0;
      alloc_page_q <= '0;
      alloc_next_q <= PAGE_ID_W'(1);
    end else begin
      snap_rsp_valid_q <= snap_req_valid;
      if (alloc_take) begin
        alloc_rsp_valid_q <= 1'b1;
        alloc_ok_q <= !(alloc_refuse_i && (alloc_req.op == AL_ALLOC));
        alloc_count_q <= (alloc_req.op == AL_ALLOC) ? alloc_req.count : '0;
        alloc_page_q <= alloc_next_q;
        if (!alloc_refuse_i && (alloc_req.op == AL_ALLOC)) begin
          alloc_next_q <= alloc_next_q + PAGE_ID_W'(alloc_req.count);
        end
      end else if (alloc_rsp_ready) begin
        alloc_rsp_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    snap_rsp = '0;
    snap_rsp.layer_ok = 1'b1;
    snap_rsp.head_ok = 1'b1;
    snap_rsp.snap.kind = snap_local_i ? KIND_LOCAL : KIND_GLOBAL;
    snap_rsp.snap.sinks = snap_sinks_i;
    seq_need = '0;
    seq_need.valid = 1'b1;
    alloc_rsp = '0;
    alloc_rsp.ok = alloc_ok_q;
    for (int unsigned i = 0; i < ADM_PAGES_MAX; i++) begin
      if (alloc_ok_q && (i < 32'(alloc_count_q))) alloc_rsp.pages[i] = alloc_page_q + PAGE_ID_W'(i);
    end
  end

  assign alloc_take_o  = alloc_take;
  assign alloc_op_o    = 3'(alloc_req.op);
  assign alloc_pool_o  = alloc_req.pool;
  assign alloc_count_o = alloc_req.count;

  // Completions, on ring 0
  always_comb begin
    ctrl_done = '0;
    ctrl_done.status = ctrl_done_status_i;
    cpl_done = '0;
    cpl_done.has_job = cpl_has_job_i;
    cpl_done.job = cpl_job_i;
    cpl_done.seq = cpl_seq_i;
  end

  arn_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i             (unit_clk),
      .rst_ni            (rst_ni),
      .glb_cfg_i         (glb_cfg),
      .ring_cfg_i        (ring_cfg),
      .ring_sts_o        (ring_sts),
      .pool_ready_i      (1'b1),
      .engine_idle_o     (engine_idle_o),
      .sys_rd_req_o      (sys_rd_req),
      .sys_rd_rsp_i      (sys_rd_rsp),
      .snap_req_valid_o  (snap_req_valid),
      .snap_req_ready_i  (1'b1),
      .snap_req_o        (),
      .snap_rsp_valid_i  (snap_rsp_valid_q),
      .snap_rsp_i        (snap_rsp),
      .commit_req_valid_o(),
      .commit_req_ready_i(1'b0),
      .commit_req_o      (),
      .commit_rsp_valid_i(1'b0),
      .commit_rsp_i      ('0),
      .commit_go_valid_o (),
      .commit_go_o       (),
      .remap_busy_i      (1'b0),
      .remap_pending_o   (),
      .epoch_i           ('0),
      .seq_need_i        (seq_need),
      .alloc_req_valid_o (alloc_req_valid),
      .alloc_req_ready_i (1'b1),
      .alloc_req_o       (alloc_req),
      .alloc_rsp_valid_i (alloc_rsp_valid_q),
      .alloc_rsp_ready_o (alloc_rsp_ready),
      .alloc_rsp_i       (alloc_rsp),
      .bt_valid_o        (bt_valid_o),
      .bt_ready_i        (bt_ready_i),
      .bt_req_o          (bt_req),
      .app_valid_o       (app_valid_o),
      .app_ready_i       (job_ready_i),
      .app_job_o         (),
      .qk_valid_o        (qk_valid_o),
      .qk_ready_i        (job_ready_i),
      .qk_job_o          (),
      .mrg_valid_o       (mrg_valid_o),
      .mrg_ready_i       (job_ready_i),
      .mrg_job_o         (),
      .rec_valid_o       (rec_valid_o),
      .rec_ready_i       (rec_ready_i),
      .rec_o             (rec),
      .ctrl_done_valid_i (ctrl_done_valid_i),
      .ctrl_done_i       (ctrl_done),
      .remap_fault_i     (1'b0),
      .remap_fault_seq_i ('0),
      .cpl_done_valid_i  (cpl_valid_i),
      .cpl_done_i        (cpl_done),
      .cancel_o          (cancel_o),
      .hz_job_start_o    (),
      .hz_job_epoch_o    (),
      .hz_epoch_busy_i   (2'b00),
      .err_evt_valid_o   (),
      .err_evt_o         (),
      .irq_ring_o        (irq_ring)
  );

  assign bt_op_o = bt_req.op;
  assign bt_seq_o = bt_req.job.seq;
  assign bt_slot_o = bt_req.job.slot;
  assign bt_tag_o = bt_req.job.tag;
  assign bt_pos_o = bt_req.job.pos;
  assign bt_chunk_o = bt_req.job.chunk;
  assign bt_adm_count_o = bt_req.job.adm.count;
  assign bt_adm_pages_o = bt_req.job.adm.pages;
  assign bt_adm_spare_valid_o = bt_req.job.adm.spare_valid;
  assign bt_adm_spare_o = bt_req.job.adm.spare;
  assign bt_shared_o = bt_req.job.shared;
  assign rec_kind_o = rec.kind;
  assign rec_status_o = rec.rec.status;
  assign rec_opcode_o = rec.rec.opcode;
  assign rec_seq_o = rec.rec.seq;
  assign rec_tag_o = rec.rec.tag;
  assign halted_o = ring_sts[0].halted;

  // Fields the checks do not read
  logic unused;
  assign unused = ^{alloc_req, irq_ring, ring_sts, bt_req, rec};

endmodule
