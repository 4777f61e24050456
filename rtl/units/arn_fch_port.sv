// KV read manager with landing buffer

module arn_fch_port #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type kv_rd_req_t = arn_pkg::kv_rd_req_t,
    parameter type kv_rd_rsp_t = arn_pkg::kv_rd_rsp_t,
    parameter int unsigned REF_W = 5,
    parameter int unsigned BURST_DEPTH = 16,
    parameter int unsigned PARK = 2,
    localparam int unsigned GATES = CFG.JOB_SLOTS,
    localparam int unsigned STG_ADDR_W = arn_pkg::STG_ADDR_W
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Bursts for this port
    input  logic                                          burst_valid_i,
    output logic                                          burst_ready_o,
    input  logic                [    arn_pkg::ADDR_W-1:0] burst_addr_i,
    input  logic                [                    1:0] burst_words_i,
    input  logic                [         STG_ADDR_W-1:0] burst_word_addr_i,
    input  logic                [              REF_W-1:0] burst_ref_i,
    input  logic                [ arn_pkg::PAGE_ID_W-1:0] burst_page_i,
    input  logic                [     arn_pkg::ROW_W-1:0] burst_gate_lo_i,
    input  logic                [     arn_pkg::ROW_W-1:0] burst_gate_hi_i,
    input  logic                [     arn_pkg::ROW_W-1:0] burst_live_lo_i,
    input  logic                [     arn_pkg::ROW_W-1:0] burst_live_hi_i,
    // Copy-source read, issued ahead of queued and parked bursts
    input  logic                                          copy_rd_valid_i,
    output logic                                          copy_rd_ready_o,
    input  logic                [    arn_pkg::ADDR_W-1:0] copy_rd_addr_i,
    input  logic                [                    1:0] copy_rd_words_i,
    input  logic                [ arn_pkg::PAGE_ID_W-1:0] copy_rd_page_i,
    input  logic                [                    3:0] copy_rd_chunk_i,
    // Rows with writes in flight
    input  arn_pkg::gate_t      [              GATES-1:0] gate_i,
    // Read manager
    output kv_rd_req_t                                    rd_req_o,
    input  kv_rd_rsp_t                                    rd_rsp_i,
    // Whole words for the store
    output logic                                          word_valid_o,
    output logic                [         STG_ADDR_W-1:0] word_addr_o,
    output logic                [arn_pkg::STG_WORD_W-1:0] word_data_o,
    output logic                [              REF_W-1:0] word_ref_o,
    // Read errors by slot
    output logic                                          err_valid_o,
    output logic                [     arn_pkg::STG_W-1:0] err_stg_o,
    // Beats of copy bursts, passed on as they arrive
    output logic                                          copy_valid_o,
    output arn_pkg::copy_beat_t                           copy_beat_o
);

  import arn_pkg::*;

  localparam int unsigned TAGS = CFG.KV_OUTSTANDING;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned PARK_IDX_W = (PARK > 1) ? $clog2(PARK) : 1;
  localparam int unsigned BEAT_BITS = KV_DATA_W;
  localparam logic [2:0] AR_SIZE_64B = 3'd6;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [1:0] words;
    logic [STG_ADDR_W-1:0] word_addr;
    logic [REF_W-1:0] ref_id;
    logic [PAGE_ID_W-1:0] page;
    logic [ROW_W-1:0] gate_lo;
    logic [ROW_W-1:0] gate_hi;
    logic [ROW_W-1:0] live_lo;
    logic [ROW_W-1:0] live_hi;
    logic copy;
    logic [3:0] chunk;
  } burst_t;

  // Report whether a write in flight touches a row range of a page
  function automatic logic gate_hit(input gate_t [GATES-1:0] gate, input logic [PAGE_ID_W-1:0] page,
                                    input logic [ROW_W-1:0] row_lo, input logic [ROW_W-1:0] row_hi);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < GATES; k++) begin
      if (gate[k].valid && (gate[k].page == page) && (gate[k].row >= row_lo) &&
          (gate[k].lo <= row_hi)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Leave reset with ready low for one cycle
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Register the gate table
  gate_t [GATES-1:0] gate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gate_q <= '0;
    else gate_q <= gate_i;
  end

  // Queue incoming bursts
  localparam int unsigned FIFO_CNT_W = $clog2(BURST_DEPTH + 1);

  burst_t burst_in;
  burst_t fifo_head;
  logic   fifo_valid;
  logic   fifo_pop;
  logic   fifo_ready;
  logic   fifo_push;
  logic   [FIFO_CNT_W-1:0] fifo_count;
  logic   in_room;
  logic   cand_back;
  logic   cand_valid_q;
  burst_t cand_q;

  always_comb begin
    burst_in.addr = burst_addr_i;
    burst_in.words = burst_words_i;
    burst_in.word_addr = burst_word_addr_i;
    burst_in.ref_id = burst_ref_i;
    burst_in.page = burst_page_i;
    burst_in.gate_lo = burst_gate_lo_i;
    burst_in.gate_hi = burst_gate_hi_i;
    burst_in.live_lo = burst_live_lo_i;
    burst_in.live_hi = burst_live_hi_i;
    burst_in.copy = 1'b0;
    burst_in.chunk = '0;
  end

  arn_fifo #(
      .T    (burst_t),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (cand_back ? cand_q : burst_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

  // Keep one entry free for a gated candidate that goes back to the tail
  assign in_room = live_q && (32'(fifo_count) < BURST_DEPTH - 1);
  assign burst_ready_o = in_room;
  assign fifo_push = (burst_valid_i && in_room) || cand_back;

  // Hold a copy-source read apart from the queue. Page bursts of a copy's new page wait on the
  // gate until the copy has finished, so the copy's own reads must be able to pass them.
  logic cp_valid_q;
  burst_t cp_q;
  logic cp_gated;
  logic cp_issue;

  assign copy_rd_ready_o = live_q && !cp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cp_valid_q <= 1'b0;
    else if (copy_rd_valid_i && copy_rd_ready_o) cp_valid_q <= 1'b1;
    else if (cp_issue) cp_valid_q <= 1'b0;
  end

  // Gate the whole page, because the request carries no format
  always_ff @(posedge clk_i) begin
    if (copy_rd_valid_i && copy_rd_ready_o) begin
      cp_q <= '0;
      cp_q.addr <= copy_rd_addr_i;
      cp_q.words <= copy_rd_words_i;
      cp_q.page <= copy_rd_page_i;
      cp_q.gate_lo <= '0;
      cp_q.gate_hi <= '1;
      cp_q.live_lo <= '0;
      cp_q.live_hi <= '1;
      cp_q.copy <= 1'b1;
      cp_q.chunk <= copy_rd_chunk_i;
    end
  end

  // Candidate burst and parked bursts that wait on the gate
  logic [PARK-1:0] park_valid_q;
  burst_t park_q[PARK];
  logic cand_gated;
  logic [PARK-1:0] park_gated;

  assign cand_gated = gate_hit(gate_q, cand_q.page, cand_q.gate_lo, cand_q.gate_hi);
  assign cp_gated = gate_hit(gate_q, cp_q.page, cp_q.gate_lo, cp_q.gate_hi);
  for (genvar p = 0; p < PARK; p++) begin : g_park_gate
    assign park_gated[p] = gate_hit(gate_q, park_q[p].page, park_q[p].gate_lo, park_q[p].gate_hi);
  end

  // Choose the next burst, parked ones first
  logic ar_valid_q;
  logic tag_avail;
  logic [TAG_W-1:0] tag_next;
  logic issue_room;
  logic park_pick_valid;
  logic [PARK_IDX_W-1:0] park_pick;
  logic park_free_valid;
  logic [PARK_IDX_W-1:0] park_free;
  logic park_issue;
  logic cand_issue;
  logic cand_park;
  logic issue;
  burst_t issue_burst;

  always_comb begin
    park_pick_valid = 1'b0;
    park_pick = '0;
    park_free_valid = 1'b0;
    park_free = '0;
    for (int p = PARK - 1; p >= 0; p--) begin
      if (park_valid_q[p] && !park_gated[p]) begin
        park_pick_valid = 1'b1;
        park_pick = PARK_IDX_W'(p);
      end
      if (!park_valid_q[p]) begin
        park_free_valid = 1'b1;
        park_free = PARK_IDX_W'(p);
      end
    end
  end

  assign issue_room = (!ar_valid_q || rd_rsp_i.ar_ready) && tag_avail;
  assign cp_issue = issue_room && cp_valid_q && !cp_gated;
  assign park_issue = issue_room && !cp_issue && park_pick_valid;
  assign cand_issue = issue_room && !cp_issue && !park_pick_valid && cand_valid_q && !cand_gated;
  assign cand_park = cand_valid_q && cand_gated && park_free_valid;
  assign issue = cp_issue || park_issue || cand_issue;
  assign issue_burst = cp_issue ? cp_q : (park_issue ? park_q[park_pick] : cand_q);

  // Send a gated candidate to the tail when every park is taken, so that bursts behind it go on.
  // A copy's new page stays gated until the copy's reads land, which can take long.
  assign cand_back = cand_valid_q && cand_gated && !park_free_valid && fifo_valid &&
      !(burst_valid_i && in_room);
  assign fifo_pop = fifo_valid && (!cand_valid_q || cand_issue || cand_park || cand_back);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      park_valid_q <= '0;
    end else begin
      if (!cand_valid_q || cand_issue || cand_park || cand_back) cand_valid_q <= fifo_valid;
      if (park_issue) park_valid_q[park_pick] <= 1'b0;
      if (cand_park) park_valid_q[park_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) cand_q <= fifo_head;
    if (cand_park) park_q[park_free] <= cand_q;
  end

  // Burst tags
  logic tag_give;
  logic [TAG_W-1:0] tag_give_id;

  arn_fch_freelist #(
      .N(TAGS)
  ) u_tags (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (tag_avail),
      .id_o     (tag_next),
      .take_i   (issue),
      .give_i   (tag_give),
      .give_id_i(tag_give_id),
      .count_o  ()
  );

  // Address channel
  kv_ax_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (rd_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q.id <= KV_ID_W'(tag_next);
      ar_q.addr <= issue_burst.addr;
      ar_q.len <= {4'd0, issue_burst.words, 2'b11};
      ar_q.size <= AR_SIZE_64B;
      ar_q.burst <= BURST_INCR;
    end
  end

  always_comb begin
    rd_req_o = '0;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.ar = ar_q;
    rd_req_o.r_ready = live_q;
  end

  // Burst context by tag
  logic [STG_ADDR_W-1:0] ctx_word_addr_q[TAGS];
  logic [BEAT_W-1:0] ctx_last_q[TAGS];
  logic [REF_W-1:0] ctx_ref_q[TAGS];
  logic [3:0] ctx_chunk_q[TAGS];
  logic [TAGS-1:0] ctx_copy_q;
  logic [BEAT_W-1:0] beat_q[TAGS];

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ctx_word_addr_q[tag_next] <= issue_burst.word_addr;
      ctx_last_q[tag_next] <= {issue_burst.words, 2'b11};
      ctx_ref_q[tag_next] <= issue_burst.ref_id;
      ctx_chunk_q[tag_next] <= issue_burst.chunk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctx_copy_q <= '0;
    else if (issue) ctx_copy_q[tag_next] <= issue_burst.copy;
  end

  // Register read data
  logic  r_valid_q;
  kv_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_valid_q <= 1'b0;
    else r_valid_q <= rd_rsp_i.r_valid && live_q;
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_i.r_valid) r_q <= rd_rsp_i.r;
  end

  // Collect beats into the tag's partial word
  logic [TAG_W-1:0] r_tag;
  logic [BEAT_W-1:0] r_beat;
  logic r_last;

  logic r_copy;

  assign r_tag = TAG_W'(r_q.id);
  assign r_beat = beat_q[r_tag];
  assign r_last = (r_beat == ctx_last_q[r_tag]);
  assign r_copy = ctx_copy_q[r_tag];
  assign tag_give = r_valid_q && r_last;
  assign tag_give_id = r_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < TAGS; t++) beat_q[t] <= '0;
    end else begin
      if (issue) beat_q[tag_next] <= '0;
      if (r_valid_q) beat_q[r_tag] <= r_last ? '0 : r_beat + 1'b1;
    end
  end

  // Partial words live in one RAM per beat position, read as each beat arrives
  localparam int unsigned PARTS = 3;

  logic [BEAT_BITS-1:0] part_rdata[PARTS];
  logic [BEAT_BITS-1:0] part[PARTS];
  logic prev_valid_q;
  logic [TAG_W-1:0] prev_tag_q;
  logic [1:0] prev_pos_q;
  logic [BEAT_BITS-1:0] prev_data_q;

  for (genvar k = 0; k < PARTS; k++) begin : g_part
    arn_ram_1r1w #(
        .WORDS(TAGS),
        .WIDTH(BEAT_BITS)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (r_valid_q && !r_copy && (r_beat[1:0] == 2'(k))),
        .waddr_i(r_tag),
        .wdata_i(r_q.data),
        .re_i   (rd_rsp_i.r_valid),
        .raddr_i(TAG_W'(rd_rsp_i.r.id)),
        .rdata_o(part_rdata[k])
    );

    // Forward the beat written in the same cycle as this read
    assign part[k] = (prev_valid_q && (prev_tag_q == r_tag) && (prev_pos_q == 2'(k))) ?
        prev_data_q : part_rdata[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prev_valid_q <= 1'b0;
    else prev_valid_q <= r_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      prev_tag_q  <= r_tag;
      prev_pos_q  <= r_beat[1:0];
      prev_data_q <= r_q.data;
    end
  end

  // Complete a word on its fourth beat
  assign word_valid_o = r_valid_q && !r_copy && (r_beat[1:0] == 2'd3);
  assign word_addr_o  = ctx_word_addr_q[r_tag] + STG_ADDR_W'(r_beat[3:2]);
  assign word_data_o  = {r_q.data, part[2], part[1], part[0]};
  assign word_ref_o   = ctx_ref_q[r_tag];

  // Flag the slot of an errored beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_valid_o <= 1'b0;
    else err_valid_o <= r_valid_q && !r_copy && (r_q.resp != RESP_OKAY);
  end

  // Pass copy beats on with their chunk, flagging errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) copy_valid_o <= 1'b0;
    else copy_valid_o <= r_valid_q && r_copy;
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      copy_beat_o.data  <= r_q.data;
      copy_beat_o.last  <= r_last;
      copy_beat_o.err   <= (r_q.resp != RESP_OKAY);
      copy_beat_o.chunk <= ctx_chunk_q[r_tag];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) err_stg_o <= ctx_word_addr_q[r_tag][STG_ADDR_W-1:4];
  end

  // The formatter splits call arguments inside properties onto lines of their own, so the checks
  // below are laid out by hand
  // verilog_format: off
`ifndef SYNTHESIS
  logic [TAGS-1:0] tag_busy_q;
  logic [PAGE_ID_W-1:0] ar_page_q;
  logic [ROW_W-1:0] ar_live_lo_q;
  logic [ROW_W-1:0] ar_live_hi_q;
  logic ar_copy_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_copy_q <= issue_burst.copy;
      ar_page_q <= issue_burst.page;
      ar_live_lo_q <= issue_burst.live_lo;
      ar_live_hi_q <= issue_burst.live_hi;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      if (issue) tag_busy_q[tag_next] <= 1'b1;
      if (tag_give) tag_busy_q[tag_give_id] <= 1'b0;
    end
  end

  // Track every ARID from its AR handshake to its last R beat
  logic [(1 << KV_ID_W)-1:0] id_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_out_q <= '0;
    end else begin
      if (rd_req_o.ar_valid && rd_rsp_i.ar_ready) id_out_q[rd_req_o.ar.id] <= 1'b1;
      if (rd_rsp_i.r_valid && rd_req_o.r_ready && rd_rsp_i.r.last) id_out_q[rd_rsp_i.r.id] <= 1'b0;
    end
  end

  // A second burst of an outstanding ARID would wait behind the first and overwrite its context
  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_o.ar_valid && rd_rsp_i.ar_ready |-> !id_out_q[rd_req_o.ar.id]);
  a_r_id_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_i.r_valid && rd_req_o.r_ready |-> id_out_q[rd_rsp_i.r.id]);

  a_rready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_i.r_valid |-> rd_req_o.r_ready);
  a_r_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q |-> (r_q.id < KV_ID_W'(TAGS)) && tag_busy_q[r_tag]);
  a_r_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> (r_q.last == r_last));
  // A sharer's append in place can enter the gate of a copy source after the copy read was
  // issued. The copy uses only rows below that append, so only page bursts are checked.
  a_no_gated_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_o.ar_valid && rd_rsp_i.ar_ready && !ar_copy_q |->
      !gate_hit(gate_i, ar_page_q, ar_live_lo_q, ar_live_hi_q));
  a_issue_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> !gate_hit(gate_q, issue_burst.page, issue_burst.gate_lo, issue_burst.gate_hi));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_o.ar_valid && !rd_rsp_i.ar_ready |=> rd_req_o.ar_valid && $stable(rd_req_o.ar));
  a_back_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_back |-> fifo_ready && !cand_issue);
  a_copy_whole_page_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cp_valid_q |-> cp_q.copy && cp_q.gate_lo == '0 && cp_q.gate_hi == '1);
  a_burst_in_kilobyte :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i |-> (3'(burst_word_addr_i[1:0]) + 3'(burst_words_i)) <= 3'd3);
  a_burst_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i |-> (burst_addr_i[7:0] == '0) &&
      ((3'(burst_addr_i[9:8]) + 3'(burst_words_i)) <= 3'd3));
`endif
// verilog_format: on

endmodule
