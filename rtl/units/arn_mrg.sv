// Partial merge, output and completion records

module arn_mrg #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  arn_pkg::ring_cfg_t  [      CFG.NUM_RINGS-1:0] ring_cfg_i,
    // Jobs at dispatch
    input  logic                                          job_valid_i,
    output logic                                          job_ready_o,
    input  arn_pkg::job_t                                 job_i,
    // Records from cmd
    input  logic                                          rec_valid_i,
    output logic                                          rec_ready_o,
    input  arn_pkg::rec_req_t                             rec_i,
    // Slot partials
    input  logic                                          part_valid_i,
    output logic                                          part_ready_o,
    input  arn_pkg::part_t                                part_i,
    // Accumulator banks
    input  logic                                          bank_valid_i,
    output logic                                          bank_ready_o,
    input  arn_pkg::pv_bank_t                             bank_i,
    output logic                                          pv_rd_valid_o,
    output arn_pkg::pv_rd_req_t                           pv_rd_req_o,
    input  arn_pkg::pv_rd_rsp_t                           pv_rd_rsp_i,
    output logic                                          bank_release_o,
    // Append outcome
    input  logic                                          app_sts_valid_i,
    // Job slots cancelled by ABORT
    input  logic                [(1<<arn_pkg::JOB_W)-1:0] cancel_i,
    output logic                                          app_sts_ready_o,
    input  arn_pkg::app_sts_t                             app_sts_i,
    input  logic                                          bt_sts_valid_i,
    output logic                                          bt_sts_ready_o,
    input  arn_pkg::bt_sts_t                              bt_sts_i,
    // Output and record writes
    output sys_wr_req_t                                   sys_wr_req_o,
    input  sys_wr_rsp_t                                   sys_wr_rsp_i,
    // Reports after the record's write response
    output logic                                          cpl_done_valid_o,
    output arn_pkg::cpl_done_t                            cpl_done_o,
    output logic                                          hz_job_done_o,
    output logic                                          hz_job_epoch_o,
    output logic                                          err_evt_valid_o,
    output arn_pkg::err_evt_t                             err_evt_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned GROUPS = CFG.HEAD_DIM / PV_RD_DIMS;
  localparam int unsigned JOB_DEPTH = 16;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned CPL_DEPTH = 8;
  localparam int unsigned APP_DEPTH = 4;
  localparam int unsigned BEAT_DEPTH = 16;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned SUM_W = 64;
  localparam int unsigned FRAC_W = 42;
  localparam int unsigned MANT_W = 25;
  localparam int unsigned FEXP_W = 12;
  localparam int unsigned CVT_LAT = 6;
  localparam int unsigned HEAD_W = 3;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned BEATS_W = 9;
  localparam int unsigned MAX_BURST = 64;
  localparam int unsigned HEAD_BYTES = CFG.HEAD_DIM * 2;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned PAGES_W = 32;
  localparam int unsigned PAGE_CNT_W = 16;
  localparam int unsigned OPCODE_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned STATE_W = 3;
  localparam int unsigned SETS = 2;
  localparam int unsigned RSP_STAGES = PV_RD_LAT;
  localparam int unsigned BEAT_BYTE_W = 4;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_BEATS = 1 << (PAGE_OFFSET_W - BEAT_BYTE_W);
  localparam logic [FP32_W-1:0] FP32_ONE = FP32_W'(32'h3F80_0000);

  // Check the configuration against the bank read fields
  if (HEADS > PASS_HEADS || GROUPS < 1 || GROUPS > (1 << GROUP_W)) begin : g_cfg_check
    $error("arn_mrg: HEADS_PER_PASS must be at most 8 and HEAD_DIM a multiple of 8 up to 128");
  end

  typedef struct packed {
    logic [JOB_W-1:0] slot;
    logic [RING_W-1:0] ring;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] pos;
    logic [EPOCH_W-1:0] epoch;
    logic [HEADS_W-1:0] num_heads;
    logic [CHUNK_LEN_W-1:0] chunk;
    logic [ADDR_W-1:0] out_addr;
    logic [FP32_W-1:0] v_scale;
  } job_info_t;

  typedef struct packed {
    logic [JOB_W-1:0] slot;
    logic [RING_W-1:0] ring;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] pos;
    logic [EPOCH_W-1:0] epoch;
    logic [STATUS_W-1:0] status;
    logic [PAGES_W-1:0] pages_read;
    logic [PAGE_CNT_W-1:0] pages_new;
    logic [PAGE_CNT_W-1:0] pages_freed;
  } cpl_entry_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic has_job;
    logic [JOB_W-1:0] job;
    logic [SEQ_W-1:0] seq;
    logic [OPCODE_W-1:0] opcode;
    logic [STATUS_W-1:0] status;
    logic is_job;
    logic epoch_lsb;
    logic [TAG_W-1:0] tag;
  } rec_info_t;

  typedef struct packed {
    logic [MANT_W-1:0] mant;
    logic signed [FEXP_W-1:0] exp;
    logic sign;
    logic zero;
    logic nan;
  } factor_t;

  typedef enum logic [STATE_W-1:0] {
    OUT_WAIT,
    OUT_READ,
    OUT_DRAIN,
    OUT_RELEASE,
    OUT_FINISH
  } out_state_e;

  // First failure wins
  function automatic logic [STATUS_W-1:0] first_error(input logic [STATUS_W-1:0] first,
                                                      input logic [STATUS_W-1:0] second);
    return (first != ST_OK) ? first : second;
  endfunction

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Keep jobs from dispatch until their record is queued

  job_info_t jobs_q[JOB_DEPTH];
  logic [JOB_PTR_W-1:0] wr_ptr_q;
  logic [JOB_PTR_W-1:0] fac_ptr_q;
  logic [JOB_PTR_W-1:0] out_ptr_q;
  logic [JOB_PTR_W:0] job_count_q;
  logic [JOB_PTR_W:0] fac_count_q;
  logic job_take;
  logic fac_job_done;
  logic out_job_done;
  // The scale side reads its own fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  job_info_t fac_job;
  job_info_t out_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_ready_o = run_q && (job_count_q < (JOB_PTR_W + 1)'(JOB_DEPTH));
  assign job_take = job_valid_i && job_ready_o;
  assign fac_job = jobs_q[fac_ptr_q];
  assign out_job = jobs_q[out_ptr_q];

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      jobs_q[wr_ptr_q].slot <= job_i.slot;
      jobs_q[wr_ptr_q].ring <= job_i.ring;
      jobs_q[wr_ptr_q].seq <= job_i.seq;
      jobs_q[wr_ptr_q].tag <= job_i.tag;
      jobs_q[wr_ptr_q].pos <= job_i.pos;
      jobs_q[wr_ptr_q].epoch <= job_i.epoch;
      jobs_q[wr_ptr_q].num_heads <= job_i.num_heads;
      jobs_q[wr_ptr_q].chunk <= job_i.chunk;
      jobs_q[wr_ptr_q].out_addr <= job_i.out_addr;
      // Only FP8 values carry a scale
      jobs_q[wr_ptr_q].v_scale <= (job_i.snap.fmt == FMT_FP8) ? job_i.snap.v_scale : FP32_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      fac_ptr_q <= '0;
      out_ptr_q <= '0;
      job_count_q <= '0;
      fac_count_q <= '0;
    end else begin
      if (job_take) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (fac_job_done) fac_ptr_q <= fac_ptr_q + 1'b1;
      if (out_job_done) out_ptr_q <= out_ptr_q + 1'b1;
      job_count_q <= job_count_q + (JOB_PTR_W + 1)'(job_take) - (JOB_PTR_W + 1)'(out_job_done);
      fac_count_q <= fac_count_q + (JOB_PTR_W + 1)'(job_take) - (JOB_PTR_W + 1)'(fac_job_done);
    end
  end

  // Walk the passes of the oldest job without scales
  logic fac_gen_load;
  logic fac_gen_busy;
  logic fac_pass_valid;
  // The scale side needs only the pass number and the last-pass flag
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t fac_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fac_pass_done;
  logic fac_last_q;
  pass_id_t fac_pass_id;

  assign fac_gen_load = run_q && (fac_count_q != '0) && !fac_gen_busy;
  assign fac_job_done = fac_pass_done && fac_last_q;
  assign fac_pass_id.num = fac_pass.num;
  assign fac_pass_id.last = fac_pass.last;

  arn_pass_gen #(
      .LANES(CFG.HEADS_PER_PASS)
  ) u_fac_pass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (fac_gen_load),
      .pos_i  (fac_job.pos),
      .chunk_i(fac_job.chunk),
      .heads_i(fac_job.num_heads),
      .next_i (fac_pass_done),
      .busy_o (fac_gen_busy),
      .valid_o(fac_pass_valid),
      .pass_o (fac_pass)
  );

  // Copy the last-pass flag. The generator registers its pass, so this copy only adds a
  // cycle, and a pass ends at least two cycles after its load or step, so it is current.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fac_last_q <= 1'b0;
    else fac_last_q <= fac_pass.last;
  end

  // Merge denominators and compute output scales
  factor_t [SETS-1:0][HEADS-1:0] factors;
  logic [SETS-1:0] set_ready_q;
  logic [SETS-1:0][STATUS_W-1:0] set_status_q;
  logic set_rd_q;
  logic set_free;

  arn_mrg_fac #(
      .HEADS   (HEADS),
      .SUM_W   (SUM_W),
      .FRAC_W  (FRAC_W),
      .MANT_W  (MANT_W),
      .FEXP_W  (FEXP_W),
      .SETS    (SETS),
      .SCALE_W (FP32_W),
      .factor_t(factor_t)
  ) u_fac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .part_valid_i(part_valid_i),
      .part_ready_o(part_ready_o),
      .part_i      (part_i),
      .pass_valid_i(fac_pass_valid),
      .pass_slot_i (fac_job.slot),
      .pass_i      (fac_pass_id),
      .pass_scale_i(fac_job.v_scale),
      .pass_done_o (fac_pass_done),
      .set_rd_i    (set_rd_q),
      .set_free_i  (set_free),
      .set_ready_o (set_ready_q),
      .set_status_o(set_status_q),
      .factors_o   (factors)
  );

  // Take each bank, read it, convert and queue bursts

  logic app_valid;
  logic app_pop;
  logic app_fifo_ready;

  assign app_sts_ready_o = run_q && app_fifo_ready;
  app_sts_t app_head;

  // Block-table outcome and page counts of each job, in job order
  logic bt_valid;
  logic bt_fifo_ready;
  bt_sts_t bt_head;

  assign bt_sts_ready_o = run_q && bt_fifo_ready;

  arn_fifo #(
      .T    (bt_sts_t),
      .DEPTH(APP_DEPTH)
  ) u_bt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bt_sts_valid_i && run_q),
      .in_ready_o (bt_fifo_ready),
      .in_data_i  (bt_sts_i),
      .out_valid_o(bt_valid),
      .out_ready_i(out_job_done),
      .out_data_o (bt_head),
      .count_o    ()
  );

  arn_fifo #(
      .T    (app_sts_t),
      .DEPTH(APP_DEPTH)
  ) u_app_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (app_sts_valid_i && run_q),
      .in_ready_o (app_fifo_ready),
      .in_data_i  (app_sts_i),
      .out_valid_o(app_valid),
      .out_ready_i(app_pop),
      .out_data_o (app_head),
      .count_o    ()
  );

  out_state_e out_state_q;
  logic out_bank_q;
  logic pass_ok_q;
  logic [STATUS_W-1:0] job_status_q;
  logic [HEAD_W:0] pass_heads_q;
  logic [HEAD_W-1:0] rd_head_q;
  logic [GROUP_W-1:0] rd_group_q;
  logic [BEAT_CNT_W:0] in_flight_q;
  logic [BEAT_CNT_W-1:0] beat_count;
  logic bank_take;
  logic rd_issue;
  logic rd_last;
  logic [RSP_STAGES-1:0] rsp_valid_q;
  logic [RSP_STAGES-1:0][HEAD_W-1:0] rsp_head_q;
  logic [CVT_LAT-1:0] cvt_valid_q;
  logic release_q;
  logic last_pass;
  logic [HEAD_W:0] heads_now;
  logic [STATUS_W-1:0] pass_status;
  logic one_token;
  logic two_pass_first;
  logic pass_go;
  logic cpl_in_ready;
  logic burst_ready;
  logic burst_valid;
  logic burst_fence;
  logic [ADDR_W-1:0] burst_addr;
  logic [AXI_LEN_W-1:0] burst_len;
  logic gen_active_q;
  logic [ADDR_W-1:0] gen_addr_q;
  logic [BEATS_W-1:0] gen_left_q;
  logic finish_go;
  logic beat_push;
  logic [PV_RD_DIMS-1:0][BF16_W-1:0] beat_data;

  // Walk the passes of the oldest job without a record
  logic out_gen_load;
  logic out_gen_busy;
  logic out_pass_valid;
  logic out_pass_ok_q;
  logic out_last_q;
  logic [LANE_ROWS_W-1:0] out_rows_q;
  // The output side reads the first row, rows and last-pass flag of the pass
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t out_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_gen_load = run_q && (job_count_q != '0) && !out_gen_busy;

  arn_pass_gen #(
      .LANES(CFG.HEADS_PER_PASS)
  ) u_out_pass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (out_gen_load),
      .pos_i  (out_job.pos),
      .chunk_i(out_job.chunk),
      .heads_i(out_job.num_heads),
      .next_i (finish_go),
      .busy_o (out_gen_busy),
      .valid_o(out_pass_valid),
      .pass_o (out_pass)
  );

  // Copy the rows and last-pass flag of the pass a cycle after each load or step. The
  // generator already registers its pass, so these copies only delay the bank handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pass_ok_q <= 1'b0;
      out_last_q <= 1'b0;
      out_rows_q <= '0;
    end else begin
      out_pass_ok_q <= out_pass_valid && !finish_go;
      out_last_q <= out_pass.last;
      out_rows_q <= out_pass.rows;
    end
  end

  assign last_pass = out_last_q;
  assign heads_now = (HEAD_W + 1)'(out_rows_q);
  assign pass_status = first_error(set_status_q[set_rd_q], bank_i.status);

  // Take a bank once its scales are known
  // A one-token job also waits for its append outcome, and its first of two passes for the
  // second pass's status, so a job that fails in its second pass writes nothing at all. A
  // chunk cannot wait for either, because app's later appends wait on the chunk's passes.
  assign one_token = (out_job.chunk <= CHUNK_LEN_W'(1));
  assign two_pass_first = one_token && !out_last_q;
  assign bank_ready_o = run_q && (out_state_q == OUT_WAIT) && out_pass_ok_q &&
      set_ready_q[set_rd_q] && (!two_pass_first || set_ready_q[!set_rd_q]) &&
      (!one_token || app_valid);
  assign pass_go = (job_status_q == ST_OK) && (pass_status == ST_OK) &&
      (!one_token || (app_head.status == ST_OK)) &&
      (!two_pass_first || (set_status_q[!set_rd_q] == ST_OK)) && !cancel_i[out_job.slot];
  assign bank_take = bank_valid_i && bank_ready_o;

  // Read while the beat FIFO has room for everything in flight
  assign rd_issue = (out_state_q == OUT_READ) &&
      ((in_flight_q + (BEAT_CNT_W + 1)'(beat_count)) < (BEAT_CNT_W + 1)'(BEAT_DEPTH));
  assign rd_last = (rd_head_q == HEAD_W'(pass_heads_q - 1'b1)) &&
      (rd_group_q == GROUP_W'(GROUPS - 1));
  assign pv_rd_valid_o = rd_issue;
  assign pv_rd_req_o.bank = out_bank_q;
  assign pv_rd_req_o.head = rd_head_q;
  assign pv_rd_req_o.group = rd_group_q;
  assign beat_push = cvt_valid_q[CVT_LAT-1];

  assign finish_go = (out_state_q == OUT_FINISH) &&
      (!last_pass || (cpl_in_ready && burst_ready && app_valid && bt_valid));
  assign set_free = finish_go;
  assign out_job_done = finish_go && last_pass;
  assign app_pop = out_job_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_WAIT;
      out_bank_q <= 1'b0;
      pass_ok_q <= 1'b0;
      job_status_q <= ST_OK;
      pass_heads_q <= '0;
      rd_head_q <= '0;
      rd_group_q <= '0;
      set_rd_q <= 1'b0;
      release_q <= 1'b0;
      in_flight_q <= '0;
      rsp_valid_q <= '0;
      cvt_valid_q <= '0;
    end else begin
      release_q   <= 1'b0;
      rsp_valid_q <= {rsp_valid_q[0], rd_issue};
      cvt_valid_q <= {cvt_valid_q[CVT_LAT-2:0], rsp_valid_q[RSP_STAGES-1]};
      in_flight_q <= in_flight_q + (BEAT_CNT_W + 1)'(rd_issue) - (BEAT_CNT_W + 1)'(beat_push);
      case (out_state_q)
        OUT_WAIT: begin
          if (bank_take) begin
            out_bank_q <= bank_i.bank;
            pass_heads_q <= heads_now;
            rd_head_q <= '0;
            rd_group_q <= '0;
            job_status_q <= first_error(job_status_q, pass_status);
            // Write nothing more for a cancelled job and report it aborted
            if (cancel_i[out_job.slot]) job_status_q <= ST_ABORTED;
            // Drain a pass whose job has failed so far without writing it
            pass_ok_q <= pass_go;
            if (pass_go) begin
              out_state_q <= OUT_READ;
            end else begin
              out_state_q <= OUT_RELEASE;
            end
          end
        end
        OUT_READ: begin
          if (rd_issue) begin
            rd_group_q <= rd_group_q + 1'b1;
            if (rd_group_q == GROUP_W'(GROUPS - 1)) rd_head_q <= rd_head_q + 1'b1;
            if (rd_last) out_state_q <= OUT_DRAIN;
          end
        end
        OUT_DRAIN: begin
          if ((rsp_valid_q == '0) && !gen_active_q) out_state_q <= OUT_RELEASE;
        end
        OUT_RELEASE: begin
          release_q   <= 1'b1;
          out_state_q <= OUT_FINISH;
        end
        default: begin
          if (finish_go) begin
            set_rd_q <= !set_rd_q;
            out_state_q <= OUT_WAIT;
            if (last_pass) job_status_q <= ST_OK;
          end
        end
      endcase
    end
  end

  assign bank_release_o = release_q;

  always_ff @(posedge clk_i) begin
    if (rsp_valid_q[0]) rsp_head_q[RSP_STAGES-1] <= rsp_head_q[0];
    if (rd_issue) rsp_head_q[0] <= rd_head_q;
  end

  // Convert eight dimensions per read
  for (genvar k = 0; k < PV_RD_DIMS; k++) begin : g_lane
    factor_t lane_factor;
    assign lane_factor = factors[set_rd_q][rsp_head_q[RSP_STAGES-1]];

    arn_mrg_cvt #(
        .ACC_W (ACC_W),
        .MANT_W(MANT_W),
        .FEXP_W(FEXP_W)
    ) u_cvt (
        .clk_i   (clk_i),
        .acc_i   (pv_rd_rsp_i.acc[k]),
        .exp_i   (pv_rd_rsp_i.exp),
        .f_mant_i(lane_factor.mant),
        .f_exp_i (lane_factor.exp),
        .f_sign_i(lane_factor.sign),
        .f_zero_i(lane_factor.zero),
        .f_nan_i (lane_factor.nan),
        .special_i(pv_rd_rsp_i.special[k]),
        .bf16_o  (beat_data[k])
    );
  end

  // Split the pass's rows into bursts of at most 64 beats that stay inside 4 KB
  logic [BEATS_W-1:0] to_boundary;
  logic [BEATS_W-1:0] gen_beats;
  logic gen_push;
  logic fence_push;

  assign to_boundary = BEATS_W'(PAGE_BEATS) - BEATS_W'(gen_addr_q[PAGE_OFFSET_W-1:BEAT_BYTE_W]);
  always_comb begin
    gen_beats = gen_left_q;
    if (gen_beats > BEATS_W'(MAX_BURST)) gen_beats = BEATS_W'(MAX_BURST);
    if (gen_beats > to_boundary) gen_beats = to_boundary;
  end

  assign gen_push = gen_active_q && burst_ready;
  assign fence_push = out_job_done;
  assign burst_valid = gen_push || fence_push;
  assign burst_fence = !gen_active_q;
  assign burst_addr = gen_addr_q;
  assign burst_len = AXI_LEN_W'(gen_beats - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_addr_q   <= '0;
      gen_left_q   <= '0;
    end else if ((out_state_q == OUT_WAIT) && bank_take && pass_go) begin
      gen_active_q <= 1'b1;
      gen_addr_q   <= out_job.out_addr + ADDR_W'(out_pass.row0) * ADDR_W'(HEAD_BYTES);
      gen_left_q   <= BEATS_W'(heads_now) * BEATS_W'(GROUPS);
    end else if (gen_push) begin
      gen_addr_q <= gen_addr_q + (ADDR_W'(gen_beats) << 4);
      gen_left_q <= gen_left_q - gen_beats;
      if (gen_left_q == gen_beats) gen_active_q <= 1'b0;
    end
  end

  // Take records from cmd through a skid buffer, so that the record address
  // is formed from registers
  logic rec_valid;
  logic rec_ready;
  rec_req_t rec;

  arn_skid #(
      .T(rec_req_t)
  ) u_rec_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_valid_i),
      .in_ready_o (rec_ready_o),
      .in_data_i  (rec_i),
      .out_valid_o(rec_valid),
      .out_ready_i(rec_ready),
      .out_data_o (rec)
  );

  // Track jobs until their writes are acknowledged
  cpl_entry_t cpl_in;
  logic fence_done;
  logic fence_err;
  logic rq_valid;
  logic rq_taken;
  logic [ADDR_W-1:0] rq_addr;
  cpl_rec_t rq_data;
  rec_info_t rq_info;
  logic rec_done;
  logic rec_err;
  rec_info_t rec_done_info;

  always_comb begin
    cpl_in.slot = out_job.slot;
    cpl_in.ring = out_job.ring;
    cpl_in.seq = out_job.seq;
    cpl_in.tag = out_job.tag;
    cpl_in.pos = out_job.pos;
    cpl_in.epoch = out_job.epoch;
    cpl_in.status = (job_status_q == ST_ABORTED) ? ST_ABORTED :
        first_error(first_error(job_status_q, app_head.status), bt_head.status);
    cpl_in.pages_read = bt_head.pages_read;
    cpl_in.pages_new = bt_head.pages_new;
    cpl_in.pages_freed = bt_head.pages_freed;
  end

  arn_mrg_rec #(
      .cpl_entry_t(cpl_entry_t),
      .rec_info_t (rec_info_t),
      .CPL_DEPTH  (CPL_DEPTH)
  ) u_rec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_cfg_i      (ring_cfg_i),
      .cpl_valid_i     (out_job_done),
      .cpl_ready_o     (cpl_in_ready),
      .cpl_i           (cpl_in),
      .fence_done_i    (fence_done),
      .fence_err_i     (fence_err),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .rq_valid_o      (rq_valid),
      .rq_ready_i      (rq_taken),
      .rq_addr_o       (rq_addr),
      .rq_data_o       (rq_data),
      .rq_info_o       (rq_info),
      .rec_done_i      (rec_done),
      .rec_err_i       (rec_err),
      .rec_done_info_i (rec_done_info),
      .cpl_done_valid_o(cpl_done_valid_o),
      .cpl_done_o      (cpl_done_o),
      .hz_job_done_o   (hz_job_done_o),
      .hz_job_epoch_o  (hz_job_epoch_o),
      .err_evt_valid_o (err_evt_valid_o),
      .err_evt_o       (err_evt_o)
  );

  // Write outputs and records

  arn_mrg_wr #(
      .sys_wr_req_t(sys_wr_req_t),
      .sys_wr_rsp_t(sys_wr_rsp_t),
      .rec_info_t  (rec_info_t),
      .BURST_DEPTH (4),
      .BEAT_DEPTH  (BEAT_DEPTH),
      .TAG_DEPTH   (16)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_ready_o  (burst_ready),
      .burst_fence_i  (burst_fence),
      .burst_addr_i   (burst_addr),
      .burst_len_i    (burst_len),
      .beat_valid_i   (beat_push),
      .beat_ready_o   (),
      .beat_i         (beat_data),
      .beat_count_o   (beat_count),
      .rec_valid_i    (rq_valid),
      .rec_ready_o    (rq_taken),
      .rec_addr_i     (rq_addr),
      .rec_data_i     (rq_data),
      .rec_info_i     (rq_info),
      .sys_wr_req_o   (sys_wr_req_o),
      .sys_wr_rsp_i   (sys_wr_rsp_i),
      .fence_done_o   (fence_done),
      .fence_err_o    (fence_err),
      .rec_done_o     (rec_done),
      .rec_err_o      (rec_err),
      .rec_done_info_o(rec_done_info)
  );

  // Assertions

