// Softmax denominator merge

module arn_mrg_sum #(
    parameter int unsigned HEADS  = 8,
    parameter int unsigned SUM_W  = 64,
    parameter int unsigned FRAC_W = 42
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Slot partials
    input  logic                                                 part_valid_i,
    output logic                                                 part_ready_o,
    input  arn_pkg::part_t                                       part_i,
    // Final sums of a pass, held until taken
    output logic                                                 fin_valid_o,
    input  logic                                                 fin_ready_i,
    output logic              [            HEADS-1:0][SUM_W-1:0] fin_sum_o,
    output logic              [            HEADS-1:0]            fin_nan_o,
    output logic              [   arn_pkg::JOB_W-1:0]            fin_job_o,
    output arn_pkg::pass_id_t                                    fin_pass_o,
    output logic              [arn_pkg::STATUS_W-1:0]            fin_status_o
);

  import arn_pkg::*;

  localparam int unsigned MAX_W = PART_MAX_W;
  localparam int unsigned SIG_W = FP32_SIG_W;
  localparam int unsigned SH_W = 7;

  // FP32 LSB weight is 2^(field - 150), so a field of ALIGN lands on the fixed-point LSB
  localparam int ALIGN = FP32_BIAS + FP32_MAN_W - FRAC_W;
  localparam int LEFT_MAX = SUM_W - SIG_W;

  // Same layout as part_t, with field names the formatter can parse
  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [PASS_HEADS-1:0] lane_empty;
    logic [PASS_HEADS-1:0][MAX_W-1:0] peak;
    fp32_t [PASS_HEADS-1:0] total;
  } part_view_t;

  part_view_t view;
  assign view = part_view_t'(part_i);

  // Held partial
  logic held_q;
  tok_kind_e kind_q;
  logic [JOB_W-1:0] job_q;
  pass_id_t pass_q;
  logic [STATUS_W-1:0] status_q;
  logic [HEADS-1:0] empty_q;
  logic [HEADS-1:0][MAX_W-1:0] max_q;
  logic [HEADS-1:0][SUM_W-1:0] addend_q;
  logic [HEADS-1:0] part_nan_q;

  // Running state of the pass
  logic [HEADS-1:0][SUM_W-1:0] sum_q;
  logic [HEADS-1:0][MAX_W-1:0] run_max_q;
  logic [HEADS-1:0] nan_q;
  logic [HEADS-1:0] seen_q;
  logic shifted_q;

  logic take;
  logic consume;
  logic [HEADS-1:0] need_shift;
  logic [HEADS-1:0][SH_W-1:0] shift_by;
  logic shift_phase;
  logic run_q;

  assign part_ready_o = run_q && !held_q;
  assign take = part_valid_i && part_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Convert each partial sum to fixed point on entry
  // An empty lane enters as a zero addend without NaN, so the adders need no lane gate
  always_ff @(posedge clk_i) begin
    if (take) begin
      kind_q   <= view.kind;
      job_q    <= view.job;
      pass_q   <= view.pass;
      status_q <= view.status;
      empty_q  <= view.lane_empty[HEADS-1:0];
      max_q    <= view.peak[HEADS-1:0];
      for (int h = 0; h < HEADS; h++) begin
        logic [FP32_EXP_W-1:0] field;
        logic [SIG_W-1:0] sig;
        int shift;
        field = view.total[h].exp;
        sig   = {field != '0, view.total[h].man};
        shift = ((field == '0) ? 1 : int'(field)) - ALIGN;
        if (view.lane_empty[h]) addend_q[h] <= '0;
        else if (shift > LEFT_MAX) addend_q[h] <= '1;
        else if (shift >= 0) addend_q[h] <= SUM_W'(sig) << shift;
        else if (shift > -int'(SIG_W)) addend_q[h] <= SUM_W'(sig >> (-shift));
        else addend_q[h] <= '0;
        part_nan_q[h] <= !view.lane_empty[h] && (field == '1);
      end
    end
  end

  // Step down the running sum when the maximum rises
  // A lane that saw no key in the slot carries no maximum, so it never steps the sum down
  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      logic signed [MAX_W:0] diff;
      diff = $signed({max_q[h][MAX_W-1], max_q[h]}) -
          $signed({run_max_q[h][MAX_W-1], run_max_q[h]});
      need_shift[h] = seen_q[h] && !empty_q[h] && (diff > 0);
      shift_by[h] = (diff > $signed((MAX_W + 1)'(SUM_W - 1))) ? SH_W'(SUM_W - 1) : SH_W'(diff);
    end
  end

  assign shift_phase = held_q && (kind_q == TK_TOKEN) && (|need_shift) && !shifted_q;
  assign fin_valid_o = held_q && (kind_q == TK_END);
  assign consume = held_q && !shift_phase && ((kind_q != TK_END) || fin_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      shifted_q <= 1'b0;
      seen_q <= '0;
      nan_q <= '0;
    end else begin
      if (take) held_q <= 1'b1;
      else if (consume) held_q <= 1'b0;
      if (shift_phase) shifted_q <= 1'b1;
      else if (consume) shifted_q <= 1'b0;
      // A head counts as started once a slot adds to it
      if (consume && (kind_q == TK_TOKEN)) begin
        for (int h = 0; h < HEADS; h++) begin
          if (addend_q[h] != '0) seen_q[h] <= 1'b1;
        end
        nan_q <= nan_q | part_nan_q;
      end else if (consume && (kind_q == TK_END)) begin
        seen_q <= '0;
        nan_q  <= '0;
      end
    end
  end

  // Shift or add, never both in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      run_max_q <= '0;
    end else if (shift_phase) begin
      for (int h = 0; h < HEADS; h++) begin
        if (need_shift[h]) sum_q[h] <= sum_q[h] >> shift_by[h];
      end
    end else if (consume && (kind_q == TK_TOKEN)) begin
      for (int h = 0; h < HEADS; h++) begin
        sum_q[h] <= sum_q[h] + addend_q[h];
        if (!empty_q[h] && (!seen_q[h] || ($signed(max_q[h]) > $signed(run_max_q[h])))) begin
          run_max_q[h] <= max_q[h];
        end
      end
    end else if (consume && (kind_q == TK_END)) begin
      sum_q <= '0;
    end
  end

  assign fin_sum_o = sum_q;
  assign fin_nan_o = nan_q;
  assign fin_job_o = job_q;
  assign fin_pass_o = pass_q;
  assign fin_status_o = status_q;

`ifndef SYNTHESIS
  a_part_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      part_valid_i && !part_ready_o |=> part_valid_i && $stable(
      part_i
  ));
  a_fin_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_valid_o && !fin_ready_i |=> fin_valid_o && $stable(
      fin_sum_o
  ));
  // The sum of a head that no slot has added to is zero, so an add needs no clear
  a_unseen_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seen_q[0] |-> (sum_q[0] == '0));
  a_max_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && (kind_q == TK_TOKEN) && seen_q[0] && !empty_q[0] |->
      (($signed(
      max_q[0]
  ) >= $signed(
      run_max_q[0]
  )) || (addend_q[0] == '0)));
`endif

endmodule
