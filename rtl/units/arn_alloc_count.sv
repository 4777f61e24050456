// Reference count RAM and update

module arn_alloc_count #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    localparam int unsigned TOTAL_W = $clog2(CFG.POOL_PAGES + 1),
    localparam int unsigned WORD_W = $clog2(CFG.POOL_PAGES / 2),
    localparam int unsigned CLEAR_W = WORD_W + 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Initialization
    input  logic                             init_start_i,
    input  logic                             clear_busy_i,
    input  logic               [CLEAR_W-1:0] clear_word_i,
    input  logic               [TOTAL_W-1:0] init_global_i,
    // Look-ups of the request stage
    input  logic               [ WORD_W-1:0] sel_word_i,
    input  logic               [ WORD_W-1:0] fix_word_i,
    input  logic                             fix_pending_i,
    input  logic                             client_read_i,
    input  logic                             read_want_i,
    input  logic                             fix_go_i,
    output logic                             hit_o,
    output logic                             fix_hit_o,
    output logic                             flush_forced_o,
    // Update in the response stage
    input  logic                             s2_count_i,
    input  logic                             s2_fix_i,
    input  logic                             s2_fix_pool_i,
    input  logic                             s2_from_wb_i,
    input  arn_pkg::alloc_op_e               s2_op_i,
    input  logic               [        1:0] s2_lane_i,
    input  logic               [ WORD_W-1:0] s2_word_i,
    output logic                             count_ok_o,
    output logic                             released_o,
    output logic                             freed_o,
    output logic                             old_pool_o
);

  import arn_pkg::*;

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LANE_W = COUNT_W + 1;
  localparam int unsigned LANES = 4;
  localparam int unsigned COUNT_WORDS = CFG.POOL_PAGES / 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [LANES*LANE_W-1:0] count_word_t;

  // Hold back the newest count word. The single-port RAM takes both the read and the write of
  // every update, so updates to different words go at one per two cycles, while consecutive
  // updates to one word are served from this register at one per cycle.
  logic wb_valid_q;
  logic wb_dirty_q;
  word_t wb_word_q;
  count_word_t wb_data_q;
  logic next_wb_valid;
  word_t next_wb_word;
  logic flush_forced;

  assign next_wb_valid = s2_count_i || wb_valid_q;
  assign next_wb_word = s2_count_i ? s2_word_i : wb_word_q;
  assign hit_o = next_wb_valid && (next_wb_word == sel_word_i);
  assign fix_hit_o = next_wb_valid && (next_wb_word == fix_word_i);

  // A different word entering the holding register forces the old one out first
  assign flush_forced = s2_count_i && wb_valid_q && wb_dirty_q && (wb_word_q != s2_word_i);
  assign flush_forced_o = flush_forced;

  // Drive the count RAM port
  logic cnt_en;
  logic cnt_we;
  word_t cnt_addr;
  count_word_t cnt_wdata;
  count_word_t cnt_rdata;
  count_word_t clear_data;
  logic count_read;
  logic idle_flush;

  // Flush when idle only in a cycle that can take no read. The read itself is decided late in
  // the cycle, and the RAM address and write enable must not wait for it.
  assign count_read = (client_read_i && !hit_o) || (fix_go_i && !fix_hit_o);
  assign idle_flush = !clear_busy_i && !flush_forced && !read_want_i && wb_valid_q && wb_dirty_q;

  // Clear every count and mark each page with the pool that initialization gives it
  always_comb begin
    clear_data = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      clear_data[l*LANE_W+COUNT_W] = ({clear_word_i, 2'(l)} >= (CLEAR_W + 2)'(init_global_i));
    end
  end

  always_comb begin
    cnt_en = 1'b0;
    cnt_we = 1'b0;
    cnt_addr = fix_pending_i ? fix_word_i : sel_word_i;
    cnt_wdata = wb_data_q;
    if (clear_busy_i) begin
      cnt_en = 1'b1;
      cnt_we = 1'b1;
      cnt_addr = word_t'(clear_word_i);
      cnt_wdata = clear_data;
    end else if (flush_forced || idle_flush) begin
      cnt_en   = 1'b1;
      cnt_we   = 1'b1;
      cnt_addr = wb_word_q;
    end else if (count_read) begin
      cnt_en = 1'b1;
    end
  end

  arn_ram_sp #(
      .WORDS(COUNT_WORDS),
      .WIDTH(LANES * LANE_W)
  ) u_count_ram (
      .clk_i  (clk_i),
      .en_i   (cnt_en),
      .we_i   (cnt_we),
      .addr_i (cnt_addr),
      .wdata_i(cnt_wdata),
      .rdata_o(cnt_rdata)
  );

  // Update the count of the page in the response stage
  count_word_t old_word;
  count_word_t new_word;
  logic [COUNT_W-1:0] old_count;
  logic [COUNT_W-1:0] new_count;
  logic old_pool;
  logic new_pool;
  logic count_ok;
  logic released;
  logic freed;

  assign old_word  = s2_from_wb_i ? wb_data_q : cnt_rdata;
  assign old_count = old_word[s2_lane_i*LANE_W+:COUNT_W];
  assign old_pool  = old_word[s2_lane_i*LANE_W+COUNT_W];

  always_comb begin
    new_count = old_count;
    new_pool = old_pool;
    count_ok = 1'b1;
    released = 1'b0;
    freed = 1'b0;
    if (s2_fix_i) begin
      new_pool = s2_fix_pool_i;
    end else begin
      unique case (s2_op_i)
        AL_DECREF: begin
          if (old_count == '0) begin
            freed = 1'b1;
            released = 1'b1;
          end else begin
            new_count = old_count - 1'b1;
          end
        end
        AL_RELEASE_SHARED: begin
          if (old_count != '0) begin
            new_count = old_count - 1'b1;
            released  = 1'b1;
          end
        end
        // Refuse an increment at the limit and keep the count
        AL_INCREF: begin
          if (old_count == COUNT_MAX) count_ok = 1'b0;
          else new_count = old_count + 1'b1;
        end
        default: count_ok = 1'b0;
      endcase
    end
    new_word = old_word;
    new_word[s2_lane_i*LANE_W+:LANE_W] = {new_pool, new_count};
  end

  assign count_ok_o = count_ok;
  assign released_o = released;
  assign freed_o = freed;
  assign old_pool_o = old_pool;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_dirty_q <= 1'b0;
    end else if (init_start_i) begin
      wb_valid_q <= 1'b0;
      wb_dirty_q <= 1'b0;
    end else if (s2_count_i) begin
      wb_valid_q <= 1'b1;
      wb_dirty_q <= 1'b1;
    end else if (flush_forced || idle_flush) begin
      wb_dirty_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_count_i) begin
      wb_word_q <= s2_word_i;
      wb_data_q <= new_word;
    end
  end

`ifndef SYNTHESIS
  a_flush_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flush_forced && count_read));
  a_read_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_read |-> read_want_i);
  a_fix_free_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_fix_i |-> old_count == '0);
`endif

endmodule
