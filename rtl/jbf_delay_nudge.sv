// Per-pair rounding correction

module jbf_delay_nudge
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
  import jbf_nudge_pkg::*;
#(
    parameter  int unsigned NudgeW = KappaW,
    parameter  int unsigned ErrorW = PairErrorW,
    localparam int unsigned DiffW  = PointW + 1
) (
    input logic clk,
    input logic rst_n,

    // One pair per cycle: its rounded point less the element
    input logic                    in_valid,
    input logic signed [DiffW-1:0] in_diff_x,
    input logic signed [DiffW-1:0] in_diff_z,

    // Error of the point and element in Q14, in the cycle of stage 9 of the same pair
    input logic signed [ErrorW-1:0] in_error_x,
    input logic signed [ErrorW-1:0] in_error_z,

    // Projection of the error on the direction from the element, 1/256 fine unit, and the
    // reciprocal length of the difference as a gain and a right shift
    output logic                         out_valid,
    output logic signed [    NudgeW-1:0] out_nudge,
    output logic        [ RootGainW-1:0] out_gain,
    output logic        [RootShiftW-1:0] out_shift
);

  localparam int unsigned Stages = 10;
  localparam int unsigned ShiftW = $clog2(DiffW);
  localparam int unsigned SpanW = NudgeSpanW + 1;
  localparam int unsigned SquareW = 2 * NudgeSpanW + 2;
  localparam int unsigned ScaleW = $clog2(SquareW / 2);
  localparam int unsigned MantissaW = NudgeMantissaW + 2;
  localparam int unsigned ScaledW = SpanW + NudgeGainW + 1;
  localparam int unsigned UnitW = NudgeUnitW + 2;
  localparam int unsigned ProjectW = ErrorW + UnitW;
  localparam int unsigned ProjectSumW = ProjectW + 1;
  localparam int unsigned UnitShift = NudgeGainW - 1 - NudgeUnitW;
  localparam int unsigned UnitShiftW = ScaleW + 1;
  localparam int unsigned NudgeShift = FixFracW + NudgeUnitW - PairFracW;
  localparam int unsigned GainDrop = NudgeGainW - 1 - RootGainW;
  localparam int unsigned RootShiftBase = 3;

  logic [Stages-1:0] valid_q;

  // Direction from the element, scaled to 12 bits
  logic signed [DiffW-1:0] diff_x_q1;
  logic signed [DiffW-1:0] diff_z_q1;
  logic [DiffW-1:0] magnitude_q1;
  logic [ShiftW-1:0] span_shift;
  logic [ShiftW-1:0] span_shift_q[2:8];
  logic signed [SpanW-1:0] span_x_q[2:7];
  logic signed [SpanW-1:0] span_z_q[2:7];

  // Squared length and its reciprocal root
  logic signed [2*SpanW-1:0] square_x;
  logic signed [2*SpanW-1:0] square_z;
  logic [SquareW-1:0] square_x_q3;
  logic [SquareW-1:0] square_z_q3;
  logic [SquareW-1:0] square_q4;
  logic [ScaleW-1:0] square_scale;
  logic [MantissaW-1:0] square_normal;
  logic [ScaleW-1:0] scale_q[5:8];
  logic [MantissaW-1:0] index_q5;
  logic [NudgeGainW-1:0] gain_q6;

  // Unit vector in Q10 and the projection
  logic signed [ScaledW-1:0] scaled_x;
  logic signed [ScaledW-1:0] scaled_z;
  logic signed [ScaledW-1:0] scaled_x_q7;
  logic signed [ScaledW-1:0] scaled_z_q7;
  logic signed [ScaledW-1:0] unit_round;
  logic [UnitShiftW-1:0] unit_shift;
  logic signed [UnitW-1:0] unit_x_q8;
  logic signed [UnitW-1:0] unit_z_q8;
  logic signed [ProjectW-1:0] project_x;
  logic signed [ProjectW-1:0] project_z;
  logic signed [ProjectW-1:0] project_x_q9;
  logic signed [ProjectW-1:0] project_z_q9;
  logic signed [ProjectSumW-1:0] project_sum;
  logic signed [NudgeW-1:0] nudge_q10;

  // Reciprocal length for the root fraction
  logic [RootGainW-1:0] root_gain_q[7:10];
  logic [RootShiftW-1:0] root_shift_q9;
  logic [RootShiftW-1:0] root_shift_q10;

  // Shift that leaves the larger coordinate with at most NudgeSpanW magnitude bits
  function automatic logic [ShiftW-1:0] find_span_shift(input logic [DiffW-1:0] magnitude);
    find_span_shift = '0;
    for (int position = NudgeSpanW; position < DiffW; position++) begin
      if (magnitude[position]) begin
        find_span_shift = ShiftW'(position - NudgeSpanW + 1);
      end
    end
  endfunction

  // Largest k with 4^k at most the square
  function automatic logic [ScaleW-1:0] find_square_scale(input logic [SquareW-1:0] square);
    find_square_scale = '0;
    for (int pair = 1; pair < SquareW / 2; pair++) begin
      if (square[2*pair+:2] != '0) begin
        find_square_scale = ScaleW'(pair);
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  // Stage 1: merge the magnitudes
  always_ff @(posedge clk) begin
    if (in_valid) begin
      diff_x_q1 <= in_diff_x;
      diff_z_q1 <= in_diff_z;
      magnitude_q1 <= DiffW'(in_diff_x[DiffW-1] ? -in_diff_x : in_diff_x)
          | DiffW'(in_diff_z[DiffW-1] ? -in_diff_z : in_diff_z);
    end
  end

  // Stage 2: scale both coordinates by the same power of two
  assign span_shift = find_span_shift(magnitude_q1);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      span_x_q[2] <= SpanW'(diff_x_q1 >>> span_shift);
      span_z_q[2] <= SpanW'(diff_z_q1 >>> span_shift);
      span_shift_q[2] <= span_shift;
    end
    for (int k = 3; k <= 7; k++) begin
      if (valid_q[k-2]) begin
        span_x_q[k] <= span_x_q[k-1];
        span_z_q[k] <= span_z_q[k-1];
      end
    end
    for (int k = 3; k <= 8; k++) begin
      if (valid_q[k-2]) begin
        span_shift_q[k] <= span_shift_q[k-1];
      end
    end
  end

  // Stage 3: square
  assign square_x = span_x_q[2] * span_x_q[2];
  assign square_z = span_z_q[2] * span_z_q[2];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      square_x_q3 <= SquareW'(square_x);
      square_z_q3 <= SquareW'(square_z);
    end
  end

  // Stage 4: sum the squares
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      square_q4 <= square_x_q3 + square_z_q3;
    end
  end

  // Stage 5: normalize the square to 64 .. 255
  assign square_scale  = find_square_scale(square_q4);
  assign square_normal = MantissaW'({square_q4, NudgeMantissaW'(0)} >> (2 * square_scale));

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      scale_q[5] <= square_scale;
      // Point the zero direction at entry 0 to keep the read in the table; its unit vector is zero
      if (square_q4 == '0) begin
        index_q5 <= '0;
      end else begin
        index_q5 <= square_normal - MantissaW'(1 << NudgeMantissaW);
      end
    end
    for (int k = 6; k <= 8; k++) begin
      if (valid_q[k-2]) begin
        scale_q[k] <= scale_q[k-1];
      end
    end
  end

  // Stage 6: read the reciprocal root
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      gain_q6 <= NudgeGain[index_q5];
    end
  end

  // Carry the reciprocal root and the total shift for the root fraction
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      // The table's top bit is always clear, so the gain keeps the next ten
      root_gain_q[7] <= gain_q6[NudgeGainW-2:GainDrop];
    end
    for (int k = 8; k <= 10; k++) begin
      if (valid_q[k-2]) begin
        root_gain_q[k] <= root_gain_q[k-1];
      end
    end
    if (valid_q[7]) begin
      root_shift_q9 <= RootShiftW'(RootShiftBase) + RootShiftW'(scale_q[8])
          + RootShiftW'(span_shift_q[8]);
    end
    if (valid_q[8]) begin
      root_shift_q10 <= root_shift_q9;
    end
  end

  // Stage 7: scale the direction by the reciprocal root
  assign scaled_x = span_x_q[6] * signed'({1'b0, gain_q6});
  assign scaled_z = span_z_q[6] * signed'({1'b0, gain_q6});

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      scaled_x_q7 <= scaled_x;
      scaled_z_q7 <= scaled_z;
    end
  end

  // Stage 8: round to the unit vector in Q10
  assign unit_shift = UnitShiftW'(scale_q[7]) + UnitShiftW'(UnitShift);
  assign unit_round = ScaledW'(1) <<< (unit_shift - 1'b1);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      unit_x_q8 <= UnitW'((scaled_x_q7 + unit_round) >>> unit_shift);
      unit_z_q8 <= UnitW'((scaled_z_q7 + unit_round) >>> unit_shift);
    end
  end

  // Stage 9: project the error on the unit vector
  assign project_x = in_error_x * unit_x_q8;
  assign project_z = in_error_z * unit_z_q8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      project_x_q9 <= project_x;
      project_z_q9 <= project_z;
    end
  end

  // Stage 10: round to 1/32 fine unit
  assign project_sum = ProjectSumW'(project_x_q9) + ProjectSumW'(project_z_q9)
      + ProjectSumW'(1 << (NudgeShift - 1));

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      nudge_q10 <= NudgeW'(project_sum >>> NudgeShift);
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_nudge = nudge_q10;
  assign out_gain  = root_gain_q[10];
  assign out_shift = root_shift_q10;

endmodule
