// Single-port RAM wrapper

module arn_ram_sp #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [WIDTH-1:0]         wdata_i,
    output logic [WIDTH-1:0]         rdata_o
);

  localparam int unsigned BITS = WORDS * WIDTH;

  // Macro shape for arrays over 4,096 bits
  localparam bit MACRO_WIDE = (WIDTH > 39);
  localparam bit MACRO_DEEP = !MACRO_WIDE && (WORDS > 256);
  localparam int unsigned MACRO_WORDS = MACRO_WIDE ? 256 : (MACRO_DEEP ? 2048 : 256);
  localparam int unsigned MACRO_BITS = MACRO_WIDE ? 256 : (MACRO_DEEP ? 39 : 34);
  localparam int unsigned MACRO_AW = $clog2(MACRO_WORDS);
  localparam int unsigned COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_q[WORDS];

    // Read and write one word
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) mem_q[addr_i] <= wdata_i;
      if (en_i && !we_i) rdata_o <= mem_q[addr_i];
    end
  end else begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_BITS-1:0] row_rdata;
    logic [COLS*MACRO_BITS-1:0] wdata_pad;
    logic [ROW_W-1:0] row_sel;
    logic [MACRO_AW-1:0] macro_addr;

    assign wdata_pad = (COLS * MACRO_BITS)'(wdata_i);
    assign macro_addr = MACRO_AW'(addr_i);
    if (ROWS > 1) begin : g_rowsel
      assign row_sel = ROW_W'(addr_i >> MACRO_AW);
    end else begin : g_onerow
      assign row_sel = '0;
    end

    // Remember which row answers
    if (ROWS > 1) begin : g_rmux
      logic [ROW_W-1:0] row_sel_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) row_sel_q <= row_sel;
      end

      assign rdata_o = WIDTH'(row_rdata[row_sel_q]);
    end else begin : g_rone
      assign rdata_o = WIDTH'(row_rdata[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;
      assign row_en = en_i && (row_sel == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
              .rd_out (row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO_DEEP) begin : g_deep
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
              .rd_out (row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
          );
        end else begin : g_narrow
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
              .rd_out (row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < WORDS));
`endif

endmodule
