// Score array and softmax testbench top

module arn_qk_smx_tb
  import arn_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
`include "arn_qk_smx_ports.svh"
);

  localparam int unsigned STG_WORDS = 1 << STG_ADDR_W;

  // Build the job header from the fields the score path uses
  job_t job;

  always_comb begin
    job = '0;
    job.slot = job_slot;
    job.num_heads = job_num_heads;
    job.q_addr = job_q_addr;
    job.snap.sm_scale = job_sm_scale;
    job.snap.k_scale = job_k_scale;
    job.pos = job_pos;
    job.chunk = job_chunk;
    job.snap.kind = layer_kind_e'(job_kind);
    job.snap.sinks = job_sinks;
    job.snap.window = job_window;
  end

  // Flatten the query read client
  sys_rd_req_t sys_rd_req;
  sys_rd_rsp_t sys_rd_rsp;

  assign sys_ar_valid = sys_rd_req.ar_valid;
  assign sys_ar_addr  = sys_rd_req.ar.addr;
  assign sys_ar_len   = sys_rd_req.ar.len;
  assign sys_r_ready  = sys_rd_req.r_ready;

  always_comb begin
    sys_rd_rsp = '0;
    sys_rd_rsp.ar_ready = sys_ar_ready;
    sys_rd_rsp.r_valid = sys_r_valid;
    sys_rd_rsp.r.data = sys_r_data;
    sys_rd_rsp.r.resp = sys_r_resp;
    sys_rd_rsp.r.last = sys_r_last;
  end

  // Build the slot
  slot_t slot;

  always_comb begin
    slot = '0;
    slot.job = slot_job;
    slot.pass = slot_pass;
    slot.end_mark = slot_end_mark;
    slot.status = slot_status;
    slot.stg = slot_stg;
    slot.fmt = kv_fmt_e'(slot_fmt);
    slot.tok_base = slot_tok_base;
    slot.word_lo = slot_word_lo;
    slot.word_hi = slot_word_hi;
    slot.row_lo = slot_row_lo;
    slot.row_hi = slot_row_hi;
  end

  logic dut_clk;
  logic dut_rst_n;

`ifdef VERILATOR
  // A Verilator model starts from random two-state values, so the units' clock
  // copies can see a false rising edge at time 0 and a reset held low from time 0
  // gives their flops no edge. Hold the clock low and the reset high until the
  // first falling edge of clk after time 0, which then asserts the reset with a
  // real edge and lets the clock through.
  logic clock_started = 1'b0;

  always @(negedge clk) begin
    if ($realtime > 0) clock_started <= 1'b1;
  end

  assign dut_clk   = clk && clock_started;
  assign dut_rst_n = rst_n || !clock_started;
