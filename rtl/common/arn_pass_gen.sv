// Pass generator

module arn_pass_gen
  import arn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic [    POS_W-1:0] pos_i,
    input  logic [  CHUNK_LEN_W-1:0] chunk_i,
    input  logic [  HEADS_W-1:0] heads_i,
    input  logic                 next_i,
    output logic                 valid_o,
    output pass_t                pass_o
);

  localparam int unsigned LANES = PASS_HEADS;
  localparam int unsigned TOK_W = CHUNK_LEN_W + 1;
  localparam int unsigned DTOK_W = LANE_DTOK_W + 1;
  localparam int unsigned OFF_W = ROW_W + 1;

  logic valid_q;
  logic [PASS_W-1:0] num_q;
  logic [TOK_W-1:0] tok_q;
  logic [KVH_W-1:0] head_q;
  logic [QROW_W-1:0] row0_q;
  logic [POS_W-1:0] qa_q;
  logic [TOK_W-1:0] chunk_q;
  logic [HEADS_W-1:0] heads_q;

  // Walk the rows of the pass by counting heads, one lane a step
  logic [LANES:0][TOK_W-1:0] lane_tok;
  logic [LANES:0][KVH_W-1:0] lane_head;
  logic [LANES:0][DTOK_W-1:0] lane_dtok;
  logic [LANES-1:0] lane_ok;
  logic [LANE_ROWS_W-1:0] rows;

  always_comb begin
    lane_tok[0] = tok_q;
    lane_head[0] = head_q;
    lane_dtok[0] = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (HEADS_W'(lane_head[k]) + HEADS_W'(1) == heads_q) begin
        lane_head[k+1] = '0;
        lane_tok[k+1]  = lane_tok[k] + TOK_W'(1);
        lane_dtok[k+1] = lane_dtok[k] + DTOK_W'(1);
      end else begin
        lane_head[k+1] = lane_head[k] + KVH_W'(1);
        lane_tok[k+1]  = lane_tok[k];
        lane_dtok[k+1] = lane_dtok[k];
      end
    end
  end

  // Keep lanes while rows remain and their tokens stay in the first row's position page
  always_comb begin
    lane_ok[0] = 1'b1;
    for (int unsigned k = 1; k < LANES; k++) begin
      lane_ok[k] = lane_ok[k-1] && (lane_tok[k] < chunk_q) &&
          ((OFF_W'(qa_q[ROW_W-1:0]) + OFF_W'(lane_dtok[k])) < OFF_W'(TOKENS_PER_PAGE));
    end
  end

  always_comb begin
    rows = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      rows = rows + LANE_ROWS_W'(lane_ok[k]);
    end
  end

  // Describe the current pass
  always_comb begin
    pass_o = '0;
    pass_o.num = num_q;
    pass_o.last = (lane_tok[rows] >= chunk_q);
    pass_o.page_first = (num_q == '0) || ((head_q == '0) && (qa_q[ROW_W-1:0] == '0));
    pass_o.row0 = row0_q;
    pass_o.rows = rows;
    pass_o.tok0 = tok_q[CHUNK_LEN_W-1:0];
    pass_o.qa = qa_q;
    pass_o.qb = qa_q + POS_W'(lane_dtok[rows-LANE_ROWS_W'(1)]);
    for (int unsigned k = 0; k < LANES; k++) begin
      if (lane_ok[k]) begin
        pass_o.dtok[k] = lane_dtok[k][LANE_DTOK_W-1:0];
        pass_o.head[k] = lane_head[k];
      end
    end
  end

  assign valid_o = valid_q;

  // Load a job or step to the pass after the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      num_q <= '0;
      tok_q <= '0;
      head_q <= '0;
      row0_q <= '0;
      qa_q <= '0;
      chunk_q <= TOK_W'(1);
      heads_q <= HEADS_W'(1);
    end else if (load_i) begin
      valid_q <= 1'b1;
      num_q <= '0;
      tok_q <= '0;
      head_q <= '0;
      row0_q <= '0;
      qa_q <= pos_i;
      chunk_q <= (chunk_i == '0) ? TOK_W'(1) : TOK_W'(chunk_i);
      heads_q <= (heads_i == '0) ? HEADS_W'(1) : heads_i;
    end else if (next_i && valid_q) begin
      valid_q <= !pass_o.last;
      num_q <= num_q + PASS_W'(1);
      tok_q <= lane_tok[rows];
      head_q <= lane_head[rows];
      row0_q <= row0_q + QROW_W'(rows);
      qa_q <= qa_q + POS_W'(lane_dtok[rows]);
    end
  end

`ifndef SYNTHESIS
  a_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (pass_o.rows >= LANE_ROWS_W'(1)) && (pass_o.rows <= LANE_ROWS_W'(LANES)));
  a_one_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (pass_o.qa[POS_W-1:ROW_W] == pass_o.qb[POS_W-1:ROW_W]));
  a_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (HEADS_W'(head_q) < heads_q));
`endif

endmodule
