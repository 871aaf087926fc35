// Pipelined sine and cosine

module jbf_sincos
  import jbf_sincos_pkg::*;
#(
    parameter int unsigned AngleW = 16,
    parameter int unsigned OutW = 24,
    parameter int unsigned OutFracW = 22
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [AngleW-1:0] in_angle,
    output logic                     out_valid,
    output logic signed [  OutW-1:0] out_sin,
    output logic signed [  OutW-1:0] out_cos
);

  localparam int unsigned Latency = CordicIterations + 4;
  localparam int unsigned QuarterTurn = 90 * 128;
  localparam int unsigned EighthTurn = 45 * 128;
  localparam int unsigned ResidualW = AngleW + 1;
  localparam int unsigned XyW = CordicXyFracW + 2;
  localparam int unsigned ZW = 29;
  localparam int unsigned RoundShift = CordicXyFracW - OutFracW;
  localparam int unsigned QuadrantW = 3;
  localparam int unsigned Thresholds = 6;

  logic [Latency-1:0] valid_q;

  logic signed [AngleW-1:0] angle_q1;
  logic signed [QuadrantW-1:0] quadrant_q1;
  logic signed [QuadrantW-1:0] quadrant_d1;
  logic [Thresholds-1:0] above_d1;

  logic signed [ResidualW-1:0] quarter_offset_d2;
  logic signed [ResidualW-1:0] residual_d2;
  logic [1:0] quadrant_q[CordicIterations+3];

  logic signed [XyW-1:0] x_q[CordicIterations+1];
  logic signed [XyW-1:0] y_q[CordicIterations+1];
  logic signed [ZW-1:0] z_q[CordicIterations+1];

  logic signed [OutW-1:0] sin_round_q;
  logic signed [OutW-1:0] cos_round_q;

  // Track valid through every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[Latency-1];

  // Pick the nearest multiple of 90 degrees
  always_comb begin
    quadrant_d1 = -QuadrantW'(signed'(3));
    for (int t = 0; t < Thresholds; t++) begin
      above_d1[t] = in_angle >= AngleW'(signed'((2 * t - 5) * int'(EighthTurn)));
      quadrant_d1 = quadrant_d1 + QuadrantW'(above_d1[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      angle_q1 <= in_angle;
      quadrant_q1 <= quadrant_d1;
    end
  end

  // Reduce to +-45 degrees
  always_comb begin
    unique case (quadrant_q1)
      -QuadrantW'(signed'(3)): quarter_offset_d2 = -ResidualW'(signed'(3 * QuarterTurn));
      -QuadrantW'(signed'(2)): quarter_offset_d2 = -ResidualW'(signed'(2 * QuarterTurn));
      -QuadrantW'(signed'(1)): quarter_offset_d2 = -ResidualW'(signed'(QuarterTurn));
      QuadrantW'(signed'(1)): quarter_offset_d2 = ResidualW'(signed'(QuarterTurn));
      QuadrantW'(signed'(2)): quarter_offset_d2 = ResidualW'(signed'(2 * QuarterTurn));
      QuadrantW'(signed'(3)): quarter_offset_d2 = ResidualW'(signed'(3 * QuarterTurn));
      default: quarter_offset_d2 = '0;
    endcase
  end

  assign residual_d2 = ResidualW'(angle_q1) - quarter_offset_d2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      x_q[0] <= XyW'(CordicGain);
      y_q[0] <= '0;
      z_q[0] <= ZW'(residual_d2) <<< CordicAngleFracW;
      quadrant_q[0] <= quadrant_q1[1:0];
    end
  end

  // Rotate towards zero residual angle
  for (genvar i = 0; i < CordicIterations; i++) begin : g_iteration
    logic signed [XyW-1:0] x_shift;
    logic signed [XyW-1:0] y_shift;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk) begin
      if (valid_q[i+1]) begin
        if (z_q[i] >= 0) begin
          x_q[i+1] <= x_q[i] - y_shift;
          y_q[i+1] <= y_q[i] + x_shift;
          z_q[i+1] <= z_q[i] - ZW'(CordicAtan[i]);
        end else begin
          x_q[i+1] <= x_q[i] + y_shift;
          y_q[i+1] <= y_q[i] - x_shift;
          z_q[i+1] <= z_q[i] + ZW'(CordicAtan[i]);
        end
        quadrant_q[i+1] <= quadrant_q[i];
      end
    end
  end

  // Round to the output fraction
  always_ff @(posedge clk) begin
    if (valid_q[CordicIterations+1]) begin
      sin_round_q <= OutW'((y_q[CordicIterations] + XyW'(1 << (RoundShift - 1))) >>> RoundShift);
      cos_round_q <= OutW'((x_q[CordicIterations] + XyW'(1 << (RoundShift - 1))) >>> RoundShift);
      quadrant_q[CordicIterations+1] <= quadrant_q[CordicIterations];
    end
  end

  // Map back to the full circle
  always_ff @(posedge clk) begin
    if (valid_q[CordicIterations+2]) begin
      unique case (quadrant_q[CordicIterations+1])
        2'd0: begin
          out_sin <= sin_round_q;
          out_cos <= cos_round_q;
        end
        2'd1: begin
          out_sin <= cos_round_q;
          out_cos <= -sin_round_q;
        end
        2'd2: begin
          out_sin <= -sin_round_q;
          out_cos <= -cos_round_q;
        end
        default: begin
          out_sin <= -cos_round_q;
          out_cos <= sin_round_q;
        end
      endcase
    end
  end

endmodule
