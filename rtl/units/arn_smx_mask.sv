// Lane visibility of a key

module arn_smx_mask #(
    parameter int unsigned HEADS = 8
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  arn_pkg::lane_mask_t                          mask_i,
    input  logic                [    arn_pkg::POS_W-1:0] key_i,
    input  logic                [arn_pkg::TOK_HEADS_W-1:0] heads_i,
    input  logic                                         live_i,
    // Two cycles after the inputs
    output logic                [             HEADS-1:0] visible_o
);

  import arn_pkg::*;

  localparam int unsigned DIST_W = POS_W + 1;
  localparam int unsigned WINDOW_W = $bits(mask_i.window);

  // Measure the key's distance below the first lane
  logic signed [DIST_W-1:0] dist_q;
  logic below_sinks_q;
  logic global_q;
  logic [WINDOW_W-1:0] window_q;
  logic [PASS_HEADS-1:0][LANE_DTOK_W-1:0] dtok_q;
  logic [TOK_HEADS_W-1:0] heads_q;
  logic live_q;

  always_ff @(posedge clk_i) begin
    dist_q <= signed'({1'b0, mask_i.qa}) - signed'({1'b0, key_i});
    below_sinks_q <= (key_i < POS_W'(mask_i.sinks));
    global_q <= (mask_i.kind == KIND_GLOBAL);
    window_q <= mask_i.window;
    dtok_q <= mask_i.dtok;
    heads_q <= heads_i;
    live_q <= live_i;
  end

  // Check each lane: causal, then sink or window
  logic [HEADS-1:0] visible;

  always_comb begin
    for (int l = 0; l < HEADS; l++) begin
      logic signed [DIST_W-1:0] lane_dist;
      lane_dist = dist_q + DIST_W'(dtok_q[l]);
      visible[l] = live_q && (TOK_HEADS_W'(l) < heads_q) && (lane_dist >= 0)
          && (global_q || below_sinks_q || (lane_dist < signed'(DIST_W'(window_q))));
    end
  end

  always_ff @(posedge clk_i) begin
    visible_o <= visible;
  end

`ifndef SYNTHESIS
  a_visible_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (visible_o != '0) |-> $past(live_i, 2));
`endif

endmodule
