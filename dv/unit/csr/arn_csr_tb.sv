// Register unit testbench wrapper

module arn_csr_tb #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_LAYOUT_CSR
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Register bus
    input  logic        aw_valid_i,
    output logic        aw_ready_o,
    input  logic [15:0] aw_addr_i,
    input  logic        w_valid_i,
    output logic        w_ready_o,
    input  logic [31:0] w_data_i,
    input  logic [ 3:0] w_strb_i,
    output logic        b_valid_o,
    input  logic        b_ready_i,
    output logic [ 1:0] b_resp_o,
    input  logic        ar_valid_i,
    output logic        ar_ready_o,
    input  logic [15:0] ar_addr_i,
    output logic        r_valid_o,
    input  logic        r_ready_i,
    output logic [31:0] r_data_o,
    output logic [ 1:0] r_resp_o,
    // Commit handshake
    input  logic        commit_req_valid_i,
    output logic        commit_req_ready_o,
    input  logic [ 7:0] commit_opcode_i,
    input  logic        commit_any_open_i,
    output logic        commit_rsp_valid_o,
    output logic [ 7:0] commit_status_o,
    output logic [15:0] commit_epoch_o,
    output logic        commit_hold_o,
    input  logic        commit_go_valid_i,
    input  logic        commit_go_flip_i,
    // Snapshot
    input  logic        snap_req_valid_i,
    output logic        snap_req_ready_o,
    input  logic [ 5:0] snap_layer_i,
    input  logic [ 3:0] snap_head_i,
    output logic        snap_rsp_valid_o,
    output logic        snap_layer_ok_o,
    output logic        snap_head_ok_o,
    output logic [ 4:0] snap_kv_heads_o,
    output logic [31:0] snap_sm_scale_o,
    output logic [31:0] snap_k_scale_o,
    // Layer look-up
    input  logic        lcfg_req_valid_i,
    output logic        lcfg_req_ready_o,
    input  logic [ 5:0] lcfg_layer_i,
    output logic        lcfg_rsp_valid_o,
    output logic [ 4:0] lcfg_kv_heads_o,
    output logic [31:0] lcfg_sm_scale_o,
    // Settings
    output logic [ 6:0] num_layers_o,
    output logic [15:0] epoch_o,
    output logic        seq_need_valid_o,
    output logic [19:0] seq_need_global_heads_o
);

  import arn_pkg::*;

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  glb_cfg_t glb_cfg;
  ring_cfg_t [3:0] ring_cfg;
  pool_sts_t pool_sts;
  snap_req_t snap_req;
  snap_rsp_t snap_rsp;
  layer_cfg_t lcfg_rsp;
  commit_req_t commit_req;
  commit_rsp_t commit_rsp;
  commit_go_t commit_go;
  seq_need_t seq_need;
  err_evt_t [2:0] err_evt;
  logic pool_init;
  logic irq_error;

  // Pack the bus
  always_comb begin
    axil_req = '0;
    axil_req.aw_valid = aw_valid_i;
    axil_req.aw_addr = aw_addr_i;
    axil_req.w_valid = w_valid_i;
    axil_req.w_data = w_data_i;
    axil_req.w_strb = w_strb_i;
    axil_req.b_ready = b_ready_i;
    axil_req.ar_valid = ar_valid_i;
    axil_req.ar_addr = ar_addr_i;
    axil_req.r_ready = r_ready_i;
  end

  assign aw_ready_o = axil_rsp.aw_ready;
  assign w_ready_o = axil_rsp.w_ready;
  assign b_valid_o = axil_rsp.b_valid;
  assign b_resp_o = axil_rsp.b_resp;
  assign ar_ready_o = axil_rsp.ar_ready;
  assign r_valid_o = axil_rsp.r_valid;
  assign r_data_o = axil_rsp.r_data;
  assign r_resp_o = axil_rsp.r_resp;

  // Tie the pool, ring and error inputs quiet
  assign pool_sts = '0;
  assign err_evt = '0;
  assign snap_req = '{layer: snap_layer_i, kv_head: snap_head_i};
  assign commit_req = '{ring: '0, opcode: commit_opcode_i, arg: '0, any_open: commit_any_open_i};
  assign commit_go = '{flip: commit_go_flip_i};

  arn_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .axil_req_i        (axil_req),
      .axil_rsp_o        (axil_rsp),
      .glb_cfg_o         (glb_cfg),
      .ring_cfg_o        (ring_cfg),
      .ring_sts_i        ('0),
      .pool_init_o       (pool_init),
      .pool_sts_i        (pool_sts),
      .engine_idle_i     (1'b1),
      .snap_req_valid_i  (snap_req_valid_i),
      .snap_req_ready_o  (snap_req_ready_o),
      .snap_req_i        (snap_req),
      .snap_rsp_valid_o  (snap_rsp_valid_o),
      .snap_rsp_o        (snap_rsp),
      .lcfg_req_valid_i  (lcfg_req_valid_i),
      .lcfg_req_ready_o  (lcfg_req_ready_o),
      .lcfg_req_layer_i  (lcfg_layer_i),
      .lcfg_rsp_valid_o  (lcfg_rsp_valid_o),
      .lcfg_rsp_o        (lcfg_rsp),
      .commit_req_valid_i(commit_req_valid_i),
      .commit_req_ready_o(commit_req_ready_o),
      .commit_req_i      (commit_req),
      .commit_rsp_valid_o(commit_rsp_valid_o),
      .commit_rsp_o      (commit_rsp),
      .commit_go_valid_i (commit_go_valid_i),
      .commit_go_i       (commit_go),
      .remap_busy_i      (1'b0),
      .remap_pending_i   (1'b0),
      .epoch_o           (epoch_o),
      .seq_need_o        (seq_need),
      .err_evt_valid_i   (3'b0),
      .err_evt_i         (err_evt),
      .irq_error_o       (irq_error)
  );

  assign commit_status_o = commit_rsp.status;
  assign commit_epoch_o = commit_rsp.epoch;
  assign commit_hold_o = commit_rsp.hold;
  assign snap_layer_ok_o = snap_rsp.layer_ok;
  assign snap_head_ok_o = snap_rsp.head_ok;
  assign snap_kv_heads_o = snap_rsp.snap.kv_heads;
  assign snap_sm_scale_o = snap_rsp.snap.sm_scale;
  assign snap_k_scale_o = snap_rsp.snap.k_scale;
  assign lcfg_kv_heads_o = lcfg_rsp.kv_heads;
  assign lcfg_sm_scale_o = lcfg_rsp.sm_scale;
  assign num_layers_o = glb_cfg.num_layers;
  assign seq_need_valid_o = seq_need.valid;
  assign seq_need_global_heads_o = seq_need.global_heads;

  // The rest of the settings are not checked here
  logic unused_outputs;
  assign unused_outputs = ^{glb_cfg, ring_cfg, pool_init, irq_error, commit_rsp, seq_need, snap_rsp,
                            lcfg_rsp};

endmodule
