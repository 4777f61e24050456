// Testbench wrapper of the append reciprocal and converter

module arn_app_cvt_tb (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Reciprocal
    input  logic         recip_in_valid_i,
    input  logic [  3:0] recip_in_tag_i,
    input  logic [ 31:0] recip_in_scale_i,
    output logic         recip_out_valid_o,
    output logic [  3:0] recip_out_tag_o,
    output logic [ 37:0] recip_out_o,
    // Converter
    input  logic         cvt_in_valid_i,
    input  logic [ 15:0] cvt_in_side_i,
    input  logic [127:0] cvt_in_data_i,
    input  logic [ 37:0] cvt_in_recip_i,
    output logic         cvt_out_valid_o,
    output logic [ 15:0] cvt_out_side_o,
    output logic [ 63:0] cvt_out_data_o,
    output logic         cvt_busy_o
);

  arn_pkg::recip_t recip_out;

  arn_app_recip #(
      .TAG_W(4)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recip_in_valid_i),
      .in_tag_i   (recip_in_tag_i),
      .in_scale_i (recip_in_scale_i),
      .out_valid_o(recip_out_valid_o),
      .out_tag_o  (recip_out_tag_o),
      .out_recip_o(recip_out)
  );

  assign recip_out_o = recip_out;

  arn_app_cvt #(
      .T    (logic [15:0]),
      .LANES(8)
  ) u_cvt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cvt_in_valid_i),
      .in_side_i  (cvt_in_side_i),
      .in_data_i  (cvt_in_data_i),
      .in_recip_i (arn_pkg::recip_t'(cvt_in_recip_i)),
      .out_valid_o(cvt_out_valid_o),
      .out_side_o (cvt_out_side_o),
      .out_data_o (cvt_out_data_o),
      .busy_o     (cvt_busy_o)
  );

endmodule