`else
  assign dut_clk   = clk;
  assign dut_rst_n = rst_n;
`endif

  // The staging store of the fetch unit, filled through its landing queue. The testbench can
  // hold key reads beyond the store's own hold.
  logic k_rd_en;
  logic [STG_ADDR_W-1:0] k_rd_addr;
  logic [STG_WORD_W-1:0] k_rd_data;
  logic store_hold;
  logic k_hold;

  arn_fch_store #(
      .WORDS      (STG_WORDS),
      .REF_W      (STG_W),
      .QUEUE_DEPTH(8)
  ) u_kst (
      .clk_i         (dut_clk),
      .rst_ni        (dut_rst_n),
      .wr_valid_i    (kst_we),
      .wr_addr_i     (kst_addr),
      .wr_data_i     (kst_data),
      .wr_ref_i      (kst_addr[STG_ADDR_W-1:4]),
      .landed_valid_o(kst_landed),
      .landed_stg_o  (kst_landed_stg),
      .landed_ref_o  (),
      .rd_hold_o     (store_hold),
      .rd_en_i       (k_rd_en),
      .rd_addr_i     (k_rd_addr),
      .rd_data_o     (k_rd_data)
  );

  assign k_hold = store_hold || kst_hold;

  // Connect the units, giving the softmax unit the testbench's lane mask when forced
  score_t score;
  score_t score_smx;
  prob_t  prob;
  part_t  part;

  always_comb begin
    score_smx = score;
    if (mask_force) begin
      score_smx.mask.kind = layer_kind_e'(mask_kind);
      score_smx.mask.sinks = mask_sinks;
      score_smx.mask.window = mask_window;
      score_smx.mask.qa = mask_qa;
      score_smx.mask.dtok = mask_dtok;
    end
  end

  arn_qk #(
      .CFG(CFG)
  ) u_qk (
      .clk_i        (dut_clk),
      .rst_ni       (dut_rst_n),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .job_i        (job),
      .sys_rd_req_o (sys_rd_req),
      .sys_rd_rsp_i (sys_rd_rsp),
      .slot_valid_i (slot_valid),
      .slot_ready_o (slot_ready),
      .slot_i       (slot),
      .k_rd_en_o    (k_rd_en),
      .k_rd_addr_o  (k_rd_addr),
      .k_rd_data_i  (k_rd_data[CFG.HEAD_DIM*BF16_BITS-1:0]),
      .k_rd_hold_i  (k_hold),
      .score_valid_o(score_valid),
      .score_ready_i(score_ready),
      .score_o      (score)
  );

  arn_smx #(
      .CFG(CFG)
  ) u_smx (
      .clk_i        (dut_clk),
      .rst_ni       (dut_rst_n),
      .score_valid_i(score_valid),
      .score_ready_o(score_ready),
      .score_i      (score_smx),
      .prob_valid_o (prob_valid),
      .prob_ready_i (prob_ready),
      .prob_o       (prob),
      .part_valid_o (part_valid),
      .part_ready_i (part_ready),
      .part_o       (part)
  );

  arn_fp_mul u_mul (
      .clk_i      (dut_clk),
      .rst_ni     (dut_rst_n),
      .in_valid_i (mul_valid),
      .a_i        (mul_a),
      .b_i        (mul_b),
      .out_valid_o(mul_out_valid),
      .prod_o     (mul_out)
  );

  assign cfg_head_dim = 8'(CFG.HEAD_DIM);
  assign cfg_heads_per_pass = 4'(CFG.HEADS_PER_PASS);

  // Flatten the streams
  assign score_kind = score.kind;
  assign score_job = score.job;
  assign score_pass = score.pass;
  assign score_status = score.status;
  assign score_stg = score.stg;
  assign score_row = score.row;
  assign score_key_pos = score.key_pos;
  assign score_mask = score_smx.mask;
  assign score_live = score.live;
  assign score_last = score.slot_last;
  assign score_heads = score.heads;
  assign score_sm_scale = score.sm_scale;
  assign score_k_scale = score.k_scale;
  assign score_data = score.score;

  assign prob_kind = prob.kind;
  assign prob_job = prob.job;
  assign prob_pass = prob.pass;
  assign prob_status = prob.status;
  assign prob_stg = prob.stg;
  assign prob_row = prob.row;
  assign prob_skip = prob.skip;
  assign prob_lane_skip = prob.lane_skip;
  assign prob_last = prob.slot_last;
  assign prob_heads = prob.heads;
  assign prob_rescale = prob.rescale;
  assign prob_data = prob.prob;

  assign part_kind = part.kind;
  assign part_job = part.job;
  assign part_pass = part.pass;
  assign part_status = part.status;
  assign part_lane_empty = part.lane_empty;
  assign part_max = part.max;
  assign part_sum = part.sum;

  // Check that waiting beats hold, and that no key is read in the cycle after a hold
  a_hold_no_read :
  assert property (@(posedge dut_clk) disable iff (!dut_rst_n) $past(k_hold) |-> !k_rd_en);
  a_score_hold :
  assert property (@(posedge dut_clk) disable iff (!dut_rst_n)
      score_valid && !score_ready |=> score_valid && $stable(
      score_smx
  ));
  a_prob_hold :
  assert property (@(posedge dut_clk) disable iff (!dut_rst_n)
      prob_valid && !prob_ready |=> prob_valid && $stable(
      prob
  ));
  a_part_hold :
  assert property (@(posedge dut_clk) disable iff (!dut_rst_n)
      part_valid && !part_ready |=> part_valid && $stable(
      part
  ));
  a_quiet_in_reset :
  assert property (@(posedge dut_clk)
      !dut_rst_n |-> !job_ready && !slot_ready && !sys_ar_valid && !sys_r_ready && !score_valid
      && !prob_valid && !part_valid);

endmodule