`ifndef SYNTHESIS
  logic out_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_busy_q <= 1'b0;
    else if (bank_take) out_busy_q <= 1'b1;
    else if (release_q) out_busy_q <= 1'b0;
  end

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_release_o |-> out_busy_q);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pv_rd_valid_o |-> out_busy_q);
  a_bank_matches_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_take |-> (bank_i.job == out_job.slot) && (bank_i.pass.num == out_pass.num) &&
      (!bank_i.pass.last || out_pass.last));
  a_pass_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pass_valid |-> (out_pass.rows <= LANE_ROWS_W'(HEADS)));
  a_out_pass_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pass_ok_q |-> out_pass_valid && (out_last_q == out_pass.last) &&
      (out_rows_q == out_pass.rows));
  a_fac_last_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fac_pass_done |-> fac_pass_valid && (fac_last_q == fac_pass.last));
  a_app_matches_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_job_done |-> (app_head.job == out_job.slot));
  a_bt_matches_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_job_done |-> (bt_head.job == out_job.slot));
  a_no_output_for_failed_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_push |-> pass_ok_q);
  a_record_after_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_job_done |-> last_pass);
  a_fence_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_push |-> burst_ready);

  // Rows of a pass go to out_addr + HEAD_BYTES*row0 onwards, contiguous and exactly
  // rows*HEAD_BYTES long, and never past the job's C*H rows
  logic [ADDR_W-1:0] chk_next_q;
  logic [ADDR_W-1:0] chk_end_q;
  logic [ADDR_W-1:0] chk_job_end;
  logic [ADDR_W-1:0] chk_burst_end;
  logic [CHUNK_LEN_W:0] chk_chunk;
  logic chk_written_q;

  assign chk_chunk = (out_job.chunk == '0) ? (CHUNK_LEN_W + 1)'(1) :
      (CHUNK_LEN_W + 1)'(out_job.chunk);
  assign chk_job_end = out_job.out_addr +
      ADDR_W'(chk_chunk) * ADDR_W'(out_job.num_heads) * ADDR_W'(HEAD_BYTES);
  assign chk_burst_end = burst_addr + (ADDR_W'(gen_beats) << BEAT_BYTE_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_next_q <= '0;
      chk_end_q <= '0;
      chk_written_q <= 1'b0;
    end else if (bank_take) begin
      chk_next_q <= out_job.out_addr + ADDR_W'(out_pass.row0) * ADDR_W'(HEAD_BYTES);
      chk_end_q <= out_job.out_addr +
          (ADDR_W'(out_pass.row0) + ADDR_W'(out_pass.rows)) * ADDR_W'(HEAD_BYTES);
      chk_written_q <= pass_go;
    end else if (gen_push) begin
      chk_next_q <= chk_burst_end;
    end
  end

  a_pass_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_take |-> (out_job.out_addr + (ADDR_W'(out_pass.row0) + ADDR_W'(out_pass.rows)) *
      ADDR_W'(HEAD_BYTES)) <= chk_job_end);
  a_burst_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gen_push |-> (burst_addr == chk_next_q) && (chk_burst_end <= chk_end_q));
  a_pass_written_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_q && chk_written_q |-> (chk_next_q == chk_end_q));
  a_failed_pass_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_q && !chk_written_q |-> !gen_active_q);

  // One record per job: a slot is dispatched again only after its record is queued
  logic [(1<<JOB_W)-1:0] chk_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_open_q <= '0;
    end else begin
      if (out_job_done) chk_open_q[out_job.slot] <= 1'b0;
      if (job_take) chk_open_q[job_i.slot] <= 1'b1;
    end
  end

  a_slot_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_take |-> !chk_open_q[job_i.slot] || (out_job_done && (out_job.slot == job_i.slot)));
  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_job_done |-> chk_open_q[out_job.slot]);
  a_scale_side_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pass_valid && fac_pass_valid && (fac_count_q == job_count_q) |->
      (fac_pass.num >= out_pass.num));
  a_job_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_rec_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
`endif

endmodule
