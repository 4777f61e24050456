// KV read managers and staging buffer

module arn_fch #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type kv_rd_req_t = arn_pkg::kv_rd_req_t,
    parameter type kv_rd_rsp_t = arn_pkg::kv_rd_rsp_t,
    localparam int unsigned GATES = CFG.JOB_SLOTS
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  arn_pkg::glb_cfg_t    glb_cfg_i,
    // Page list from bt
    input  logic                 ref_valid_i,
    output logic                 ref_ready_o,
    input  arn_pkg::page_ref_t   ref_i,
    // Read gate from app
    input  arn_pkg::gate_t [GATES-1:0] gate_i,
    // Read managers
    output kv_rd_req_t           kv0_rd_req_o,
    input  kv_rd_rsp_t           kv0_rd_rsp_i,
    output kv_rd_req_t           kv1_rd_req_o,
    input  kv_rd_rsp_t           kv1_rd_rsp_i,
    // Retirement of landed references
    output logic                 hz_ret_valid_o,
    input  logic                 hz_ret_ready_i,
    output arn_pkg::hz_page_t    hz_ret_o,
    // Copy-source reads for app
    input  logic                 copy_rd_valid_i,
    output logic                 copy_rd_ready_o,
    input  arn_pkg::copy_rd_t    copy_rd_i,
    output logic                 copy_beat_valid_o,
    output arn_pkg::copy_beat_t  copy_beat_o,
    // Ready slots in job order
    output logic                 slot_valid_o,
    input  logic                 slot_ready_i,
    output arn_pkg::slot_t       slot_o,
    // K store read for qk
    input  logic                 k_rd_en_i,
    input  logic [arn_pkg::STG_ADDR_W-1:0] k_rd_addr_i,
    output logic [arn_pkg::STG_WORD_W-1:0] k_rd_data_o,
    // V store read for pv
    input  logic                 v_rd_en_i,
    input  logic [arn_pkg::STG_ADDR_W-1:0] v_rd_addr_i,
    output logic [arn_pkg::STG_WORD_W-1:0] v_rd_data_o,
    // Slot release after its V rows are read
    input  logic                 slot_free_valid_i,
    input  logic [arn_pkg::STG_W-1:0] slot_free_i
);

endmodule
