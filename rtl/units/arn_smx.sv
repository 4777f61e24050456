// Masking, running max and exp2

module arn_smx #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Scores
    input  logic               score_valid_i,
    output logic               score_ready_o,
    input  arn_pkg::score_t    score_i,
    // Probabilities to pv
    output logic               prob_valid_o,
    input  logic               prob_ready_i,
    output arn_pkg::prob_t     prob_o,
    // Slot partials to mrg
    output logic               part_valid_o,
    input  logic               part_ready_i,
    output arn_pkg::part_t     part_o
);

endmodule
