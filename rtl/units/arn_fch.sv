// KV read managers and staging buffer

module arn_fch #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type kv_rd_req_t = arn_pkg::kv_rd_req_t,
    parameter type kv_rd_rsp_t = arn_pkg::kv_rd_rsp_t,
    localparam int unsigned GATES = CFG.JOB_SLOTS
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  arn_pkg::glb_cfg_t                             glb_cfg_i,
    // Page list from bt
    input  logic                                          ref_valid_i,
    output logic                                          ref_ready_o,
    input  arn_pkg::page_ref_t                            ref_i,
    // Read gate from app
    input  arn_pkg::gate_t      [              GATES-1:0] gate_i,
    // Read managers
    output kv_rd_req_t                                    kv0_rd_req_o,
    input  kv_rd_rsp_t                                    kv0_rd_rsp_i,
    output kv_rd_req_t                                    kv1_rd_req_o,
    input  kv_rd_rsp_t                                    kv1_rd_rsp_i,
    // Retirement of landed references
    output logic                                          hz_ret_valid_o,
    input  logic                                          hz_ret_ready_i,
    output arn_pkg::hz_page_t                             hz_ret_o,
    // Copy-source reads for app, K chunks on kv0 and V chunks on kv1
    input  logic                [                    1:0] copy_rd_valid_i,
    output logic                [                    1:0] copy_rd_ready_o,
    input  arn_pkg::copy_rd_t   [                    1:0] copy_rd_i,
    output logic                [                    1:0] copy_beat_valid_o,
    output arn_pkg::copy_beat_t [                    1:0] copy_beat_o,
    // Ready slots in job order
    output logic                                          slot_valid_o,
    input  logic                                          slot_ready_i,
    output arn_pkg::slot_t                                slot_o,
    // K store read for qk
    input  logic                                          k_rd_en_i,
    input  logic                [arn_pkg::STG_ADDR_W-1:0] k_rd_addr_i,
    output logic                [arn_pkg::STG_WORD_W-1:0] k_rd_data_o,
    output logic                                          k_rd_hold_o,
    // V store read for pv
    input  logic                                          v_rd_en_i,
    input  logic                [arn_pkg::STG_ADDR_W-1:0] v_rd_addr_i,
    output logic                [arn_pkg::STG_WORD_W-1:0] v_rd_data_o,
    output logic                                          v_rd_hold_o,
    // Slot release after its V rows are read
    input  logic                                          slot_free_valid_i,
    input  logic                [     arn_pkg::STG_W-1:0] slot_free_i
);

  import arn_pkg::*;

  localparam int unsigned SLOTS = CFG.STAGING_SLOTS;
  localparam int unsigned STORE_WORDS = SLOTS * STG_WORDS_PER_SLOT;
  localparam int unsigned REFS = SLOTS;
  localparam int unsigned REF_W = $clog2(REFS);
  localparam int unsigned END_DEPTH = 16;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SLOT_CNT_W = 6;
  localparam int unsigned REF_CNT_W = 7;
  localparam int unsigned HZ_DEPTH = 4;
  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned PAGE_16K_SHIFT = 14;
  localparam int unsigned PAGE_8K_SHIFT = 13;
  localparam int unsigned CHUNK_SHIFT = 10;
  localparam int unsigned BF16_ROW_BYTES = 256;
  localparam int unsigned FP8_ROW_BYTES = 128;
  localparam int unsigned HALF_ROWS = 16;

  // Sink inputs this unit does not use
  logic unused;
  assign unused = ^{glb_cfg_i.enable, glb_cfg_i.bt_table_log2,
                    glb_cfg_i.num_layers, glb_cfg_i.local_size, glb_cfg_i.global_size};

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Slot job from the page reference stage to the burst generator
  typedef struct packed {
    logic [STG_W-1:0] stg;
    logic [REF_W-1:0] ref_id;
    logic [PAGE_ID_W-1:0] page;
    logic [ADDR_W-1:0] page_addr;
    kv_fmt_e fmt;
    logic half;
    logic [3:0] word_lo;
    logic [3:0] word_hi;
    logic [ROW_W-1:0] row_lo;
    logic [ROW_W-1:0] row_hi;
  } slot_job_t;

  // Words of a slot half, rows and words relative to the slot
  typedef struct packed {
    logic [3:0] word_lo;
    logic [3:0] word_hi;
    logic [ROW_W-1:0] row_lo;
    logic [ROW_W-1:0] row_hi;
    logic [4:0] words;
  } slot_span_t;

  function automatic slot_span_t span_of(input kv_fmt_e fmt, input logic [ROW_W-1:0] row_lo,
                                         input logic [ROW_W-1:0] row_hi, input logic half);
    slot_span_t span;
    logic [ROW_W-1:0] lo;
    logic [ROW_W-1:0] hi;
    if (fmt == FMT_BF16) begin
      lo = (row_lo > {half, 4'd0}) ? row_lo : {half, 4'd0};
      hi = (row_hi < {half, 4'hf}) ? row_hi : {half, 4'hf};
      span.row_lo = lo - {half, 4'd0};
      span.row_hi = hi - {half, 4'd0};
      span.word_lo = span.row_lo[3:0];
      span.word_hi = span.row_hi[3:0];
    end else begin
      span.word_lo = row_lo[4:1];
      span.word_hi = row_hi[4:1];
      span.row_lo  = row_lo;
      span.row_hi  = row_hi;
    end
    span.words = 5'(span.word_hi) - 5'(span.word_lo) + 5'd1;
    return span;
  endfunction

  // Page reference stage
  logic ref_valid_q;
  page_ref_t ref_q;
  logic [ADDR_W-1:0] ref_addr;
  logic ref_half_q;
  logic ref_half_last_q;
  logic ref_first_q;
  logic [REF_W-1:0] ref_id_q;
  logic ref_take;

  assign ref_ready_o = live_q && !ref_valid_q;
  assign ref_take = ref_valid_i && ref_ready_o;

  // Free slots, free reference IDs and the end marker queue
  logic slot_avail;
  logic [STG_W-1:0] slot_next;
  logic refid_avail;
  logic [REF_W-1:0] refid_next;
  logic end_ready;
  logic job_ready;
  logic alloc;
  logic emit_end;
  logic ref_done;
  logic [REF_W-1:0] alloc_ref_id;
  slot_span_t span;
  logic [REF_CNT_W-1:0] ref_words;
  slot_t slot_in;
  slot_job_t job_in;

  assign span = span_of(ref_q.fmt, ref_q.row_lo, ref_q.row_hi, ref_half_q);

  // Count both stores' words of the whole reference, 17 + hi - lo when it spans both halves
  always_comb begin
    if (ref_q.fmt == FMT_BF16 && ref_q.row_lo[4] != ref_q.row_hi[4]) begin
      ref_words = REF_CNT_W'({6'd17 + 6'(ref_q.row_hi[3:0]) - 6'(ref_q.row_lo[3:0]), 1'b0});
    end else begin
      ref_words = REF_CNT_W'({span.words, 1'b0});
    end
  end

  assign alloc = ref_valid_q && !ref_q.end_mark && slot_avail && job_ready &&
      (!ref_first_q || refid_avail);
  assign emit_end = ref_valid_q && ref_q.end_mark && end_ready;
  assign ref_done = emit_end || (alloc && (ref_half_q == ref_half_last_q));
  assign alloc_ref_id = ref_first_q ? refid_next : ref_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
      ref_half_q <= 1'b0;
      ref_half_last_q <= 1'b0;
      ref_first_q <= 1'b0;
      ref_id_q <= '0;
    end else if (ref_take) begin
      ref_valid_q <= 1'b1;
      ref_half_q <= (ref_i.fmt == FMT_BF16) ? ref_i.row_lo[4] : 1'b0;
      ref_half_last_q <= (ref_i.fmt == FMT_BF16) ? ref_i.row_hi[4] : 1'b0;
      ref_first_q <= 1'b1;
    end else begin
      if (ref_done) ref_valid_q <= 1'b0;
      if (alloc) begin
        ref_half_q <= 1'b1;
        ref_first_q <= 1'b0;
        ref_id_q <= alloc_ref_id;
      end
    end
  end

  // Place the page in the KV region from registers only. The base and page size change only
  // while the engine is idle, so a copy of them is taken every cycle.
  logic [ADDR_W-1:0] kv_base_q;
  logic page_16k_q;

  always_ff @(posedge clk_i) begin
    kv_base_q  <= glb_cfg_i.kv_base;
    page_16k_q <= glb_cfg_i.page_16k;
    if (ref_take) ref_q <= ref_i;
  end

  assign ref_addr = kv_base_q + (ADDR_W'(ref_q.page) << (page_16k_q ? PAGE_16K_SHIFT : PAGE_8K_SHIFT));

  // Fill the slot record and the slot job
  always_comb begin
    slot_in = '0;
    slot_in.job = ref_q.job;
    slot_in.pass = ref_q.pass;
    slot_in.end_mark = ref_q.end_mark;
    slot_in.status = ref_q.status;
    slot_in.stg = slot_next;
    slot_in.fmt = ref_q.fmt;
    slot_in.tok_base = {ref_q.lpage, 5'd0} + ((ref_q.fmt == FMT_BF16 && ref_half_q) ?
                                               POS_W'(HALF_ROWS) : POS_W'(0));
    slot_in.word_lo = span.word_lo;
    slot_in.word_hi = span.word_hi;
    slot_in.row_lo = span.row_lo;
    slot_in.row_hi = span.row_hi;
  end

  always_comb begin
    job_in.stg = slot_next;
    job_in.ref_id = alloc_ref_id;
    job_in.page = ref_q.page;
    job_in.page_addr = ref_addr;
    job_in.fmt = ref_q.fmt;
    job_in.half = ref_half_q;
    job_in.word_lo = span.word_lo;
    job_in.word_hi = span.word_hi;
    job_in.row_lo = ref_q.row_lo;
    job_in.row_hi = ref_q.row_hi;
  end

  logic slot_give;

  arn_fch_freelist #(
      .N   (SLOTS),
      .ID_W(STG_W)
  ) u_slots (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (slot_avail),
      .id_o     (slot_next),
      .take_i   (alloc),
      .give_i   (slot_give),
      .give_id_i(slot_free_i),
      .count_o  ()
  );

  assign slot_give = slot_free_valid_i;

  logic refid_give;
  logic [REF_W-1:0] refid_give_id;

  arn_fch_freelist #(
      .N(REFS)
  ) u_ref_ids (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (refid_avail),
      .id_o     (refid_next),
      .take_i   (alloc && ref_first_q),
      .give_i   (refid_give),
      .give_id_i(refid_give_id),
      .count_o  ()
  );

  // Queue slot jobs for the burst generator
  logic gen_job_valid;
  logic gen_job_pop;
  slot_job_t gen_job_head;

  arn_fifo #(
      .T    (slot_job_t),
      .DEPTH(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc),
      .in_ready_o (job_ready),
      .in_data_i  (job_in),
      .out_valid_o(gen_job_valid),
      .out_ready_i(gen_job_pop),
      .out_data_o (gen_job_head),
      .count_o    ()
  );

  // Take copy-source reads for app, one at a time per port into a register. Each goes out on
  // its port ahead of page bursts, past any that wait on the gate, with the gate covering the
  // whole page because the request carries no format.
  logic [1:0] copy_valid_q;
  copy_rd_t [1:0] copy_q;
  logic [1:0][ADDR_W-1:0] copy_addr;
  logic [1:0] copy_port_ready;
  logic port0_ready;
  logic port1_ready;

  for (genvar p = 0; p < 2; p++) begin : g_copy
    logic copy_take;
    logic copy_go;

    assign copy_rd_ready_o[p] = live_q && !copy_valid_q[p];
    assign copy_take = copy_rd_valid_i[p] && copy_rd_ready_o[p];
    assign copy_go = copy_valid_q[p] && copy_port_ready[p];
    assign copy_addr[p] = kv_base_q +
        (ADDR_W'(copy_q[p].page) << (page_16k_q ? PAGE_16K_SHIFT : PAGE_8K_SHIFT)) +
        (ADDR_W'(copy_q[p].chunk) << CHUNK_SHIFT);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) copy_valid_q[p] <= 1'b0;
      else if (copy_take) copy_valid_q[p] <= 1'b1;
      else if (copy_go) copy_valid_q[p] <= 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (copy_take) copy_q[p] <= copy_rd_i[p];
    end
  end

  // Split each slot into bursts of one 1 KB block
  logic gen_valid_q;
  slot_job_t gen_q;
  logic [1:0] gen_block_q;
  logic [3:0] gen_word_first;
  logic [3:0] gen_word_last;
  logic gen_block_last;
  logic gen_emit;
  logic [OFFSET_W-1:0] k_offset;
  logic [OFFSET_W-1:0] v_offset;
  logic [ADDR_W-1:0] k_addr;
  logic [ADDR_W-1:0] v_addr;
  logic [ROW_W-1:0] gate_lo;
  logic [ROW_W-1:0] gate_hi;
  logic [ROW_W-1:0] live_lo;
  logic [ROW_W-1:0] live_hi;

  assign gen_word_first = (gen_block_q == gen_q.word_lo[3:2]) ? gen_q.word_lo : {gen_block_q, 2'b00};
  assign gen_word_last = (gen_block_q == gen_q.word_hi[3:2]) ? gen_q.word_hi : {gen_block_q, 2'b11};
  assign gen_block_last = (gen_block_q == gen_q.word_hi[3:2]);
  assign gen_emit = gen_valid_q && port0_ready && port1_ready;
  assign gen_job_pop = gen_job_valid && (!gen_valid_q || (gen_emit && gen_block_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
      gen_block_q <= '0;
    end else begin
      if (!gen_valid_q || (gen_emit && gen_block_last)) gen_valid_q <= gen_job_valid;
      if (gen_job_pop) gen_block_q <= gen_job_head.word_lo[3:2];
      else if (gen_emit) gen_block_q <= gen_block_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_job_pop) gen_q <= gen_job_head;
  end

  // K rows of a BF16 slot half start 4 KB apart, and V rows follow 32 K rows
  always_comb begin
    k_offset = {1'b0, gen_q.half, gen_word_first, 8'd0};
    if (gen_q.fmt == FMT_BF16) begin
      v_offset = k_offset + OFFSET_W'(TOKENS_PER_PAGE * BF16_ROW_BYTES);
      gate_lo  = {gen_q.half, gen_word_first};
      gate_hi  = {gen_q.half, gen_word_last};
      live_lo  = gate_lo;
      live_hi  = gate_hi;
    end else begin
      v_offset = k_offset + OFFSET_W'(TOKENS_PER_PAGE * FP8_ROW_BYTES);
      gate_lo  = {gen_word_first, 1'b0};
      gate_hi  = {gen_word_last, 1'b1};
      live_lo  = (gate_lo > gen_q.row_lo) ? gate_lo : gen_q.row_lo;
      live_hi  = (gate_hi < gen_q.row_hi) ? gate_hi : gen_q.row_hi;
    end
  end

  assign k_addr = gen_q.page_addr + ADDR_W'(k_offset);
  assign v_addr = gen_q.page_addr + ADDR_W'(v_offset);

  // K bursts on kv0 into the K store, V bursts on kv1 into the V store
  logic k_word_valid;
  logic [STG_ADDR_W-1:0] k_word_addr;
  logic [STG_WORD_W-1:0] k_word_data;
  logic [REF_W-1:0] k_word_ref;
  logic k_err_valid;
  logic [STG_W-1:0] k_err_stg;
  logic v_word_valid;
  logic [STG_ADDR_W-1:0] v_word_addr;
  logic [STG_WORD_W-1:0] v_word_data;
  logic [REF_W-1:0] v_word_ref;
  logic v_err_valid;
  logic [STG_W-1:0] v_err_stg;

  arn_fch_port #(
      .CFG        (CFG),
      .kv_rd_req_t(kv_rd_req_t),
      .kv_rd_rsp_t(kv_rd_rsp_t),
      .REF_W      (REF_W)
  ) u_port_k (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .burst_valid_i    (gen_valid_q && port1_ready),
      .burst_ready_o    (port0_ready),
      .burst_addr_i     (k_addr),
      .burst_words_i    (2'(gen_word_last - gen_word_first)),
      .burst_word_addr_i({gen_q.stg, gen_word_first}),
      .burst_ref_i      (gen_q.ref_id),
      .burst_page_i     (gen_q.page),
      .burst_gate_lo_i  (gate_lo),
      .burst_gate_hi_i  (gate_hi),
      .burst_live_lo_i  (live_lo),
      .burst_live_hi_i  (live_hi),
      .copy_rd_valid_i  (copy_valid_q[0]),
      .copy_rd_ready_o  (copy_port_ready[0]),
      .copy_rd_addr_i   (copy_addr[0]),
      .copy_rd_words_i  (copy_q[0].last_word),
      .copy_rd_page_i   (copy_q[0].page),
      .copy_rd_chunk_i  (copy_q[0].chunk),
      .gate_i           (gate_i),
      .rd_req_o         (kv0_rd_req_o),
      .rd_rsp_i         (kv0_rd_rsp_i),
      .word_valid_o     (k_word_valid),
      .word_addr_o      (k_word_addr),
      .word_data_o      (k_word_data),
      .word_ref_o       (k_word_ref),
      .err_valid_o      (k_err_valid),
      .err_stg_o        (k_err_stg),
      .copy_valid_o     (copy_beat_valid_o[0]),
      .copy_beat_o      (copy_beat_o[0])
  );

  arn_fch_port #(
      .CFG        (CFG),
      .kv_rd_req_t(kv_rd_req_t),
      .kv_rd_rsp_t(kv_rd_rsp_t),
      .REF_W      (REF_W)
  ) u_port_v (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .burst_valid_i    (gen_valid_q && port0_ready),
      .burst_ready_o    (port1_ready),
      .burst_addr_i     (v_addr),
      .burst_words_i    (2'(gen_word_last - gen_word_first)),
      .burst_word_addr_i({gen_q.stg, gen_word_first}),
      .burst_ref_i      (gen_q.ref_id),
      .burst_page_i     (gen_q.page),
      .burst_gate_lo_i  (gate_lo),
      .burst_gate_hi_i  (gate_hi),
      .burst_live_lo_i  (live_lo),
      .burst_live_hi_i  (live_hi),
      .copy_rd_valid_i  (copy_valid_q[1]),
      .copy_rd_ready_o  (copy_port_ready[1]),
      .copy_rd_addr_i   (copy_addr[1]),
      .copy_rd_words_i  (copy_q[1].last_word),
      .copy_rd_page_i   (copy_q[1].page),
      .copy_rd_chunk_i  (copy_q[1].chunk),
      .gate_i           (gate_i),
      .rd_req_o         (kv1_rd_req_o),
      .rd_rsp_i         (kv1_rd_rsp_i),
      .word_valid_o     (v_word_valid),
      .word_addr_o      (v_word_addr),
      .word_data_o      (v_word_data),
      .word_ref_o       (v_word_ref),
      .err_valid_o      (v_err_valid),
      .err_stg_o        (v_err_stg),
      .copy_valid_o     (copy_beat_valid_o[1]),
      .copy_beat_o      (copy_beat_o[1])
  );

  // Staging stores
  logic k_landed;
  logic [STG_W-1:0] k_landed_stg;
  logic [REF_W-1:0] k_landed_ref;
  logic v_landed;
  logic [STG_W-1:0] v_landed_stg;
  logic [REF_W-1:0] v_landed_ref;

  arn_fch_store #(
      .WORDS      (STORE_WORDS),
      .REF_W      (REF_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_store_k (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (k_word_valid),
      .wr_addr_i     (k_word_addr),
      .wr_data_i     (k_word_data),
      .wr_ref_i      (k_word_ref),
      .rd_hold_o     (k_rd_hold_o),
      .landed_valid_o(k_landed),
      .landed_stg_o  (k_landed_stg),
      .landed_ref_o  (k_landed_ref),
      .rd_en_i       (k_rd_en_i),
      .rd_addr_i     (k_rd_addr_i),
      .rd_data_o     (k_rd_data_o)
  );

  arn_fch_store #(
      .WORDS      (STORE_WORDS),
      .REF_W      (REF_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_store_v (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (v_word_valid),
      .wr_addr_i     (v_word_addr),
      .wr_data_i     (v_word_data),
      .wr_ref_i      (v_word_ref),
      .rd_hold_o     (v_rd_hold_o),
      .landed_valid_o(v_landed),
      .landed_stg_o  (v_landed_stg),
      .landed_ref_o  (v_landed_ref),
      .rd_en_i       (v_rd_en_i),
      .rd_addr_i     (v_rd_addr_i),
      .rd_data_o     (v_rd_data_o)
  );

  // Hand over slots in landing order, each pass after the one before
  arn_fch_ready #(
      .SLOTS     (SLOTS),
      .END_DEPTH (END_DEPTH),
      .WORD_CNT_W(SLOT_CNT_W)
  ) u_ready (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc),
      .alloc_i       (slot_in),
      .alloc_words_i ({span.words, 1'b0}),
      .end_valid_i   (emit_end),
      .end_ready_o   (end_ready),
      .end_i         (slot_in),
      .k_landed_i    (k_landed),
      .k_landed_stg_i(k_landed_stg),
      .v_landed_i    (v_landed),
      .v_landed_stg_i(v_landed_stg),
      .k_err_i       (k_err_valid),
      .k_err_stg_i   (k_err_stg),
      .v_err_i       (v_err_valid),
      .v_err_stg_i   (v_err_stg),
      .slot_valid_o  (slot_valid_o),
      .slot_ready_i  (slot_ready_i),
      .slot_o        (slot_o)
  );

  // Count words still to land per page reference
  logic [REF_CNT_W-1:0] ref_left_q[REFS];
  logic [PAGE_ID_W-1:0] ref_page_q[REFS];
  logic [REFS-1:0] ref_landed_q;
  logic ref_pick_valid;
  logic [REF_W-1:0] ref_pick;
  logic hz_ready;

  // Words landed this cycle per reference, from both stores
  logic [1:0] ref_dec[REFS];

  always_comb begin
    for (int r = 0; r < REFS; r++) begin
      ref_dec[r] = 2'(k_landed && (k_landed_ref == REF_W'(r))) +
          2'(v_landed && (v_landed_ref == REF_W'(r)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < REFS; r++) ref_left_q[r] <= '0;
      ref_landed_q <= '0;
    end else begin
      for (int r = 0; r < REFS; r++) begin
        if (alloc && ref_first_q && (refid_next == REF_W'(r))) begin
          ref_left_q[r] <= ref_words;
        end else if (ref_dec[r] != '0) begin
          ref_left_q[r] <= ref_left_q[r] - REF_CNT_W'(ref_dec[r]);
          if (ref_left_q[r] == REF_CNT_W'(ref_dec[r])) ref_landed_q[r] <= 1'b1;
        end
        if (ref_pick_valid && hz_ready && (ref_pick == REF_W'(r))) ref_landed_q[r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc && ref_first_q) ref_page_q[refid_next] <= ref_q.page;
  end

  // Retire landed references in hz one at a time
  always_comb begin
    ref_pick_valid = 1'b0;
    ref_pick = '0;
    for (int r = REFS - 1; r >= 0; r--) begin
      if (ref_landed_q[r]) begin
        ref_pick_valid = 1'b1;
        ref_pick = REF_W'(r);
      end
    end
  end

  assign refid_give = ref_pick_valid && hz_ready;
  assign refid_give_id = ref_pick;

  hz_page_t hz_in;
  assign hz_in.page = ref_page_q[ref_pick];

  arn_fifo #(
      .T    (hz_page_t),
      .DEPTH(HZ_DEPTH)
  ) u_hz_ret (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ref_pick_valid),
      .in_ready_o (hz_ready),
      .in_data_i  (hz_in),
      .out_valid_o(hz_ret_valid_o),
      .out_ready_i(hz_ret_ready_i),
      .out_data_o (hz_ret_o),
      .count_o    ()
  );

  // The formatter splits call arguments inside properties onto lines of their own, so the checks
  // below are laid out by hand
  // verilog_format: off
`ifndef SYNTHESIS
  logic [SLOTS-1:0] handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else begin
      if (slot_valid_o && slot_ready_i && !slot_o.end_mark) handed_q[slot_o.stg] <= 1'b1;
      if (slot_free_valid_i) handed_q[slot_free_i] <= 1'b0;
    end
  end

  a_slot_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_o && slot_ready_i && !slot_o.end_mark |-> !handed_q[slot_o.stg]);
  a_free_handed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_free_valid_i |-> handed_q[slot_free_i]);
  a_ref_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_valid_i && !ref_i.end_mark |-> ref_i.row_lo <= ref_i.row_hi);
  a_ref_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_valid_i && !ref_ready_o |=> ref_valid_i && $stable(ref_i));
  a_k_land_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_landed |-> ref_left_q[k_landed_ref] != '0);
  a_v_land_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_landed |-> ref_left_q[v_landed_ref] != '0);
  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !handed_q[slot_next]);

  // Follow the passes on the page references in and on the slots out. Within a pass every item
  // carries its job and pass, and after an end marker the next pass is the job's next, or pass 0
  // of a new job after its last.
  localparam int unsigned STREAMS = 2;

  logic [STREAMS-1:0] seen_fire;
  logic [STREAMS-1:0] seen_end;
  logic [STREAMS-1:0][JOB_W-1:0] seen_job;
  pass_id_t [STREAMS-1:0] seen_pass;
  logic [STREAMS-1:0] seen_any_q;
  logic [STREAMS-1:0] seen_open_q;
  logic [STREAMS-1:0][JOB_W-1:0] seen_job_q;
  pass_id_t [STREAMS-1:0] seen_pass_q;

  assign seen_fire = {slot_valid_o && slot_ready_i, ref_take};
  assign seen_end = {slot_o.end_mark, ref_i.end_mark};
  assign seen_job = {slot_o.job, ref_i.job};
  assign seen_pass = {slot_o.pass, ref_i.pass};

  for (genvar s = 0; s < STREAMS; s++) begin : g_pass_order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_any_q[s] <= 1'b0;
        seen_open_q[s] <= 1'b0;
        seen_job_q[s] <= '0;
        seen_pass_q[s] <= '0;
      end else if (seen_fire[s]) begin
        seen_any_q[s] <= 1'b1;
        seen_open_q[s] <= !seen_end[s];
        seen_job_q[s] <= seen_job[s];
        seen_pass_q[s] <= seen_pass[s];
      end
    end

    a_same_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seen_fire[s] && seen_open_q[s] |-> seen_job[s] == seen_job_q[s] && seen_pass[s] == seen_pass_q[s]);
    a_next_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seen_fire[s] && seen_any_q[s] && !seen_open_q[s] && !seen_pass_q[s].last |->
        seen_job[s] == seen_job_q[s] && seen_pass[s].num == seen_pass_q[s].num + PASS_W'(1));
    a_first_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seen_fire[s] && (!seen_any_q[s] || (!seen_open_q[s] && seen_pass_q[s].last)) |->
        seen_pass[s].num == '0);
  end

  for (genvar p = 0; p < 2; p++) begin : g_copy_checks
    a_copy_rd_hold :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        copy_rd_valid_i[p] && !copy_rd_ready_o[p] |=> copy_rd_valid_i[p] && $stable(copy_rd_i[p]));
  end
`endif
// verilog_format: on

endmodule
