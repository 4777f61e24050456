// Page pools and reference counts

module arn_alloc #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  arn_pkg::glb_cfg_t    glb_cfg_i,
    input  logic                 init_i,
    output arn_pkg::pool_sts_t   pool_sts_o,
    // Admission client
    input  logic                 cmd_req_valid_i,
    output logic                 cmd_req_ready_o,
    input  arn_pkg::alloc_req_t  cmd_req_i,
    output logic                 cmd_rsp_valid_o,
    input  logic                 cmd_rsp_ready_i,
    output arn_pkg::alloc_rsp_t  cmd_rsp_o,
    // Translation client
    input  logic                 bt_req_valid_i,
    output logic                 bt_req_ready_o,
    input  arn_pkg::alloc_req_t  bt_req_i,
    output logic                 bt_rsp_valid_o,
    input  logic                 bt_rsp_ready_i,
    output arn_pkg::alloc_rsp_t  bt_rsp_o,
    // Frees pass through the in-flight tracker
    output logic                 free_req_valid_o,
    input  logic                 free_req_ready_i,
    output arn_pkg::hz_page_t    free_req_o,
    input  logic                 free_push_valid_i,
    output logic                 free_push_ready_o,
    input  arn_pkg::hz_page_t    free_push_i
);

endmodule
