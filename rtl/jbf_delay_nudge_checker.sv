// Per-pair rounding correction checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at one stage of the pipeline.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_delay_nudge_checker
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
  import jbf_nudge_pkg::*;
#(
    parameter int unsigned NudgeW = KappaW,
    parameter int unsigned DiffW  = PointW + 1,
    parameter int unsigned Stages = 10
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input logic signed [         DiffW-1:0] in_diff_x,
    input logic signed [         DiffW-1:0] in_diff_z,
    input logic        [        Stages-1:0] valid_q,
    input logic        [  2*NudgeSpanW+1:0] square_q4,
    input logic        [NudgeMantissaW+1:0] square_normal,
    input logic signed [    NudgeUnitW+1:0] unit_x_q8,
    input logic signed [    NudgeUnitW+1:0] unit_z_q8,
    input logic                             out_valid,
    input logic signed [        NudgeW-1:0] out_nudge
);

  // Largest |delta| (1.42 fine units) in 1/256 unit, times the largest unit vector
  localparam int NudgeLimit = 364;

  logic in_centre;
  logic [Stages-1:0] entry_valid_q;
  logic [Stages-1:0] entry_centre_q;

  assign in_centre = in_diff_x == '0 && in_diff_z == '0;

  // Keep what entered for as long as the pipeline takes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= {entry_valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    entry_centre_q <= {entry_centre_q[Stages-2:0], in_centre};
  end

  // Every result leaves a fixed number of cycles after its pair entered
  a_nudge_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == entry_valid_q[Stages-1]);

  // A point on the element has no direction and no correction
  a_centre_no_nudge :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && entry_centre_q[Stages-1] |-> out_nudge == '0);

  // The normalized square addresses the table
  a_mantissa_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[3] && square_q4 != '0 |->
      square_normal >= (NudgeMantissaW + 2)'(1 << NudgeMantissaW));

  a_unit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[7] |-> unit_x_q8 <= signed'((NudgeUnitW + 2)'(NudgeUnitLimit))
      && unit_x_q8 >= -signed'((NudgeUnitW + 2)'(NudgeUnitLimit))
      && unit_z_q8 <= signed'((NudgeUnitW + 2)'(NudgeUnitLimit))
      && unit_z_q8 >= -signed'((NudgeUnitW + 2)'(NudgeUnitLimit)));

  a_nudge_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_nudge <= signed'(NudgeW'(NudgeLimit))
      && out_nudge >= -signed'(NudgeW'(NudgeLimit)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind jbf_delay_nudge jbf_delay_nudge_checker #(
    .NudgeW(NudgeW),
    .DiffW (DiffW),
    .Stages(Stages)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_diff_x    (in_diff_x),
    .in_diff_z    (in_diff_z),
    .valid_q      (valid_q),
    .square_q4    (square_q4),
    .square_normal(square_normal),
    .unit_x_q8    (unit_x_q8),
    .unit_z_q8    (unit_z_q8),
    .out_valid    (out_valid),
    .out_nudge    (out_nudge)
);

`endif
