// Block-table entry banks

module arn_bt_cache_data #(
    parameter int unsigned LINES = 32,
    parameter int unsigned ASIDE_LINES = 6,
    parameter int unsigned IDX_W = 6,
    parameter int unsigned DATA_W = 128
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Fill beat of a line
    input  logic                                         fill_i,
    input  logic               [              IDX_W-1:0] fill_idx_i,
    input  logic               [                    1:0] fill_beat_i,
    input  logic               [                    3:0] fill_keep_i,
    input  logic               [             DATA_W-1:0] fill_data_i,
    // Entry write
    input  logic                                         upd_i,
    input  logic               [              IDX_W-1:0] upd_idx_i,
    input  logic               [                    3:0] upd_entry_i,
    input  arn_pkg::bt_entry_t                           upd_data_i,
    // Entry reads of a shared and of a walker line, the latter answered a cycle later where both
    // read in one cycle
    input  logic                                         rd_i,
    input  logic               [              IDX_W-1:0] rd_idx_i,
    input  logic               [                    3:0] rd_entry_i,
    input  logic                                         side_rd_i,
    input  logic               [$clog2(ASIDE_LINES)-1:0] side_slot_i,
    input  logic               [                    3:0] side_entry_i,
    output arn_pkg::bt_entry_t                           rd_data_o
);

  import arn_pkg::*;

  localparam int unsigned BEATS = 4;
  localparam int unsigned BANKS = 4;
  localparam int unsigned WORDS = LINES * BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned SIDE_W = $clog2(ASIDE_LINES);
  localparam int unsigned ASIDE_WORDS = ASIDE_LINES * BEATS;
  localparam int unsigned ASIDE_WORD_W = $clog2(ASIDE_WORDS);

  // Walker lines take the indices from LINES on
  function automatic logic is_side(logic [IDX_W-1:0] idx);
    return (32'(idx) >= LINES);
  endfunction

  function automatic logic [SIDE_W-1:0] side_slot(logic [IDX_W-1:0] idx);
    return SIDE_W'(idx - IDX_W'(LINES));
  endfunction

  // One 32-bit entry of each beat per bank, for the shared and the walker lines
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][IDX_W-1:0] bank_widx;
  logic [BANKS-1:0][1:0] bank_wbeat;
  logic [BANKS-1:0][31:0] bank_wdata;
  logic [BANKS-1:0][31:0] bank_rdata;
  logic [BANKS-1:0][31:0] side_rdata;
  logic rd_side_q;
  logic [1:0] rd_bank_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // A fill beat writes every entry that no write has replaced meanwhile
    always_comb begin
      bank_we[b] = 1'b0;
      bank_widx[b] = fill_idx_i;
      bank_wbeat[b] = fill_beat_i;
      bank_wdata[b] = fill_data_i[b*32+:32];
      if (fill_i) begin
        bank_we[b] = fill_keep_i[b];
      end else if (upd_i && (upd_entry_i[1:0] == 2'(b))) begin
        bank_we[b] = 1'b1;
        bank_widx[b] = upd_idx_i;
        bank_wbeat[b] = upd_entry_i[3:2];
        bank_wdata[b] = upd_data_i;
      end
    end

    arn_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(32)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b] && !is_side(bank_widx[b])),
        .waddr_i(WORD_W'({bank_widx[b], bank_wbeat[b]})),
        .wdata_i(bank_wdata[b]),
        .re_i   (rd_i),
        .raddr_i(WORD_W'({rd_idx_i, rd_entry_i[3:2]})),
        .rdata_o(bank_rdata[b])
    );

    arn_ram_1r1w #(
        .WORDS(ASIDE_WORDS),
        .WIDTH(32)
    ) u_side_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b] && is_side(bank_widx[b])),
        .waddr_i(ASIDE_WORD_W'({side_slot(bank_widx[b]), bank_wbeat[b]})),
        .wdata_i(bank_wdata[b]),
        .re_i   (side_rd_i),
        .raddr_i(ASIDE_WORD_W'({side_slot_i, side_entry_i[3:2]})),
        .rdata_o(side_rdata[b])
    );
  end

  // Pick the answering bank
  always_ff @(posedge clk_i) begin
    if (side_rd_i) begin
      rd_side_q <= 1'b1;
      rd_bank_q <= side_entry_i[1:0];
    end else if (rd_i) begin
      rd_side_q <= 1'b0;
      rd_bank_q <= rd_entry_i[1:0];
    end
  end

  assign rd_data_o = rd_side_q ? side_rdata[rd_bank_q] : bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_i && upd_i));
  a_main_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |-> !is_side(rd_idx_i));
`endif

endmodule
