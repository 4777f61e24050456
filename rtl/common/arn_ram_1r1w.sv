// Two-port RAM wrapper, one read and one write port

module arn_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] waddr_i,
    input  logic [WIDTH-1:0]         wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(WORDS)-1:0] raddr_i,
    output logic [WIDTH-1:0]         rdata_o
);

  localparam int unsigned BITS = WORDS * WIDTH;
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_AW = 7;
  localparam int unsigned COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_q[WORDS];

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    // Read port, old data on a collision
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem_q[raddr_i];
    end
  end else begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_BITS-1:0] row_rdata;
    logic [COLS*MACRO_BITS-1:0] wdata_pad;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;

    assign wdata_pad = (COLS * MACRO_BITS)'(wdata_i);
    if (ROWS > 1) begin : g_rowsel
      assign wrow = ROW_W'(waddr_i >> MACRO_AW);
      assign rrow = ROW_W'(raddr_i >> MACRO_AW);
    end else begin : g_onerow
      assign wrow = '0;
      assign rrow = '0;
    end

    // Remember which row answers
    if (ROWS > 1) begin : g_rmux
      logic [ROW_W-1:0] rrow_q;

      always_ff @(posedge clk_i) begin
        if (re_i) rrow_q <= rrow;
      end

      assign rdata_o = WIDTH'(row_rdata[rrow_q]);
    end else begin : g_rone
      assign rdata_o = WIDTH'(row_rdata[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .waddr_in (MACRO_AW'(waddr_i)),
            .wdata_in (wdata_pad[c*MACRO_BITS+:MACRO_BITS]),
            .wmask_in ({MACRO_BITS{1'b1}}),
            .wen_in   (we_i && (wrow == ROW_W'(r))),
            .rclk     (clk_i),
            .ren_in   (re_i && (rrow == ROW_W'(r))),
            .raddr_in (MACRO_AW'(raddr_i)),
            .rdata_out(row_rdata[r][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end
  end

endmodule
