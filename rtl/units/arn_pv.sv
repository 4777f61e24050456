// Value array and accumulator banks

module arn_pv #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Probabilities
    input  logic               prob_valid_i,
    output logic               prob_ready_o,
    input  arn_pkg::prob_t     prob_i,
    // V store read
    output logic               v_rd_en_o,
    output logic [arn_pkg::STG_ADDR_W-1:0] v_rd_addr_o,
    input  logic [arn_pkg::STG_WORD_W-1:0] v_rd_data_i,
    // Slot release
    output logic               slot_free_valid_o,
    output logic [arn_pkg::STG_W-1:0] slot_free_o,
    // Finished bank to mrg
    output logic               bank_valid_o,
    input  logic               bank_ready_i,
    output arn_pkg::pv_bank_t  bank_o,
    input  logic               rd_valid_i,
    input  arn_pkg::pv_rd_req_t rd_req_i,
    output arn_pkg::pv_rd_rsp_t rd_rsp_o,
    input  logic               bank_release_i
);

endmodule
