// Pass and segment sequence of a block-table job

module arn_bt_pass #(
    parameter int unsigned LANES = arn_pkg::PASS_HEADS
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Job at the head of the work queue
    input  logic                                         req_valid_i,
    input  logic                                         req_job_i,
    input  arn_pkg::job_t                                job_i,
    input  logic              [   arn_pkg::STATUS_W-1:0] remap_status_i,
    // Part of the job for the lookup side
    output logic                                         sub_valid_o,
    output arn_pkg::bt_job_t                             sub_o,
    output logic                                         sub_first_o,
    output logic                                         sub_final_o,
    output logic                                         sub_check_o,
    output logic                                         sub_seg_o,
    output logic                                         sub_look_o,
    output logic                                         sub_span_o,
    output logic              [      arn_pkg::POS_W-1:0] sub_lo_pos_o,
    output arn_pkg::pass_id_t                            sub_pass_o,
    output logic              [    arn_pkg::LPAGE_W-1:0] sub_first_new_o,
    output logic              [ arn_pkg::SEG_ROWS_W-1:0] sub_rows_o,
    output logic              [arn_pkg::CHUNK_LEN_W-1:0] sub_tok_o,
    output logic                                         sub_app_last_o,
    input  logic                                         sub_take_i
);

  import arn_pkg::*;

  // A job of more than one token runs as a table check, segments and passes
  logic chunky;
  logic is_local;
  logic [POS_W-1:0] end_pos;

  assign chunky   = req_job_i && (job_i.chunk > CHUNK_LEN_W'(1));
  assign is_local = (job_i.snap.kind == KIND_LOCAL);
  assign end_pos  = job_i.pos + POS_W'(job_i.chunk) - POS_W'(1);

  // The whole of a one-token job
  bt_job_t base;
  logic base_sink;

  assign base.slot = job_i.slot;
  assign base.seq = job_i.seq;
  assign base.layer = job_i.layer;
  assign base.kv_head = job_i.kv_head;
  assign base.pos = job_i.pos;
  assign base.last = LPAGE_W'(job_i.pos >> 5);
  assign base.two_pass = (job_i.num_heads > HEADS_W'(PASS_HEADS));
  assign base.fmt = job_i.snap.fmt;
  assign base_sink = (job_i.pos < POS_W'(job_i.snap.sinks));
  assign base.local_job = is_local;
  assign base.sink = base_sink;
  assign base.sinks = job_i.snap.sinks;
  assign base.window = job_i.snap.window;
  assign base.spare_valid = job_i.adm.spare_valid;
  assign base.spare = job_i.adm.spare;
  assign base.remap_status = remap_status_i;

  // A local token opens a page at a page start, and its first window token at S opens a ring page
  always_comb begin
    base.append = (job_i.pos[4:0] == '0);
    base.tail_valid = (job_i.adm.count != '0);
    base.tail = job_i.adm.pages[0];
    if (is_local) begin
      base.append = (job_i.pos[4:0] == '0) ||
          (!base_sink && (job_i.pos == POS_W'(job_i.snap.sinks)));
      base.tail_valid = base_sink ? (job_i.adm.count != '0) : 1'b1;
      base.tail = base_sink ? job_i.adm.pages[0] : '0;
    end
  end

  // A token of a shared sequence that goes into a partly filled page may have to copy it first
  assign base.cow = job_i.shared && !base.append;

  logic busy_q;
  logic first_q;
  logic check_done_q;
  logic seg_done_q;
  logic seg_started_q;
  logic seg_first_q;
  logic [POS_W-1:0] seg_pos_q;
  logic [ADM_CNT_W-1:0] adm_idx_q;
  logic load;

  assign load = req_valid_i && chunky && !busy_q;

  // Rows of the job, pass by pass
  logic  gen_busy;
  logic  gen_valid;
  pass_t pass;

  arn_pass_gen #(
      .LANES(LANES)
  ) u_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load),
      .pos_i  (job_i.pos),
      .chunk_i(job_i.chunk),
      .heads_i(job_i.num_heads),
      .next_i (sub_take_i && busy_q && sub_look_o),
      .busy_o (gen_busy),
      .valid_o(gen_valid),
      .pass_o (pass)
  );

  // Segment at the current position of the pass's page
  logic [POS_W-1:0] seg_pos;
  logic [POS_W-1:0] seg_end;
  logic seg_closes;
  logic seg_append;
  logic seg_sink;
  logic seg_cow;
  logic seg_tail_valid;
  logic [PAGE_ID_W-1:0] seg_tail;
  logic seg_takes_adm;
  logic seg_spare_valid;
  logic [PAGE_ID_W-1:0] seg_spare;
  logic [SEG_ROWS_W-1:0] seg_rows;
  logic [CHUNK_LEN_W-1:0] seg_tok;
  logic seg_last;

  assign seg_pos = seg_started_q ? seg_pos_q : pass.qa;

  arn_bt_seg u_seg (
      .local_i      (is_local),
      .sinks_i      (job_i.snap.sinks),
      .shared_i     (job_i.shared),
      .start_i      (job_i.pos),
      .end_i        (end_pos),
      .pos_i        (seg_pos),
      .first_i      (seg_first_q),
      .adm_i        (job_i.adm),
      .adm_idx_i    (adm_idx_q),
      .seg_end_o    (seg_end),
      .closes_o     (seg_closes),
      .append_o     (seg_append),
      .sink_o       (seg_sink),
      .cow_o        (seg_cow),
      .tail_valid_o (seg_tail_valid),
      .tail_o       (seg_tail),
      .takes_adm_o  (seg_takes_adm),
      .spare_valid_o(seg_spare_valid),
      .spare_o      (seg_spare),
      .rows_o       (seg_rows),
      .tok_o        (seg_tok),
      .last_o       (seg_last)
  );

  // Pick the next part: the check, the segments of a new page, then the pass
  logic want_check;
  logic want_seg;

  assign want_check = !check_done_q;

  // A local check covers the sinks up to the chunk's end and its ring pages from the first,
  // at most a ring's length of them, since later pages reuse the same slots
  logic [POS_W-1:0] sink_pos;
  logic [POS_W-1:0] ring_first;
  logic [POS_W+ROW_W:0] span_top;
  logic [POS_W-1:0] check_pos;

  assign sink_pos = POS_W'(job_i.snap.sinks);
  assign ring_first = (job_i.pos > sink_pos) ? job_i.pos : sink_pos;
  assign span_top = {
    (POS_W + 1)'(ring_first >> ROW_W) + (POS_W + 1)'(ring_length(
        job_i.snap.window
    )) - (POS_W + 1)'(1),
    ROW_W'(TOKENS_PER_PAGE - 1)
  };
  assign check_pos = (!is_local || (span_top >= (POS_W + ROW_W + 1)'(end_pos))) ? end_pos :
      POS_W'(span_top);
  assign want_seg = !want_check && pass.page_first && !seg_done_q;

  always_comb begin
    sub_o = base;
    sub_first_o = 1'b1;
    sub_final_o = 1'b1;
    sub_check_o = 1'b0;
    sub_seg_o = 1'b0;
    sub_look_o = 1'b0;
    sub_span_o = 1'b0;
    sub_lo_pos_o = job_i.pos;
    sub_pass_o = '0;
    sub_first_new_o = '0;
    sub_rows_o = SEG_ROWS_W'(1);
    sub_tok_o = '0;
    sub_app_last_o = 1'b1;
    if (chunky) begin
      sub_first_o = first_q;
      sub_final_o = 1'b0;
      sub_o.two_pass = 1'b0;
      sub_o.append = 1'b0;
      sub_o.cow = 1'b0;
      sub_o.spare_valid = 1'b0;
      sub_o.tail_valid = 1'b0;
      sub_o.tail = '0;
      sub_app_last_o = 1'b0;
      if (want_check) begin
        // Every entry that the chunk reads or maps, before any write
        sub_check_o = 1'b1;
        sub_span_o = is_local;
        sub_o.pos = check_pos;
        sub_o.last = LPAGE_W'(check_pos >> ROW_W);
        sub_o.sink = is_local && (check_pos < sink_pos);
        sub_lo_pos_o = job_i.pos;
        sub_first_new_o = LPAGE_W'((job_i.pos + POS_W'(TOKENS_PER_PAGE - 1)) >> ROW_W);
      end else if (want_seg) begin
        sub_seg_o = 1'b1;
        sub_o.pos = seg_pos;
        sub_o.last = LPAGE_W'(seg_pos >> ROW_W);
        sub_o.append = seg_append;
        sub_o.sink = seg_sink;
        sub_o.cow = seg_cow;
        sub_o.tail_valid = seg_tail_valid;
        sub_o.tail = seg_tail;
        sub_o.spare_valid = seg_spare_valid;
        sub_o.spare = seg_spare;
        sub_lo_pos_o = seg_pos;
        sub_rows_o = seg_rows;
        sub_tok_o = seg_tok;
        sub_app_last_o = seg_last;
      end else begin
        sub_look_o = 1'b1;
        sub_final_o = pass.last;
        sub_o.pos = pass.qb;
        sub_o.last = LPAGE_W'(pass.qb >> ROW_W);
        sub_o.sink = is_local && (pass.qb < POS_W'(job_i.snap.sinks));
        sub_lo_pos_o = pass.qa;
        sub_pass_o.num = pass.num;
        sub_pass_o.last = pass.last;
      end
    end
  end

  assign sub_valid_o = req_valid_i && (!chunky || (busy_q && gen_valid));

  // Step through the parts as the lookup side takes them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      first_q <= 1'b1;
      check_done_q <= 1'b0;
      seg_done_q <= 1'b0;
      seg_started_q <= 1'b0;
      seg_first_q <= 1'b1;
      seg_pos_q <= '0;
      adm_idx_q <= '0;
    end else if (load) begin
      busy_q <= 1'b1;
      first_q <= 1'b1;
      check_done_q <= 1'b0;
      seg_done_q <= 1'b0;
      seg_started_q <= 1'b0;
      seg_first_q <= 1'b1;
      adm_idx_q <= '0;
    end else if (sub_take_i && busy_q) begin
      first_q <= 1'b0;
      if (want_check) begin
        check_done_q <= 1'b1;
      end else if (want_seg) begin
        seg_first_q <= 1'b0;
        if (seg_takes_adm) adm_idx_q <= adm_idx_q + ADM_CNT_W'(1);
        if (seg_closes) begin
          seg_done_q <= 1'b1;
          seg_started_q <= 1'b0;
        end else begin
          seg_started_q <= 1'b1;
          seg_pos_q <= seg_end + POS_W'(1);
        end
      end else begin
        seg_done_q <= 1'b0;
        if (pass.last) busy_q <= 1'b0;
      end
    end
  end

  // Unused fields
  logic unused;
  assign unused = ^{job_i, pass.row0, pass.rows, pass.tok0, pass.dtok, pass.head};

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sub_take_i |-> sub_valid_o);
  a_head_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> req_valid_i && req_job_i && $stable(
      job_i.pos
  ) && $stable(
      job_i.chunk
  ));
  a_gen_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> gen_busy);
  a_gen_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !gen_valid |-> ##[1:2] (gen_valid || !busy_q));
  a_seg_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sub_valid_o && sub_seg_o |-> (seg_end[POS_W-1:ROW_W] == seg_pos[POS_W-1:ROW_W]) &&
      (seg_end >= seg_pos) && (seg_end <= end_pos));
  a_seg_before_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sub_valid_o && sub_look_o && pass.page_first |-> seg_done_q);
  a_adm_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sub_take_i && sub_seg_o && seg_takes_adm |-> adm_idx_q < ADM_CNT_W'(ADM_NEW_MAX));
`endif

endmodule
