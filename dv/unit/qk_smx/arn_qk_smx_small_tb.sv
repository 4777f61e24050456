// Score array and softmax testbench top at the layout configuration

module arn_qk_smx_small_tb
  import arn_pkg::*;
(
`include "arn_qk_smx_ports.svh"
);

  arn_qk_smx_tb #(
      .CFG(CFG_LAYOUT)
  ) u_tb (
      .*
  );

endmodule
