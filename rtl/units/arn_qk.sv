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
    input  logic            [arn_pkg::STG_WORD_W-1:0] k_rd_data_i,
    input  logic                                      k_rd_hold_i,
    // Scores
    output logic                                      score_valid_o,
    input  logic                                      score_ready_i,
    output arn_pkg::score_t                           score_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned HEAD_DIM = CFG.HEAD_DIM;
  localparam int unsigned HEAD_BITS = HEAD_DIM * 16;
  localparam int unsigned BEAT_BITS = SYS_DATA_W;
  localparam int unsigned BEATS_PER_HEAD = HEAD_BITS / BEAT_BITS;
  localparam int unsigned MAX_HEADS = 2 * HEADS;
  // Query store holds the current job and three more
  localparam int unsigned QJOBS = 4;
  localparam int unsigned QJOB_W = $clog2(QJOBS);
  localparam int unsigned QWORDS = QJOBS * MAX_HEADS;
  localparam int unsigned QADDR_W = $clog2(QWORDS);
  localparam int unsigned HEAD_IDX_W = $clog2(MAX_HEADS);
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_HEADS * BEATS_PER_HEAD + 1);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned FILL_W = $clog2(HEADS);
  // Score pipeline: the store read, the decode stage and the array
  localparam int unsigned DOT_STAGES = 9;
  localparam int unsigned RD_STAGES = STG_RD_LAT;
  localparam int unsigned CHAIN = RD_STAGES + 1 + DOT_STAGES;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [HEADS_W-1:0] num_heads;
    logic [31:0] sm_scale;
    logic [31:0] k_scale;
  } ent_t;

  typedef struct packed {
    ent_t ent;
    logic [ADDR_W-1:0] q_addr;
  } qjob_t;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    logic pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic live;
    logic slot_last;
    logic [3:0] heads;
    logic [31:0] sm_scale;
    logic [31:0] k_scale;
  } meta_t;

  // Mark operands that are zero, infinite or NaN
  function automatic logic [HEAD_DIM-1:0] skip_flags(logic [HEAD_DIM-1:0][15:0] values);
    logic [HEAD_DIM-1:0] flags;
    for (int i = 0; i < HEAD_DIM; i++) begin
      flags[i] = (values[i][14:0] == '0) || (values[i][14:7] == 8'hFF);
    end
    return flags;
  endfunction

  // Keep the hidden bits apart and give a zero exponent field its value of 1,
  // so that the array adds exponents without decoding them
  function automatic logic [HEAD_DIM-1:0] hidden_bits(logic [HEAD_DIM-1:0][15:0] values);
    logic [HEAD_DIM-1:0] bits;
    for (int i = 0; i < HEAD_DIM; i++) begin
      bits[i] = (values[i][14:7] != 8'h00);
    end
    return bits;
  endfunction

  function automatic logic [HEAD_DIM-1:0][15:0] effective(logic [HEAD_DIM-1:0][15:0] values);
    logic [HEAD_DIM-1:0][15:0] result;
    for (int i = 0; i < HEAD_DIM; i++) begin
      result[i] = values[i];
      if (values[i][14:7] == 8'h00) result[i][7] = 1'b1;
    end
    return result;
  endfunction

  typedef enum logic [2:0] {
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

  // Queue jobs
  qjob_t job_in;
  logic  job_fifo_ready;
  logic  job_head_valid;
  logic  job_pop;
  qjob_t job_head;

  always_comb begin
    job_in.ent.job       = job_i.slot;
    job_in.ent.num_heads = job_i.num_heads;
    job_in.ent.sm_scale  = job_i.snap.sm_scale;
    job_in.ent.k_scale   = job_i.snap.k_scale;
    job_in.q_addr        = job_i.q_addr;
  end

  arn_fifo #(
      .T    (qjob_t),
      .DEPTH(2)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i && alive_q),
      .in_ready_o (job_fifo_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_head_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    ()
  );

  assign job_ready_o = job_fifo_ready && alive_q;

  // Track query store entries
  ent_t [QJOBS-1:0] ent_job_q;
  logic [QJOBS-1:0][1:0] ent_err_q;
  logic [QJOBS-1:0][HEADS_W-1:0] ent_heads_q;
  logic [QJOB_W-1:0] alloc_ptr_q;
  logic [QJOB_W-1:0] act_ptr_q;
  logic [QJOB_W:0] ent_count_q;
  logic ent_alloc;
  logic ent_release;

  // Generate query addresses
  logic ar_busy_q;
  logic ar_low_done_q;
  logic ar_prepared_q;
  logic [PAGE_OFFSET_W:0] ar_low_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [BEAT_CNT_W-1:0] ar_left_q;
  logic [7:0] ar_len_q;
  logic [ADDR_W-1:0] ar_next_addr_q;
  logic [BEAT_CNT_W-1:0] ar_next_left_q;
  logic ar_more_q;
  logic [BEAT_CNT_W-1:0] ar_burst;
  logic [8:0] ar_to_page;
  logic ar_fire;

  assign ent_alloc = !ar_busy_q && job_head_valid && (ent_count_q != (QJOB_W + 1)'(QJOBS));
  assign job_pop   = ent_alloc;

  // Cut bursts at 16 beats and at 4 KB boundaries
  always_comb begin
    ar_to_page = 9'd256 - 9'(ar_addr_q[11:4]);
    ar_burst   = (ar_left_q < BEAT_CNT_W'(BURST_BEATS)) ? ar_left_q : BEAT_CNT_W'(BURST_BEATS);
    if (BEAT_CNT_W'(ar_to_page) < ar_burst) ar_burst = BEAT_CNT_W'(ar_to_page);
  end

  always_comb begin
    sys_rd_req_o          = '0;
    sys_rd_req_o.ar_valid = ar_busy_q && ar_prepared_q;
    sys_rd_req_o.ar.addr  = ar_addr_q;
    sys_rd_req_o.ar.len   = ar_len_q;
    sys_rd_req_o.r_ready  = alive_q;
  end

  assign ar_fire = ar_busy_q && ar_prepared_q && sys_rd_rsp_i.ar_ready;

  // Prepare each burst over two cycles before it is offered, so that AR ready
  // only selects registered values. A burst never crosses 4 KB, so the page
  // number above the offset only takes the carry. A burst carries 16 beats,
  // so the idle cycles between requests cost nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_busy_q <= 1'b0;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= '0;
      ar_left_q <= '0;
    end else if (ent_alloc) begin
      ar_busy_q <= 1'b1;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= job_head.q_addr;
      ar_left_q <= BEAT_CNT_W'(job_head.ent.num_heads) * BEAT_CNT_W'(BEATS_PER_HEAD);
    end else if (ar_fire) begin
      ar_busy_q <= ar_more_q;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= ar_next_addr_q;
      ar_left_q <= ar_next_left_q;
    end else if (ar_busy_q) begin
      ar_low_done_q <= 1'b1;
      ar_prepared_q <= ar_low_done_q;
    end
  end

  // The two preparation steps run only while AR valid is low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_low_q <= '0;
      ar_len_q <= '0;
      ar_next_addr_q <= '0;
      ar_next_left_q <= '0;
      ar_more_q <= 1'b0;
    end else if (ar_busy_q && !ar_low_done_q) begin
      ar_low_q <= (PAGE_OFFSET_W + 1)'(ar_addr_q[PAGE_OFFSET_W-1:0]) + (PAGE_OFFSET_W + 1)'({ar_burst, 4'b0});
      ar_len_q <= 8'(ar_burst - 1'b1);
      ar_next_left_q <= ar_left_q - ar_burst;
      ar_more_q <= (ar_left_q != ar_burst);
    end else if (ar_busy_q && !ar_prepared_q) begin
      ar_next_addr_q <= {
        ar_addr_q[ADDR_W-1:PAGE_OFFSET_W] + (ADDR_W - PAGE_OFFSET_W)'(ar_low_q[PAGE_OFFSET_W]),
        ar_low_q[PAGE_OFFSET_W-1:0]
      };
    end
  end

  // Read data into the query store, one head per word
  logic [QJOB_W-1:0] rx_ptr_q;
  logic [BEAT_CNT_W-1:0] rx_beat_q;
  logic [QJOB_W:0] rx_count_q;
  logic [BEATS_PER_HEAD-2:0][BEAT_BITS-1:0] rx_asm_q;
  logic rx_fire;
  logic rx_head_done;
  logic rx_entry_done;
  logic [BEAT_CNT_W-1:0] rx_total;
  logic q_we;
  logic [QADDR_W-1:0] q_waddr;
  logic [HEAD_BITS-1:0] q_wdata;
  logic q_re;
  logic [QADDR_W-1:0] q_raddr;
  logic [HEAD_BITS-1:0] q_rdata;

  // Register each read beat before it reaches the store
  logic rx_valid_q;
  logic [BEAT_BITS-1:0] rx_data_q;
  logic rx_error_q;
  logic rx_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= sys_rd_rsp_i.r_valid && alive_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sys_rd_rsp_i.r_valid) begin
      rx_data_q  <= sys_rd_rsp_i.r.data;
      rx_error_q <= sys_rd_rsp_i.r.resp != RESP_OKAY;
      rx_last_q  <= sys_rd_rsp_i.r.last;
    end
  end

  assign rx_fire = rx_valid_q;
  // The final beat index trails the pointer by a cycle. An entry takes at
  // least one whole head of beats, so its first beat is never its last.
  logic [BEAT_CNT_W-1:0] rx_final_q;

  assign rx_total = BEAT_CNT_W'(ent_job_q[rx_ptr_q].num_heads) * BEAT_CNT_W'(BEATS_PER_HEAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_final_q <= '0;
    end else begin
      rx_final_q <= rx_total - 1'b1;
    end
  end

  assign rx_head_done = rx_fire && (rx_beat_q[3:0] == 4'(BEATS_PER_HEAD - 1));
  assign rx_entry_done = rx_fire && (rx_beat_q == rx_final_q);
  assign q_we = rx_head_done;
  assign q_waddr = {rx_ptr_q, rx_beat_q[HEAD_IDX_W+3:4]};
  assign q_wdata = {rx_data_q, rx_asm_q};

  always_ff @(posedge clk_i) begin
    if (rx_fire) rx_asm_q[rx_beat_q[3:0]] <= rx_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ptr_q   <= '0;
      rx_beat_q  <= '0;
      rx_count_q <= '0;
    end else begin
      if (rx_fire) begin
        rx_beat_q <= rx_entry_done ? '0 : rx_beat_q + 1'b1;
        if (rx_entry_done) rx_ptr_q <= rx_ptr_q + 1'b1;
      end
      rx_count_q <= rx_count_q + (QJOB_W + 1)'(ent_alloc) - (QJOB_W + 1)'(rx_entry_done);
    end
  end

  arn_ram_1r1w #(
      .WORDS(QWORDS),
      .WIDTH(HEAD_BITS)
  ) u_qstore (
      .clk_i  (clk_i),
      .we_i   (q_we),
      .waddr_i(q_waddr),
      .wdata_i(q_wdata),
      .re_i   (q_re),
      .raddr_i(q_raddr),
      .rdata_o(q_rdata)
  );

  // Allocate and release entries
  always_ff @(posedge clk_i) begin
    if (ent_alloc) ent_job_q[alloc_ptr_q] <= job_head.ent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_err_q   <= '0;
      ent_heads_q <= '0;
      alloc_ptr_q <= '0;
      act_ptr_q   <= '0;
      ent_count_q <= '0;
    end else begin
      if (ent_alloc) begin
        ent_err_q[alloc_ptr_q]   <= '0;
        ent_heads_q[alloc_ptr_q] <= '0;
        alloc_ptr_q              <= alloc_ptr_q + 1'b1;
      end
      if (rx_fire && rx_error_q) begin
        ent_err_q[rx_ptr_q][rx_beat_q[HEAD_IDX_W+3]] <= 1'b1;
      end
      if (rx_head_done) ent_heads_q[rx_ptr_q] <= ent_heads_q[rx_ptr_q] + 1'b1;
      if (ent_release) act_ptr_q <= act_ptr_q + 1'b1;
      ent_count_q <= ent_count_q + (QJOB_W + 1)'(ent_alloc) - (QJOB_W + 1)'(ent_release);
    end
  end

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
  logic pass_q;
  // Copies of the pass bit for the head count and the beat fields, so that
  // no single register drives the whole sequencer
  (* keep *) logic pass_count_q;
  (* keep *) logic pass_field_q;
  logic [FILL_W:0] fill_cnt_q;
  logic [ROW_W-1:0] row_q;
  logic row_active_q;
  logic [CREDIT_W-1:0] credit_q;
  logic out_pop;
  ent_t cur;
  logic [3:0] pass_heads;
  logic [HEADS_W-1:0] pass_end;
  logic two_pass;
  logic tok_in_read;
  logic emit;
  meta_t emit_meta;
  logic [ROW_W-1:0] row_start;
  logic [ROW_W-1:0] row_stop;
  logic [ROW_W-1:0] row_cur;
  logic row_last;
  logic [3:0] word_cur;
  logic [CHAIN-1:0] chain_valid_q;
  meta_t [CHAIN-1:0] chain_meta_q;

  // Hold a copy of the active entry, so that the pointer does not fan out into
  // the sequencer. The copy trails by a cycle, and the sequencer leaves
  // ST_IDLE a cycle after the pointer or the entry changes.
  ent_t act_job_q;
  logic [HEADS_W-1:0] act_heads_q;
  logic [1:0] act_err_q;

  always_ff @(posedge clk_i) begin
    act_job_q <= ent_job_q[act_ptr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_heads_q <= '0;
      act_err_q   <= '0;
    end else begin
      act_heads_q <= ent_heads_q[act_ptr_q];
      act_err_q   <= ent_err_q[act_ptr_q];
    end
  end

  assign cur = act_job_q;
  assign two_pass = (cur.num_heads > HEADS_W'(HEADS));
  assign pass_heads = pass_count_q ? 4'(cur.num_heads - HEADS_W'(HEADS)) : (two_pass ? 4'(HEADS) : 4'(cur.num_heads));
  assign pass_end = pass_count_q ? cur.num_heads : HEADS_W'(pass_heads);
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
    word_cur = (slot_head.fmt == FMT_FP8) ? row_cur[ROW_W-1:1] : row_cur[3:0];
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
    q_raddr = {act_ptr_q, pass_field_q, FILL_W'(fill_cnt_q)};
    emit_meta = '0;
    emit_meta.job = cur.job;
    emit_meta.pass = pass_field_q;
    emit_meta.heads = pass_heads;
    emit_meta.sm_scale = cur.sm_scale;
    emit_meta.k_scale = cur.k_scale;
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
        if (slot_head_valid && credit_q != '0 && (slot_head.end_mark || !k_rd_hold_i)) begin
          emit = 1'b1;
          if (slot_head.end_mark) begin
            emit_meta.kind   = TK_END;
            emit_meta.status = slot_head.status;
            if (slot_head.status == ST_OK && act_err_q[pass_q]) begin
              emit_meta.status = ST_READ_ERR;
            end
            slot_pop = 1'b1;
            ent_release = pass_q || !two_pass;
          end else begin
            emit_meta.kind = TK_TOKEN;
            emit_meta.stg = slot_head.stg;
            emit_meta.fmt = slot_head.fmt;
            emit_meta.row = row_cur;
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
      pass_q <= 1'b0;
      pass_count_q <= 1'b0;
      pass_field_q <= 1'b0;
      fill_cnt_q <= '0;
      row_q <= '0;
      row_active_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (ent_count_q != '0) state_q <= ST_START;
        end
        ST_START: begin
          if (emit) state_q <= ST_WAIT;
        end
        ST_WAIT: begin
          fill_cnt_q <= '0;
          if (act_heads_q >= pass_end && !tok_in_read) state_q <= ST_FILL;
        end
        ST_FILL: begin
          fill_cnt_q <= fill_cnt_q + 1'b1;
          if (fill_cnt_q == (FILL_W + 1)'(HEADS - 1)) state_q <= ST_RUN;
        end
        ST_RUN: begin
          if (emit && slot_head.end_mark) begin
            if (pass_q || !two_pass) begin
              pass_q <= 1'b0;
              pass_count_q <= 1'b0;
              pass_field_q <= 1'b0;
              state_q <= ST_IDLE;
            end else begin
              pass_q <= 1'b1;
              pass_count_q <= 1'b1;
              pass_field_q <= 1'b1;
              state_q <= ST_START;
            end
          end else if (emit) begin
            row_active_q <= !row_last;
            row_q <= row_cur + 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Load the active queries, zero for heads outside the pass
  logic fill_valid_q;
  logic [FILL_W-1:0] fill_idx_q;
  logic [3:0] fill_heads_q;
  logic [HEADS-1:0][HEAD_DIM-1:0][15:0] query_q;
  logic [HEADS-1:0][HEAD_DIM-1:0] query_skip_q;
  logic [HEADS-1:0][HEAD_DIM-1:0] query_hidden_q;
  logic [HEAD_DIM-1:0][15:0] fill_query;

  assign fill_query = (4'(fill_idx_q) < fill_heads_q) ? q_rdata : '0;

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
  logic [HEAD_DIM-1:0][15:0] key_q;
  logic [HEAD_DIM-1:0] key_skip_q;
  logic [HEAD_DIM-1:0] key_hidden_q;
  logic [HEAD_DIM-1:0][15:0] key_fp8;
  logic [HEAD_DIM-1:0][15:0] key_in;
  logic key_valid;
  logic key_half;

  assign key_valid = chain_valid_q[RD_STAGES-1] && chain_meta_q[RD_STAGES-1].kind == TK_TOKEN;
  assign key_half  = chain_meta_q[RD_STAGES-1].row[0];

  for (genvar i = 0; i < HEAD_DIM; i++) begin : g_fp8
    arn_qk_fp8 u_fp8 (
        .fp8_i (k_rd_data_i[(HEAD_DIM*8*32'(key_half))+8*i+:8]),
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
  logic [HEAD_DIM-1:0][15:0] key_mid_q;
  logic [HEAD_DIM-1:0][15:0] key_late_q;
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
  logic [HEADS-1:0][31:0] dot_score;

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    arn_qk_dot #(
        .DIM(HEAD_DIM)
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
  (* keep *) logic [1:0] queue_sel_q;
  logic push_token_q;
  logic [CREDIT_W-1:0] queue_count;
  logic out_meta_ready;
  logic out_data_ready;
  logic out_data_valid;
  logic [HEADS-1:0][31:0] out_scores;
  logic [HEADS-1:0][31:0] queue_scores;
  logic [HEADS-1:0][31:0] push_scores;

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
      queue_sel_q  <= {2{queue_held_d}};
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
      .T    (logic [HEADS-1:0][31:0]),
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
    score_o.live = out_meta.live;
    score_o.slot_last = out_meta.slot_last;
    score_o.heads = out_meta.heads;
    score_o.sm_scale = out_meta.sm_scale;
    score_o.k_scale = out_meta.k_scale;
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
      slot_pop |-> slot_head.job == cur.job && slot_head.pass == pass_q);
  a_slot_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_head_valid && !slot_head.end_mark |-> slot_head.word_lo <= slot_head.word_hi);
  a_rx_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_fire |-> rx_count_q != '0);
  a_rx_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_fire && rx_entry_done |-> rx_last_q);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid && $stable(
      sys_rd_req_o.ar
  ));
  a_job_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && job_ready_o |-> job_i.num_heads != '0 && job_i.num_heads <= HEADS_W'(MAX_HEADS));
  a_hold_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_rd_hold_i |-> !k_rd_en_o);
  a_fill_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_q |-> !tok_in_read);
`endif

endmodule
