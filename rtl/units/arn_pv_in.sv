// Value array intake and V row reads

module arn_pv_in #(
    parameter int unsigned HEADS = 8,
    parameter int unsigned WORD_W = 2048,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BUF_DEPTH = 2,
    parameter int unsigned GROUP_W = 4,
    parameter type tok_t = logic,
    parameter type entry_t = logic
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Probabilities
    input  logic                                     prob_valid_i,
    output logic                                     prob_ready_o,
    input  arn_pkg::prob_t                           prob_i,
    // V store read
    output logic                                     v_rd_en_o,
    output logic           [arn_pkg::STG_ADDR_W-1:0] v_rd_addr_o,
    input  logic           [             WORD_W-1:0] v_rd_data_i,
    input  logic                                     v_rd_hold_i,
    // Slot release
    output logic                                     slot_free_valid_o,
    output logic           [     arn_pkg::STG_W-1:0] slot_free_o,
    // Rows with their tokens into the array
    input  logic                                     adv_i,
    output logic                                     take_o,
    output entry_t                                   entry_o,
    // Banks finished by the array and released by mrg
    input  logic                                     end_take_i,
    input  logic                                     end_bank_i,
    input  logic                                     bank_release_i,
    output logic           [              BANKS-1:0] offered_o
);

  import arn_pkg::*;

  localparam int unsigned HEAD_CNT_W = $clog2(HEADS + 1);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  logic run_q;
  logic in_valid;
  logic in_ready;
  prob_t in_q;
  logic rd1_valid_q;
  logic rd2_valid_q;
  tok_t rd1_q;
  tok_t rd2_q;
  logic rd1_last_q;
  logic rd2_last_q;
  logic [STG_W-1:0] rd1_stg_q;
  logic [STG_W-1:0] rd2_stg_q;
  logic issue;
  logic v_hold_q;

  // Take the store's hold, which it gives a cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v_hold_q <= 1'b0;
    else v_hold_q <= v_rd_hold_i;
  end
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
  logic [BUF_CNT_W-1:0] buf_after;
  tok_t issue_tok;

  // Bank ownership
  logic [BANKS-1:0] busy_q;
  logic [BANKS-1:0] offered_q;
  logic next_bank_q;
  logic cur_bank_q;
  logic release_ptr_q;
  logic [HEAD_CNT_W-1:0] heads_q;
  logic start_issue;

  // Count the row buffer after this cycle, assuming no later pops
  assign take = adv_i && (buf_valid || rd2_valid_q);
  assign bypass = take && !buf_valid;
  assign buf_pop = take && buf_valid;
  assign buf_push = rd2_valid_q && !bypass;
  assign buf_after = buf_count - BUF_CNT_W'(buf_pop) + BUF_CNT_W'(buf_push);
  assign room = ((BUF_CNT_W + 1)'(buf_after) + (BUF_CNT_W + 1)'(rd1_valid_q)) <
      (BUF_CNT_W + 1)'(BUF_DEPTH);

  // A new pass waits for its bank to come back from mrg
  assign bank_ok = (in_q.kind != TK_JOB_START) || !busy_q[next_bank_q];
  assign reads = (in_q.kind == TK_TOKEN) && !in_q.skip;
  assign issue = in_valid && room && bank_ok && !(reads && v_hold_q);
  assign start_issue = issue && (in_q.kind == TK_JOB_START);
  assign prob_ready_o = run_q && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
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
    issue_tok.lane_skip = in_q.lane_skip[HEADS-1:0];
    issue_tok.bank = (in_q.kind == TK_JOB_START) ? next_bank_q : cur_bank_q;
    issue_tok.heads = (in_q.kind != TK_JOB_START) ? heads_q :
        ((in_q.heads == '0) ? HEAD_CNT_W'(HEADS) : in_q.heads);
    for (int h = 0; h < HEADS; h++) begin
      issue_tok.rescale[h] = in_q.rescale[h];
      issue_tok.prob[h] = in_q.prob[h];
    end
  end

  // Take probabilities through a skid buffer, so that ready leaves a register
  arn_skid #(
      .T(prob_t)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prob_valid_i && run_q),
      .in_ready_o (in_ready),
      .in_data_i  (prob_i),
      .out_valid_o(in_valid),
      .out_ready_i(issue),
      .out_data_o (in_q)
  );

  always_ff @(posedge clk_i) begin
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
  logic [WORD_W-1:0] row_out;
  tok_t tok_out;

  arn_fifo #(
      .T    (logic [WORD_W-1:0]),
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

  always_comb begin
    entry_o.tok  = buf_valid ? tok_out : rd2_q;
    entry_o.word = buf_valid ? row_out : v_rd_data_i;
  end

  assign take_o = take;
  assign offered_o = offered_q;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      offered_q <= '0;
      next_bank_q <= 1'b0;
      cur_bank_q <= 1'b0;
      release_ptr_q <= 1'b0;
      heads_q <= HEAD_CNT_W'(HEADS);
    end else begin
      if (start_issue) begin
        next_bank_q <= !next_bank_q;
        cur_bank_q <= next_bank_q;
        heads_q <= issue_tok.heads;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (start_issue && (next_bank_q == 1'(b))) busy_q[b] <= 1'b1;
        else if (bank_release_i && (release_ptr_q == 1'(b))) busy_q[b] <= 1'b0;
        if (end_take_i && (end_bank_i == 1'(b))) offered_q[b] <= 1'b1;
        else if (bank_release_i && (release_ptr_q == 1'(b))) offered_q[b] <= 1'b0;
      end
      if (bank_release_i) release_ptr_q <= !release_ptr_q;
    end
  end

`ifndef SYNTHESIS
  a_row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_push |-> buf_in_ready);
  a_tok_row_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid == tok_valid);
  a_start_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_issue |-> !busy_q[next_bank_q]);
  a_release_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_release_i |-> offered_q[release_ptr_q]);
  a_offer_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take_i |-> busy_q[end_bank_i]);
`endif

endmodule
