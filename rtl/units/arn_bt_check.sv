// Table check of a chunk

module arn_bt_check (
    input  logic                         local_i,
    input  logic [                  6:0] sinks_i,
    input  logic [   arn_pkg::POS_W-1:0] start_i,
    input  logic [ arn_pkg::LPAGE_W-1:0] first_new_i,
    // Lookup result
    input  logic [ arn_pkg::LPAGE_W-1:0] lpage_i,
    input  logic [   arn_pkg::ROW_W-1:0] row_lo_i,
    input  logic                         err_i,
    input  logic                         valid_i,
    input  logic                         ok_i,
    output logic [arn_pkg::STATUS_W-1:0] status_o
);

  import arn_pkg::*;

  // Tell sink from ring results. A local result below S with rows from 0 is a sink page,
  // since a ring page that S splits starts its rows at S or later.
  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] sink_pos;
  logic is_sink;
  logic is_new;
  logic is_old;

  assign first_pos = {lpage_i, ROW_W'(0)};
  assign sink_pos  = POS_W'(sinks_i);
  assign is_sink   = local_i && (row_lo_i == '0) && (first_pos < sink_pos);

  // Find the pages the chunk maps and the page of its first position, which must exist
  always_comb begin
    is_new = (lpage_i >= first_new_i);
    is_old = !is_new;
    if (local_i) begin
      if (is_sink) is_new = (first_pos >= start_i);
      else is_new = (((first_pos > sink_pos) ? first_pos : sink_pos) >= start_i);
      is_old = !is_new && (lpage_i == LPAGE_W'(start_i >> ROW_W)) &&
          (is_sink == (start_i < sink_pos));
    end
  end

  // Fail a new page that is mapped already and an old one that is not
  always_comb begin
    status_o = ST_OK;
    if (is_new && err_i) status_o = ST_READ_ERR;
    else if (is_new && valid_i && (!local_i || ok_i)) status_o = ST_SEQ_STATE;
    else if (is_old && !ok_i) status_o = err_i ? ST_READ_ERR : ST_BT_INVALID;
  end

endmodule
