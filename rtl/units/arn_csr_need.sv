// Sequence need summer

module arn_csr_need #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Active bank, which changes only at a flip
    input  logic                                       active_i,
    // One layer of the active bank, selected by layer_o
    output logic                [arn_pkg::LAYER_W-1:0] layer_o,
    input  arn_pkg::layer_cfg_t                        cfg_i,
    input  logic                [  arn_pkg::LAYER_W:0] num_layers_i,
    // Pages a sequence needs under the active bank
    output arn_pkg::seq_need_t                         seq_need_o
);

  import arn_pkg::*;

  localparam int unsigned LAYERS = CFG.MAX_LAYERS;
  localparam int unsigned LAYER_CNT_W = LAYER_W + 1;
  localparam int unsigned NEED_ACC_W = RES_W + 1;
  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned RING_PAGES_W = RING_LEN_W + 5;

  // One layer a cycle is summed after each flip and after reset, and the result is marked
  // valid once every layer is in
  logic need_bank_q;
  logic need_run_q;
  logic need_sel_q;
  logic need_sel_last_q;
  logic need_use_q;
  logic need_local_q;
  logic [4:0] need_heads_q;
  logic [6:0] need_sinks_q;
  logic [15:0] need_window_q;
  logic need_part_q;
  logic need_last_q;
  logic need_valid_q;
  logic [LAYER_W-1:0] need_layer_q;
  logic [RING_PAGES_W-1:0] part_ring_q;
  logic [4:0] part_global_q;
  logic [4:0] part_sink_q;
  logic [4:0] part_sink2_q;
  logic [NEED_ACC_W-1:0] acc_ring_q;
  logic [NEED_ACC_W-1:0] acc_global_q;
  logic [NEED_ACC_W-1:0] acc_sink_q;
  logic [NEED_ACC_W-1:0] acc_sink2_q;
  logic need_in_use;
  logic need_restart;
  logic [RING_LEN_W-1:0] ring_len;

  assign layer_o = need_layer_q;

  // Format and softmax scale do not change what a sequence needs
  logic unused_need_fields;
  assign unused_need_fields = ^{cfg_i.fmt, cfg_i.sm_scale};
  assign need_in_use = (LAYER_CNT_W'(need_layer_q) < num_layers_i);
  assign need_restart = (need_bank_q != active_i);
  assign ring_len = ring_length(need_window_q);

  // Pick one layer, then form its share
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_bank_q <= 1'b0;
      need_run_q <= 1'b1;
      need_layer_q <= '0;
      need_sel_q <= 1'b0;
      need_sel_last_q <= 1'b0;
      need_use_q <= 1'b0;
      need_local_q <= 1'b0;
      need_heads_q <= '0;
      need_sinks_q <= '0;
      need_window_q <= '0;
      need_part_q <= 1'b0;
      need_last_q <= 1'b0;
      part_ring_q <= '0;
      part_global_q <= '0;
      part_sink_q <= '0;
      part_sink2_q <= '0;
    end else begin
      need_sel_q <= need_run_q && !need_restart;
      need_sel_last_q <= need_run_q && !need_restart && (need_layer_q == LAYER_W'(LAYERS - 1));
      need_use_q <= need_in_use;
      need_local_q <= (cfg_i.kind == KIND_LOCAL);
      need_heads_q <= cfg_i.kv_heads;
      need_sinks_q <= cfg_i.sinks;
      need_window_q <= cfg_i.window;
      need_part_q <= need_sel_q && !need_restart;
      need_last_q <= need_sel_last_q && !need_restart;
      part_ring_q <= '0;
      part_global_q <= '0;
      part_sink_q <= '0;
      part_sink2_q <= '0;
      if (need_use_q && need_local_q) begin
        part_ring_q <= RING_PAGES_W'(ring_len) * RING_PAGES_W'(need_heads_q);
        if (need_sinks_q != '0) part_sink_q <= need_heads_q;
        if (need_sinks_q > 7'd32) part_sink2_q <= need_heads_q;
      end else if (need_use_q) begin
        part_global_q <= need_heads_q;
      end
      if (need_restart) begin
        need_bank_q  <= active_i;
        need_run_q   <= 1'b1;
        need_layer_q <= '0;
      end else if (need_run_q) begin
        need_layer_q <= need_layer_q + 1'b1;
        if (need_layer_q == LAYER_W'(LAYERS - 1)) need_run_q <= 1'b0;
      end
    end
  end

  // Accumulate the shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_valid_q <= 1'b0;
      acc_ring_q   <= '0;
      acc_global_q <= '0;
      acc_sink_q   <= '0;
      acc_sink2_q  <= '0;
    end else if (need_restart) begin
      need_valid_q <= 1'b0;
      acc_ring_q   <= '0;
      acc_global_q <= '0;
      acc_sink_q   <= '0;
      acc_sink2_q  <= '0;
    end else if (need_part_q) begin
      acc_ring_q   <= acc_ring_q + NEED_ACC_W'(part_ring_q);
      acc_global_q <= acc_global_q + NEED_ACC_W'(part_global_q);
      acc_sink_q   <= acc_sink_q + NEED_ACC_W'(part_sink_q);
      acc_sink2_q  <= acc_sink2_q + NEED_ACC_W'(part_sink2_q);
      if (need_last_q) need_valid_q <= 1'b1;
    end
  end

  // Saturate the ring sum, which can pass the field only when no pool could serve it
  always_comb begin
    seq_need_o.valid = need_valid_q && !need_restart;
    seq_need_o.ring_pages = acc_ring_q[RES_W] ? '1 : acc_ring_q[RES_W-1:0];
    seq_need_o.global_heads = acc_global_q[RES_W-1:0];
    seq_need_o.sink_heads = acc_sink_q[RES_W-1:0];
    seq_need_o.sink2_heads = acc_sink2_q[RES_W-1:0];
  end

`ifndef SYNTHESIS
  a_need_valid_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_need_o.valid |-> !need_run_q);
`endif

endmodule
