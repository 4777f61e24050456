// New-token reads, appends and the read gate

module arn_app #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t,
    localparam int unsigned GATES = CFG.JOB_SLOTS
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  arn_pkg::glb_cfg_t    glb_cfg_i,
    // Jobs at dispatch
    input  logic                 job_valid_i,
    output logic                 job_ready_o,
    input  arn_pkg::job_t        job_i,
    // New K and V reads
    output sys_rd_req_t          sys_rd_req_o,
    input  sys_rd_rsp_t          sys_rd_rsp_i,
    // Append requests from bt
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  arn_pkg::app_req_t    req_i,
    // Row writes, K on kv0 and V on kv1
    output kv_wr_req_t           kv0_wr_req_o,
    input  kv_wr_rsp_t           kv0_wr_rsp_i,
    output kv_wr_req_t           kv1_wr_req_o,
    input  kv_wr_rsp_t           kv1_wr_rsp_i,
    // Read gate
    output arn_pkg::gate_t [GATES-1:0] gate_o,
    // Copy-source reads through fch
    output logic                 copy_rd_valid_o,
    input  logic                 copy_rd_ready_i,
    output arn_pkg::copy_rd_t    copy_rd_o,
    input  logic                 copy_beat_valid_i,
    input  arn_pkg::copy_beat_t  copy_beat_i,
    output logic                 hz_ret_valid_o,
    input  logic                 hz_ret_ready_i,
    output arn_pkg::hz_page_t    hz_ret_o,
    // Append outcome in job order
    output logic                 sts_valid_o,
    input  logic                 sts_ready_i,
    output arn_pkg::app_sts_t    sts_o
);

endmodule
