// Query loader and score array

module arn_qk #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Jobs at dispatch
    input  logic                 job_valid_i,
    output logic                 job_ready_o,
    input  arn_pkg::job_t        job_i,
    // Query reads
    output sys_rd_req_t          sys_rd_req_o,
    input  sys_rd_rsp_t          sys_rd_rsp_i,
    // Ready slots
    input  logic                 slot_valid_i,
    output logic                 slot_ready_o,
    input  arn_pkg::slot_t       slot_i,
    // K store read
    output logic                 k_rd_en_o,
    output logic [arn_pkg::STG_ADDR_W-1:0] k_rd_addr_o,
    input  logic [arn_pkg::STG_WORD_W-1:0] k_rd_data_i,
    // Scores
    output logic                 score_valid_o,
    input  logic                 score_ready_i,
    output arn_pkg::score_t      score_o
);

endmodule
