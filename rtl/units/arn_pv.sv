// Value array and accumulator banks

module arn_pv #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Probabilities
    input  logic                                          prob_valid_i,
    output logic                                          prob_ready_o,
    input  arn_pkg::prob_t                                prob_i,
    // V store read
    output logic                                          v_rd_en_o,
    output logic                [arn_pkg::STG_ADDR_W-1:0] v_rd_addr_o,
    input  logic                [arn_pkg::STG_WORD_W-1:0] v_rd_data_i,
    input  logic                                          v_rd_hold_i,
    // Slot release
    output logic                                          slot_free_valid_o,
    output logic                [     arn_pkg::STG_W-1:0] slot_free_o,
    // Finished bank to mrg
    output logic                                          bank_valid_o,
    input  logic                                          bank_ready_i,
    output arn_pkg::pv_bank_t                             bank_o,
    input  logic                                          rd_valid_i,
    input  arn_pkg::pv_rd_req_t                           rd_req_i,
    output arn_pkg::pv_rd_rsp_t                           rd_rsp_o,
    input  logic                                          bank_release_i
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned DIMS = CFG.HEAD_DIM;
  localparam int unsigned BANKS = 2;
  localparam int unsigned EXP_W = 16;
  localparam int unsigned FIELD_W = 8;
  localparam int unsigned PSIG_W = 24;
  localparam int unsigned VSIG_W = 8;
  localparam int unsigned PROD_W = PSIG_W + VSIG_W;
  localparam int unsigned GUARD = 6;
  localparam int unsigned MAG_W = PROD_W - GUARD;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned FP8_W = 8;
  localparam int unsigned HALF_W = STG_WORD_W / 2;
  localparam int unsigned PART_N = 16;
  localparam int unsigned PART_SIZE = DIMS / PART_N;
  localparam int unsigned GROUP_W = 4;

  // Product LSB weight is 2^(ep + ev - LSB_BIAS) with FP32 bias 127+23 and BF16 bias 127+7
  localparam int LSB_BIAS = 284;
  localparam int EXP_FLOOR = -16384;
  localparam logic signed [EXP_W-1:0] EXP_NAN = 16'sh7FFF;
  localparam logic signed [EXP_W:0] FLOOR_X = 17'(EXP_FLOOR);
  localparam logic signed [EXP_W:0] SHIFT_LIMIT = 17'sd63;
  localparam logic signed [EXP_W:0] BASE_LIMIT = 17'sd57;

  typedef logic [ACC_W-1:0] acc_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    logic pass;
    logic [STATUS_W-1:0] status;
    kv_fmt_e fmt;
    logic odd_row;
    logic skip;
    logic bank;
    logic [3:0] heads;
    logic [PASS_HEADS-1:0][7:0] rescale;
    logic [PASS_HEADS-1:0][31:0] prob;
  } tok_t;

  typedef struct packed {
    tok_t tok;
    logic [STG_WORD_W-1:0] word;
  } entry_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    logic pass;
    logic [STATUS_W-1:0] status;
    logic bank;
    logic skip;
  } ctl_t;

  // Take the largest of sixteen exponent fields in a tree of four levels, not a chain
  function automatic logic [FIELD_W-1:0] max_of(input logic [PART_N-1:0][FIELD_W-1:0] values);
    logic [PART_N-1:0][FIELD_W-1:0] level;
    level = values;
    for (int width = PART_N / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i] > level[2*i+1]) ? level[2*i] : level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // Check the configuration
  if (HEADS != PASS_HEADS || DIMS != DIM) begin : g_cfg_check
    $error("arn_pv: HEADS_PER_PASS and HEAD_DIM must match the package");
  end

  // Take tokens and read V rows

  logic run_q;
  logic in_valid_q;
  prob_t in_q;
  logic rd1_valid_q;
  logic rd2_valid_q;
  tok_t rd1_q;
  tok_t rd2_q;
  logic rd1_last_q;
  logic rd2_last_q;
  logic [STG_W-1:0] rd1_stg_q;
  logic [STG_W-1:0] rd2_stg_q;
  logic adv;
  logic issue;
  logic room;
  logic bank_ok;
  logic reads;
  logic take;
  logic bypass;
  logic buf_push;
  logic buf_pop;
  logic buf_valid;
  logic buf_in_ready;
  logic [$clog2(BUF_DEPTH+1)-1:0] buf_count;
  logic [1:0] buf_after;
  entry_t s1_in;
  tok_t issue_tok;

  // Bank ownership
  logic [BANKS-1:0] busy_q;
  logic [BANKS-1:0] offered_q;
  logic next_bank_q;
  logic cur_bank_q;
  logic release_ptr_q;
  logic [3:0] heads_q;
  logic start_issue;
  logic end_take;
  logic s4_valid_q;
  ctl_t s4_ctl_q;

  // Count the row buffer after this cycle, assuming no later pops
  assign take = adv && (buf_valid || rd2_valid_q);
  assign bypass = take && !buf_valid;
  assign buf_pop = take && buf_valid;
  assign buf_push = rd2_valid_q && !bypass;
  assign buf_after = 2'(buf_count) - 2'(buf_pop) + 2'(buf_push);
  assign room = (3'(buf_after) + 3'(rd1_valid_q)) < 3'(BUF_DEPTH);

  // A new pass waits for its bank to come back from mrg
  assign bank_ok = (in_q.kind != TK_JOB_START) || !busy_q[next_bank_q];
  assign reads = (in_q.kind == TK_TOKEN) && !in_q.skip;
  assign issue = in_valid_q && room && bank_ok && !(reads && v_rd_hold_i);
  assign start_issue = issue && (in_q.kind == TK_JOB_START);
  assign prob_ready_o = run_q && (!in_valid_q || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      in_valid_q <= 1'b0;
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (prob_ready_o) in_valid_q <= prob_valid_i;
      rd1_valid_q <= issue;
      rd2_valid_q <= rd1_valid_q;
    end
  end

  // Issue the V row read
  assign v_rd_en_o = issue && reads;
  assign v_rd_addr_o = (in_q.fmt == FMT_FP8) ? {in_q.stg, in_q.row[ROW_W-1:1]} :
      {in_q.stg, in_q.row[GROUP_W-1:0]};

  always_comb begin
    issue_tok.kind = in_q.kind;
    issue_tok.job = in_q.job;
    issue_tok.pass = in_q.pass;
    issue_tok.status = in_q.status;
    issue_tok.fmt = in_q.fmt;
    issue_tok.odd_row = in_q.row[0];
    issue_tok.skip = in_q.skip;
    issue_tok.bank = (in_q.kind == TK_JOB_START) ? next_bank_q : cur_bank_q;
    issue_tok.heads = (in_q.kind != TK_JOB_START) ? heads_q :
        ((in_q.heads == '0) ? 4'd8 : in_q.heads);
    issue_tok.rescale = in_q.rescale;
    issue_tok.prob = in_q.prob;
  end

  always_ff @(posedge clk_i) begin
    if (prob_ready_o && prob_valid_i) in_q <= prob_i;
    rd1_q <= issue_tok;
    rd2_q <= rd1_q;
    rd1_last_q <= in_q.slot_last && (in_q.kind == TK_TOKEN);
    rd2_last_q <= rd1_last_q;
    rd1_stg_q <= in_q.stg;
    rd2_stg_q <= rd1_stg_q;
  end

  // Release the slot once its last row is back
  logic slot_free_valid_q;
  logic [STG_W-1:0] slot_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_valid_q <= 1'b0;
      slot_free_q <= '0;
    end else begin
      slot_free_valid_q <= rd2_valid_q && rd2_last_q;
      slot_free_q <= rd2_stg_q;
    end
  end

  assign slot_free_valid_o = slot_free_valid_q;
  assign slot_free_o = slot_free_q;

  // Hold rows that arrive while the array stalls; two rows cover the read latency
  logic tok_valid;
  logic [STG_WORD_W-1:0] row_out;
  tok_t tok_out;

  arn_fifo #(
      .T    (logic [STG_WORD_W-1:0]),
      .DEPTH(BUF_DEPTH)
  ) u_row_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_push),
      .in_ready_o (buf_in_ready),
      .in_data_i  (v_rd_data_i),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o (row_out),
      .count_o    (buf_count)
  );

  arn_fifo #(
      .T    (tok_t),
      .DEPTH(BUF_DEPTH)
  ) u_tok_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_push),
      .in_ready_o (),
      .in_data_i  (rd2_q),
      .out_valid_o(tok_valid),
      .out_ready_i(buf_pop),
      .out_data_o (tok_out),
      .count_o    ()
  );

  assign s1_in = buf_valid ? {tok_out, row_out} : {rd2_q, v_rd_data_i};

  assign end_take = adv && s4_valid_q && (s4_ctl_q.kind == TK_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      offered_q <= '0;
      next_bank_q <= 1'b0;
      cur_bank_q <= 1'b0;
      release_ptr_q <= 1'b0;
      heads_q <= 4'd8;
    end else begin
      if (start_issue) begin
        next_bank_q <= !next_bank_q;
        cur_bank_q <= next_bank_q;
        heads_q <= issue_tok.heads;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (start_issue && (next_bank_q == 1'(b))) busy_q[b] <= 1'b1;
        else if (bank_release_i && (release_ptr_q == 1'(b))) busy_q[b] <= 1'b0;
        if (end_take && (s4_ctl_q.bank == 1'(b))) offered_q[b] <= 1'b1;
        else if (bank_release_i && (release_ptr_q == 1'(b))) offered_q[b] <= 1'b0;
      end
      if (bank_release_i) release_ptr_q <= !release_ptr_q;
    end
  end

  // Decode rows and reduce exponents in groups

  logic s1_valid_q;
  ctl_t s1_ctl_q;
  logic [DIMS-1:0][VSIG_W-1:0] s1_vsig_q;
  logic [DIMS-1:0] s1_vsgn_q;
  logic [DIMS-1:0][FIELD_W-1:0] s1_vexp_q;
  logic [PART_N-1:0][FIELD_W-1:0] s1_pmax_q;
  logic [DIMS-1:0][1:0] s1_vspec_q;
  logic [HEADS-1:0][PSIG_W-1:0] s1_psig_q;
  logic [HEADS-1:0][FIELD_W-1:0] s1_pexp_q;
  logic [HEADS-1:0] s1_psgn_q;
  logic [HEADS-1:0] s1_pzero_q;
  logic [HEADS-1:0] s1_pnan_q;
  logic [HEADS-1:0] s1_active_q;
  logic [HEADS-1:0][7:0] s1_rescale_q;

  logic [DIMS-1:0][VSIG_W-1:0] dec_sig;
  logic [DIMS-1:0] dec_sgn;
  logic [DIMS-1:0][FIELD_W-1:0] dec_exp;
  logic [DIMS-1:0][FIELD_W-1:0] dec_exp_nz;
  logic [DIMS-1:0] dec_special;
  logic [DIMS-1:0][1:0] dec_vspec;
  logic [PART_N-1:0][FIELD_W-1:0] part_max;
  logic [HALF_W-1:0] fp8_half;
  ctl_t in_ctl;

  assign fp8_half = s1_in.tok.odd_row ? s1_in.word[STG_WORD_W-1:HALF_W] : s1_in.word[HALF_W-1:0];

  // Decode V elements to significand and exponent field
  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      logic [BF16_W-1:0] bf;
      logic [ FP8_W-1:0] f8;
      bf = s1_in.word[d*BF16_W+:BF16_W];
      f8 = fp8_half[d*FP8_W+:FP8_W];
      if (s1_in.tok.fmt == FMT_FP8) begin
        dec_sgn[d] = f8[7];
        dec_sig[d] = {f8[6:3] != 4'd0, f8[2:0], 4'd0};
        dec_exp[d] = (f8[6:3] == 4'd0) ? 8'd121 : 8'(f8[6:3]) + 8'd120;
        dec_special[d] = (f8[6:0] == 7'h7F);
        dec_vspec[d] = dec_special[d] ? V_SPECIAL_NAN : V_SPECIAL_NONE;
      end else begin
        dec_sgn[d] = bf[15];
        dec_sig[d] = {bf[14:7] != 8'd0, bf[6:0]};
        dec_exp[d] = (bf[14:7] == 8'd0) ? 8'd1 : bf[14:7];
        dec_special[d] = (bf[14:7] == 8'hFF);
        if (!dec_special[d]) dec_vspec[d] = V_SPECIAL_NONE;
        else if (bf[6:0] != '0) dec_vspec[d] = V_SPECIAL_NAN;
        else dec_vspec[d] = bf[15] ? V_SPECIAL_NEG_INF : V_SPECIAL_POS_INF;
      end
      // Keep infinite and NaN elements out of the sums; they are tracked per dimension
      if (dec_special[d]) dec_sig[d] = '0;
      dec_exp_nz[d] = (dec_sig[d] == '0) ? '0 : dec_exp[d];
    end
  end

  // Reduce groups of eight exponents, each in a tree
  always_comb begin
    for (int g = 0; g < PART_N; g++) begin
      logic [PART_N-1:0][FIELD_W-1:0] group;
      group = '0;
      for (int i = 0; i < PART_SIZE; i++) group[i] = dec_exp_nz[g*PART_SIZE+i];
      part_max[g] = max_of(group);
    end
  end

  always_comb begin
    in_ctl.kind = s1_in.tok.kind;
    in_ctl.job = s1_in.tok.job;
    in_ctl.pass = s1_in.tok.pass;
    in_ctl.status = s1_in.tok.status;
    in_ctl.bank = s1_in.tok.bank;
    in_ctl.skip = s1_in.tok.skip;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else if (adv) s1_valid_q <= take;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s1_ctl_q   <= in_ctl;
      s1_vsig_q  <= dec_sig;
      s1_vsgn_q  <= dec_sgn;
      s1_vexp_q  <= dec_exp;
      s1_pmax_q  <= part_max;
      s1_vspec_q <= dec_vspec;
      for (int h = 0; h < HEADS; h++) begin
        logic [31:0] p;
        p = s1_in.tok.prob[h];
        s1_psig_q[h] <= {p[30:23] != 8'd0, p[22:0]};
        s1_pexp_q[h] <= (p[30:23] == 8'd0) ? 8'd1 : p[30:23];
        s1_psgn_q[h] <= p[31];
        s1_pzero_q[h] <= (p[30:0] == 31'd0);
        s1_pnan_q[h] <= (p[30:23] == 8'hFF);
        s1_active_q[h] <= (4'(h) < s1_in.tok.heads);
        s1_rescale_q[h] <= s1_in.tok.rescale[h];
      end
    end
  end

  // Find the row exponent and each head's requirement

  logic s2_valid_q;
  ctl_t s2_ctl_q;
  logic [DIMS-1:0][VSIG_W-1:0] s2_vsig_q;
  logic [DIMS-1:0] s2_vsgn_q;
  logic [DIMS-1:0][FIELD_W-1:0] s2_vexp_q;
  logic [FIELD_W-1:0] s2_max_q;
  logic [HEADS-1:0][PSIG_W-1:0] s2_psig_q;
  logic [HEADS-1:0] s2_psgn_q;
  logic [HEADS-1:0] s2_has_q;
  logic [HEADS-1:0] s2_nan_q;
  logic [DIMS-1:0][1:0] s2_vspec_q;
  logic [HEADS-1:0][EXP_W-1:0] s2_need_q;
  logic [HEADS-1:0][7:0] s2_rescale_q;
  logic [FIELD_W-1:0] tok_max;
  logic s1_live;

  assign tok_max = max_of(s1_pmax_q);

  assign s1_live = (s1_ctl_q.kind == TK_TOKEN) && !s1_ctl_q.skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else if (adv) s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s2_ctl_q <= s1_ctl_q;
      s2_vsig_q <= s1_vsig_q;
      s2_vsgn_q <= s1_vsgn_q;
      s2_vexp_q <= s1_vexp_q;
      s2_max_q <= tok_max;
      s2_psig_q <= s1_psig_q;
      s2_psgn_q <= s1_psgn_q;
      s2_rescale_q <= s1_rescale_q;
      s2_vspec_q <= s1_live ? s1_vspec_q : '0;
      for (int h = 0; h < HEADS; h++) begin
        s2_has_q[h]  <= s1_live && s1_active_q[h] && !s1_pzero_q[h] && !s1_pnan_q[h];
        s2_nan_q[h]  <= s1_live && s1_pnan_q[h];
        s2_need_q[h] <= EXP_W'(32'(s1_pexp_q[h]) + 32'(tok_max) - LSB_BIAS + GUARD);
      end
    end
  end

  // Update head exponents and form products

  logic [BANKS-1:0][HEADS-1:0][EXP_W-1:0] exp_q;
  logic [BANKS-1:0][HEADS-1:0] empty_q;
  logic [BANKS-1:0][HEADS-1:0] nan_q;
  logic [BANKS-1:0][DIMS-1:0][1:0] vspec_q;

  logic [HEADS-1:0][EXP_W-1:0] dec_exp_new;
  logic [HEADS-1:0] dec_empty_new;
  logic [HEADS-1:0] dec_first;
  logic [HEADS-1:0] dec_shift;
  logic [HEADS-1:0][SHIFT_W-1:0] dec_shamt;
  logic [HEADS-1:0][SHIFT_W-1:0] dec_base;

  // Apply the rescale as an exponent step, then raise the exponent if the product needs it
  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      logic signed [EXP_W:0] cur;
      logic signed [EXP_W:0] scaled;
      logic signed [EXP_W:0] need;
      logic signed [EXP_W:0] diff;
      logic was_empty;
      cur = {exp_q[s2_ctl_q.bank][h][EXP_W-1], exp_q[s2_ctl_q.bank][h]};
      need = {s2_need_q[h][EXP_W-1], s2_need_q[h]};
      scaled = cur - $signed({9'd0, s2_rescale_q[h]});
      was_empty = empty_q[s2_ctl_q.bank][h] || (scaled < FLOOR_X);
      diff = scaled - need;
      dec_first[h] = s2_has_q[h] && was_empty;
      dec_shift[h] = s2_has_q[h] && !was_empty && (diff < 0);
      dec_shamt[h] = (-diff > SHIFT_LIMIT) ? SHIFT_W'(63) : SHIFT_W'(-diff);
      if (dec_first[h] || dec_shift[h]) begin
        dec_exp_new[h] = need[EXP_W-1:0];
        dec_base[h] = SHIFT_W'(GUARD);
      end else begin
        dec_exp_new[h] = was_empty ? cur[EXP_W-1:0] : scaled[EXP_W-1:0];
        dec_base[h] = (diff > BASE_LIMIT) ? SHIFT_W'(63) : SHIFT_W'(diff + GUARD);
      end
      dec_empty_new[h] = was_empty && !s2_has_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '1;
      nan_q   <= '0;
      vspec_q <= '0;
    end else if (adv && s2_valid_q) begin
      if (s2_ctl_q.kind == TK_JOB_START) begin
        empty_q[s2_ctl_q.bank] <= '1;
        nan_q[s2_ctl_q.bank]   <= '0;
        vspec_q[s2_ctl_q.bank] <= '0;
      end else if (s2_ctl_q.kind == TK_TOKEN) begin
        empty_q[s2_ctl_q.bank] <= dec_empty_new;
        nan_q[s2_ctl_q.bank]   <= nan_q[s2_ctl_q.bank] | s2_nan_q;
        vspec_q[s2_ctl_q.bank] <= vspec_q[s2_ctl_q.bank] | s2_vspec_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && s2_valid_q && (s2_ctl_q.kind == TK_TOKEN)) begin
      exp_q[s2_ctl_q.bank] <= dec_exp_new;
    end
  end

  logic s3_valid_q;
  ctl_t s3_ctl_q;
  logic [HEADS-1:0][DIMS-1:0][PROD_W-1:0] s3_prod_q;
  logic [DIMS-1:0][FIELD_W-1:0] s3_delta_q;
  logic [DIMS-1:0] s3_vsgn_q;
  logic [HEADS-1:0] s3_psgn_q;
  logic [HEADS-1:0] s3_en_q;
  logic [HEADS-1:0] s3_first_q;
  logic [HEADS-1:0] s3_shift_q;
  logic [HEADS-1:0][SHIFT_W-1:0] s3_shamt_q;
  logic [HEADS-1:0][SHIFT_W-1:0] s3_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s3_valid_q <= 1'b0;
    else if (adv) s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s3_ctl_q <= s2_ctl_q;
      s3_vsgn_q <= s2_vsgn_q;
      s3_psgn_q <= s2_psgn_q;
      s3_en_q <= s2_has_q;
      s3_first_q <= dec_first;
      s3_shift_q <= dec_shift;
      s3_shamt_q <= dec_shamt;
      s3_base_q <= dec_base;
      for (int d = 0; d < DIMS; d++) begin
        s3_delta_q[d] <= (s2_vexp_q[d] > s2_max_q) ? '0 : s2_max_q - s2_vexp_q[d];
      end
      for (int h = 0; h < HEADS; h++) begin
        for (int d = 0; d < DIMS; d++) begin
          s3_prod_q[h][d] <= PROD_W'(s2_psig_q[h]) * PROD_W'(s2_vsig_q[d]);
        end
      end
    end
  end

  // Align products to the head exponent

  logic [HEADS-1:0][DIMS-1:0][MAG_W-1:0] s4_mag_q;
  logic [HEADS-1:0][DIMS-1:0] s4_rnd_q;
  logic [HEADS-1:0][DIMS-1:0] s4_sgn_q;
  logic [HEADS-1:0] s4_en_q;
  logic [HEADS-1:0] s4_first_q;
  logic [HEADS-1:0] s4_shift_q;
  logic [HEADS-1:0][SHIFT_W-1:0] s4_shamt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s4_valid_q <= 1'b0;
    else if (adv) s4_valid_q <= s3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s4_ctl_q <= s3_ctl_q;
      s4_en_q <= s3_en_q;
      s4_first_q <= s3_first_q;
      s4_shift_q <= s3_shift_q;
      s4_shamt_q <= s3_shamt_q;
      for (int h = 0; h < HEADS; h++) begin
        for (int d = 0; d < DIMS; d++) begin
          logic [FIELD_W:0] sum;
          logic [SHIFT_W-1:0] amount;
          logic [MAG_W:0] wide;
          sum = (FIELD_W + 1)'(s3_base_q[h]) + (FIELD_W + 1)'(s3_delta_q[d]);
          amount = (sum > (FIELD_W + 1)'(63)) ? SHIFT_W'(63) : SHIFT_W'(sum);
          wide = (MAG_W + 1)'({s3_prod_q[h][d], 1'b0} >> amount);
          s4_mag_q[h][d] <= wide[MAG_W:1];
          s4_rnd_q[h][d] <= wide[0];
          s4_sgn_q[h][d] <= s3_psgn_q[h] ^ s3_vsgn_q[d];
        end
      end
    end
  end

  // Accumulate, shifting first when an exponent rises

  acc_t acc_all[BANKS][HEADS][DIMS];
  logic shift_done_q;
  logic shift_phase;
  logic hold;
  logic add_now;

  assign shift_phase = s4_valid_q && (|s4_shift_q) && !shift_done_q;
  assign hold = shift_phase;
  assign adv = !hold;
  assign add_now = s4_valid_q && !shift_phase && (s4_ctl_q.kind == TK_TOKEN) && !s4_ctl_q.skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shift_done_q <= 1'b0;
    else if (shift_phase) shift_done_q <= 1'b1;
    else if (adv) shift_done_q <= 1'b0;
  end

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    logic shift_we;
    logic add_we;
    assign shift_we = shift_phase && s4_shift_q[h];
    assign add_we   = add_now && s4_en_q[h];

    for (genvar d = 0; d < DIMS; d++) begin : g_dim
      acc_t cur;
      acc_t addend;
      acc_t sum;
      acc_t shifted;
      logic carry;

      assign cur = s4_ctl_q.bank ? acc_all[1][h][d] : acc_all[0][h][d];
      assign shifted = acc_t'($signed(cur) >>> s4_shamt_q[h]);

      // Negate through the carry so the rounding bit costs no second adder
      assign addend = {ACC_W{s4_sgn_q[h][d]}} ^ acc_t'(s4_mag_q[h][d]);
      assign carry = s4_sgn_q[h][d] ^ s4_rnd_q[h][d];
      assign sum = (s4_first_q[h] ? '0 : cur) + addend + acc_t'(carry);

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        acc_t acc_q;
        always_ff @(posedge clk_i) begin
          if ((shift_we || add_we) && (s4_ctl_q.bank == 1'(b))) begin
            acc_q <= shift_we ? shifted : sum;
          end
        end
        assign acc_all[b][h][d] = acc_q;
      end
    end
  end

  // Queue finished banks for mrg so that the array never waits on it
  pv_bank_t offer_in;
  logic offer_in_ready;

  assign offer_in.job = s4_ctl_q.job;
  assign offer_in.pass = s4_ctl_q.pass;
  assign offer_in.bank = s4_ctl_q.bank;
  assign offer_in.status = s4_ctl_q.status;

  arn_fifo #(
      .T    (pv_bank_t),
      .DEPTH(BANKS)
  ) u_offer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (end_take),
      .in_ready_o (offer_in_ready),
      .in_data_i  (offer_in),
      .out_valid_o(bank_valid_o),
      .out_ready_i(bank_ready_i),
      .out_data_o (bank_o),
      .count_o    ()
  );

  // Serve bank reads

  logic rd_valid_q;
  pv_rd_req_t rd_req_q;
  pv_rd_rsp_t rd_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_valid_q <= 1'b0;
    else rd_valid_q <= rd_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) rd_req_q <= rd_req_i;
  end

  // Report an empty head as zero, a poisoned head with the NaN exponent, and V specials by dimension
  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      if (nan_q[rd_req_q.bank][rd_req_q.head]) rd_rsp_q.exp <= EXP_NAN;
      else if (empty_q[rd_req_q.bank][rd_req_q.head]) rd_rsp_q.exp <= '0;
      else rd_rsp_q.exp <= exp_q[rd_req_q.bank][rd_req_q.head];
      for (int k = 0; k < PV_RD_DIMS; k++) begin
        rd_rsp_q.acc[k] <= empty_q[rd_req_q.bank][rd_req_q.head] ? '0 :
            acc_all[rd_req_q.bank][rd_req_q.head][{rd_req_q.group, 3'(k)}];
        rd_rsp_q.special[k] <= vspec_q[rd_req_q.bank][{rd_req_q.group, 3'(k)}];
      end
    end
  end

  assign rd_rsp_o = rd_rsp_q;

  // Assertions

`ifndef SYNTHESIS
  a_row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_push |-> buf_in_ready);
  a_tok_row_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid == tok_valid);
  a_offer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take |-> offer_in_ready);
  a_bank_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_valid_o && !bank_ready_i |=> bank_valid_o && $stable(
      bank_o
  ));
  a_start_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_issue |-> !busy_q[next_bank_q]);
  a_release_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_release_i |-> offered_q[release_ptr_q]);
  a_read_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> offered_q[rd_req_i.bank]);
  a_no_write_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (shift_phase || add_now) |-> !offered_q[s4_ctl_q.bank]);
  a_offer_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take |-> busy_q[s4_ctl_q.bank]);
  a_hold_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_rd_hold_i |-> !v_rd_en_o);
  a_one_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_phase |=> !shift_phase);
  a_prob_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      prob_valid_i && !prob_ready_o |=> prob_valid_i && $stable(
      prob_i
  ));
`endif

endmodule
