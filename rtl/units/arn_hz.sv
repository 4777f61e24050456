// In-flight page tracker and epoch retirement

module arn_hz #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Registration from bt
    input  logic               reg_valid_i,
    output logic               reg_ready_o,
    input  arn_pkg::hz_page_t  reg_i,
    // Retirement on the last landed beat
    input  logic               fch_ret_valid_i,
    output logic               fch_ret_ready_o,
    input  arn_pkg::hz_page_t  fch_ret_i,
    input  logic               app_ret_valid_i,
    output logic               app_ret_ready_o,
    input  arn_pkg::hz_page_t  app_ret_i,
    // Frees from alloc, deferred while a read is pending
    input  logic               free_req_valid_i,
    output logic               free_req_ready_o,
    input  arn_pkg::hz_page_t  free_req_i,
    output logic               free_push_valid_o,
    input  logic               free_push_ready_i,
    output arn_pkg::hz_page_t  free_push_o,
    // Jobs per epoch
    input  logic               job_start_i,
    input  logic               job_start_epoch_i,
    input  logic               job_done_i,
    input  logic               job_done_epoch_i,
    output logic [1:0]         epoch_busy_o
);

endmodule
