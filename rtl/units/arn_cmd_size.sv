// Reservation sizes of OPEN and COMMIT

module arn_cmd_size (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic               [                            4:0] table_log2_i,
    // OPEN: length and the need of the active bank, then two product steps
    input  logic               [                           31:0] arg_i,
    input  arn_pkg::seq_need_t                                   seq_need_i,
    input  logic                                                 need_load_i,
    input  logic                                                 mul_i,
    input  logic                                                 add_i,
    output logic                                                 too_long_o,
    output logic                                                 sized_o,
    output logic               [             arn_pkg::RES_W-1:0] ring_pages_o,
    output logic               [             arn_pkg::RES_W-1:0] hold_o,
    // COMMIT: grow of every open sequence while the fence settles
    input  logic                                                 fence_i,
    input  logic               [             arn_pkg::RES_W-1:0] grow_i,
    input  logic               [               arn_pkg::SEQ_W:0] open_count_i,
    output logic                                                 fence_settled_o,
    output logic               [arn_pkg::RES_W+arn_pkg::SEQ_W:0] grow_prod_o,
    output logic               [             arn_pkg::RES_W-1:0] grow_amount_o
);

  import arn_pkg::*;

  localparam int unsigned OPEN_PAGES_W = 19;
  localparam int unsigned OPEN_PROD_W = 30;
  localparam int unsigned GLOBAL_HEADS_W = 11;
  localparam int unsigned GROW_PROD_W = RES_W + SEQ_W + 1;
  localparam int unsigned OPEN_SPLIT = OPEN_PAGES_W / 2;
  localparam int unsigned OPEN_PART_W = GLOBAL_HEADS_W + OPEN_PAGES_W - OPEN_SPLIT;
  localparam int unsigned GROW_SPLIT = (SEQ_W + 1) / 2;
  localparam int unsigned GROW_PART_W = RES_W + SEQ_W + 1 - GROW_SPLIT;

  seq_need_t need_q;
  logic [OPEN_PAGES_W-1:0] open_pages_q;
  logic [OPEN_PROD_W-1:0] open_prod_q;
  logic [OPEN_PART_W-1:0] open_low_q;
  logic [OPEN_PART_W-1:0] open_high_q;
  logic [27:0] open_pages;
  logic [OPEN_PROD_W+1:0] open_hold;
  logic [4:0] entries_log2;
  logic [GROW_PROD_W-1:0] grow_prod_q;
  logic [GROW_PART_W-1:0] grow_low_q;
  logic [GROW_PART_W-1:0] grow_high_q;
  logic fence_settled_q;

  assign entries_log2 = (table_log2_i < 5'd2) ? 5'd0 : table_log2_i - 5'd2;

  // Pages an OPEN maps: ceil(n/32) in every global table, and the sink pages of local tables.
  // A global table too short for n is a bad parameter, found before anything is reserved.
  assign open_pages = 28'(arg_i >> 5) + 28'(arg_i[4:0] != '0);
  assign too_long_o = (seq_need_i.global_heads != '0) &&
      (33'(open_pages) > (33'(1) << entries_log2));
  assign open_hold = (OPEN_PROD_W + 2)'(open_prod_q) +
      ((arg_i != '0) ? (OPEN_PROD_W + 2)'(need_q.sink_heads) : '0) +
      ((arg_i > 32'd32) ? (OPEN_PROD_W + 2)'(need_q.sink2_heads) : '0);
  assign hold_o = ((open_hold >> RES_W) != '0) ? '1 : RES_W'(open_hold);
  assign ring_pages_o = need_q.ring_pages;
  assign sized_o = need_q.valid;

  // Multiply the global heads by the page count in two halves of the page count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      open_pages_q <= '0;
      open_prod_q <= '0;
      open_low_q <= '0;
      open_high_q <= '0;
    end else begin
      if (need_load_i) begin
        need_q <= seq_need_i;
        open_pages_q <= ((open_pages >> OPEN_PAGES_W) != '0) ? '1 : OPEN_PAGES_W'(open_pages);
      end
      if (mul_i) begin
        open_low_q <= OPEN_PART_W'(need_q.global_heads[GLOBAL_HEADS_W-1:0]) *
            OPEN_PART_W'(open_pages_q[OPEN_SPLIT-1:0]);
        open_high_q <= OPEN_PART_W'(need_q.global_heads[GLOBAL_HEADS_W-1:0]) *
            OPEN_PART_W'(open_pages_q[OPEN_PAGES_W-1:OPEN_SPLIT]);
      end
      if (add_i) begin
        open_prod_q <= OPEN_PROD_W'(open_low_q) + (OPEN_PROD_W'(open_high_q) << OPEN_SPLIT);
      end
    end
  end

  // Keep the grow of every open sequence at hand while the fence settles
  // The product takes two cycles, in halves of the open count and then their sum, so the
  // fence is taken only from its second cycle on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grow_prod_q <= '0;
      grow_low_q <= '0;
      grow_high_q <= '0;
      fence_settled_q <= 1'b0;
    end else begin
      fence_settled_q <= fence_i;
      if (fence_i) begin
        grow_low_q  <= GROW_PART_W'(grow_i) * GROW_PART_W'(open_count_i[GROW_SPLIT-1:0]);
        grow_high_q <= GROW_PART_W'(grow_i) * GROW_PART_W'(open_count_i[SEQ_W:GROW_SPLIT]);
        grow_prod_q <= GROW_PROD_W'(grow_low_q) + (GROW_PROD_W'(grow_high_q) << GROW_SPLIT);
      end
    end
  end

  // Saturate the grow of every open sequence, so that an overflow fails the reservation
  assign grow_amount_o = ((grow_prod_q >> RES_W) != '0) ? '1 : RES_W'(grow_prod_q);
  assign grow_prod_o = grow_prod_q;
  assign fence_settled_o = fence_settled_q;

  // Fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{need_q.global_heads[RES_W-1:GLOBAL_HEADS_W]};

  // Assertions

`ifndef SYNTHESIS
  a_open_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      add_i |=> open_prod_q == OPEN_PROD_W'(need_q.global_heads[GLOBAL_HEADS_W-1:0]) *
      OPEN_PROD_W'(open_pages_q));
  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({need_load_i, mul_i, add_i}));
`endif

endmodule
