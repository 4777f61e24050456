// Window change summer

module arn_csr_grow #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Start again on any change of either bank
    input  logic                                          restart_i,
    // One layer of each bank, selected by layer_o
    output logic                [   arn_pkg::LAYER_W-1:0] layer_o,
    input  arn_pkg::layer_cfg_t                           active_i,
    input  arn_pkg::layer_cfg_t                           shadow_i,
    input  logic                [     arn_pkg::LAYER_W:0] num_layers_active_i,
    input  logic                [     arn_pkg::LAYER_W:0] num_layers_shadow_i,
    // Result
    output logic                                          valid_o,
    output logic                [     arn_pkg::RES_W-1:0] grow_pages_o,
    output logic                [arn_pkg::LAYERS_MAX-1:0] layers_o
);

  import arn_pkg::*;

  localparam int unsigned LAYERS = CFG.MAX_LAYERS;
  localparam int unsigned LAYER_CNT_W = LAYER_W + 1;
  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned PART_W = RING_LEN_W + 5;
  localparam int unsigned SUM_W = RES_W + 1;

  // Ring length minus one, so R = ceil(W/32) + 1 compares as ceil(W/32)
  function automatic logic [RING_LEN_W-1:0] window_pages(input logic [15:0] window);
    return RING_LEN_W'((32'(window) + 31) >> 5);
  endfunction

  // Walk the layers, one a cycle
  logic run_q;
  logic [LAYER_W-1:0] layer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b1;
      layer_q <= '0;
    end else if (restart_i) begin
      run_q   <= 1'b1;
      layer_q <= '0;
    end else if (run_q) begin
      layer_q <= layer_q + 1'b1;
      if (layer_q == LAYER_W'(LAYERS - 1)) run_q <= 1'b0;
    end
  end

  assign layer_o = layer_q;

  // Register the pair of entries
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_use_q;
  logic [LAYER_W-1:0] s1_layer_q;
  logic [4:0] s1_heads_q;
  logic [15:0] s1_window_new_q;
  logic [15:0] s1_window_old_q;
  logic in_use;

  // Format, sinks and scales do not change a ring's length
  logic unused_fields;
  assign unused_fields = ^{active_i.fmt, active_i.kv_heads, active_i.sinks, active_i.sm_scale,
                           shadow_i.fmt, shadow_i.sinks, shadow_i.sm_scale};

  assign in_use = (LAYER_CNT_W'(layer_q) < num_layers_active_i) &&
      (LAYER_CNT_W'(layer_q) < num_layers_shadow_i) && (active_i.kind == KIND_LOCAL) &&
      (shadow_i.kind == KIND_LOCAL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_use_q <= 1'b0;
      s1_layer_q <= '0;
      s1_heads_q <= '0;
      s1_window_new_q <= '0;
      s1_window_old_q <= '0;
    end else begin
      s1_valid_q <= run_q && !restart_i;
      s1_last_q <= run_q && !restart_i && (layer_q == LAYER_W'(LAYERS - 1));
      s1_use_q <= in_use;
      s1_layer_q <= layer_q;
      s1_heads_q <= shadow_i.kv_heads;
      s1_window_new_q <= shadow_i.window;
      s1_window_old_q <= active_i.window;
    end
  end

  // Form the ring lengths
  logic s2_valid_q;
  logic s2_last_q;
  logic s2_use_q;
  logic [LAYER_W-1:0] s2_layer_q;
  logic [4:0] s2_heads_q;
  logic [RING_LEN_W-1:0] s2_len_new_q;
  logic [RING_LEN_W-1:0] s2_len_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q <= 1'b0;
      s2_use_q <= 1'b0;
      s2_layer_q <= '0;
      s2_heads_q <= '0;
      s2_len_new_q <= '0;
      s2_len_old_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !restart_i;
      s2_last_q <= s1_last_q && !restart_i;
      s2_use_q <= s1_use_q;
      s2_layer_q <= s1_layer_q;
      s2_heads_q <= s1_heads_q;
      s2_len_new_q <= window_pages(s1_window_new_q);
      s2_len_old_q <= window_pages(s1_window_old_q);
    end
  end

  // Form the grow of one layer and its mask bit
  logic s3_valid_q;
  logic s3_last_q;
  logic s3_change_q;
  logic [LAYER_W-1:0] s3_layer_q;
  logic [PART_W-1:0] s3_part_q;
  logic [RING_LEN_W-1:0] len_step;

  assign len_step = s2_len_new_q - s2_len_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_last_q   <= 1'b0;
      s3_change_q <= 1'b0;
      s3_layer_q  <= '0;
      s3_part_q   <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q && !restart_i;
      s3_last_q   <= s2_last_q && !restart_i;
      s3_change_q <= s2_use_q && (s2_len_new_q != s2_len_old_q);
      s3_layer_q  <= s2_layer_q;
      s3_part_q   <= '0;
      if (s2_use_q && (s2_len_new_q > s2_len_old_q)) begin
        s3_part_q <= PART_W'(len_step) * PART_W'(s2_heads_q);
      end
    end
  end

  // Accumulate
  logic valid_q;
  logic [SUM_W-1:0] acc_q;
  logic [LAYERS_MAX-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      acc_q   <= '0;
      mask_q  <= '0;
    end else if (restart_i) begin
      valid_q <= 1'b0;
      acc_q   <= '0;
      mask_q  <= '0;
    end else if (s3_valid_q) begin
      acc_q <= acc_q + SUM_W'(s3_part_q);
      if (s3_change_q) mask_q[s3_layer_q] <= 1'b1;
      if (s3_last_q) valid_q <= 1'b1;
    end
  end

  // Saturate the sum, which only a grow that no pool could hold reaches
  assign valid_o = valid_q && !restart_i;
  assign grow_pages_o = acc_q[RES_W] ? '1 : acc_q[RES_W-1:0];
  assign layers_o = mask_q;

  // Assertions

`ifndef SYNTHESIS
  a_valid_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> !run_q && !s3_valid_q);
  a_last_is_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_last_q |-> s3_layer_q == LAYER_W'(LAYERS - 1));
  a_grow_only_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_part_q != '0) |-> s3_change_q);
`endif

endmodule
