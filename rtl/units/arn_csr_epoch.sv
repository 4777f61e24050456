// Epoch banks of the layer and scale tables

module arn_csr_epoch #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alive_i,
    // Host access to the shadow bank
    input  logic                                        layer_we_i,
    input  logic                 [arn_pkg::LAYER_W-1:0] layer_widx_i,
    input  logic                 [                 1:0] layer_wfield_i,
    input  logic                 [                31:0] layer_wdata_i,
    output logic                 [                31:0] layer_wold_o,
    input  logic                 [arn_pkg::LAYER_W-1:0] layer_ridx_i,
    input  logic                 [                 1:0] layer_rfield_i,
    output logic                 [                31:0] layer_rword_o,
    input  logic                                        num_layers_we_i,
    input  logic                 [                 6:0] num_layers_wdata_i,
    output logic                 [                 6:0] num_layers_shadow_o,
    output logic                 [                 6:0] num_layers_active_o,
    input  logic                                        scale_re_i,
    input  logic                 [                 9:0] scale_raddr_i,
    output logic                 [                63:0] scale_rdata_o,
    input  logic                                        scale_we_i,
    input  logic                 [                 9:0] scale_waddr_i,
    input  logic                 [                63:0] scale_wdata_i,
    input  logic                                        scale_rmw_i,
    output logic                                        act_free_o,
    input  logic                                        host_idle_i,
    input  logic                                        page_16k_i,
    input  logic                 [                 4:0] bt_table_log2_i,
    output logic                                        commit_take_o,
    output logic                                        copy_busy_o,
    output logic                                        commit_busy_o,
    output logic                                        commit_hold_o,
    output logic                                        shadow_lock_o,
    output logic                                        resize_flip_o,
    // Snapshot for dispatch
    input  logic                                        snap_req_valid_i,
    output logic                                        snap_req_ready_o,
    input  arn_pkg::snap_req_t                          snap_req_i,
    output logic                                        snap_rsp_valid_o,
    output arn_pkg::snap_rsp_t                          snap_rsp_o,
    // Layer look-up for the walkers
    input  logic                                        lcfg_req_valid_i,
    output logic                                        lcfg_req_ready_o,
    input  logic                 [arn_pkg::LAYER_W-1:0] lcfg_req_layer_i,
    output logic                                        lcfg_rsp_valid_o,
    output arn_pkg::layer_cfg_t                         lcfg_rsp_o,
    // Commit handshake
    input  logic                                        commit_req_valid_i,
    output logic                                        commit_req_ready_o,
    input  arn_pkg::commit_req_t                        commit_req_i,
    output logic                                        commit_rsp_valid_o,
    output arn_pkg::commit_rsp_t                        commit_rsp_o,
    input  logic                                        commit_go_valid_i,
    input  arn_pkg::commit_go_t                         commit_go_i,
    output logic                 [arn_pkg::EPOCH_W-1:0] epoch_o,
    // Pages a sequence needs under the active bank
    output arn_pkg::seq_need_t                          seq_need_o
);

  import arn_pkg::*;

  localparam int unsigned LAYERS = CFG.MAX_LAYERS;
  localparam int unsigned HEADS = CFG.MAX_KV_HEADS;
  localparam int unsigned LAYER_IDX_W = $clog2(LAYERS);
  localparam int unsigned HEAD_IDX_W = $clog2(HEADS);
  localparam int unsigned SCALE_W = LAYER_W + KVH_W;
  localparam int unsigned SCALE_IDX_W = LAYER_IDX_W + HEAD_IDX_W;
  localparam int unsigned SCALES = 1 << SCALE_IDX_W;

  // Heads below a layer's KV head count
  function automatic logic [HEADS-1:0] head_mask(input logic [4:0] kv_heads);
    logic [HEADS:0] ones;
    ones = (HEADS + 1)'(1) << kv_heads;
    return HEADS'(ones - 1'b1);
  endfunction

  // Layers of the register map past the configured table
  function automatic logic layer_mapped(input logic [LAYER_W-1:0] layer);
    return (32'(layer) < LAYERS);
  endfunction

  // Table row of a scale entry of the register map
  function automatic logic [SCALE_IDX_W-1:0] scale_row(input logic [SCALE_W-1:0] entry);
    return {entry[KVH_W+:LAYER_IDX_W], entry[HEAD_IDX_W-1:0]};
  endfunction

  localparam int unsigned LAYER_CNT_W = LAYER_W + 1;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;

  typedef enum logic [1:0] {
    CM_IDLE,
    CM_CHECK,
    CM_HELD,
    CM_RESP
  } cm_state_e;

  // Register view of one layer entry
  function automatic logic [31:0] layer_word(input layer_cfg_t cfg, input logic [1:0] field);
    logic [31:0] word;
    word = '0;
    unique case (field)
      2'd0: begin
        word[0] = cfg.kind;
        word[1] = cfg.fmt;
        word[8:4] = cfg.kv_heads;
        word[22:16] = cfg.sinks;
      end
      2'd1: word[15:0] = cfg.window;
      2'd2: word = cfg.sm_scale;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic layer_cfg_t layer_update(input layer_cfg_t cfg, input logic [1:0] field,
                                              input logic [31:0] word);
    layer_cfg_t result;
    result = cfg;
    unique case (field)
      2'd0: begin
        result.kind = layer_kind_e'(word[0]);
        result.fmt = kv_fmt_e'(word[1]);
        result.kv_heads = word[8:4];
        result.sinks = word[22:16];
      end
      2'd1: result.window = word[15:0];
      2'd2: result.sm_scale = word;
      default: result = cfg;
    endcase
    return result;
  endfunction

  // Fields that may change only with no sequence open
  function automatic logic [13:0] layer_shape(input layer_cfg_t cfg);
    logic [47:0] unused_fields;
    unused_fields = {cfg.window, cfg.sm_scale};
    return {cfg.kind, cfg.fmt, cfg.kv_heads, cfg.sinks};
  endfunction

  // Banks
  logic active_q;
  logic [LAYERS-1:0] bank_sel_q;
  logic shadow;
  logic [EPOCH_W-1:0] epoch_q;
  layer_cfg_t bank0_q[LAYERS];
  layer_cfg_t bank1_q[LAYERS];
  logic [LAYER_CNT_W-1:0] num_layers_q[2];
  // The active layer count has its own register, which changes only at a flip, so that the
  // settings output does not wait for the bank select to reach every layer mux
  logic [LAYER_CNT_W-1:0] num_layers_active_q;
  logic [LAYERS-1:0] layer_dirty_q;
  logic num_layers_dirty_q;
  logic [LAYERS-1:0][HEADS-1:0] scale_dirty_q;
  logic [LAYERS-1:0][HEADS-1:0] scale_diff_q;
  logic [LAYERS-1:0] scale_dirty_layer;
  logic scale_dirty_any;
  layer_cfg_t active_cfg[LAYERS];
  layer_cfg_t shadow_cfg[LAYERS];

  assign shadow = !active_q;

  // Each layer's bank muxes take their select from a copy of the active bank flag of their own,
  // because one flag would drive some eight thousand mux inputs and slow every control path on it
  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      active_cfg[l] = bank_sel_q[l] ? bank1_q[l] : bank0_q[l];
      shadow_cfg[l] = bank_sel_q[l] ? bank0_q[l] : bank1_q[l];
      scale_dirty_layer[l] = |scale_dirty_q[l];
    end
  end
  assign scale_dirty_any = |scale_dirty_layer;

  // Unmapped layers never reach here, because the address decode leaves them out
  assign layer_wold_o = layer_word(shadow_cfg[layer_widx_i[LAYER_IDX_W-1:0]], layer_wfield_i);
  assign layer_rword_o = layer_word(shadow_cfg[layer_ridx_i[LAYER_IDX_W-1:0]], layer_rfield_i);
  assign num_layers_shadow_o = num_layers_q[shadow];
  assign num_layers_active_o = num_layers_active_q;

  // Give each scale RAM one role by bank
  // The active bank serves snapshots and the copy source, and the shadow bank serves the host
  // and the copy destination.
  logic act_re;
  logic [SCALE_IDX_W-1:0] act_raddr;
  logic act_sel_q;
  logic shd_sel_q;
  logic shd_we;
  logic [SCALE_IDX_W-1:0] shd_waddr;
  logic [63:0] shd_wdata;
  logic [SCALE_IDX_W-1:0] host_raddr;
  logic [1:0] ram_re;
  logic [1:0][SCALE_IDX_W-1:0] ram_raddr;
  logic [1:0] ram_we;
  logic [1:0][63:0] ram_rdata;
  logic [63:0] act_rdata;

  assign host_raddr = scale_row(scale_raddr_i);

  for (genvar b = 0; b < 2; b++) begin : g_scale_ram
    assign ram_re[b] = (active_q == 1'(b)) ? act_re : scale_re_i;
    assign ram_raddr[b] = (active_q == 1'(b)) ? act_raddr : host_raddr;
    assign ram_we[b] = (active_q != 1'(b)) && shd_we;

    arn_ram_1r1w #(
        .WORDS(SCALES),
        .WIDTH(64)
    ) u_scale (
        .clk_i  (clk_i),
        .we_i   (ram_we[b]),
        .waddr_i(shd_waddr),
        .wdata_i(shd_wdata),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Steer read data by the bank that was read, which a flip may have renamed since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_sel_q <= 1'b0;
      shd_sel_q <= 1'b1;
    end else begin
      if (act_re) act_sel_q <= active_q;
      if (scale_re_i) shd_sel_q <= shadow;
    end
  end
  assign act_rdata = ram_rdata[act_sel_q];
  assign scale_rdata_o = ram_rdata[shd_sel_q];

  // Commit
  cm_state_e cm_state_q;
  logic commit_take;
  logic commit_any_open_q;
  logic commit_resize_q;
  logic shape_diff;
  logic shape_diff_q;
  logic flipped_q;
  logic commit_rsp_valid_q;
  commit_rsp_t commit_rsp_q;
  logic copy_busy_q;
  logic copy_layers;

  assign commit_req_ready_o = alive_i && (cm_state_q == CM_IDLE) && host_idle_i && !copy_busy_q;
  assign commit_take = commit_req_valid_i && commit_req_ready_o;
  assign copy_layers = (cm_state_q == CM_RESP) && flipped_q;

  // The check reads only the open flag and the opcode
  logic unused_commit_fields;
  assign unused_commit_fields = ^{commit_req_i.ring, commit_req_i.arg};

  // Grow and changed layers of a window change, summed again after every change of a bank
  logic grow_restart;
  logic [LAYER_W-1:0] grow_layer;
  logic grow_valid;
  logic [RES_W-1:0] grow_pages;
  logic [LAYERS_MAX-1:0] grow_layers;

  // Softmax-scale writes leave the sum alone, so that a rescale commit does not wait for it
  assign grow_restart = (layer_we_i && !layer_wfield_i[1]) || num_layers_we_i || copy_layers;

  arn_csr_grow #(
      .CFG(CFG)
  ) u_grow (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (grow_restart),
      .layer_o            (grow_layer),
      .active_i           (active_cfg[grow_layer[LAYER_IDX_W-1:0]]),
      .shadow_i           (shadow_cfg[grow_layer[LAYER_IDX_W-1:0]]),
      .num_layers_active_i(num_layers_active_q),
      .num_layers_shadow_i(num_layers_q[shadow]),
      .valid_o            (grow_valid),
      .grow_pages_o       (grow_pages),
      .layers_o           (grow_layers)
  );

  // Check the shadow every cycle. A commit reads the result one cycle after it is taken.
  // Values must be in range in every layer below NUM_LAYERS, and with a sequence open
  // the shape and the FP8 scales must stay as they are.
  logic shadow_bad;
  logic shadow_bad_q;
  logic [LAYER_CNT_W-1:0] nl_shadow;
  logic [19:0] table_entries;

  assign nl_shadow = num_layers_q[shadow];
  assign table_entries = (bt_table_log2_i < 5'd2) ? 20'd1 : (20'd1 << (bt_table_log2_i - 5'd2));

  always_comb begin
    shadow_bad = (nl_shadow > LAYER_CNT_W'(LAYERS));
    shape_diff = (num_layers_q[0] != num_layers_q[1]);
    for (int l = 0; l < LAYERS; l++) begin
      logic [11:0] ring_need;
      ring_need = 12'd4 + 12'((32'(shadow_cfg[l].window) + 31) >> 5);
      if (LAYER_CNT_W'(l) < nl_shadow) begin
        if ((shadow_cfg[l].kv_heads == 5'd0) || (shadow_cfg[l].kv_heads > 5'(HEADS)))
          shadow_bad = 1'b1;
        if (shadow_cfg[l].sinks > 7'd64) shadow_bad = 1'b1;
        if ((shadow_cfg[l].fmt == FMT_BF16) && !page_16k_i) shadow_bad = 1'b1;
        if ((shadow_cfg[l].kind == KIND_LOCAL) && ((shadow_cfg[l].window == 16'd0) || (shadow_cfg[l].window > 16'h8000))) begin
          shadow_bad = 1'b1;
        end
        if ((shadow_cfg[l].kind == KIND_LOCAL) && (20'(ring_need) > table_entries))
          shadow_bad = 1'b1;
        if (layer_shape(bank0_q[l]) != layer_shape(bank1_q[l])) shape_diff = 1'b1;
        if ((shadow_cfg[l].fmt == FMT_FP8) && ((scale_diff_q[l] & head_mask(
                shadow_cfg[l].kv_heads
            )) != '0))
          shape_diff = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_state_q <= CM_IDLE;
      commit_any_open_q <= 1'b0;
      commit_resize_q <= 1'b0;
      shape_diff_q <= 1'b0;
      shadow_bad_q <= 1'b0;
      flipped_q <= 1'b0;
      commit_rsp_valid_q <= 1'b0;
      commit_rsp_q <= '0;
      active_q <= 1'b0;
      bank_sel_q <= '0;
      num_layers_active_q <= '0;
      epoch_q <= '0;
    end else begin
      shape_diff_q <= shape_diff;
      shadow_bad_q <= shadow_bad;
      commit_rsp_valid_q <= 1'b0;
      unique case (cm_state_q)
        CM_IDLE: begin
          if (commit_take) begin
            cm_state_q <= CM_CHECK;
            commit_any_open_q <= commit_req_i.any_open;
            commit_resize_q <= (commit_req_i.opcode == OP_POOL_RESIZE);
          end
        end

        // A pool resize only steps the epoch. A window change waits for its grow sum, then
        // holds until cmd has reserved the grow.
        CM_CHECK: begin
          commit_rsp_q <= '0;
          if (commit_resize_q) begin
            cm_state_q <= CM_RESP;
            commit_rsp_valid_q <= 1'b1;
            flipped_q <= 1'b0;
            epoch_q <= epoch_q + 1'b1;
            commit_rsp_q.status <= ST_OK;
            commit_rsp_q.epoch <= epoch_q + 1'b1;
          end else if (shadow_bad_q || (commit_any_open_q && shape_diff_q)) begin
            cm_state_q <= CM_RESP;
            commit_rsp_valid_q <= 1'b1;
            flipped_q <= 1'b0;
            commit_rsp_q.status <= ST_CONFIG_INVALID;
            commit_rsp_q.epoch <= epoch_q;
          end else if (grow_valid && (grow_layers != '0)) begin
            cm_state_q <= CM_HELD;
            commit_rsp_valid_q <= 1'b1;
            commit_rsp_q.status <= ST_OK;
            commit_rsp_q.epoch <= epoch_q;
            commit_rsp_q.hold <= 1'b1;
            commit_rsp_q.grow_pages <= grow_pages;
            commit_rsp_q.layers <= grow_layers;
          end else if (grow_valid) begin
            cm_state_q <= CM_RESP;
            commit_rsp_valid_q <= 1'b1;
            flipped_q <= 1'b1;
            active_q <= !active_q;
            bank_sel_q <= {LAYERS{shadow}};
            num_layers_active_q <= num_layers_q[shadow];
            epoch_q <= epoch_q + 1'b1;
            commit_rsp_q.status <= ST_OK;
            commit_rsp_q.epoch <= epoch_q + 1'b1;
          end
        end

        // Flip on a go, or give up the commit when cmd could not reserve the grow
        CM_HELD: begin
          if (commit_go_valid_i) begin
            cm_state_q <= CM_RESP;
            commit_rsp_valid_q <= 1'b1;
            commit_rsp_q <= '0;
            if (commit_go_i.flip) begin
              flipped_q <= 1'b1;
              active_q <= !active_q;
              bank_sel_q <= {LAYERS{shadow}};
              num_layers_active_q <= num_layers_q[shadow];
              epoch_q <= epoch_q + 1'b1;
              commit_rsp_q.status <= ST_OK;
              commit_rsp_q.epoch <= epoch_q + 1'b1;
            end else begin
              flipped_q <= 1'b0;
              commit_rsp_q.status <= ST_RETRY;
              commit_rsp_q.epoch <= epoch_q;
            end
          end
        end

        CM_RESP: cm_state_q <= CM_IDLE;
        default: cm_state_q <= CM_IDLE;
      endcase
    end
  end

  assign commit_take_o = commit_take;
  assign commit_busy_o = copy_busy_q || (cm_state_q != CM_IDLE);

  // Host writes other than ring writes pause through the check and the flip, and shadow writes
  // are dropped while a window change is held, so the shadow that passed the check is the one
  // that flips
  assign commit_hold_o = (cm_state_q == CM_CHECK) || (cm_state_q == CM_RESP);
  assign shadow_lock_o = copy_busy_q || (cm_state_q == CM_HELD);
  assign resize_flip_o = (cm_state_q == CM_CHECK) && commit_resize_q;
  assign copy_busy_o = copy_busy_q;
  assign commit_rsp_valid_o = commit_rsp_valid_q;
  assign commit_rsp_o = commit_rsp_q;
  assign epoch_o = epoch_q;

  // Shadow writes and the copy forward
  logic [LAYER_IDX_W-1:0] copy_layer_q;
  logic [HEAD_IDX_W-1:0] copy_head;
  logic copy_issue;
  logic copy_wr_q;
  logic [SCALE_IDX_W-1:0] copy_idx_q;
  logic [LAYER_IDX_W-1:0] layer_wrow;
  logic [LAYER_IDX_W-1:0] scale_wlayer;
  logic [HEAD_IDX_W-1:0] scale_whead;
  logic snap_take;
  logic rmw_q;

  assign layer_wrow   = layer_widx_i[LAYER_IDX_W-1:0];
  assign scale_wlayer = scale_waddr_i[KVH_W+:LAYER_IDX_W];
  assign scale_whead  = scale_waddr_i[HEAD_IDX_W-1:0];

  // Layer entries are flops, so the whole dirty set moves in the response cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LAYERS; l++) begin
        bank0_q[l] <= '0;
        bank1_q[l] <= '0;
      end
      num_layers_q[0] <= '0;
      num_layers_q[1] <= '0;
      layer_dirty_q <= '0;
      num_layers_dirty_q <= 1'b0;
    end else if (copy_layers) begin
      for (int l = 0; l < LAYERS; l++) begin
        if (layer_dirty_q[l]) begin
          if (bank_sel_q[l]) bank0_q[l] <= bank1_q[l];
          else bank1_q[l] <= bank0_q[l];
        end
      end
      if (num_layers_dirty_q) num_layers_q[shadow] <= num_layers_active_q;
      layer_dirty_q <= '0;
      num_layers_dirty_q <= 1'b0;
    end else begin
      if (layer_we_i) begin
        if (shadow) begin
          bank1_q[layer_wrow] <= layer_update(bank1_q[layer_wrow], layer_wfield_i, layer_wdata_i);
        end else begin
          bank0_q[layer_wrow] <= layer_update(bank0_q[layer_wrow], layer_wfield_i, layer_wdata_i);
        end
        if (layer_wfield_i != 2'd3) layer_dirty_q[layer_wrow] <= 1'b1;
      end
      if (num_layers_we_i) begin
        num_layers_q[shadow] <= num_layers_wdata_i;
        num_layers_dirty_q   <= 1'b1;
      end
    end
  end

  // Lowest dirty head of the layer under copy
  always_comb begin
    copy_head = '0;
    for (int h = HEADS - 1; h >= 0; h--) begin
      if (scale_dirty_q[copy_layer_q][h]) copy_head = HEAD_IDX_W'(h);
    end
  end

  // Snapshots own the active read port, so the copy takes only idle cycles
  assign copy_issue = copy_busy_q && scale_dirty_layer[copy_layer_q] && !snap_take;

  // Walk the scale rows one layer at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q <= 1'b0;
      copy_layer_q <= '0;
      copy_wr_q <= 1'b0;
      copy_idx_q <= '0;
      scale_dirty_q <= '0;
      scale_diff_q <= '0;
      rmw_q <= 1'b0;
    end else begin
      rmw_q <= scale_rmw_i;

      // Mark scales that differ from the active bank until the flip, after which the copy
      // makes both equal
      if (copy_layers) scale_diff_q <= '0;
      if (scale_we_i) begin
        scale_diff_q[scale_wlayer][scale_whead] <= (scale_wdata_i != act_rdata);
      end

      copy_wr_q <= copy_issue;
      if (copy_issue) copy_idx_q <= {copy_layer_q, copy_head};
      if (copy_layers && scale_dirty_any) begin
        copy_busy_q  <= 1'b1;
        copy_layer_q <= '0;
      end else if (copy_busy_q && !scale_dirty_layer[copy_layer_q]) begin
        if (copy_layer_q == LAYER_IDX_W'(LAYERS - 1)) copy_busy_q <= 1'b0;
        else copy_layer_q <= copy_layer_q + 1'b1;
      end
      if (copy_issue) scale_dirty_q[copy_layer_q][copy_head] <= 1'b0;
      if (scale_we_i) scale_dirty_q[scale_wlayer][scale_whead] <= 1'b1;
    end
  end

  // Shadow write port, shared because host writes are dropped while the copy runs
  always_comb begin
    shd_we = scale_we_i || copy_wr_q;
    shd_waddr = scale_we_i ? scale_row(scale_waddr_i) : copy_idx_q;
    shd_wdata = scale_we_i ? scale_wdata_i : act_rdata;
  end

  // Snapshot and layer look-up
  logic snap_s1_valid_q;
  layer_cfg_t snap_s1_cfg_q;
  logic snap_s1_layer_ok_q;
  logic snap_s1_head_ok_q;
  logic lcfg_rsp_valid_q;
  layer_cfg_t lcfg_rsp_q;
  layer_cfg_t snap_cfg;
  logic snap_mapped;
  logic lcfg_mapped;
  layer_cfg_t lcfg_cfg;

  assign snap_req_ready_o = alive_i;
  assign snap_take = snap_req_valid_i && snap_req_ready_o;

  // Requests for layers past the table see an empty entry
  assign snap_mapped = layer_mapped(snap_req_i.layer);
  assign snap_cfg = snap_mapped ? active_cfg[snap_req_i.layer[LAYER_IDX_W-1:0]] : '0;
  assign lcfg_mapped = layer_mapped(lcfg_req_layer_i);
  assign lcfg_cfg = lcfg_mapped ? active_cfg[lcfg_req_layer_i[LAYER_IDX_W-1:0]] : '0;
  // The host merge reads the active pair beside the shadow pair to see whether it changes
  assign act_free_o = !snap_take;
  assign act_re = snap_take || copy_issue || scale_rmw_i;

  always_comb begin
    act_raddr = host_raddr;
    if (snap_take) act_raddr = scale_row({snap_req_i.layer, snap_req_i.kv_head});
    else if (copy_issue) act_raddr = {copy_layer_q, copy_head};
  end

  // Read the bank in stage one, and answer from its registers and the read scale pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_s1_valid_q  <= 1'b0;
      lcfg_rsp_valid_q <= 1'b0;
    end else begin
      snap_s1_valid_q  <= snap_take;
      lcfg_rsp_valid_q <= lcfg_req_valid_i && lcfg_req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_take) begin
      snap_s1_cfg_q <= snap_cfg;
      snap_s1_layer_ok_q <= (LAYER_CNT_W'(snap_req_i.layer) < num_layers_active_q);
      snap_s1_head_ok_q <= ({1'b0, snap_req_i.kv_head} < snap_cfg.kv_heads);
    end
    if (lcfg_req_valid_i && lcfg_req_ready_o) lcfg_rsp_q <= lcfg_cfg;
  end

  always_comb begin
    snap_rsp_o = '0;
    snap_rsp_o.layer_ok = snap_s1_layer_ok_q;
    snap_rsp_o.head_ok = snap_s1_head_ok_q;
    snap_rsp_o.snap.kind = snap_s1_cfg_q.kind;
    snap_rsp_o.snap.fmt = snap_s1_cfg_q.fmt;
    snap_rsp_o.snap.kv_heads = snap_s1_cfg_q.kv_heads;
    snap_rsp_o.snap.sinks = snap_s1_cfg_q.sinks;
    snap_rsp_o.snap.window = snap_s1_cfg_q.window;
    snap_rsp_o.snap.sm_scale = snap_s1_cfg_q.sm_scale;
    // A BF16 layer runs with unit scales whatever the table holds
    snap_rsp_o.snap.k_scale = (snap_s1_cfg_q.fmt == FMT_BF16) ? FP32_ONE : act_rdata[31:0];
    snap_rsp_o.snap.v_scale = (snap_s1_cfg_q.fmt == FMT_BF16) ? FP32_ONE : act_rdata[63:32];
  end

  assign snap_rsp_valid_o = snap_s1_valid_q;
  assign lcfg_req_ready_o = alive_i;
  assign lcfg_rsp_valid_o = lcfg_rsp_valid_q;
  assign lcfg_rsp_o = lcfg_rsp_q;

  // Sum what a sequence needs over the active layers
  logic [LAYER_W-1:0] need_layer;

  arn_csr_need #(
      .CFG(CFG)
  ) u_need (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_q),
      .layer_o     (need_layer),
      .cfg_i       (active_cfg[need_layer[LAYER_IDX_W-1:0]]),
      .num_layers_i(num_layers_active_q),
      .seq_need_o  (seq_need_o)
  );

  // Assertions

`ifndef SYNTHESIS
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_take |=> !commit_req_ready_o);
  a_no_host_write_while_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_busy_q |-> !(layer_we_i || num_layers_we_i || scale_we_i));
  a_go_only_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_go_valid_i |-> cm_state_q == CM_HELD);
  a_resize_keeps_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cm_state_q == CM_CHECK) && commit_resize_q |=> $stable(active_q));
  a_held_shadow_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cm_state_q == CM_HELD) |-> !grow_restart);
  a_no_host_write_during_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cm_state_q != CM_IDLE) |-> !(layer_we_i || num_layers_we_i || scale_we_i));
  a_shadow_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scale_we_i && copy_wr_q));
  a_snap_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_take |-> ##1 snap_rsp_valid_o);
  a_epoch_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      epoch_q
  ) |-> epoch_q == $past(
      epoch_q
  ) + 1'b1);
  a_bank_flip_with_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(active_q) |-> $changed(epoch_q));
  a_active_layers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      num_layers_q[active_q] <= LAYER_CNT_W'(LAYERS));
  a_bank_sel_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_sel_q == {LAYERS{active_q}});
  a_active_layers_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      num_layers_active_q == num_layers_q[active_q]);
  a_merge_has_active_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scale_we_i |-> rmw_q);
  a_rmw_not_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scale_rmw_i |-> !snap_take && !copy_issue);
  a_copy_done_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(copy_busy_q) |-> !scale_dirty_any);
`endif

endmodule
