// Append segment of a chunk

module arn_bt_seg (
    input  logic                                           local_i,
    input  logic                [                     6:0] sinks_i,
    input  logic                                           shared_i,
    input  logic                [      arn_pkg::POS_W-1:0] start_i,
    input  logic                [      arn_pkg::POS_W-1:0] end_i,
    input  logic                [      arn_pkg::POS_W-1:0] pos_i,
    input  logic                                           first_i,
    input  arn_pkg::adm_pages_t                            adm_i,
    input  logic                [  arn_pkg::ADM_CNT_W-1:0] adm_idx_i,
    // Segment that starts at pos_i
    output logic                [      arn_pkg::POS_W-1:0] seg_end_o,
    output logic                                           closes_o,
    output logic                                           append_o,
    output logic                                           sink_o,
    output logic                                           cow_o,
    output logic                                           tail_valid_o,
    output logic                [  arn_pkg::PAGE_ID_W-1:0] tail_o,
    output logic                                           takes_adm_o,
    output logic                                           spare_valid_o,
    output logic                [  arn_pkg::PAGE_ID_W-1:0] spare_o,
    output logic                [ arn_pkg::SEG_ROWS_W-1:0] rows_o,
    output logic                [arn_pkg::CHUNK_LEN_W-1:0] tok_o,
    output logic                                           last_o
);

  import arn_pkg::*;

  localparam int unsigned ADM_IDX_W = $clog2(ADM_NEW_MAX);

  // End the segment at the chunk's end, the page's end or the last sink
  logic [POS_W-1:0] page_end;
  logic [POS_W-1:0] sink_pos;
  logic splits;

  assign page_end = (end_i[POS_W-1:ROW_W] == pos_i[POS_W-1:ROW_W]) ? end_i :
      {pos_i[POS_W-1:ROW_W], ROW_W'(TOKENS_PER_PAGE - 1)};
  assign sink_pos = POS_W'(sinks_i);
  assign sink_o = local_i && (pos_i < sink_pos);
  assign splits = sink_o && (page_end >= sink_pos);
  assign seg_end_o = splits ? sink_pos - POS_W'(1) : page_end;
  assign closes_o = !splits;

  // Map the segment's page as a one-token job at its first position would
  assign append_o = (pos_i[ROW_W-1:0] == '0) || (local_i && !sink_o && (pos_i == sink_pos));
  assign cow_o = shared_i && !append_o;
  assign takes_adm_o = append_o && (!local_i || sink_o);
  assign tail_valid_o = (local_i && !sink_o) || (adm_idx_i < adm_i.count);
  assign tail_o = (local_i && !sink_o) ? '0 : adm_i.pages[adm_idx_i[ADM_IDX_W-1:0]];

  // Give the copy spare to the first segment only
  assign spare_valid_o = first_i && adm_i.spare_valid;
  assign spare_o = adm_i.spare;

  // Describe the rows for the append
  assign rows_o = SEG_ROWS_W'(seg_end_o[ROW_W-1:0]) - SEG_ROWS_W'(pos_i[ROW_W-1:0]) + SEG_ROWS_W'(1);
  assign tok_o = CHUNK_LEN_W'(pos_i - start_i);
  assign last_o = (seg_end_o == end_i);

  // Unused fields
  logic unused;
  assign unused = ^{adm_idx_i[ADM_CNT_W-1:ADM_IDX_W]};

endmodule
