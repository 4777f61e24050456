// Registers and epoch configuration

module arn_csr #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type axil_req_t = arn_pkg::axil_req_t,
    parameter type axil_rsp_t = arn_pkg::axil_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Register bus
    input  axil_req_t               axil_req_i,
    output axil_rsp_t               axil_rsp_o,
    // Settings
    output arn_pkg::glb_cfg_t       glb_cfg_o,
    output arn_pkg::ring_cfg_t [3:0] ring_cfg_o,
    input  arn_pkg::ring_sts_t [3:0] ring_sts_i,
    output logic                    pool_init_o,
    input  arn_pkg::pool_sts_t      pool_sts_i,
    input  logic                    engine_idle_i,
    // Snapshot for dispatch
    input  logic                    snap_req_valid_i,
    output logic                    snap_req_ready_o,
    input  arn_pkg::snap_req_t      snap_req_i,
    output logic                    snap_rsp_valid_o,
    output arn_pkg::snap_rsp_t      snap_rsp_o,
    // Layer look-up for the walkers
    input  logic                    lcfg_req_valid_i,
    output logic                    lcfg_req_ready_o,
    input  logic [arn_pkg::LAYER_W-1:0] lcfg_req_layer_i,
    output logic                    lcfg_rsp_valid_o,
    output arn_pkg::layer_cfg_t     lcfg_rsp_o,
    // Commit handshake
    input  logic                    commit_req_valid_i,
    output logic                    commit_req_ready_o,
    input  arn_pkg::commit_req_t    commit_req_i,
    output logic                    commit_rsp_valid_o,
    output arn_pkg::commit_rsp_t    commit_rsp_o,
    output logic [arn_pkg::EPOCH_W-1:0] epoch_o,
    // Errors
    input  logic [1:0]              err_evt_valid_i,
    input  arn_pkg::err_evt_t [1:0] err_evt_i,
    output logic                    irq_error_o
);

endmodule
