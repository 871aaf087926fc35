// Pipelined sine and cosine

module jbf_sincos
  import jbf_sincos_pkg::*;
#(
    parameter int unsigned AngleW = 16,
    parameter int unsigned OutW = 27,
    parameter int unsigned OutFracW = 25
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [AngleW-1:0] in_angle,
    output logic                     out_valid,
    output logic signed [  OutW-1:0] out_sin,
    output logic signed [  OutW-1:0] out_cos
);

  localparam int unsigned Latency = CordicStages + 4;
  localparam int unsigned SingleStages = 2 * CordicStages - CordicIterations;
  localparam int unsigned QuarterTurn = 90 * 128;
  localparam int unsigned EighthTurn = 45 * 128;
  localparam int unsigned ResidualW = AngleW + 1;
  localparam int unsigned XyW = CordicXyW;
  localparam int unsigned ZW = CordicZW;
  localparam int unsigned RoundShift = CordicXyFracW - OutFracW;
  localparam int unsigned QuadrantW = 3;
  localparam int unsigned Thresholds = 6;

  typedef struct packed {
    logic signed [XyW-1:0] x;
    logic signed [XyW-1:0] y;
    logic signed [ZW-1:0]  z;
  } vector_t;

  logic [Latency-1:0] valid_q;

  logic signed [AngleW-1:0] angle_q1;
  logic signed [QuadrantW-1:0] quadrant_q1;
  logic signed [QuadrantW-1:0] quadrant_d1;
  logic [Thresholds-1:0] above_d1;

  logic signed [ResidualW-1:0] quarter_offset_d2;
  logic signed [ResidualW-1:0] residual_d2;
  logic signed [ZW-1:0] residual_wide_d2;
  logic [1:0] quadrant_q[CordicStages+2];

  vector_t vector_q[CordicStages+1];

  logic signed [XyW-1:0] last_x;
  logic signed [XyW-1:0] last_y;
  logic signed [OutW-1:0] sin_round_q;
  logic signed [OutW-1:0] cos_round_q;

  // One CORDIC step towards zero residual angle
  function automatic vector_t rotate(input vector_t vector, input int unsigned shift,
                                     input logic [ZW-1:0] step_angle);
    logic signed [XyW-1:0] x;
    logic signed [XyW-1:0] y;
    logic signed [ ZW-1:0] z;
    x = vector.x;
    y = vector.y;
    z = vector.z;
    if (z >= 0) begin
      rotate.x = x - (y >>> shift);
      rotate.y = y + (x >>> shift);
      rotate.z = z - signed'(step_angle);
    end else begin
      rotate.x = x + (y >>> shift);
      rotate.y = y - (x >>> shift);
      rotate.z = z + signed'(step_angle);
    end
  endfunction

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
  assign residual_wide_d2 = ZW'(residual_d2);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      vector_q[0].x <= XyW'(CordicGain);
      vector_q[0].y <= '0;
      vector_q[0].z <= residual_wide_d2 <<< CordicAngleFracW;
      quadrant_q[0] <= quadrant_q1[1:0];
    end
  end

  // Rotate, one step per stage and then two, so that the latency stays at 29 cycles
  for (genvar k = 0; k < CordicStages; k++) begin : g_stage
    vector_t next;

    if (k < SingleStages) begin : g_single
      assign next = rotate(vector_q[k], k, CordicAtan[k]);
    end else begin : g_double
      localparam int unsigned First = SingleStages + 2 * (k - SingleStages);
      vector_t middle;

      assign middle = rotate(vector_q[k], First, CordicAtan[First]);
      assign next   = rotate(middle, First + 1, CordicAtan[First+1]);
    end

    always_ff @(posedge clk) begin
      if (valid_q[k+1]) begin
        vector_q[k+1]   <= next;
        quadrant_q[k+1] <= quadrant_q[k];
      end
    end
  end

  // Round to the output fraction
  assign last_x = vector_q[CordicStages].x;
  assign last_y = vector_q[CordicStages].y;

  always_ff @(posedge clk) begin
    if (valid_q[CordicStages+1]) begin
      sin_round_q <= OutW'((last_y + XyW'(1 << (RoundShift - 1))) >>> RoundShift);
      cos_round_q <= OutW'((last_x + XyW'(1 << (RoundShift - 1))) >>> RoundShift);
      quadrant_q[CordicStages+1] <= quadrant_q[CordicStages];
    end
  end

  // Map back to the full circle
  always_ff @(posedge clk) begin
    if (valid_q[CordicStages+2]) begin
      unique case (quadrant_q[CordicStages+1])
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
