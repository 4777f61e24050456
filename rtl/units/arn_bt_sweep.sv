// Background ring remap after a window change

module arn_bt_sweep #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  arn_pkg::glb_cfg_t                              glb_cfg_i,
    // Flip marker and the old epoch's jobs
    input  logic                                           flip_i,
    input  logic                [arn_pkg::LAYERS_MAX-1:0] flip_layers_i,
    input  logic                                           flip_parity_i,
    input  logic                [                  1:0]   epoch_busy_i,
    // Sequences that open and close
    input  logic                                           open_i,
    input  logic                [   arn_pkg::SEQ_W-1:0]   open_seq_i,
    input  logic                [  arn_pkg::ADDR_W-1:0]   open_base_i,
    input  logic                                           close_i,
    input  logic                [   arn_pkg::SEQ_W-1:0]   close_seq_i,
    // Ring lengths that OPEN and FORK lay out
    input  logic                                           laid_valid_i,
    input  logic                [ arn_pkg::LAYER_W-1:0]   laid_layer_i,
    input  logic                [                 10:0]   laid_len_i,
    // Length that the reservation of a table still counts from before the change
    input  logic                [   arn_pkg::SEQ_W-1:0]   counted_seq_i,
    input  logic                [ arn_pkg::LAYER_W-1:0]   counted_layer_i,
    input  logic                [   arn_pkg::KVH_W-1:0]   counted_head_i,
    output logic                [                 10:0]   counted_len_o,
    // Layer look-up, shared with the command walker
    input  logic                                           lcfg_allow_i,
    output logic                                           lcfg_req_valid_o,
    input  logic                                           lcfg_req_ready_i,
    output logic                [ arn_pkg::LAYER_W-1:0]   lcfg_req_layer_o,
    input  logic                                           lcfg_rsp_valid_i,
    input  arn_pkg::layer_cfg_t                            lcfg_rsp_i,
    output logic                                           lcfg_wait_o,
    // Layers still to remap
    output logic                [arn_pkg::LAYERS_MAX-1:0] pending_o,
    output logic                                           busy_o,
    // One table step at a time
    output logic                                           step_want_o,
    input  logic                                           step_take_i,
    input  logic                                           step_done_i,
    output logic                [   arn_pkg::SEQ_W-1:0]   step_seq_o,
    output logic                [ arn_pkg::LAYER_W-1:0]   step_layer_o,
    output logic                [   arn_pkg::KVH_W-1:0]   step_kv_head_o,
    output logic                [  arn_pkg::ADDR_W-1:0]   step_table_o,
    output logic                [                 10:0]   step_ring_len_o,
    output logic                [                 10:0]   step_counted_len_o
);

  import arn_pkg::*;

  localparam int unsigned SEQS = CFG.NUM_SEQ;
  localparam int unsigned SEQ_CNT_W = $clog2(SEQS);
  localparam int unsigned HEAD_CNT_W = KVH_W + 1;
  localparam int unsigned RING_LEN_W = 11;

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_LCFG,
    SW_LCFG_WAIT,
    SW_SEQ,
    SW_BASE,
    SW_WANT,
    SW_RUN
  } sweep_state_e;

  sweep_state_e state_q;

  // Pending layers and the drain of the old epoch
  logic [LAYERS_MAX-1:0] pending_q;
  logic old_parity_q;
  logic drained_q;
  logic layer_done;
  logic [LAYERS_MAX-1:0] pending_clear;

  // Walk position
  logic [LAYER_W-1:0] layer_q;
  logic [SEQ_W-1:0] seq_q;
  logic [HEAD_CNT_W-1:0] head_q;
  logic [HEAD_CNT_W-1:0] kv_heads_q;
  logic [RING_LEN_W-1:0] ring_len_q;
  logic [ADDR_W-1:0] base_q;
  logic last_seq;
  logic seq_open;
  logic reopened;

  // Open sequences and their block-table bases
  logic [SEQS-1:0] open_q;
  logic base_re;
  logic [ADDR_W-1:0] base_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (close_i) open_q[close_seq_i] <= 1'b0;
      if (open_i) open_q[open_seq_i] <= 1'b1;
    end
  end

  arn_ram_sp #(
      .WORDS(SEQS),
      .WIDTH(ADDR_W)
  ) u_base (
      .clk_i  (clk_i),
      .en_i   (open_i || base_re),
      .we_i   (open_i),
      .addr_i (open_i ? SEQ_CNT_W'(open_seq_i) : SEQ_CNT_W'(seq_q)),
      .wdata_i(open_base_i),
      .rdata_o(base_rdata)
  );

  assign last_seq = (32'(seq_q) == SEQS - 1);
  assign seq_open = open_q[seq_q];
  assign reopened = open_i && (open_seq_i == seq_q);
  assign base_re = (state_q == SW_SEQ) && seq_open && !open_i;

  // Sequences whose tables were laid out before the change
  logic [SEQS-1:0] before_q;
  logic change;

  assign change = flip_i && (flip_layers_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else begin
      if (change) before_q <= open_q;
      if (close_i) before_q[close_seq_i] <= 1'b0;
      if (open_i) before_q[open_seq_i] <= 1'b0;
    end
  end

  // Lowest pending layer
  logic [LAYER_W-1:0] first_pending;

  always_comb begin
    first_pending = '0;
    for (int i = LAYERS_MAX - 1; i >= 0; i--) begin
      if (pending_q[i]) first_pending = LAYER_W'(i);
    end
  end

  // Layer kind, head count and the current ring length
  logic layer_remaps;

  assign layer_remaps = (lcfg_rsp_i.kind == KIND_LOCAL) && (lcfg_rsp_i.kv_heads != '0) &&
      (32'(layer_q) < 32'(glb_cfg_i.num_layers)) && (32'(layer_q) < CFG.MAX_LAYERS);
  assign layer_done = ((state_q == SW_SEQ) && !seq_open && last_seq) ||
      ((state_q == SW_WANT) && !seq_open && last_seq) ||
      ((state_q == SW_RUN) && step_done_i && (head_q + HEAD_CNT_W'(1) >= kv_heads_q) && last_seq) ||
      ((state_q == SW_LCFG_WAIT) && lcfg_rsp_valid_i && !layer_remaps);
  assign pending_clear = layer_done ? (LAYERS_MAX'(1) << layer_q) : '0;

  // Ring length of each layer before its pending change
  // Track it from the layouts of OPEN and FORK and from the end of each layer's remap, because
  // a table whose header write failed has no other record of the length its reservation counts.
  logic [CFG.MAX_LAYERS-1:0][RING_LEN_W-1:0] laid_q;

  for (genvar l = 0; l < CFG.MAX_LAYERS; l++) begin : g_laid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        laid_q[l] <= '0;
      end else if (layer_done && (32'(layer_q) == l) && (state_q != SW_LCFG_WAIT)) begin
        laid_q[l] <= ring_len_q;
      end else if (laid_valid_i && (32'(laid_layer_i) == l) && !pending_q[l] &&
                   !(change && flip_layers_i[l])) begin
        laid_q[l] <= laid_len_i;
      end
    end
  end

  // A table still counts the old length until the walk of its layer has passed it
  logic counted_walking;
  logic counted_passed;
  logic [RING_LEN_W-1:0] counted_laid;

  assign counted_walking = (layer_q == counted_layer_i) && ((state_q == SW_SEQ) ||
      (state_q == SW_BASE) || (state_q == SW_WANT) || (state_q == SW_RUN));
  assign counted_passed = counted_walking && ((seq_q > counted_seq_i) ||
      ((seq_q == counted_seq_i) && ((state_q == SW_WANT) || (state_q == SW_RUN)) &&
       (head_q > HEAD_CNT_W'(counted_head_i))));
  assign counted_laid = (32'(counted_layer_i) < CFG.MAX_LAYERS) ? laid_q[counted_layer_i] : '0;
  assign counted_len_o = (before_q[counted_seq_i] && pending_q[counted_layer_i] && !counted_passed) ?
      counted_laid : '0;
  assign lcfg_req_valid_o = (state_q == SW_LCFG) && lcfg_allow_i;
  assign lcfg_req_layer_o = layer_q;
  assign lcfg_wait_o = (state_q == SW_LCFG_WAIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SW_IDLE;
      pending_q <= '0;
      old_parity_q <= 1'b0;
      drained_q <= 1'b0;
      layer_q <= '0;
      seq_q <= '0;
      head_q <= '0;
      kv_heads_q <= '0;
      ring_len_q <= '0;
      base_q <= '0;
    end else begin
      // Mark changed layers and wait for the old epoch
      if (flip_i && (flip_layers_i != '0)) begin
        old_parity_q <= !flip_parity_i;
        drained_q <= 1'b0;
      end else if ((pending_q != '0) && !epoch_busy_i[old_parity_q]) begin
        drained_q <= 1'b1;
      end
      pending_q <= (pending_q & ~pending_clear) | (flip_i ? flip_layers_i : '0);

      unique case (state_q)
        SW_IDLE: begin
          if ((pending_q != '0) && drained_q && !(flip_i && (flip_layers_i != '0))) begin
            layer_q <= first_pending;
            state_q <= SW_LCFG;
          end
        end

        SW_LCFG: begin
          if (lcfg_req_valid_o && lcfg_req_ready_i) state_q <= SW_LCFG_WAIT;
        end

        SW_LCFG_WAIT: begin
          if (lcfg_rsp_valid_i) begin
            kv_heads_q <= HEAD_CNT_W'(lcfg_rsp_i.kv_heads);
            ring_len_q <= ring_length(lcfg_rsp_i.window);
            seq_q <= '0;
            state_q <= layer_remaps ? SW_SEQ : SW_IDLE;
          end
        end

        // Step through the open sequences
        SW_SEQ: begin
          if (!seq_open) begin
            if (last_seq) state_q <= SW_IDLE;
            else seq_q <= seq_q + SEQ_W'(1);
          end else if (base_re) begin
            state_q <= SW_BASE;
          end
        end

        SW_BASE: begin
          base_q  <= base_rdata;
          head_q  <= '0;
          state_q <= SW_WANT;
        end

        SW_WANT: begin
          if (!seq_open) begin
            if (last_seq) state_q <= SW_IDLE;
            else begin
              seq_q   <= seq_q + SEQ_W'(1);
              state_q <= SW_SEQ;
            end
          end else if (reopened) begin
            state_q <= SW_SEQ;
          end else if (step_take_i) begin
            state_q <= SW_RUN;
          end
        end

        default: begin
          if (step_done_i) begin
            if (head_q + HEAD_CNT_W'(1) < kv_heads_q) begin
              head_q  <= head_q + HEAD_CNT_W'(1);
              state_q <= SW_WANT;
            end else if (last_seq) begin
              state_q <= SW_IDLE;
            end else begin
              seq_q   <= seq_q + SEQ_W'(1);
              state_q <= SW_SEQ;
            end
          end
        end
      endcase
    end
  end

  assign pending_o = pending_q;
  assign busy_o = (pending_q != '0);
  assign step_want_o = (state_q == SW_WANT) && seq_open && !reopened;
  assign step_seq_o = seq_q;
  assign step_layer_o = layer_q;
  assign step_kv_head_o = KVH_W'(head_q);
  assign step_table_o = base_q + (ADDR_W'({layer_q, KVH_W'(head_q)}) << glb_cfg_i.bt_table_log2);
  assign step_ring_len_o = ring_len_q;
  assign step_counted_len_o = (before_q[seq_q] && (32'(layer_q) < CFG.MAX_LAYERS)) ? laid_q[layer_q] :
      '0;

  // Unused fields
  logic unused;
  assign unused = ^{glb_cfg_i, lcfg_rsp_i.fmt, lcfg_rsp_i.sinks, lcfg_rsp_i.sm_scale};

`ifndef SYNTHESIS
  a_lcfg_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lcfg_req_valid_o && lcfg_req_ready_i |=> lcfg_rsp_valid_i);
  a_lcfg_ours :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SW_LCFG_WAIT) |-> lcfg_rsp_valid_i);
  a_take_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_take_i |-> step_want_o);
  a_done_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_i |-> state_q == SW_RUN);
  a_busy_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q != '0) |-> busy_o);
  a_walk_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != SW_IDLE) |-> drained_q && pending_q[layer_q]);
  a_one_change_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_i && (flip_layers_i != '0) |-> (pending_q == '0));
  a_step_on_open_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_take_i |-> open_q[seq_q]);
  a_no_close_under_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_i && (state_q == SW_RUN) |-> (close_seq_i != seq_q));
  a_open_close_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(open_i && close_i));
  a_step_before_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_take_i && (step_counted_len_o != '0) |-> before_q[seq_q] && pending_q[layer_q]);
  for (genvar l = 0; l < CFG.MAX_LAYERS; l++) begin : g_laid_held
    a_laid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_q[l] && !pending_clear[l] |=> $stable(
        laid_q[l]
    ));
  end
`endif

endmodule
