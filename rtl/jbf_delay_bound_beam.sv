// Excess bounds of one beam slot

module jbf_delay_bound_beam
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned ExtW = PointW + 1,
    parameter int unsigned WideW = ExtW + 3,
    parameter int unsigned TermW = ExtW + 2,
    parameter int unsigned QuadW = 2 * ExtW + 2,
    parameter int unsigned BeamSumW = ExtW + 4,
    parameter int unsigned DistanceW = 21
) (
    input logic clk,

    // Steps, one cycle each
    input logic sum_low,
    input logic sum_high,
    input logic form_operand,
    input logic form_bounds,
    input logic form_receive,
    input logic form_transmit,
    input logic form_lower,

    // Line
    input logic                 is_curved,
    input logic                 is_focused,
    input logic                 is_diverging,
    input logic [   CurveW-1:0] curve_radius,
    input logic [         19:0] focus_fine,
    input logic [DistanceW-1:0] last_distance,

    // Products of the edge phase
    input logic signed [ProductW-1:0] end_x       [2],
    input logic signed [ProductW-1:0] end_z       [2],
    input logic signed [ProductW-1:0] arc_x,
    input logic signed [ProductW-1:0] arc_z,
    input logic signed [ProductW-1:0] face_x      [2],
    input logic signed [ProductW-1:0] face_z      [2],
    input logic        [   QuadW-1:0] axial_square,
    input logic        [   QuadW-1:0] cross_square,

    // Terms of the beam
    input logic        [  TermW-1:0] reach_term  [2],
    input logic        [   ExtW-1:0] outside,
    input logic        [   ExtW-1:0] height,
    input logic signed [   ExtW-1:0] rise,
    input logic signed [FixIntW-1:0] project,
    input logic signed [FixIntW-1:0] cross_offset,
    input logic signed [  WideW-1:0] loss,
    input logic        [  WideW-1:0] lateral,
    input logic        [TxRootW-1:0] diverge_root,

    // Results
    output logic        [BoundOperandW-1:0] quad_operand,
    output logic        [     BeamSumW-1:0] upper,
    output logic signed [     BeamSumW-1:0] lower
);

  localparam int unsigned HalfW = 27;
  localparam int unsigned HeightMargin = 64;
  localparam logic [BoundOperandW-1:0] OperandMax = '1;

  logic        [     HalfW:0] end_low_q      [2];
  logic        [     HalfW:0] face_low_q     [2];
  logic        [     HalfW:0] arc_low_q;
  logic        [     HalfW:0] quad_low_q;
  logic signed [ProductW-1:0] end_sum_q      [2];
  logic signed [ProductW-1:0] face_sum_q     [2];
  logic signed [ProductW-1:0] arc_sum_q;
  logic        [   QuadW-1:0] quad_sum_q;
  logic signed [BeamSumW-1:0] receive_low_q;
  logic signed [BeamSumW-1:0] nearest_q;
  logic        [   TermW-1:0] reach_max_q;
  logic signed [BeamSumW-1:0] plane_low_q;
  logic signed [BeamSumW-1:0] transmit_low_q;
  logic                       arc_faces;

  // Add the wide products in two halves, low half first
  always_ff @(posedge clk) begin
    if (sum_low) begin
      for (int j = 0; j < 2; j++) begin
        end_low_q[j]  <= {1'b0, end_x[j][HalfW-1:0]} + {1'b0, end_z[j][HalfW-1:0]};
        face_low_q[j] <= {1'b0, face_x[j][HalfW-1:0]} - {1'b0, face_z[j][HalfW-1:0]};
      end
      arc_low_q  <= {1'b0, arc_x[HalfW-1:0]} + {1'b0, arc_z[HalfW-1:0]};
      quad_low_q <= {1'b0, axial_square[HalfW-1:0]} + {1'b0, cross_square[HalfW-1:0]};
    end
    if (sum_high) begin
      for (int j = 0; j < 2; j++) begin
        end_sum_q[j] <= {
          end_x[j][ProductW-1:HalfW] + end_z[j][ProductW-1:HalfW]
              + (ProductW - HalfW)'(end_low_q[j][HalfW]),
          end_low_q[j][HalfW-1:0]
        };
        face_sum_q[j] <= {
          face_x[j][ProductW-1:HalfW] - face_z[j][ProductW-1:HalfW]
              - (ProductW - HalfW)'(face_low_q[j][HalfW]),
          face_low_q[j][HalfW-1:0]
        };
      end
      arc_sum_q <= {
        arc_x[ProductW-1:HalfW] + arc_z[ProductW-1:HalfW] + (ProductW - HalfW)'(arc_low_q[HalfW]),
        arc_low_q[HalfW-1:0]
      };
      quad_sum_q <= {
        axial_square[QuadW-1:HalfW] + cross_square[QuadW-1:HalfW]
            + (QuadW - HalfW)'(quad_low_q[HalfW]),
        quad_low_q[HalfW-1:0]
      };
    end
  end

  // Clip the diverging distance to the root operand
  always_ff @(posedge clk) begin
    if (form_operand) begin
      quad_operand <= (quad_sum_q >> 10 > QuadW'(OperandMax)) ? OperandMax
          : BoundOperandW'(quad_sum_q >> 10);
    end
  end

  // The arc faces the beam between its ends when the two ends lie on opposite sides of it
  assign arc_faces = face_sum_q[0] == '0 || face_sum_q[1] == '0
      || (face_sum_q[0][ProductW-1] != face_sum_q[1][ProductW-1]);

  // Pick the nearest point of the array along the beam and the larger aperture term
  always_ff @(posedge clk) begin
    if (form_bounds) begin
      logic signed [BeamSumW-1:0] first_end;
      logic signed [BeamSumW-1:0] last_end;
      first_end = BeamSumW'(end_x[0] >>> BoundTrigFracW);
      last_end  = BeamSumW'(end_x[1] >>> BoundTrigFracW);
      if (is_curved) begin
        first_end = BeamSumW'(end_sum_q[0] >>> BoundTrigFracW);
        last_end  = BeamSumW'(end_sum_q[1] >>> BoundTrigFracW);
      end
      nearest_q <= (first_end < last_end) ? first_end : last_end;
      if (is_curved && arc_faces) nearest_q <= BeamSumW'(arc_sum_q >>> BoundTrigFracW);
      reach_max_q <= (reach_term[0] > reach_term[1]) ? reach_term[0] : reach_term[1];
      plane_low_q <= BeamSumW'(project) - BeamSumW'(loss);
    end
  end

  // Receive bounds
  always_ff @(posedge clk) begin
    if (form_receive) begin
      upper <= BeamSumW'(outside) + BeamSumW'(height) + BeamSumW'(HeightMargin)
          + BeamSumW'(reach_max_q);
      if (is_curved) begin
        receive_low_q <= nearest_q - BeamSumW'({1'b0, curve_radius}) - BeamSumW'(HeightMargin);
        if (!arc_faces) receive_low_q <= nearest_q - BeamSumW'(HeightMargin);
      end else begin
        receive_low_q <= nearest_q + BeamSumW'(rise) - BeamSumW'(HeightMargin);
      end
    end
  end

  // Focused and diverging transmit bounds
  always_ff @(posedge clk) begin
    if (form_transmit) begin
      transmit_low_q <= plane_low_q - BeamSumW'(1);
      if (is_focused) begin
        transmit_low_q <= plane_low_q - BeamSumW'(cross_offset) - BeamSumW'(lateral) - BeamSumW'(2);
      end
      if (is_diverging) begin
        transmit_low_q <= BeamSumW'({diverge_root, 5'b0}) - BeamSumW'({1'b0, focus_fine})
            - BeamSumW'(last_distance) - BeamSumW'(2);
      end
    end
    if (form_lower) begin
      lower <= receive_low_q + transmit_low_q;
    end
  end

endmodule
