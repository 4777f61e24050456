// m_axi_sys glue block

module arn_sys
  import arn_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  rd_hold_i,
    input  sys_rd_req_t  [SYS_RD_CLIENTS-1:0]     rd_req_i,
    output sys_rd_rsp_t  [SYS_RD_CLIENTS-1:0]     rd_rsp_o,
    input  sys_wr_req_t  [SYS_WR_CLIENTS-1:0]     wr_req_i,
    output sys_wr_rsp_t  [SYS_WR_CLIENTS-1:0]     wr_rsp_o,
    output sys_axi_req_t                          axi_req_o,
    input  sys_axi_rsp_t                          axi_rsp_i
);

  // Query reads yield to every other read. Query and new K and V reads wait
  // behind the hold and behind any block-table read still inside the
  // multiplexer, so that a job's table reads lead them on the port.
  localparam logic [SYS_RD_CLIENTS-1:0] RD_LOW_PRIO = SYS_RD_CLIENTS'(1) << SYS_RD_QK;
  localparam logic [SYS_RD_CLIENTS-1:0] RD_HELD =
      (SYS_RD_CLIENTS'(1) << SYS_RD_QK) | (SYS_RD_CLIENTS'(1) << SYS_RD_APP);
  localparam logic [SYS_RD_CLIENTS-1:0] RD_LEADS = SYS_RD_CLIENTS'(1) << SYS_RD_BT;

  arn_sys_mux #(
      .RD_LOW_PRIO(RD_LOW_PRIO),
      .RD_HELD    (RD_HELD),
      .RD_LEADS   (RD_LEADS)
  ) u_sys_mux (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_hold_i(rd_hold_i),
      .rd_req_i (rd_req_i),
      .rd_rsp_o (rd_rsp_o),
      .wr_req_i (wr_req_i),
      .wr_rsp_o (wr_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i)
  );

endmodule
