// Submission rings, admission and dispatch

module arn_cmd #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Settings and ring state
    input  arn_pkg::glb_cfg_t        glb_cfg_i,
    input  arn_pkg::ring_cfg_t [3:0] ring_cfg_i,
    output arn_pkg::ring_sts_t [3:0] ring_sts_o,
    input  logic                     pool_ready_i,
    output logic                     engine_idle_o,
    // Descriptor reads
    output sys_rd_req_t              sys_rd_req_o,
    input  sys_rd_rsp_t              sys_rd_rsp_i,
    // Snapshot and commit
    output logic                     snap_req_valid_o,
    input  logic                     snap_req_ready_i,
    output arn_pkg::snap_req_t       snap_req_o,
    input  logic                     snap_rsp_valid_i,
    input  arn_pkg::snap_rsp_t       snap_rsp_i,
    output logic                     commit_req_valid_o,
    input  logic                     commit_req_ready_i,
    output arn_pkg::commit_req_t     commit_req_o,
    input  logic                     commit_rsp_valid_i,
    input  arn_pkg::commit_rsp_t     commit_rsp_i,
    input  logic [arn_pkg::EPOCH_W-1:0] epoch_i,
    // Admission pages
    output logic                     alloc_req_valid_o,
    input  logic                     alloc_req_ready_i,
    output arn_pkg::alloc_req_t      alloc_req_o,
    input  logic                     alloc_rsp_valid_i,
    output logic                     alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t      alloc_rsp_i,
    // Dispatch
    output logic                     bt_valid_o,
    input  logic                     bt_ready_i,
    output arn_pkg::bt_req_t         bt_req_o,
    output logic                     app_valid_o,
    input  logic                     app_ready_i,
    output arn_pkg::job_t            app_job_o,
    output logic                     qk_valid_o,
    input  logic                     qk_ready_i,
    output arn_pkg::job_t            qk_job_o,
    output logic                     mrg_valid_o,
    input  logic                     mrg_ready_i,
    output arn_pkg::job_t            mrg_job_o,
    // Records that bypass the job path
    output logic                     rec_valid_o,
    input  logic                     rec_ready_i,
    output arn_pkg::rec_req_t        rec_o,
    // Completions
    input  logic                     ctrl_done_valid_i,
    input  arn_pkg::ctrl_done_t      ctrl_done_i,
    input  logic                     cpl_done_valid_i,
    input  arn_pkg::cpl_done_t       cpl_done_i,
    // Epoch tracking
    output logic                     hz_job_start_o,
    output logic                     hz_job_epoch_o,
    input  logic [1:0]               hz_epoch_busy_i,
    // Errors and interrupts
    output logic                     err_evt_valid_o,
    output arn_pkg::err_evt_t        err_evt_o,
    output logic [3:0]               irq_ring_o
);

endmodule
