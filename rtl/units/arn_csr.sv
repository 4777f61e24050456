// Registers and epoch configuration

module arn_csr #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type axil_req_t = arn_pkg::axil_req_t,
    parameter type axil_rsp_t = arn_pkg::axil_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Register bus
    input  axil_req_t                                   axil_req_i,
    output axil_rsp_t                                   axil_rsp_o,
    // Settings
    output arn_pkg::glb_cfg_t                           glb_cfg_o,
    output arn_pkg::ring_cfg_t   [                 3:0] ring_cfg_o,
    input  arn_pkg::ring_sts_t   [                 3:0] ring_sts_i,
    output logic                                        pool_init_o,
    input  arn_pkg::pool_sts_t                          pool_sts_i,
    input  logic                                        engine_idle_i,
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
    input  logic                                        remap_busy_i,
    input  logic                                        remap_pending_i,
    output logic                 [arn_pkg::EPOCH_W-1:0] epoch_o,
    output arn_pkg::seq_need_t                          seq_need_o,
    // Errors
    input  logic                 [                 2:0] err_evt_valid_i,
    input  arn_pkg::err_evt_t    [                 2:0] err_evt_i,
    output logic                                        irq_error_o
);

  import arn_pkg::*;

  localparam int unsigned RINGS = 4;
  localparam int unsigned LAYERS = CFG.MAX_LAYERS;
  localparam int unsigned HEADS = CFG.MAX_KV_HEADS;
  localparam int unsigned SCALE_W = LAYER_W + KVH_W;
  localparam int unsigned POOL_W = PAGE_ID_W;
  localparam int unsigned ERR_W = ERR_BIT_REMAP + 1;

  typedef enum logic [2:0] {
    AREA_GLOBAL,
    AREA_RING,
    AREA_LAYER,
    AREA_SCALE,
    AREA_NONE
  } area_e;

  // Merge a write under its byte strobes
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value,
                                              input logic [31:0] new_value, input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Leave out the layer and scale entries past the configured table
  function automatic area_e decode_area(input logic [AXIL_ADDR_W-1:3] addr);
    if (addr[15:8] == 8'h00) return AREA_GLOBAL;
    if (addr[15:8] == 8'h01) return AREA_RING;
    if ((addr[15:10] == 6'b000100) && (32'(addr[9:4]) < LAYERS)) return AREA_LAYER;
    if ((addr[15:13] == 3'b001) && (32'(addr[12:7]) < LAYERS) && (32'(addr[6:3]) < HEADS)) begin
      return AREA_SCALE;
    end
    return AREA_NONE;
  endfunction

  // The register map keeps its default layout, and the tables index rows by address bits
  if ((LAYERS < 2) || (LAYERS > LAYERS_MAX) || ((LAYERS & (LAYERS - 1)) != 0) || (HEADS < 2) ||
      (HEADS > (1 << KVH_W)) || ((HEADS & (HEADS - 1)) != 0)) begin : g_shape_check
    $error(
        "arn_csr needs MAX_LAYERS and MAX_KV_HEADS powers of two, from 2 to %0d and %0d",
        LAYERS_MAX,
        1 << KVH_W
    );
  end

  // Ports come up after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Register bus
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_now;
  logic wr_drop;
  logic wr_idle;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic [31:0] rd_value;
  logic scale_rmw;
  logic shd_re;
  logic [SCALE_W-1:0] shd_raddr;
  logic [63:0] shd_rdata;
  logic merge_write;
  logic [SCALE_W-1:0] shd_waddr;
  logic [63:0] shd_wdata;
  logic commit_hold;
  logic commit_take;
  logic shadow_lock;
  logic act_free;
  area_e wr_area;
  area_e rd_area;
  logic wr_shadow_target;

  // Pass ring writes through a commit check
  // No ring register takes part in the check, so a doorbell must not wait for it.
  arn_csr_bus #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_bus (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alive_i      (alive_q),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data),
      .wr_strb_o    (wr_strb),
      .wr_scale_i   (wr_area == AREA_SCALE),
      .wr_shadow_i  (wr_shadow_target),
      .commit_hold_i(commit_hold && (wr_area != AREA_RING)),
      .commit_take_i(commit_take),
      .shadow_lock_i(shadow_lock),
      .act_free_i   (act_free),
      .wr_now_o     (wr_now),
      .wr_drop_o    (wr_drop),
      .wr_idle_o    (wr_idle),
      .rd_addr_o    (rd_addr),
      .rd_scale_i   (rd_area == AREA_SCALE),
      .rd_value_i   (rd_value),
      .scale_rmw_o  (scale_rmw),
      .scale_re_o   (shd_re),
      .scale_raddr_o(shd_raddr),
      .scale_rdata_i(shd_rdata),
      .scale_we_o   (merge_write),
      .scale_waddr_o(shd_waddr),
      .scale_wdata_o(shd_wdata)
  );

  // Decode the write address
  logic [LAYER_W-1:0] wr_layer;
  logic [1:0] wr_field;
  logic [1:0] wr_ring;
  logic [5:0] wr_ring_reg;
  logic [7:0] wr_global_reg;

  assign wr_area = decode_area(wr_addr[AXIL_ADDR_W-1:3]);
  assign wr_layer = wr_addr[LAYER_W+3:4];
  assign wr_field = wr_addr[3:2];
  assign wr_ring = wr_addr[7:6];
  assign wr_ring_reg = {wr_addr[5:2], 2'b00};
  assign wr_global_reg = {wr_addr[7:2], 2'b00};
  assign wr_shadow_target = (wr_area == AREA_LAYER) || (wr_area == AREA_SCALE) ||
      ((wr_area == AREA_GLOBAL) && (wr_global_reg == REG_NUM_LAYERS[7:0]));

  // Decode the read address
  logic [1:0] rd_ring;
  logic [5:0] rd_ring_reg;
  logic [7:0] rd_global_reg;
  logic [LAYER_W-1:0] rd_layer;

  assign rd_area = decode_area(rd_addr[AXIL_ADDR_W-1:3]);
  assign rd_ring = rd_addr[7:6];
  assign rd_ring_reg = {rd_addr[5:2], 2'b00};
  assign rd_global_reg = {rd_addr[7:2], 2'b00};
  assign rd_layer = rd_addr[LAYER_W+3:4];

  // Registers are word aligned
  logic unused_byte_offset;
  assign unused_byte_offset = ^{rd_addr[1:0], wr_addr[1:0]};

  // Shadow bank state
  logic layer_write;
  logic num_layers_write;
  logic [31:0] layer_wold;
  logic [31:0] layer_rword;
  logic [6:0] num_layers_shadow;
  logic [6:0] num_layers_active;
  logic commit_busy;
  logic copy_busy;
  logic resize_flip;

  // Global and ring registers
  logic ctrl_enable_q;
  logic pool_init_q;
  logic [ADDR_W-1:0] kv_base_q;
  logic page_16k_q;
  logic [4:0] bt_table_log2_q;
  logic [POOL_W-1:0] pool_local_size_q;
  logic [POOL_W-1:0] pool_global_size_q;
  logic [ERR_W-1:0] err_enable_q;
  logic [RINGS-1:0][ADDR_W-1:0] sq_base_q;
  logic [RINGS-1:0][ADDR_W-1:0] cq_base_q;
  logic [RINGS-1:0][3:0] size_log2_q;
  logic [RINGS-1:0][RING_IDX_W-1:0] sq_tail_q;
  logic [RINGS-1:0][RING_IDX_W-1:0] cq_head_q;
  logic [RINGS-1:0] ring_enable_q;
  logic [RINGS-1:0][3:0] weight_q;
  logic [RINGS-1:0] ring_reset_q;
  logic [31:0] wr_old;
  logic [31:0] wr_value;
  logic err_log_clear;
  logic [ERR_W-1:0] err_clear;
  logic [ERR_W-1:0] wr_clear_bits;

  // Current register value under the write address
  always_comb begin
    wr_old = '0;
    unique case (wr_area)
      AREA_GLOBAL: begin
        unique case (wr_global_reg)
          REG_KV_BASE_LO[7:0]: wr_old = kv_base_q[31:0];
          REG_KV_BASE_HI[7:0]: wr_old = 32'(kv_base_q[ADDR_W-1:32]);
          REG_PAGE_CFG[7:0]: wr_old = {19'b0, bt_table_log2_q, 7'b0, page_16k_q};
          REG_NUM_LAYERS[7:0]: wr_old = 32'(num_layers_shadow);
          REG_POOL_LOCAL_SIZE[7:0]: wr_old = 32'(pool_local_size_q);
          REG_POOL_GLOBAL_SIZE[7:0]: wr_old = 32'(pool_global_size_q);
          REG_ERR_ENABLE[7:0]: wr_old = 32'(err_enable_q);
          default: wr_old = '0;
        endcase
      end
      AREA_RING: begin
        unique case (wr_ring_reg)
          RING_SQ_BASE_LO[5:0]: wr_old = sq_base_q[wr_ring][31:0];
          RING_SQ_BASE_HI[5:0]: wr_old = 32'(sq_base_q[wr_ring][ADDR_W-1:32]);
          RING_SIZE[5:0]: wr_old = 32'(size_log2_q[wr_ring]);
          RING_SQ_TAIL[5:0]: wr_old = 32'(sq_tail_q[wr_ring]);
          RING_CQ_BASE_LO[5:0]: wr_old = cq_base_q[wr_ring][31:0];
          RING_CQ_BASE_HI[5:0]: wr_old = 32'(cq_base_q[wr_ring][ADDR_W-1:32]);
          RING_CQ_HEAD[5:0]: wr_old = 32'(cq_head_q[wr_ring]);
          RING_CTRL[5:0]: wr_old = {20'b0, weight_q[wr_ring], 7'b0, ring_enable_q[wr_ring]};
          default: wr_old = '0;
        endcase
      end
      AREA_LAYER: wr_old = layer_wold;
      default: wr_old = '0;
    endcase
  end

  assign wr_value = merge_bytes(wr_old, wr_data, wr_strb);
  assign wr_clear_bits = ERR_W'(merge_bytes(32'b0, wr_data, wr_strb));
  assign err_log_clear = wr_now && (wr_area == AREA_GLOBAL) && (wr_global_reg == REG_ERR_LOG0[7:0]);
  assign err_clear = (wr_now && (wr_area == AREA_GLOBAL) &&
                      (wr_global_reg == REG_ERR_STATUS[7:0])) ? wr_clear_bits : '0;

  // Update global and ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      pool_init_q <= 1'b0;
      kv_base_q <= '0;
      page_16k_q <= 1'b0;
      bt_table_log2_q <= '0;
      pool_local_size_q <= '0;
      pool_global_size_q <= '0;
      err_enable_q <= '0;
      sq_base_q <= '0;
      cq_base_q <= '0;
      size_log2_q <= '0;
      sq_tail_q <= '0;
      cq_head_q <= '0;
      ring_enable_q <= '0;
      weight_q <= '0;
      ring_reset_q <= '0;
    end else begin
      pool_init_q  <= 1'b0;
      ring_reset_q <= '0;
      if (wr_now && (wr_area == AREA_GLOBAL)) begin
        unique case (wr_global_reg)
          REG_CTRL[7:0]: begin
            if (wr_strb[0]) begin
              ctrl_enable_q <= wr_data[0];
              pool_init_q   <= wr_data[1] && !pool_sts_i.init_busy;
            end
          end
          REG_KV_BASE_LO[7:0]: kv_base_q[31:0] <= wr_value;
          REG_KV_BASE_HI[7:0]: kv_base_q[ADDR_W-1:32] <= wr_value[ADDR_W-33:0];
          REG_PAGE_CFG[7:0]: begin
            page_16k_q <= wr_value[0];
            bt_table_log2_q <= wr_value[12:8];
          end
          REG_POOL_LOCAL_SIZE[7:0]: pool_local_size_q <= wr_value[POOL_W-1:0];
          REG_POOL_GLOBAL_SIZE[7:0]: pool_global_size_q <= wr_value[POOL_W-1:0];
          REG_ERR_ENABLE[7:0]: err_enable_q <= wr_value[ERR_W-1:0];
          default: ;
        endcase
      end

      // Take the sizes that a pool resize left
      if (resize_flip) begin
        pool_local_size_q  <= pool_sts_i.local_size;
        pool_global_size_q <= pool_sts_i.global_size;
      end
      if (wr_now && (wr_area == AREA_RING)) begin
        unique case (wr_ring_reg)
          RING_SQ_BASE_LO[5:0]: sq_base_q[wr_ring][31:0] <= wr_value;
          RING_SQ_BASE_HI[5:0]: sq_base_q[wr_ring][ADDR_W-1:32] <= wr_value[ADDR_W-33:0];
          RING_SIZE[5:0]: size_log2_q[wr_ring] <= wr_value[3:0];
          RING_SQ_TAIL[5:0]: sq_tail_q[wr_ring] <= wr_value[RING_IDX_W-1:0];
          RING_CQ_BASE_LO[5:0]: cq_base_q[wr_ring][31:0] <= wr_value;
          RING_CQ_BASE_HI[5:0]: cq_base_q[wr_ring][ADDR_W-1:32] <= wr_value[ADDR_W-33:0];
          RING_CQ_HEAD[5:0]: cq_head_q[wr_ring] <= wr_value[RING_IDX_W-1:0];
          RING_CTRL[5:0]: begin
            ring_enable_q[wr_ring] <= wr_value[0];
            weight_q[wr_ring] <= wr_value[11:8];
            if (wr_strb[0] && wr_data[1]) begin
              ring_reset_q[wr_ring] <= 1'b1;
              sq_tail_q[wr_ring] <= '0;
              cq_head_q[wr_ring] <= '0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Epoch banks
  assign layer_write = wr_now && (wr_area == AREA_LAYER);
  assign num_layers_write = wr_now && (wr_area == AREA_GLOBAL) &&
      (wr_global_reg == REG_NUM_LAYERS[7:0]);

  arn_csr_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alive_i            (alive_q),
      .layer_we_i         (layer_write),
      .layer_widx_i       (wr_layer),
      .layer_wfield_i     (wr_field),
      .layer_wdata_i      (wr_value),
      .layer_wold_o       (layer_wold),
      .layer_ridx_i       (rd_layer),
      .layer_rfield_i     (rd_addr[3:2]),
      .layer_rword_o      (layer_rword),
      .num_layers_we_i    (num_layers_write),
      .num_layers_wdata_i (wr_value[6:0]),
      .num_layers_shadow_o(num_layers_shadow),
      .num_layers_active_o(num_layers_active),
      .scale_rmw_i        (scale_rmw),
      .act_free_o         (act_free),
      .page_16k_i         (page_16k_q),
      .bt_table_log2_i    (bt_table_log2_q),
      .scale_re_i         (shd_re),
      .scale_raddr_i      (shd_raddr),
      .scale_rdata_o      (shd_rdata),
      .scale_we_i         (merge_write),
      .scale_waddr_i      (shd_waddr),
      .scale_wdata_i      (shd_wdata),
      .host_idle_i        (wr_idle),
      .commit_take_o      (commit_take),
      .copy_busy_o        (copy_busy),
      .commit_busy_o      (commit_busy),
      .commit_hold_o      (commit_hold),
      .shadow_lock_o      (shadow_lock),
      .resize_flip_o      (resize_flip),
      .snap_req_valid_i   (snap_req_valid_i),
      .snap_req_ready_o   (snap_req_ready_o),
      .snap_req_i         (snap_req_i),
      .snap_rsp_valid_o   (snap_rsp_valid_o),
      .snap_rsp_o         (snap_rsp_o),
      .lcfg_req_valid_i   (lcfg_req_valid_i),
      .lcfg_req_ready_o   (lcfg_req_ready_o),
      .lcfg_req_layer_i   (lcfg_req_layer_i),
      .lcfg_rsp_valid_o   (lcfg_rsp_valid_o),
      .lcfg_rsp_o         (lcfg_rsp_o),
      .commit_req_valid_i (commit_req_valid_i),
      .commit_req_ready_o (commit_req_ready_o),
      .commit_req_i       (commit_req_i),
      .commit_rsp_valid_o (commit_rsp_valid_o),
      .commit_rsp_o       (commit_rsp_o),
      .commit_go_valid_i  (commit_go_valid_i),
      .commit_go_i        (commit_go_i),
      .epoch_o            (epoch_o),
      .seq_need_o         (seq_need_o)
  );

  // Errors
  logic [ERR_W-1:0] err_status_q;
  logic [ERR_W-1:0] err_set;
  logic err_log_valid_q;
  logic [31:0] err_log0_q;
  logic [31:0] err_log1_q;
  logic irq_error_q;
  logic shadow_drop_evt;
  logic log_take;
  logic [31:0] log0_next;
  logic [31:0] log1_next;

  assign shadow_drop_evt = wr_drop;

  always_comb begin
    err_set = '0;
    for (int i = 0; i < 3; i++) begin
      if (err_evt_valid_i[i] && (32'(err_evt_i[i].bit_index) < ERR_W)) begin
        err_set[err_evt_i[i].bit_index] = 1'b1;
      end
    end
    if (shadow_drop_evt) err_set[ERR_BIT_SHADOW_DROP] = 1'b1;
  end

  // First error of the cycle in port order, the dropped write last
  always_comb begin
    log_take  = 1'b1;
    log0_next = '0;
    log1_next = '0;
    if (err_evt_valid_i[0]) begin
      log0_next = {
        1'b1, 5'b0, err_evt_i[0].ring, err_evt_i[0].seq, err_evt_i[0].opcode, err_evt_i[0].code
      };
      log1_next = err_evt_i[0].info;
    end else if (err_evt_valid_i[1]) begin
      log0_next = {
        1'b1, 5'b0, err_evt_i[1].ring, err_evt_i[1].seq, err_evt_i[1].opcode, err_evt_i[1].code
      };
      log1_next = err_evt_i[1].info;
    end else if (err_evt_valid_i[2]) begin
      log0_next = {
        1'b1, 5'b0, err_evt_i[2].ring, err_evt_i[2].seq, err_evt_i[2].opcode, err_evt_i[2].code
      };
      log1_next = err_evt_i[2].info;
    end else if (shadow_drop_evt) begin
      log0_next = {1'b1, 23'b0, 8'(ERR_BIT_SHADOW_DROP)};
      log1_next = 32'({wr_addr[AXIL_ADDR_W-1:2], 2'b00});
    end else begin
      log_take = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_log_valid_q <= 1'b0;
      err_log0_q <= '0;
      err_log1_q <= '0;
      irq_error_q <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      irq_error_q  <= |(err_status_q & err_enable_q);
      if (log_take && (!err_log_valid_q || err_log_clear)) begin
        err_log_valid_q <= 1'b1;
        err_log0_q <= log0_next;
        err_log1_q <= log1_next;
      end else if (err_log_clear) begin
        err_log_valid_q <= 1'b0;
        err_log0_q <= '0;
        err_log1_q <= '0;
      end
    end
  end

  assign irq_error_o = irq_error_q;

  // Hold the free counts of a pool resize until its flip
  // The allocator moves the pages a few cycles before EPOCH and the size registers change, so
  // the counts it reports from the move on are kept out of the register view until that flip.
  logic [POOL_W-1:0] local_free_q;
  logic [POOL_W-1:0] global_free_q;
  logic free_frozen_q;
  logic free_hold;
  logic [POOL_W-1:0] local_free_view;
  logic [POOL_W-1:0] global_free_view;

  assign free_hold = free_frozen_q || pool_sts_i.moved;
  assign local_free_view = free_hold ? local_free_q : POOL_W'(pool_sts_i.local_free);
  assign global_free_view = free_hold ? global_free_q : POOL_W'(pool_sts_i.global_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_frozen_q <= 1'b0;
    end else if (resize_flip || pool_sts_i.init_busy) begin
      free_frozen_q <= 1'b0;
    end else if (pool_sts_i.moved) begin
      free_frozen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!free_hold) begin
      local_free_q  <= POOL_W'(pool_sts_i.local_free);
      global_free_q <= POOL_W'(pool_sts_i.global_free);
    end
  end

  // Read decode
  always_comb begin
    rd_value = '0;
    unique case (rd_area)
      AREA_GLOBAL: begin
        unique case (rd_global_reg)
          REG_ID[7:0]: rd_value = ID_VALUE;
          REG_VERSION[7:0]: rd_value = VERSION_VALUE;
          REG_CTRL[7:0]: rd_value = {31'b0, ctrl_enable_q};
          REG_STATUS[7:0]: begin
            rd_value = {
              27'b0,
              remap_busy_i || remap_pending_i,
              engine_idle_i,
              commit_busy,
              pool_sts_i.init_busy,
              pool_sts_i.ready
            };
          end
          REG_EPOCH[7:0]: rd_value = 32'(epoch_o);
          REG_KV_BASE_LO[7:0]: rd_value = kv_base_q[31:0];
          REG_KV_BASE_HI[7:0]: rd_value = 32'(kv_base_q[ADDR_W-1:32]);
          REG_PAGE_CFG[7:0]: rd_value = {19'b0, bt_table_log2_q, 7'b0, page_16k_q};
          REG_NUM_LAYERS[7:0]: rd_value = 32'(num_layers_shadow);
          REG_POOL_LOCAL_SIZE[7:0]: rd_value = 32'(pool_local_size_q);
          REG_POOL_GLOBAL_SIZE[7:0]: rd_value = 32'(pool_global_size_q);
          REG_POOL_LOCAL_FREE[7:0]: rd_value = 32'(local_free_view);
          REG_POOL_GLOBAL_FREE[7:0]: rd_value = 32'(global_free_view);
          REG_POOL_LOCAL_COMMITTED[7:0]: rd_value = 32'(pool_sts_i.local_committed);
          REG_MAX_CHUNK[7:0]: rd_value = 32'(CFG.MAX_CHUNK);
          REG_ERR_STATUS[7:0]: rd_value = 32'(err_status_q);
          REG_ERR_ENABLE[7:0]: rd_value = 32'(err_enable_q);
          REG_ERR_LOG0[7:0]: rd_value = err_log0_q;
          REG_ERR_LOG1[7:0]: rd_value = err_log1_q;
          default: rd_value = '0;
        endcase
      end
      AREA_RING: begin
        unique case (rd_ring_reg)
          RING_SQ_BASE_LO[5:0]: rd_value = sq_base_q[rd_ring][31:0];
          RING_SQ_BASE_HI[5:0]: rd_value = 32'(sq_base_q[rd_ring][ADDR_W-1:32]);
          RING_SIZE[5:0]: rd_value = 32'(size_log2_q[rd_ring]);
          RING_SQ_TAIL[5:0]: rd_value = 32'(sq_tail_q[rd_ring]);
          RING_SQ_HEAD[5:0]: rd_value = 32'(ring_sts_i[rd_ring].sq_head);
          RING_CQ_BASE_LO[5:0]: rd_value = cq_base_q[rd_ring][31:0];
          RING_CQ_BASE_HI[5:0]: rd_value = 32'(cq_base_q[rd_ring][ADDR_W-1:32]);
          RING_CQ_HEAD[5:0]: rd_value = 32'(cq_head_q[rd_ring]);
          RING_CQ_TAIL[5:0]: rd_value = 32'(ring_sts_i[rd_ring].cq_tail);
          RING_CTRL[5:0]: rd_value = {20'b0, weight_q[rd_ring], 7'b0, ring_enable_q[rd_ring]};
          RING_STATUS[5:0]: begin
            rd_value = {16'b0, ring_sts_i[rd_ring].halt_code, 7'b0, ring_sts_i[rd_ring].halted};
          end
          default: rd_value = '0;
        endcase
      end
      AREA_LAYER: rd_value = layer_rword;
      default: rd_value = '0;
    endcase
  end

  // Settings out
  always_comb begin
    glb_cfg_o = '0;
    glb_cfg_o.enable = ctrl_enable_q;
    glb_cfg_o.kv_base = kv_base_q;
    glb_cfg_o.page_16k = page_16k_q;
    glb_cfg_o.bt_table_log2 = bt_table_log2_q;
    glb_cfg_o.num_layers = num_layers_active;
    glb_cfg_o.local_size = pool_local_size_q;
    glb_cfg_o.global_size = pool_global_size_q;
    for (int r = 0; r < RINGS; r++) begin
      ring_cfg_o[r].enable = ring_enable_q[r];
      ring_cfg_o[r].reset_req = ring_reset_q[r];
      ring_cfg_o[r].weight = weight_q[r];
      ring_cfg_o[r].size_log2 = size_log2_q[r];
      ring_cfg_o[r].sq_base = sq_base_q[r];
      ring_cfg_o[r].cq_base = cq_base_q[r];
      ring_cfg_o[r].sq_tail = sq_tail_q[r];
      ring_cfg_o[r].cq_head = cq_head_q[r];
    end
  end

  assign pool_init_o = pool_init_q;

  // Assertions

`ifndef SYNTHESIS
  a_no_shadow_write_while_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_busy |-> !(layer_write || num_layers_write || merge_write));
  a_drop_only_while_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_drop |-> shadow_lock);
  // The flip follows a move within a few cycles
  logic [5:0] frozen_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frozen_cycles_q <= '0;
    else frozen_cycles_q <= free_frozen_q ? frozen_cycles_q + 1'b1 : '0;
  end
  a_free_held_until_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_cycles_q < 6'd32);
  a_resize_not_with_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resize_flip |-> !wr_now || (wr_area == AREA_RING));
  a_commit_passes_ring_writes_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_hold && wr_now |-> wr_area == AREA_RING);
  a_ring_reset_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_reset_q != '0 |=> ring_reset_q == '0 || $changed(
      ring_reset_q
  ));
  a_no_config_in_reset :
  assert property (@(posedge clk_i) !alive_q |-> !axil_rsp_o.aw_ready && !axil_rsp_o.ar_ready &&
      !axil_rsp_o.w_ready && !snap_req_ready_o && !commit_req_ready_o);
`endif

endmodule
