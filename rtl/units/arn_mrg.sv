// Partial merge, output and completion records

module arn_mrg #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  arn_pkg::ring_cfg_t [3:0] ring_cfg_i,
    // Jobs at dispatch
    input  logic                job_valid_i,
    output logic                job_ready_o,
    input  arn_pkg::job_t       job_i,
    // Records from cmd
    input  logic                rec_valid_i,
    output logic                rec_ready_o,
    input  arn_pkg::rec_req_t   rec_i,
    // Slot partials
    input  logic                part_valid_i,
    output logic                part_ready_o,
    input  arn_pkg::part_t      part_i,
    // Accumulator banks
    input  logic                bank_valid_i,
    output logic                bank_ready_o,
    input  arn_pkg::pv_bank_t   bank_i,
    output logic                pv_rd_valid_o,
    output arn_pkg::pv_rd_req_t pv_rd_req_o,
    input  arn_pkg::pv_rd_rsp_t pv_rd_rsp_i,
    output logic                bank_release_o,
    // Append outcome
    input  logic                app_sts_valid_i,
    output logic                app_sts_ready_o,
    input  arn_pkg::app_sts_t   app_sts_i,
    // Output and record writes
    output sys_wr_req_t         sys_wr_req_o,
    input  sys_wr_rsp_t         sys_wr_rsp_i,
    // Reports after the record's write response
    output logic                cpl_done_valid_o,
    output arn_pkg::cpl_done_t  cpl_done_o,
    output logic                hz_job_done_o,
    output logic                hz_job_epoch_o,
    output logic                err_evt_valid_o,
    output arn_pkg::err_evt_t   err_evt_o
);

endmodule
