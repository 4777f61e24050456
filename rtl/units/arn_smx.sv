// Masking, running max and exp2

module arn_smx #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Scores
    input  logic            score_valid_i,
    output logic            score_ready_o,
    input  arn_pkg::score_t score_i,
    // Probabilities to pv
    output logic            prob_valid_o,
    input  logic            prob_ready_i,
    output arn_pkg::prob_t  prob_o,
    // Slot partials to mrg
    output logic            part_valid_o,
    input  logic            part_ready_i,
    output arn_pkg::part_t  part_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam logic [FP32_BITS-1:0] LOG2E = 32'h3FB8_AA3B;
  // Stages after the input pop: multiply, then the per-head pipeline
  localparam int unsigned MUL_STAGES = 6;
  localparam int unsigned HEAD_PROB_STAGES = 10;
  localparam int unsigned HEAD_PART_STAGES = 14;
  localparam int unsigned PROB_STAGE = MUL_STAGES + HEAD_PROB_STAGES;
  localparam int unsigned PART_STAGE = MUL_STAGES + HEAD_PART_STAGES;
  localparam int unsigned CHAIN = PART_STAGE;
  // Lane masks join the chain here, and each lane's slot tally a stage later
  localparam int unsigned MASK_STAGE = 2;
  localparam int unsigned TALLY_STAGE = MASK_STAGE + 1;
  // The probability queue covers its credit loop, so a beat can enter every
  // cycle. Partials are rarer and use a shallower queue.
  localparam int unsigned PROB_DEPTH = 24;
  localparam int unsigned PART_DEPTH = 16;
  // A pass of one head keeps its probabilities in one queue
  localparam int unsigned HALVES = (HEADS > 1) ? 2 : 1;
  localparam int unsigned HALF_HEADS = HEADS / HALVES;
  localparam int unsigned CREDIT_W = $clog2(PROB_DEPTH + 1);
  localparam int unsigned PART_CNT_W = $clog2(PART_DEPTH + 1);
  localparam int unsigned PROB_SEL_COPIES = 1 + HALVES;
  localparam int unsigned PART_SEL_COPIES = 2;
  localparam int unsigned CSTATE_W = 2;

  // Refuse an odd head count above one, whose last head no half queue would carry
  if (HEADS > 1 && HEADS % 2 != 0) begin : g_heads_check
    $error("arn_smx: HEADS_PER_PASS must be 1 or even");
  end

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic slot_last;
    logic [TOK_HEADS_W-1:0] heads;
    logic [HEADS-1:0] lanes;
  } meta_t;

  typedef enum logic [CSTATE_W-1:0] {
    C_IDLE,
    C_SCALE,
    C_KEY,
    C_DONE
  } cstate_e;

  // Hold ready low until reset has been released
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Queue scores
  logic   in_skid_ready;
  logic   head_valid;
  logic   pop;
  score_t head;

  // A skid buffer keeps a register, not a read multiplexer, in front of
  // the multipliers
  arn_skid #(
      .T(score_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (score_valid_i && alive_q),
      .in_ready_o (in_skid_ready),
      .in_data_i  (score_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head)
  );

  assign score_ready_o = in_skid_ready && alive_q;

  // Compute the pass scale c = sm_scale * log2(e) * k_scale, with the
  // multiplier operands registered
  cstate_e cstate_q;
  // Keep one copy of c for each head, so that no register drives all eight
  // multipliers
  (* keep *) logic [HEADS-1:0][FP32_BITS-1:0] c_q;
  logic cmul_valid_q;
  logic [FP32_BITS-1:0] cmul_a_q;
  logic [FP32_BITS-1:0] cmul_b_q;
  logic cmul_out_valid;
  logic [FP32_BITS-1:0] cmul_out;
  logic start_wait;

  assign start_wait = head_valid && head.kind == TK_JOB_START && cstate_q != C_DONE;

  arn_fp_mul u_cmul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmul_valid_q),
      .a_i        (cmul_a_q),
      .b_i        (cmul_b_q),
      .out_valid_o(cmul_out_valid),
      .prod_o     (cmul_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cstate_q <= C_IDLE;
      cmul_valid_q <= 1'b0;
    end else begin
      cmul_valid_q <= 1'b0;
      case (cstate_q)
        C_IDLE: begin
          if (start_wait) begin
            cmul_valid_q <= 1'b1;
            cstate_q <= C_SCALE;
          end
        end
        C_SCALE: begin
          if (cmul_out_valid) begin
            cmul_valid_q <= 1'b1;
            cstate_q <= C_KEY;
          end
        end
        C_KEY:   if (cmul_out_valid) cstate_q <= C_DONE;
        C_DONE:  if (pop) cstate_q <= C_IDLE;
        default: cstate_q <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cstate_q == C_IDLE) begin
      cmul_a_q <= head.sm_scale;
      cmul_b_q <= LOG2E;
    end else if (cstate_q == C_SCALE) begin
      cmul_a_q <= cmul_out;
      cmul_b_q <= head.k_scale;
    end
    if (cstate_q == C_KEY && cmul_out_valid) c_q <= {HEADS{cmul_out}};
  end

  // Admit a beat when both output queues have room for what it makes
  logic [CREDIT_W-1:0] prob_credit_q;
  logic [CREDIT_W-1:0] part_credit_q;
  logic needs_part;
  logic prob_pop;
  logic part_pop;

  assign needs_part = (head.kind == TK_END) || (head.kind == TK_TOKEN && head.slot_last);
  assign pop = head_valid && !start_wait && (prob_credit_q != '0) && (!needs_part || part_credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prob_credit_q <= CREDIT_W'(PROB_DEPTH);
      part_credit_q <= CREDIT_W'(PART_DEPTH);
    end else begin
      prob_credit_q <= prob_credit_q - CREDIT_W'(pop) + CREDIT_W'(prob_pop);
      part_credit_q <= part_credit_q - CREDIT_W'(pop && needs_part) + CREDIT_W'(part_pop);
    end
  end

  // Carry beats along
  meta_t pop_meta;
  logic [CHAIN-1:0] chain_valid_q;
  meta_t [CHAIN-1:0] chain_meta_q;

  always_comb begin
    pop_meta.kind = head.kind;
    pop_meta.job = head.job;
    pop_meta.pass = head.pass;
    pop_meta.status = head.status;
    pop_meta.stg = head.stg;
    pop_meta.fmt = head.fmt;
    pop_meta.row = head.row;
    pop_meta.slot_last = head.slot_last;
    pop_meta.heads = head.heads;
    pop_meta.lanes = '0;
  end

  // Mask each lane against the key's position
  logic [HEADS-1:0] mask_lanes;

  arn_smx_mask #(
      .HEADS(HEADS)
  ) u_mask (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mask_i   (head.mask),
      .key_i    (head.key_pos),
      .heads_i  (head.heads),
      .live_i   (head.kind == TK_TOKEN && head.live),
      .visible_o(mask_lanes)
  );

  // Tally the lanes that see a key in the slot
  logic tally_token;
  logic tally_last;
  logic [HEADS-1:0] seen_q;
  logic [HEADS-1:0] seen_now;
  logic [PART_STAGE-1:TALLY_STAGE][HEADS-1:0] empty_q;

  assign tally_token = chain_meta_q[TALLY_STAGE-1].kind == TK_TOKEN;
  assign tally_last = chain_meta_q[TALLY_STAGE-1].slot_last;
  assign seen_now = seen_q | chain_meta_q[TALLY_STAGE-1].lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (chain_valid_q[TALLY_STAGE-1]) begin
      if (!tally_token || tally_last) seen_q <= '0;
      else seen_q <= seen_now;
    end
  end

  always_ff @(posedge clk_i) begin
    empty_q[TALLY_STAGE] <= tally_token ? ~seen_now : '1;
    for (int i = TALLY_STAGE + 1; i < PART_STAGE; i++) begin
      empty_q[i] <= empty_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
    end else begin
      chain_valid_q <= {chain_valid_q[CHAIN-2:0], pop};
    end
  end

  always_ff @(posedge clk_i) begin
    chain_meta_q[0] <= pop_meta;
    for (int i = 1; i < CHAIN; i++) begin
      chain_meta_q[i] <= chain_meta_q[i-1];
    end
    chain_meta_q[MASK_STAGE].lanes <= mask_lanes;
  end

  // Scale and normalize each head
  logic [HEADS-1:0] x_valid;
  logic [HEADS-1:0][FP32_BITS-1:0] x;
  logic [HEADS-1:0][FP32_BITS-1:0] prob;
  logic [HEADS-1:0][PROB_RESCALE_W-1:0] rescale;
  logic [HEADS-1:0][PART_MAX_W-1:0] part_max;
  logic [HEADS-1:0][FP32_BITS-1:0] part_sum;

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    arn_fp_mul u_xmul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pop),
        .a_i        (head.score[h]),
        .b_i        (c_q[h]),
        .out_valid_o(x_valid[h]),
        .prod_o     (x[h])
    );

    arn_smx_head u_head (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(x_valid[h]),
        .in_kind_i (chain_meta_q[MUL_STAGES-1].kind),
        .in_live_i (chain_meta_q[MUL_STAGES-1].lanes[h]),
        .in_last_i (chain_meta_q[MUL_STAGES-1].slot_last),
        .x_i       (x[h]),
        .prob_o    (prob[h]),
        .rescale_o (rescale[h]),
        .part_max_o(part_max[h]),
        .part_sum_o(part_sum[h])
    );
  end

  // Queue probabilities. Each queue is split so that no part passes 4,096
  // bits of flops. A beat passes an empty queue in its own cycle and is
  // queued only when it is not taken there.
  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic skip;
    logic [HEADS-1:0] lane_skip;
    logic slot_last;
    logic [TOK_HEADS_W-1:0] heads;
    logic [HEADS-1:0][PROB_RESCALE_W-1:0] rescale;
  } prob_side_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [HEADS-1:0] lane_empty;
    logic [HEADS-1:0][PART_MAX_W-1:0] max;
  } part_side_t;

  meta_t prob_meta;
  prob_side_t prob_side_in;
  prob_side_t prob_side_out;
  prob_side_t prob_side_sel;
  logic [HEADS-1:0][FP32_BITS-1:0] prob_in;
  logic [HEADS-1:0][FP32_BITS-1:0] prob_out;
  logic [HEADS-1:0][FP32_BITS-1:0] prob_sel;
  logic prob_push;
  logic prob_queue_push;
  logic prob_queue_valid;
  logic prob_held_q;
  (* keep *) logic [PROB_SEL_COPIES-1:0] prob_sel_q;
  logic [CREDIT_W-1:0] prob_count;
  logic prob_side_ready;
  logic prob_data_ready;
  logic prob_data_valid;

  assign prob_meta = chain_meta_q[PROB_STAGE-1];
  assign prob_push = chain_valid_q[PROB_STAGE-1];
  assign prob_queue_push = prob_push && (prob_held_q || !prob_ready_i);

  // Keep a register that tells whether the queue holds a beat, so that the
  // output select leaves a flip-flop and not the queue count. Each part of
  // the port takes its select from a copy of its own.
  logic prob_held_d;

  assign prob_held_d = (prob_count > CREDIT_W'(1)) || (prob_count == CREDIT_W'(1) && !prob_ready_i)
      || prob_queue_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prob_held_q <= 1'b0;
      prob_sel_q  <= '0;
    end else begin
      prob_held_q <= prob_held_d;
      prob_sel_q  <= {PROB_SEL_COPIES{prob_held_d}};
    end
  end

  always_comb begin
    prob_side_in.kind = prob_meta.kind;
    prob_side_in.job = prob_meta.job;
    prob_side_in.pass = prob_meta.pass;
    prob_side_in.status = prob_meta.status;
    prob_side_in.stg = prob_meta.stg;
    prob_side_in.fmt = prob_meta.fmt;
    prob_side_in.row = prob_meta.row;
    prob_side_in.skip = (prob_meta.lanes == '0);
    prob_side_in.lane_skip = ~prob_meta.lanes;
    prob_side_in.slot_last = prob_meta.slot_last;
    prob_side_in.heads = prob_meta.heads;
    prob_side_in.rescale = rescale;
    prob_in = prob;
  end

  arn_fifo #(
      .T    (prob_side_t),
      .DEPTH(PROB_DEPTH)
  ) u_prob_side_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (prob_queue_push),
      .in_ready_o (prob_side_ready),
      .in_data_i  (prob_side_in),
      .out_valid_o(prob_queue_valid),
      .out_ready_i(prob_ready_i),
      .out_data_o (prob_side_out),
      .count_o    (prob_count)
  );

  logic [HALVES-1:0] prob_half_ready;
  logic [HALVES-1:0] prob_half_valid;

  for (genvar half = 0; half < HALVES; half++) begin : g_prob_half
    arn_fifo #(
        .T    (logic [HALF_HEADS-1:0][FP32_BITS-1:0]),
        .DEPTH(PROB_DEPTH)
    ) u_prob_data_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (prob_queue_push),
        .in_ready_o (prob_half_ready[half]),
        .in_data_i  (prob_in[half*HALF_HEADS+:HALF_HEADS]),
        .out_valid_o(prob_half_valid[half]),
        .out_ready_i(prob_ready_i),
        .out_data_o (prob_out[half*HALF_HEADS+:HALF_HEADS]),
        .count_o    ()
    );
  end

  assign prob_data_ready = &prob_half_ready;
  assign prob_data_valid = &prob_half_valid;

  assign prob_valid_o = prob_held_q || prob_push;
  assign prob_side_sel = prob_sel_q[0] ? prob_side_out : prob_side_in;

  for (genvar half = 0; half < HALVES; half++) begin : g_prob_sel
    assign prob_sel[half*HALF_HEADS+:HALF_HEADS] = prob_sel_q[half+1]
        ? prob_out[half*HALF_HEADS+:HALF_HEADS] : prob_in[half*HALF_HEADS+:HALF_HEADS];
  end

  always_comb begin
    prob_o = '0;
    prob_o.kind = prob_side_sel.kind;
    prob_o.job = prob_side_sel.job;
    prob_o.pass = prob_side_sel.pass;
    prob_o.status = prob_side_sel.status;
    prob_o.stg = prob_side_sel.stg;
    prob_o.fmt = prob_side_sel.fmt;
    prob_o.row = prob_side_sel.row;
    prob_o.skip = prob_side_sel.skip;
    prob_o.lane_skip = PASS_HEADS'(prob_side_sel.lane_skip) | ~PASS_HEADS'({HEADS{1'b1}});
    prob_o.slot_last = prob_side_sel.slot_last;
    prob_o.heads = prob_side_sel.heads;
    prob_o.rescale = prob_side_sel.rescale;
    prob_o.prob = prob_sel;
  end

  assign prob_pop = prob_valid_o && prob_ready_i;

  // Queue partials
  part_side_t part_side_in;
  part_side_t part_side_out;
  part_side_t part_side_sel;
  logic [HEADS-1:0][FP32_BITS-1:0] part_sum_in;
  logic [HEADS-1:0][FP32_BITS-1:0] part_sum_out;
  logic [HEADS-1:0][FP32_BITS-1:0] part_sum_sel;
  logic part_push;
  logic part_queue_push;
  logic part_queue_valid;
  logic part_held_q;
  (* keep *) logic [PART_SEL_COPIES-1:0] part_sel_q;
  logic part_held_d;
  logic [PART_CNT_W-1:0] part_count;
  logic part_side_ready;
  logic part_data_ready;
  logic part_data_valid;
  logic part_token;

  assign part_token = chain_meta_q[PART_STAGE-1].kind == TK_TOKEN;
  assign part_push = chain_valid_q[PART_STAGE-1]
      && (chain_meta_q[PART_STAGE-1].kind == TK_END
      || (part_token && chain_meta_q[PART_STAGE-1].slot_last));
  assign part_queue_push = part_push && (part_held_q || !part_ready_i);
  assign part_held_d = (part_count > PART_CNT_W'(1)) || (part_count == PART_CNT_W'(1) && !part_ready_i)
      || part_queue_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_held_q <= 1'b0;
      part_sel_q  <= '0;
    end else begin
      part_held_q <= part_held_d;
      part_sel_q  <= {PART_SEL_COPIES{part_held_d}};
    end
  end

  always_comb begin
    part_side_in.kind = chain_meta_q[PART_STAGE-1].kind;
    part_side_in.job = chain_meta_q[PART_STAGE-1].job;
    part_side_in.pass = chain_meta_q[PART_STAGE-1].pass;
    part_side_in.status = chain_meta_q[PART_STAGE-1].status;
    part_side_in.lane_empty = empty_q[PART_STAGE-1];
    part_side_in.max = part_token ? part_max : '0;
    part_sum_in = part_token ? part_sum : '0;
  end

  arn_fifo #(
      .T    (part_side_t),
      .DEPTH(PART_DEPTH)
  ) u_part_side_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (part_queue_push),
      .in_ready_o (part_side_ready),
      .in_data_i  (part_side_in),
      .out_valid_o(part_queue_valid),
      .out_ready_i(part_ready_i),
      .out_data_o (part_side_out),
      .count_o    (part_count)
  );

  arn_fifo #(
      .T    (logic [HEADS-1:0][FP32_BITS-1:0]),
      .DEPTH(PART_DEPTH)
  ) u_part_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (part_queue_push),
      .in_ready_o (part_data_ready),
      .in_data_i  (part_sum_in),
      .out_valid_o(part_data_valid),
      .out_ready_i(part_ready_i),
      .out_data_o (part_sum_out),
      .count_o    ()
  );

  assign part_valid_o  = part_held_q || part_push;
  assign part_side_sel = part_sel_q[0] ? part_side_out : part_side_in;
  assign part_sum_sel  = part_sel_q[1] ? part_sum_out : part_sum_in;

  always_comb begin
    part_o = '0;
    part_o.kind = part_side_sel.kind;
    part_o.job = part_side_sel.job;
    part_o.pass = part_side_sel.pass;
    part_o.status = part_side_sel.status;
    part_o.lane_empty = PASS_HEADS'(part_side_sel.lane_empty) | ~PASS_HEADS'({HEADS{1'b1}});
    part_o.max = part_side_sel.max;
    part_o.sum = part_sum_sel;
  end

  assign part_pop = part_valid_o && part_ready_i;

`ifndef SYNTHESIS
  logic [HEADS-1:0] masked_prob;

  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      masked_prob[h] = !prob_meta.lanes[h] && (prob[h] != '0);
    end
  end

  // A lane that does not take the key gives probability zero, and lanes past the pass take none
  a_masked_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prob_push |-> masked_prob == '0);
  a_lanes_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_push |-> (PASS_HEADS'(prob_meta.lanes) >> prob_meta.heads) == '0);
  a_prob_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_queue_push |-> prob_side_ready && prob_data_ready);
  a_part_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_queue_push |-> part_side_ready && part_data_ready);
  a_queues_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_queue_valid == prob_data_valid && part_queue_valid == part_data_valid);
  // The heads give zero probability and rescale for beats other than tokens
  a_only_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_push && prob_meta.kind != TK_TOKEN |-> prob == '0 && rescale == '0);
  a_held_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_held_q == prob_queue_valid && part_held_q == part_queue_valid);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prob_credit_q <= CREDIT_W'(PROB_DEPTH) && part_credit_q <= CREDIT_W'(PART_DEPTH));
  a_mul_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid == {HEADS{chain_valid_q[MUL_STAGES-1]}});
  a_scale_before_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && head.kind == TK_JOB_START |-> cstate_q == C_DONE);
  a_heads_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && head.kind != TK_END |-> head.heads != '0 && int'(head.heads) <= HEADS);
`endif

endmodule
