// Query loader and score array

module arn_qk #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Jobs at dispatch
    input  logic                                      job_valid_i,
    output logic                                      job_ready_o,
    // The job header carries fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  arn_pkg::job_t                             job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Query reads
    output sys_rd_req_t                               sys_rd_req_o,
    input  sys_rd_rsp_t                               sys_rd_rsp_i,
    // Ready slots
    input  logic                                      slot_valid_i,
    output logic                                      slot_ready_o,
    input  arn_pkg::slot_t                            slot_i,
    // K store read
    output logic                                      k_rd_en_o,
    output logic            [arn_pkg::STG_ADDR_W-1:0] k_rd_addr_o,
    input  logic            [    CFG.HEAD_DIM*16-1:0] k_rd_data_i,
    input  logic                                      k_rd_hold_i,
    // Scores
    output logic                                      score_valid_o,
    input  logic                                      score_ready_i,
    output arn_pkg::score_t                           score_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned HEAD_DIM = CFG.HEAD_DIM;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned BF16_MANT_W = 7;
  localparam int unsigned FP8_W = 8;
  localparam int unsigned FP32_W = 32;
  // One head still takes a one-bit index
  localparam int unsigned FILL_W = (HEADS > 1) ? $clog2(HEADS) : 1;
  localparam int unsigned HEAD_CNT_W = $clog2(HEADS + 1);
  localparam int unsigned WORD_W = STG_ADDR_W - STG_W;
  // Score pipeline: the store read, the decode stage and the array
  localparam int unsigned DOT_STAGES = 9;
  localparam int unsigned RD_STAGES = STG_RD_LAT;
  localparam int unsigned CHAIN = RD_STAGES + 1 + DOT_STAGES;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STATE_W = 3;
  localparam int unsigned QUEUE_SELS = 2;

  // Check the configuration against the query beats and the stream fields
  if (HEADS > PASS_HEADS || HEAD_DIM < 16 || (HEAD_DIM & (HEAD_DIM - 1)) != 0)
  begin : g_cfg_check
    $error("arn_qk: HEADS_PER_PASS must be at most 8 and HEAD_DIM a power of 2 from 16");
  end

  typedef logic [BF16_W-1:0] bf16_t;
  typedef bf16_t [HEAD_DIM-1:0] query_t;
  typedef logic [HEADS-1:0][FP32_W-1:0] scores_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [LANE_ROWS_W-1:0] rows;
    logic [FP32_W-1:0] sm_scale;
    logic [FP32_W-1:0] k_scale;
    lane_mask_t mask;
  } ent_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic [POS_W-1:0] key_pos;
    logic live;
    logic slot_last;
    logic [HEAD_CNT_W-1:0] heads;
    logic [FP32_W-1:0] sm_scale;
    logic [FP32_W-1:0] k_scale;
    lane_mask_t mask;
  } meta_t;

  // Mark operands that are zero, infinite or NaN
  function automatic logic [HEAD_DIM-1:0] skip_flags(query_t values);
    logic [HEAD_DIM-1:0] flags;
    for (int i = 0; i < HEAD_DIM; i++) begin
      flags[i] = (values[i][BF16_W-2:0] == '0) || (values[i][BF16_W-2:BF16_MANT_W] == '1);
    end
    return flags;
  endfunction

  // Keep the hidden bits apart and give a zero exponent field its value of 1,
  // so that the array adds exponents without decoding them
  function automatic logic [HEAD_DIM-1:0] hidden_bits(query_t values);
    logic [HEAD_DIM-1:0] bits;
    for (int i = 0; i < HEAD_DIM; i++) begin
      bits[i] = (values[i][BF16_W-2:BF16_MANT_W] != '0);
    end
    return bits;
  endfunction

  function automatic query_t effective(query_t values);
    query_t result;
    for (int i = 0; i < HEAD_DIM; i++) begin
      result[i] = values[i];
      if (values[i][BF16_W-2:BF16_MANT_W] == '0) result[i][BF16_MANT_W] = 1'b1;
    end
    return result;
  endfunction

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE,
    ST_START,
    ST_WAIT,
    ST_FILL,
    ST_RUN
  } state_e;

  // Hold ready low until reset has been released
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Read queries into the store
  ent_t act_ent_q;
  logic act_valid;
  logic act_more;
  logic [LANE_ROWS_W-1:0] act_rows_q;
  logic act_err_q;
  logic ent_release;
  logic q_re;
  query_t q_rdata;


  // Queue slots
  logic  slot_fifo_ready;
  logic  slot_head_valid;
  logic  slot_pop;
  // Token index of a slot is not needed for scores
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t slot_head;
  /* verilator lint_on UNUSEDSIGNAL */

  arn_fifo #(
      .T    (slot_t),
      .DEPTH(2)
  ) u_slot_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (slot_valid_i && alive_q),
      .in_ready_o (slot_fifo_ready),
      .in_data_i  (slot_i),
      .out_valid_o(slot_head_valid),
      .out_ready_i(slot_pop),
      .out_data_o (slot_head),
      .count_o    ()
  );

  assign slot_ready_o = slot_fifo_ready && alive_q;

  // Sequence passes
  state_e state_q;
  logic [FILL_W:0] fill_cnt_q;
  logic [ROW_W-1:0] row_q;
  logic row_active_q;
  logic [CREDIT_W-1:0] credit_q;
  logic out_pop;
  ent_t cur;
  logic [HEAD_CNT_W-1:0] pass_heads;
  logic tok_in_read;
  logic emit;
  logic k_hold_q;

  // Take the store's hold, which it gives a cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) k_hold_q <= 1'b0;
    else k_hold_q <= k_rd_hold_i;
  end
  meta_t emit_meta;
  logic [ROW_W-1:0] row_start;
  logic [ROW_W-1:0] row_stop;
  logic [ROW_W-1:0] row_cur;
  logic row_last;
  logic [WORD_W-1:0] word_cur;
  logic [CHAIN-1:0] chain_valid_q;
  meta_t [CHAIN-1:0] chain_meta_q;

  // The lanes of a pass are its rows
  assign cur = act_ent_q;
  assign pass_heads = HEAD_CNT_W'(cur.rows);

  // Walk the rows of the fetched words, two FP8 rows to a word
  always_comb begin
    if (slot_head.fmt == FMT_FP8) begin
      row_start = {slot_head.word_lo, 1'b0};
      row_stop  = {slot_head.word_hi, 1'b1};
    end else begin
      row_start = ROW_W'(slot_head.word_lo);
      row_stop  = ROW_W'(slot_head.word_hi);
    end
    row_cur  = row_active_q ? row_q : row_start;
    row_last = (row_cur == row_stop);
    word_cur = (slot_head.fmt == FMT_FP8) ? row_cur[ROW_W-1:1] : row_cur[WORD_W-1:0];
  end

  // Queries are read up to the alignment stage of the array
  always_comb begin
    tok_in_read = 1'b0;
    for (int i = 0; i <= RD_STAGES + 2; i++) begin
      if (chain_valid_q[i] && chain_meta_q[i].kind == TK_TOKEN) tok_in_read = 1'b1;
    end
  end

  // Choose the beat for the chain
  always_comb begin
    emit = 1'b0;
    slot_pop = 1'b0;
    ent_release = 1'b0;
    q_re = 1'b0;
    emit_meta = '0;
    emit_meta.job = cur.job;
    emit_meta.pass = cur.pass;
    emit_meta.heads = pass_heads;
    emit_meta.sm_scale = cur.sm_scale;
    emit_meta.k_scale = cur.k_scale;
    emit_meta.mask = cur.mask;
    case (state_q)
      ST_START: begin
        emit = (credit_q != '0);
        emit_meta.kind = TK_JOB_START;
      end
      ST_FILL: begin
        q_re = 1'b1;
      end
      ST_RUN: begin
        // Key reads wait while the store drains its landing queue
        if (slot_head_valid && credit_q != '0 && (slot_head.end_mark || !k_hold_q)) begin
          emit = 1'b1;
          if (slot_head.end_mark) begin
            emit_meta.kind   = TK_END;
            emit_meta.status = slot_head.status;
            if (slot_head.status == ST_OK && act_err_q) begin
              emit_meta.status = ST_READ_ERR;
            end
            slot_pop = 1'b1;
            ent_release = 1'b1;
          end else begin
            emit_meta.kind = TK_TOKEN;
            emit_meta.stg = slot_head.stg;
            emit_meta.fmt = slot_head.fmt;
            emit_meta.row = row_cur;
            emit_meta.key_pos = slot_head.tok_base + POS_W'(row_cur);
            emit_meta.live = (row_cur >= slot_head.row_lo) && (row_cur <= slot_head.row_hi);
            emit_meta.slot_last = row_last;
            slot_pop = row_last;
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      fill_cnt_q <= '0;
      row_q <= '0;
      row_active_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (act_valid) state_q <= ST_START;
        end
        ST_START: begin
          if (emit) state_q <= ST_WAIT;
        end
        ST_WAIT: begin
          fill_cnt_q <= '0;
          if (act_rows_q >= cur.rows && !tok_in_read) state_q <= ST_FILL;
        end
        ST_FILL: begin
          fill_cnt_q <= fill_cnt_q + 1'b1;
          if (fill_cnt_q == (FILL_W + 1)'(HEADS - 1)) state_q <= ST_RUN;
        end
        ST_RUN: begin
          // Start the next pass at once when its entry was allocated before this release
          if (emit && slot_head.end_mark) begin
            state_q <= act_more ? ST_START : ST_IDLE;
          end else if (emit) begin
            row_active_q <= !row_last;
            row_q <= row_cur + 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  arn_qk_query #(
      .CFG         (CFG),
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .ent_t       (ent_t),
      .query_t     (query_t),
      .FILL_W      (FILL_W)
  ) u_query (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alive_i     (alive_q),
      .job_valid_i (job_valid_i),
      .job_ready_o (job_ready_o),
      .job_i       (job_i),
      .sys_rd_req_o(sys_rd_req_o),
      .sys_rd_rsp_i(sys_rd_rsp_i),
      .act_valid_o (act_valid),
      .act_more_o  (act_more),
      .act_ent_o   (act_ent_q),
      .act_rows_o  (act_rows_q),
      .act_err_o   (act_err_q),
      .release_i   (ent_release),
      .q_re_i      (q_re),
      .q_row_i     (FILL_W'(fill_cnt_q)),
      .q_rdata_o   (q_rdata)
  );

  // Load the active queries, zero for heads outside the pass
  logic fill_valid_q;
  logic [FILL_W-1:0] fill_idx_q;
  logic [HEAD_CNT_W-1:0] fill_heads_q;
  query_t [HEADS-1:0] query_q;
  logic [HEADS-1:0][HEAD_DIM-1:0] query_skip_q;
  logic [HEADS-1:0][HEAD_DIM-1:0] query_hidden_q;
  query_t fill_query;

  assign fill_query = (HEAD_CNT_W'(fill_idx_q) < fill_heads_q) ? q_rdata : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= q_re;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_idx_q   <= FILL_W'(fill_cnt_q);
    fill_heads_q <= pass_heads;
    if (fill_valid_q) begin
      query_q[fill_idx_q] <= effective(fill_query);
      query_skip_q[fill_idx_q] <= skip_flags(fill_query);
      query_hidden_q[fill_idx_q] <= hidden_bits(fill_query);
    end
  end

  // Carry beats beside the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
    end else begin
      chain_valid_q <= {chain_valid_q[CHAIN-2:0], emit};
    end
  end

  always_ff @(posedge clk_i) begin
    chain_meta_q[0] <= emit_meta;
    for (int i = 1; i < CHAIN; i++) begin
      chain_meta_q[i] <= chain_meta_q[i-1];
    end
  end

  // Read the K store straight from the sequencer, so that only the store
  // latency lies between a beat and its key. The request is formed from
  // registers through the row logic alone.
  assign k_rd_en_o   = emit && (emit_meta.kind == TK_TOKEN);
  assign k_rd_addr_o = {slot_head.stg, word_cur};

  // Decode keys, BF16 rows pass through and FP8 rows widen exactly
  query_t key_q;
  logic [HEAD_DIM-1:0] key_skip_q;
  logic [HEAD_DIM-1:0] key_hidden_q;
  query_t key_fp8;
  query_t key_in;
  logic key_valid;
  logic key_half;

  assign key_valid = chain_valid_q[RD_STAGES-1] && chain_meta_q[RD_STAGES-1].kind == TK_TOKEN;
  assign key_half  = chain_meta_q[RD_STAGES-1].row[0];

  for (genvar i = 0; i < HEAD_DIM; i++) begin : g_fp8
    arn_qk_fp8 u_fp8 (
        .fp8_i (k_rd_data_i[(HEAD_DIM*FP8_W*int'(key_half))+FP8_W*i+:FP8_W]),
        .bf16_o(key_fp8[i])
    );
  end

  assign key_in = (chain_meta_q[RD_STAGES-1].fmt == FMT_FP8) ? key_fp8 : k_rd_data_i;

  always_ff @(posedge clk_i) begin
    if (key_valid) begin
      key_q        <= effective(key_in);
      key_skip_q   <= skip_flags(key_in);
      key_hidden_q <= hidden_bits(key_in);
    end
  end

  // Hold the key two more cycles for the significand products
  query_t key_mid_q;
  query_t key_late_q;
  logic [HEAD_DIM-1:0] key_mid_skip_q;
  logic [HEAD_DIM-1:0] key_late_skip_q;
  logic [HEAD_DIM-1:0] key_mid_hidden_q;
  logic [HEAD_DIM-1:0] key_late_hidden_q;
  logic dot_valid_in;
  logic key_mid_valid;

  assign dot_valid_in  = chain_valid_q[RD_STAGES] && chain_meta_q[RD_STAGES].kind == TK_TOKEN;
  assign key_mid_valid = chain_valid_q[RD_STAGES+1] && chain_meta_q[RD_STAGES+1].kind == TK_TOKEN;

  always_ff @(posedge clk_i) begin
    if (dot_valid_in) begin
      key_mid_q        <= key_q;
      key_mid_skip_q   <= key_skip_q;
      key_mid_hidden_q <= key_hidden_q;
    end
    if (key_mid_valid) begin
      key_late_q        <= key_mid_q;
      key_late_skip_q   <= key_mid_skip_q;
      key_late_hidden_q <= key_mid_hidden_q;
    end
  end

  // Compute scores
  logic [HEADS-1:0] dot_valid;
  scores_t dot_score;

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    arn_qk_dot #(
        .CFG(CFG)
    ) u_dot (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (dot_valid_in),
        .q_i            (query_q[h]),
        .q_hidden_i     (query_hidden_q[h]),
        .q_skip_i       (query_skip_q[h]),
        .k_i            (key_q),
        .k_skip_i       (key_skip_q),
        .k_late_i       (key_late_q),
        .k_late_hidden_i(key_late_hidden_q),
        .k_late_skip_i  (key_late_skip_q),
        .out_valid_o    (dot_valid[h]),
        .score_o        (dot_score[h])
    );
  end

  // Queue scores with a credit for every beat in the chain. The queue is
  // split in two so that neither half passes 4,096 bits of flops. A beat
  // passes the empty queue in its own cycle and is queued only when it is
  // not taken there.
  meta_t out_meta;
  meta_t queue_meta;
  logic out_push;
  logic queue_push;
  logic queue_valid;
  logic queue_held_q;
  logic queue_held_d;
  (* keep *) logic [QUEUE_SELS-1:0] queue_sel_q;
  logic push_token_q;
  logic [CREDIT_W-1:0] queue_count;
  logic out_meta_ready;
  logic out_data_ready;
  logic out_data_valid;
  scores_t out_scores;
  scores_t queue_scores;
  scores_t push_scores;

  assign out_push = chain_valid_q[CHAIN-1];
  assign push_scores = push_token_q ? dot_score : '0;
  assign queue_push = out_push && (queue_held_q || !score_ready_i);
  assign queue_held_d = (queue_count > CREDIT_W'(1)) || (queue_count == CREDIT_W'(1) && !score_ready_i)
      || queue_push;

  always_ff @(posedge clk_i) begin
    push_token_q <= chain_meta_q[CHAIN-2].kind == TK_TOKEN;
  end

  // Keep a register that tells whether the queue holds a beat, so that the
  // output select leaves a flip-flop and not the queue count. Meta and
  // scores take their selects from copies of their own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_held_q <= 1'b0;
      queue_sel_q  <= '0;
    end else begin
      queue_held_q <= queue_held_d;
      queue_sel_q  <= {QUEUE_SELS{queue_held_d}};
    end
  end

  arn_fifo #(
      .T    (meta_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (out_meta_ready),
      .in_data_i  (chain_meta_q[CHAIN-1]),
      .out_valid_o(queue_valid),
      .out_ready_i(score_ready_i),
      .out_data_o (queue_meta),
      .count_o    (queue_count)
  );

  arn_fifo #(
      .T    (scores_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_score_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (out_data_ready),
      .in_data_i  (push_scores),
      .out_valid_o(out_data_valid),
      .out_ready_i(score_ready_i),
      .out_data_o (queue_scores),
      .count_o    ()
  );

  assign score_valid_o = queue_held_q || out_push;
  assign out_meta = queue_sel_q[0] ? queue_meta : chain_meta_q[CHAIN-1];
  assign out_scores = queue_sel_q[1] ? queue_scores : push_scores;

  always_comb begin
    score_o = '0;
    score_o.kind = out_meta.kind;
    score_o.job = out_meta.job;
    score_o.pass = out_meta.pass;
    score_o.status = out_meta.status;
    score_o.stg = out_meta.stg;
    score_o.fmt = out_meta.fmt;
    score_o.row = out_meta.row;
    score_o.key_pos = out_meta.key_pos;
    score_o.live = out_meta.live;
    score_o.slot_last = out_meta.slot_last;
    score_o.heads = out_meta.heads;
    score_o.sm_scale = out_meta.sm_scale;
    score_o.k_scale = out_meta.k_scale;
    score_o.mask = out_meta.mask;
    score_o.score = out_scores;
  end

  assign out_pop = score_valid_o && score_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit_q <= credit_q - CREDIT_W'(emit) + CREDIT_W'(out_pop);
    end
  end

`ifndef SYNTHESIS
  // Follow the released passes: a job's passes count up from 0 to its last pass
  logic released_any_q;
  logic [JOB_W-1:0] released_job_q;
  pass_id_t released_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_any_q  <= 1'b0;
      released_job_q  <= '0;
      released_pass_q <= '0;
    end else if (ent_release) begin
      released_any_q  <= 1'b1;
      released_job_q  <= cur.job;
      released_pass_q <= cur.pass;
    end
  end

  a_pass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_release && released_any_q |->
      (released_pass_q.last ? (cur.pass.num == '0) :
       (cur.job == released_job_q && cur.pass.num == released_pass_q.num + PASS_W'(1))));
  a_first_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_release && !released_any_q |-> cur.pass.num == '0);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push |-> out_meta_ready && out_data_ready);
  a_out_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid == out_data_valid);
  a_held_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_held_q == queue_valid);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(OUT_DEPTH));
  a_dot_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dot_valid == {HEADS{chain_valid_q[CHAIN-1] && chain_meta_q[CHAIN-1].kind == TK_TOKEN}});
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_pop |-> slot_head.job == cur.job && slot_head.pass == cur.pass);
  a_slot_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_head_valid && !slot_head.end_mark |-> slot_head.word_lo <= slot_head.word_hi);
  a_hold_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_hold_q |-> !k_rd_en_o);
  a_fill_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_q |-> !tok_in_read);
`endif

endmodule
