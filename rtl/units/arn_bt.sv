// Block tables and translation cache

module arn_bt #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  arn_pkg::glb_cfg_t     glb_cfg_i,
    // Work in dispatch order
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  arn_pkg::bt_req_t      req_i,
    output logic                  ctrl_done_valid_o,
    output arn_pkg::ctrl_done_t   ctrl_done_o,
    // Layer look-up for the walkers
    output logic                  lcfg_req_valid_o,
    input  logic                  lcfg_req_ready_i,
    output logic [arn_pkg::LAYER_W-1:0] lcfg_req_layer_o,
    input  logic                  lcfg_rsp_valid_i,
    input  arn_pkg::layer_cfg_t   lcfg_rsp_i,
    // Block-table reads and writes
    output sys_rd_req_t           sys_rd_req_o,
    input  sys_rd_rsp_t           sys_rd_rsp_i,
    output sys_wr_req_t           sys_wr_req_o,
    input  sys_wr_rsp_t           sys_wr_rsp_i,
    // Page allocator
    output logic                  alloc_req_valid_o,
    input  logic                  alloc_req_ready_i,
    output arn_pkg::alloc_req_t   alloc_req_o,
    input  logic                  alloc_rsp_valid_i,
    output logic                  alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t   alloc_rsp_i,
    // In-flight registration
    output logic                  hz_reg_valid_o,
    input  logic                  hz_reg_ready_i,
    output arn_pkg::hz_page_t     hz_reg_o,
    // Appends
    output logic                  app_valid_o,
    input  logic                  app_ready_i,
    output arn_pkg::app_req_t     app_req_o,
    // Page list
    output logic                  ref_valid_o,
    input  logic                  ref_ready_i,
    output arn_pkg::page_ref_t    ref_o
);

endmodule
