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
    input  logic                [    CFG.HEAD_DIM*16-1:0] v_rd_data_i,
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
  localparam int unsigned WORD_W = DIMS * BF16_BITS;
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
  localparam int unsigned PART_N = 16;
  localparam int unsigned PART_SIZE = DIMS / PART_N;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned HEAD_CNT_W = $clog2(HEADS + 1);
  localparam int unsigned RESCALE_W = 8;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned FP32_MANT_W = 23;
  localparam int unsigned SPECIAL_W = $bits(V_SPECIAL_NONE);
  localparam int unsigned LANE_W = $clog2(PV_RD_DIMS);
  localparam int unsigned RD_GROUPS_MAX = 16;
  localparam int unsigned SHIFT_MAX = (1 << SHIFT_W) - 1;
  // Accumulator segments, each with its own bank select and first flag
  localparam int unsigned ACC_SEGMENTS = 3;

  // Product LSB weight is 2^(ep + ev - LSB_BIAS) with FP32 bias 127+23 and BF16 bias 127+7
  localparam int LSB_BIAS = 284;
  localparam int EXP_FLOOR = -16384;
  localparam logic signed [EXP_W-1:0] EXP_NAN = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam logic signed [EXP_W:0] FLOOR_X = (EXP_W + 1)'(EXP_FLOOR);
  localparam logic signed [EXP_W:0] SHIFT_LIMIT = (EXP_W + 1)'(SHIFT_MAX);
  localparam logic signed [EXP_W:0] BASE_LIMIT = (EXP_W + 1)'(SHIFT_MAX - GUARD);

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    kv_fmt_e fmt;
    logic odd_row;
    logic skip;
    logic [HEADS-1:0] lane_skip;
    logic bank;
    logic [HEAD_CNT_W-1:0] heads;
    logic [HEADS-1:0][RESCALE_W-1:0] rescale;
    logic [HEADS-1:0][FP32_W-1:0] prob;
  } tok_t;

  typedef struct packed {
    logic sign;
    logic [FIELD_W-1:0] exp;
    logic [FP32_MANT_W-1:0] mant;
  } fp32_t;

  typedef struct packed {
    tok_t tok;
    logic [WORD_W-1:0] word;
  } entry_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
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

  // Check the configuration against the stream fields and the read groups
  if (HEADS > PASS_HEADS || DIMS % PART_N != 0 || DIMS > PV_RD_DIMS * RD_GROUPS_MAX)
  begin : g_cfg_check
    $error("arn_pv: HEAD_DIM must be a multiple of 16 up to 128, HEADS_PER_PASS at most 8");
  end

  // Take tokens and read V rows
  logic adv;
  logic take;
  entry_t s1_in;
  logic end_take;
  logic s5_valid_q;
  ctl_t s5_ctl_q;
  logic [BANKS-1:0] offered;

  arn_pv_in #(
      .HEADS    (HEADS),
      .WORD_W   (WORD_W),
      .BANKS    (BANKS),
      .BUF_DEPTH(BUF_DEPTH),
      .GROUP_W  (GROUP_W),
      .tok_t    (tok_t),
      .entry_t  (entry_t)
  ) u_in (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prob_valid_i     (prob_valid_i),
      .prob_ready_o     (prob_ready_o),
      .prob_i           (prob_i),
      .v_rd_en_o        (v_rd_en_o),
      .v_rd_addr_o      (v_rd_addr_o),
      .v_rd_data_i      (v_rd_data_i),
      .v_rd_hold_i      (v_rd_hold_i),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o),
      .adv_i            (adv),
      .take_o           (take),
      .entry_o          (s1_in),
      .end_take_i       (end_take),
      .end_bank_i       (s5_ctl_q.bank),
      .bank_release_i   (bank_release_i),
      .offered_o        (offered)
  );

  assign end_take = adv && s5_valid_q && (s5_ctl_q.kind == TK_END);

  // Decode rows and reduce exponents in groups

  logic s1_valid_q;
  ctl_t s1_ctl_q;
  logic [DIMS-1:0][VSIG_W-1:0] s1_vsig_q;
  logic [DIMS-1:0] s1_vsgn_q;
  logic [DIMS-1:0][FIELD_W-1:0] s1_vexp_q;
  logic [DIMS-1:0][SPECIAL_W-1:0] s1_vspec_q;
  logic [HEADS-1:0][PSIG_W-1:0] s1_psig_q;
  logic [HEADS-1:0][FIELD_W-1:0] s1_pexp_q;
  logic [HEADS-1:0] s1_psgn_q;
  logic [HEADS-1:0] s1_pzero_q;
  logic [HEADS-1:0] s1_pnan_q;
  logic [HEADS-1:0] s1_active_q;
  logic [HEADS-1:0] s1_lane_skip_q;
  logic [HEADS-1:0][RESCALE_W-1:0] s1_rescale_q;

  logic [DIMS-1:0][VSIG_W-1:0] dec_sig;
  logic [DIMS-1:0] dec_sgn;
  logic [DIMS-1:0][FIELD_W-1:0] dec_exp;
  logic [DIMS-1:0][SPECIAL_W-1:0] dec_vspec;
  logic [PART_N-1:0][FIELD_W-1:0] part_max;
  ctl_t in_ctl;

  arn_pv_dec #(
      .DIMS   (DIMS),
      .WORD_W (WORD_W),
      .VSIG_W (VSIG_W),
      .FIELD_W(FIELD_W)
  ) u_dec (
      .fp8_i    (s1_in.tok.fmt == FMT_FP8),
      .odd_row_i(s1_in.tok.odd_row),
      .word_i   (s1_in.word),
      .sig_o    (dec_sig),
      .sgn_o    (dec_sgn),
      .exp_o    (dec_exp),
      .special_o(dec_vspec)
  );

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
      s1_vspec_q <= dec_vspec;
      for (int h = 0; h < HEADS; h++) begin
        fp32_t p;
        p = s1_in.tok.prob[h];
        s1_psig_q[h] <= {p.exp != '0, p.mant};
        s1_pexp_q[h] <= (p.exp == '0) ? FIELD_W'(1) : p.exp;
        s1_psgn_q[h] <= p.sign;
        s1_pzero_q[h] <= (p.exp == '0) && (p.mant == '0);
        s1_pnan_q[h] <= (p.exp == '1);
        s1_active_q[h] <= (HEAD_CNT_W'(h) < s1_in.tok.heads);
        s1_lane_skip_q[h] <= s1_in.tok.lane_skip[h];
        s1_rescale_q[h] <= s1_in.tok.rescale[h];
      end
    end
  end

  // Find the row exponent and each head's requirement

  logic s2_valid_q;
  ctl_t s2_ctl_q;
  // Each head multiplies its own copy of the V significands, and each group
  // of dimensions its own copy of the probabilities, to keep the fan-out of
  // every operand bit inside the product stage small
  (* keep *) logic [HEADS-1:0][DIMS-1:0][VSIG_W-1:0] s2_vsig_q;
  logic [DIMS-1:0] s2_vsgn_q;
  logic [DIMS-1:0][FIELD_W-1:0] s2_vexp_q;
  logic [FIELD_W-1:0] s2_max_q;
  (* keep *) logic [PART_N-1:0][HEADS-1:0][PSIG_W-1:0] s2_psig_q;
  logic [HEADS-1:0] s2_psgn_q;
  logic [HEADS-1:0] s2_has_q;
  logic [HEADS-1:0] s2_nan_q;
  logic [HEADS-1:0][DIMS-1:0][SPECIAL_W-1:0] s2_vspec_q;
  logic [HEADS-1:0][EXP_W-1:0] s2_need_q;
  logic [HEADS-1:0][RESCALE_W-1:0] s2_rescale_q;
  logic [FIELD_W-1:0] tok_max;
  logic s1_live;
  logic [HEADS-1:0] s1_lane_live;

  // Reduce groups of eight exponents, each in a tree, then the groups. An
  // element with a zero significand carries exponent 0 and adds nothing.
  always_comb begin
    for (int g = 0; g < PART_N; g++) begin
      logic [PART_N-1:0][FIELD_W-1:0] group;
      group = '0;
      for (int i = 0; i < PART_SIZE; i++) group[i] = s1_vexp_q[g*PART_SIZE+i];
      part_max[g] = max_of(group);
    end
  end

  assign tok_max = max_of(part_max);

  assign s1_live = (s1_ctl_q.kind == TK_TOKEN) && !s1_ctl_q.skip;

  // Drop a masked lane's product and its V specials, whatever V holds
  assign s1_lane_live = {HEADS{s1_live}} & ~s1_lane_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else if (adv) s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s2_ctl_q <= s1_ctl_q;
      s2_vsig_q <= {HEADS{s1_vsig_q}};
      s2_vsgn_q <= s1_vsgn_q;
      s2_vexp_q <= s1_vexp_q;
      s2_max_q <= tok_max;
      s2_psig_q <= {PART_N{s1_psig_q}};
      s2_psgn_q <= s1_psgn_q;
      s2_rescale_q <= s1_rescale_q;
      for (int h = 0; h < HEADS; h++) begin
        s2_vspec_q[h] <= s1_lane_live[h] ? s1_vspec_q : '0;
        s2_has_q[h] <= s1_lane_live[h] && s1_active_q[h] && !s1_pzero_q[h] && !s1_pnan_q[h];
        s2_nan_q[h] <= s1_lane_live[h] && s1_pnan_q[h];
        s2_need_q[h] <= EXP_W'(int'(s1_pexp_q[h]) + int'(tok_max) - LSB_BIAS + GUARD);
      end
    end
  end

  // Update head exponents and form products

  logic [BANKS-1:0][HEADS-1:0][EXP_W-1:0] exp_q;
  logic [BANKS-1:0][HEADS-1:0] empty_q;
  logic [BANKS-1:0][HEADS-1:0] nan_q;
  logic [BANKS-1:0][HEADS-1:0][DIMS-1:0][SPECIAL_W-1:0] vspec_q;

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
      scaled = cur - $signed((EXP_W + 1)'(s2_rescale_q[h]));
      was_empty = empty_q[s2_ctl_q.bank][h] || (scaled < FLOOR_X);
      diff = scaled - need;
      dec_first[h] = s2_has_q[h] && was_empty;
      dec_shift[h] = s2_has_q[h] && !was_empty && (diff < 0);
      dec_shamt[h] = (-diff > SHIFT_LIMIT) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(-diff);
      if (dec_first[h] || dec_shift[h]) begin
        dec_exp_new[h] = need[EXP_W-1:0];
        dec_base[h] = SHIFT_W'(GUARD);
      end else begin
        dec_exp_new[h] = was_empty ? cur[EXP_W-1:0] : scaled[EXP_W-1:0];
        dec_base[h] = (diff > BASE_LIMIT) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(diff + GUARD);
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

  // Form each product as two partial products, one per half of the
  // probability significand, added a stage later

  localparam int unsigned PSIG_LO_W = PSIG_W / 2;
  localparam int unsigned PSIG_HI_W = PSIG_W - PSIG_LO_W;
  localparam int unsigned PART_LO_W = PSIG_LO_W + VSIG_W;
  localparam int unsigned PART_HI_W = PSIG_HI_W + VSIG_W;

  logic s3_valid_q;
  ctl_t s3_ctl_q;
  logic [HEADS-1:0][DIMS-1:0][PART_LO_W-1:0] s3_prod_lo_q;
  logic [HEADS-1:0][DIMS-1:0][PART_HI_W-1:0] s3_prod_hi_q;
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
          logic [PSIG_W-1:0] psig;
          psig = s2_psig_q[d/PART_SIZE][h];
          s3_prod_lo_q[h][d] <= PART_LO_W'(psig[PSIG_LO_W-1:0]) * PART_LO_W'(s2_vsig_q[h][d]);
          s3_prod_hi_q[h][d] <= PART_HI_W'(psig[PSIG_W-1:PSIG_LO_W]) * PART_HI_W'(s2_vsig_q[h][d]);
        end
      end
    end
  end

  // Add the partial products and take each lane's alignment shift

  logic s4_valid_q;
  ctl_t s4_ctl_q;
  logic [HEADS-1:0][DIMS-1:0][PROD_W-1:0] s4_prod_q;
  logic [HEADS-1:0][DIMS-1:0][SHIFT_W-1:0] s4_amount_q;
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
          sum = (FIELD_W + 1)'(s3_base_q[h]) + (FIELD_W + 1)'(s3_delta_q[d]);
          s4_amount_q[h][d] <= (sum > (FIELD_W + 1)'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(sum);
          s4_prod_q[h][d] <= (PROD_W'(s3_prod_hi_q[h][d]) << PSIG_LO_W) + PROD_W'(s3_prod_lo_q[h][d]);
          s4_sgn_q[h][d] <= s3_psgn_q[h] ^ s3_vsgn_q[d];
        end
      end
    end
  end

  // Align products to the head exponent. The magnitude leaves this stage in
  // ones' complement for a negative product, so that the sign drives only the
  // extension and the carry of the accumulator.

  logic [HEADS-1:0][DIMS-1:0][MAG_W-1:0] s5_mag_q;
  logic [HEADS-1:0][DIMS-1:0] s5_rnd_q;
  logic [HEADS-1:0][DIMS-1:0] s5_sgn_q;
  logic [HEADS-1:0] s5_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s5_valid_q <= 1'b0;
    else if (adv) s5_valid_q <= s4_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s5_ctl_q   <= s4_ctl_q;
      s5_shift_q <= s4_shift_q;
      for (int h = 0; h < HEADS; h++) begin
        for (int d = 0; d < DIMS; d++) begin
          logic [MAG_W:0] wide;
          wide = (MAG_W + 1)'({s4_prod_q[h][d], 1'b0} >> s4_amount_q[h][d]);
          s5_mag_q[h][d] <= wide[MAG_W:1] ^ {MAG_W{s4_sgn_q[h][d]}};
          s5_rnd_q[h][d] <= wide[0];
          s5_sgn_q[h][d] <= s4_sgn_q[h][d];
        end
      end
    end
  end

  // Give every lane its own bank select, head controls and write modes, so
  // that no single register drives all accumulators
  (* keep *) logic [HEADS-1:0][DIMS-1:0][ACC_SEGMENTS-1:0] lane_bank_q;
  (* keep *) logic [HEADS-1:0][DIMS-1:0][ACC_SEGMENTS-1:0] lane_first_q;
  (* keep *) logic [HEADS-1:0][DIMS-1:0][SHIFT_W-1:0] lane_shamt_q;
  (* keep *) logic [HEADS-1:0][DIMS-1:0] lane_shift_q;
  (* keep *) logic [HEADS-1:0][DIMS-1:0] lane_wait_q;
  (* keep *) logic [HEADS-1:0][DIMS-1:0] lane_add_q;
  logic [HEADS-1:0][DIMS-1:0] lane_add_we;
  logic s4_add;

  assign s4_add = s4_valid_q && (s4_ctl_q.kind == TK_TOKEN) && !s4_ctl_q.skip;

  always_ff @(posedge clk_i) begin
    if (adv) begin
      for (int h = 0; h < HEADS; h++) begin
        for (int d = 0; d < DIMS; d++) begin
          lane_bank_q[h][d]  <= {ACC_SEGMENTS{s4_ctl_q.bank}};
          lane_first_q[h][d] <= {ACC_SEGMENTS{s4_first_q[h]}};
          lane_shamt_q[h][d] <= s4_shamt_q[h];
        end
      end
    end
  end

  // A beat that raises an exponent shifts first and waits one cycle to add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_shift_q <= '0;
      lane_wait_q  <= '0;
      lane_add_q   <= '0;
    end else if (adv) begin
      for (int h = 0; h < HEADS; h++) begin
        for (int d = 0; d < DIMS; d++) begin
          lane_shift_q[h][d] <= s4_valid_q && s4_shift_q[h];
          lane_wait_q[h][d]  <= s4_valid_q && (|s4_shift_q);
          lane_add_q[h][d]   <= s4_add && s4_en_q[h];
        end
      end
    end else begin
      lane_shift_q <= '0;
      lane_wait_q  <= '0;
    end
  end

  assign lane_add_we = lane_add_q & ~lane_wait_q;

  // Accumulate, shifting first when an exponent rises
  pv_rd_req_t rd_req_q;
  // Each head reads through its own copy of the bank and group
  (* keep *) logic [HEADS-1:0] rd_bank_q;
  (* keep *) logic [HEADS-1:0][GROUP_W-1:0] rd_group_q;
  logic [PV_RD_DIMS-1:0][ACC_W-1:0] rd_acc;

  logic shift_done_q;
  logic shift_phase;
  logic hold;
  logic add_now;

  assign shift_phase = s5_valid_q && (|s5_shift_q) && !shift_done_q;
  assign hold = shift_phase;
  assign adv = !hold;
  assign add_now = s5_valid_q && !shift_phase && (s5_ctl_q.kind == TK_TOKEN) && !s5_ctl_q.skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shift_done_q <= 1'b0;
    else if (shift_phase) shift_done_q <= 1'b1;
    else if (adv) shift_done_q <= 1'b0;
  end

  arn_pv_acc #(
      .HEADS   (HEADS),
      .DIMS    (DIMS),
      .BANKS   (BANKS),
      .MAG_W   (MAG_W),
      .SHIFT_W (SHIFT_W),
      .ACC_W   (ACC_W),
      .RD_DIMS (PV_RD_DIMS),
      .GROUP_W (GROUP_W),
      .SEGMENTS(ACC_SEGMENTS)
  ) u_acc (
      .clk_i     (clk_i),
      .bank_i    (lane_bank_q),
      .shift_i   (lane_shift_q),
      .add_i     (lane_add_we),
      .first_i   (lane_first_q),
      .shamt_i   (lane_shamt_q),
      .mag_i     (s5_mag_q),
      .rnd_i     (s5_rnd_q),
      .sgn_i     (s5_sgn_q),
      .rd_bank_i (rd_bank_q),
      .rd_head_i (rd_req_q.head),
      .rd_group_i(rd_group_q),
      .rd_acc_o  (rd_acc)
  );

  // Queue finished banks for mrg so that the array never waits on it
  pv_bank_t offer_in;
  logic offer_in_ready;

  assign offer_in.job = s5_ctl_q.job;
  assign offer_in.pass = s5_ctl_q.pass;
  assign offer_in.bank = s5_ctl_q.bank;
  assign offer_in.status = s5_ctl_q.status;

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
  pv_rd_rsp_t rd_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_valid_q <= 1'b0;
    else rd_valid_q <= rd_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_req_q   <= rd_req_i;
      rd_bank_q  <= {HEADS{rd_req_i.bank}};
      rd_group_q <= {HEADS{rd_req_i.group}};
    end
  end

  // Report an empty head as zero, a poisoned head with the NaN exponent, and V specials by dimension
  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      if (nan_q[rd_req_q.bank][rd_req_q.head]) rd_rsp_q.exp <= EXP_NAN;
      else if (empty_q[rd_req_q.bank][rd_req_q.head]) rd_rsp_q.exp <= '0;
      else rd_rsp_q.exp <= exp_q[rd_req_q.bank][rd_req_q.head];
      for (int k = 0; k < PV_RD_DIMS; k++) begin
        rd_rsp_q.acc[k] <= empty_q[rd_req_q.bank][rd_req_q.head] ? '0 : rd_acc[k];
        rd_rsp_q.special[k] <= vspec_q[rd_req_q.bank][rd_req_q.head][{rd_req_q.group, LANE_W'(k)}];
      end
    end
  end

  assign rd_rsp_o = rd_rsp_q;

  // Assertions

`ifndef SYNTHESIS
  a_offer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take |-> offer_in_ready);
  a_bank_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_valid_o && !bank_ready_i |=> bank_valid_o && $stable(
      bank_o
  ));
  a_read_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> offered[rd_req_i.bank]);
  a_no_write_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (shift_phase || add_now) |-> !offered[s5_ctl_q.bank]);
  a_hold_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(v_rd_hold_i) |-> !v_rd_en_o);
  a_one_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_phase |=> !shift_phase);
  a_prob_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      prob_valid_i && !prob_ready_o |=> prob_valid_i && $stable(
      prob_i
  ));
`endif

endmodule
