// Carry-save row reduction

module arn_fp_csa #(
    parameter int unsigned N = 128,
    parameter int unsigned W = 40,
    parameter int unsigned LEVELS = 7,
    parameter int unsigned OUT = 8
) (
    input  logic [  N-1:0][W-1:0] rows_i,
    output logic [OUT-1:0][W-1:0] rows_o
);

  // Rows left after a number of levels of 3:2 compressors
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows;
    rows = N;
    for (int unsigned l = 0; l < levels; l++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  // Compress every group of three rows into a sum row and a carry row, and
  // pass the one or two rows left over. Carries out of the top bit drop,
  // because every row is a two's complement value of the full width.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned N_IN = rows_after(l);
    localparam int unsigned GROUPS = N_IN / 3;
    localparam int unsigned REST = N_IN % 3;
    localparam int unsigned N_OUT = 2 * GROUPS + REST;
    logic [ N_IN-1:0][W-1:0] in_rows;
    logic [N_OUT-1:0][W-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = rows_i;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [W-1:0] a;
      logic [W-1:0] b;
      logic [W-1:0] c;
      assign a = in_rows[3*g];
      assign b = in_rows[3*g+1];
      assign c = in_rows[3*g+2];
      assign out_rows[2*g] = a ^ b ^ c;
      assign out_rows[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar r = 0; r < REST; r++) begin : g_rest
      assign out_rows[2*GROUPS+r] = in_rows[3*GROUPS+r];
    end
  end

  assign rows_o = g_level[LEVELS-1].out_rows;

  // Check the row count chosen by the parent
  if (rows_after(LEVELS) != OUT) begin : g_bad_out
    $error("arn_fp_csa: %0d rows after %0d levels, not %0d", rows_after(LEVELS), LEVELS, OUT);
  end

endmodule
