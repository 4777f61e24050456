// Pass generator

module arn_pass_gen
  import arn_pkg::*;
#(
    parameter int unsigned LANES = PASS_HEADS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   load_i,
    input  logic [      POS_W-1:0] pos_i,
    input  logic [CHUNK_LEN_W-1:0] chunk_i,
    input  logic [    HEADS_W-1:0] heads_i,
    input  logic                   next_i,
    output logic                   busy_o,
    output logic                   valid_o,
    output pass_t                  pass_o
);

  localparam int unsigned TOK_W = CHUNK_LEN_W + 1;
  localparam int unsigned DTOK_W = LANE_DTOK_W + 1;
  localparam int unsigned OFF_W = ROW_W + 1;

  // First row of the pass being built, and the job
  logic run_q;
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

  for (genvar k = 0; k <= LANES; k++) begin : g_lane
    logic [TOK_W-1:0] tok;
    logic [KVH_W-1:0] head;
    logic [DTOK_W-1:0] dtok;
    logic ok;

    if (k == 0) begin : g_first
      assign tok  = tok_q;
      assign head = head_q;
      assign dtok = '0;
      assign ok   = 1'b1;
    end else begin : g_step
      logic wrap;

      assign wrap = (HEADS_W'(g_lane[k-1].head) + HEADS_W'(1) == heads_q);
      assign head = wrap ? '0 : g_lane[k-1].head + KVH_W'(1);
      assign tok  = g_lane[k-1].tok + TOK_W'(wrap);
      assign dtok = g_lane[k-1].dtok + DTOK_W'(wrap);

      // Keep a lane while rows remain and its token stays in the first row's position page
      assign ok = g_lane[k-1].ok && (tok < chunk_q) &&
          ((OFF_W'(qa_q[ROW_W-1:0]) + OFF_W'(dtok)) < OFF_W'(TOKENS_PER_PAGE));
    end

    assign lane_tok[k]  = tok;
    assign lane_head[k] = head;
    assign lane_dtok[k] = dtok;
    if (k < LANES) begin : g_keep
      assign lane_ok[k] = ok;
    end
  end

  // The lane past the last one only gives the start of the next pass
  logic unused_last_ok;
  assign unused_last_ok = g_lane[LANES].ok;

  // Stage the lane walk, so the pass is built from registers one cycle later
  logic walk_q;
  logic [LANES:0][TOK_W-1:0] walk_tok_q;
  logic [LANES:0][KVH_W-1:0] walk_head_q;
  logic [LANES:0][DTOK_W-1:0] walk_dtok_q;
  logic [LANES-1:0] walk_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
    end else begin
      walk_q <= run_q && !load_i && !next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    walk_tok_q  <= lane_tok;
    walk_head_q <= lane_head;
    walk_dtok_q <= lane_dtok;
    walk_ok_q   <= lane_ok;
  end

  // Count the pass's rows and pick the first row of the next pass
  logic [LANE_ROWS_W-1:0] rows;
  logic [TOK_W-1:0] next_tok;
  logic [KVH_W-1:0] next_head;
  logic [DTOK_W-1:0] next_dtok;
  logic [DTOK_W-1:0] last_dtok;

  always_comb begin
    rows = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      rows = rows + LANE_ROWS_W'(walk_ok_q[k]);
    end
  end

  always_comb begin
    next_tok  = walk_tok_q[LANES];
    next_head = walk_head_q[LANES];
    next_dtok = walk_dtok_q[LANES];
    last_dtok = walk_dtok_q[LANES-1];
    for (int unsigned k = 1; k < LANES; k++) begin
      if (!walk_ok_q[k] && walk_ok_q[k-1]) begin
        next_tok  = walk_tok_q[k];
        next_head = walk_head_q[k];
        next_dtok = walk_dtok_q[k];
        last_dtok = walk_dtok_q[k-1];
      end
    end
  end

  // Register the pass and the start of the one after it
  logic pass_valid_q;
  pass_t pass_q;
  logic [TOK_W-1:0] next_tok_q;
  logic [KVH_W-1:0] next_head_q;
  logic [DTOK_W-1:0] next_dtok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= walk_q && run_q && !load_i && !next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pass_q.num <= num_q;
    pass_q.last <= (next_tok >= chunk_q);
    pass_q.page_first <= (num_q == '0) || ((head_q == '0) && (qa_q[ROW_W-1:0] == '0));
    pass_q.row0 <= row0_q;
    pass_q.rows <= rows;
    pass_q.tok0 <= tok_q[CHUNK_LEN_W-1:0];
    pass_q.qa <= qa_q;
    pass_q.qb <= qa_q + POS_W'(last_dtok);
    pass_q.dtok <= '0;
    pass_q.head <= '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      pass_q.dtok[k] <= walk_ok_q[k] ? walk_dtok_q[k][LANE_DTOK_W-1:0] : '0;
      pass_q.head[k] <= walk_ok_q[k] ? walk_head_q[k] : '0;
    end
    next_tok_q  <= next_tok;
    next_head_q <= next_head;
    next_dtok_q <= next_dtok;
  end

  assign busy_o  = run_q;
  assign valid_o = pass_valid_q && run_q;
  assign pass_o  = pass_q;

  // Load a job or step to the pass after the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      num_q <= '0;
      tok_q <= '0;
      head_q <= '0;
      row0_q <= '0;
      qa_q <= '0;
      chunk_q <= TOK_W'(1);
      heads_q <= HEADS_W'(1);
    end else if (load_i) begin
      run_q <= 1'b1;
      num_q <= '0;
      tok_q <= '0;
      head_q <= '0;
      row0_q <= '0;
      qa_q <= pos_i;
      chunk_q <= (chunk_i == '0) ? TOK_W'(1) : TOK_W'(chunk_i);
      heads_q <= (heads_i == '0) ? HEADS_W'(1) : heads_i;
    end else if (next_i && valid_o) begin
      run_q <= !pass_q.last;
      num_q <= num_q + PASS_W'(1);
      tok_q <= next_tok_q;
      head_q <= next_head_q;
      row0_q <= row0_q + QROW_W'(pass_q.rows);
      qa_q <= qa_q + POS_W'(next_dtok_q);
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
      run_q |-> (HEADS_W'(head_q) < heads_q));
  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !next_i && !load_i |=> valid_o && $stable(pass_o));
`endif

endmodule
