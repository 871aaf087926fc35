// Line setup for the geometry unit

module jbf_delay_setup
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,

    // Line parameters, stable from start to the end of the line
    input array_type_e              array_type,
    input tx_mode_e                 mode,
    input logic signed [       9:0] origin,
    input logic signed [       8:0] angle,
    input logic        [       6:0] focus,
    input logic signed [       8:0] tx_angle,
    input logic        [       2:0] beam_count,
    input logic        [       7:0] spacing,
    input logic        [CurveW-1:0] curve_radius,
    input logic        [DelayW-1:0] t0,
    input logic        [DelayW-1:0] sys_offset,

    // Shared multipliers
    output logic                       mult_valid,
    output logic signed [   MultW-1:0] mult_x_a,
    output logic signed [   MultW-1:0] mult_x_b,
    output logic signed [   MultW-1:0] mult_z_a,
    output logic signed [   MultW-1:0] mult_z_b,
    input  logic                       product_valid,
    input  logic signed [ProductW-1:0] product_x,
    input  logic signed [ProductW-1:0] product_z,

    // Per-beam results
    output logic signed [TrigW-1:0] step_x[NumBeams],
    output logic signed [TrigW-1:0] step_z[NumBeams],
    output logic signed [TrigW-1:0] gain[NumBeams],
    output logic signed [FixIntW-1:0] point_int_x[NumBeams],
    output logic signed [FixIntW-1:0] point_int_z[NumBeams],
    output logic [GeomFracW-1:0] point_frac_x[NumBeams],
    output logic [GeomFracW-1:0] point_frac_z[NumBeams],
    output logic signed [PointW-1:0] origin_x[NumBeams],
    output logic signed [PointW-1:0] origin_z[NumBeams],
    output logic signed [FixIntW-1:0] source_int_x[NumBeams],
    output logic signed [FixIntW-1:0] source_int_z[NumBeams],
    output logic [GeomFracW-1:0] source_frac_x[NumBeams],
    output logic [GeomFracW-1:0] source_frac_z[NumBeams],
    output logic signed [FixIntW-1:0] project_int[NumBeams],
    output logic [GeomFracW-1:0] project_frac[NumBeams],
    output logic signed [FixIntW-1:0] cross_offset[NumBeams],
    output logic signed [BoundTrigW-1:0] bound_sine[NumBeams],
    output logic signed [BoundTrigW-1:0] bound_cosine[NumBeams],
    output logic signed [BoundTrigW-1:0] bound_slant_cos[NumBeams],
    output logic [BoundTrigFracW:0] slant_sin[NumBeams],

    // Line results
    output logic [     19:0] focus_fine,
    output logic [TimeW-1:0] time_offset,
    output logic [ PointW:0] transmit_reach,
    output logic             done
);

  localparam int unsigned TrigRequests = 3 * NumBeams + 2;
  localparam int unsigned SetupProducts = NumBeams + 2;
  localparam int unsigned SpanW = PointW + 1;
  localparam int unsigned CountW = 4;
  localparam int unsigned ProductCountW = 5;
  localparam int unsigned PhaseCountW = 6;

  // Phase lengths in cycles; the sine and product phases wait out their pipelines
  localparam int unsigned AngleLength = 5;
  localparam int unsigned TrigLength = 45;
  localparam int unsigned ArcLength = 12;
  localparam int unsigned OriginLength = 5;
  localparam int unsigned ProjectLength = 13;
  localparam int unsigned CrossLength = 8;
  localparam int unsigned ReachLength = 14;

  // Steps within the phases
  localparam logic [PhaseCountW-1:0] AngleBase = 6'd0;
  localparam logic [PhaseCountW-1:0] OriginPlace = 6'd0;
  localparam logic [PhaseCountW-1:0] OriginRound = 6'd1;
  localparam logic [PhaseCountW-1:0] OriginOffset = 6'd2;
  localparam logic [PhaseCountW-1:0] OriginWaveFrac = 6'd3;
  localparam logic [PhaseCountW-1:0] OriginWaveInt = 6'd4;
  localparam logic [PhaseCountW-1:0] ProjectError = 6'd4;
  localparam logic [PhaseCountW-1:0] ProjectCross = 6'd8;
  localparam logic [PhaseCountW-1:0] ProjectLow = 6'd11;
  localparam logic [PhaseCountW-1:0] ProjectHigh = 6'd12;
  localparam logic [PhaseCountW-1:0] CorrectSum = 6'd0;
  localparam logic [PhaseCountW-1:0] CorrectCarry = 6'd1;
  localparam logic [PhaseCountW-1:0] CorrectFrac = 6'd2;
  localparam logic [PhaseCountW-1:0] CorrectInt = 6'd3;
  localparam logic [PhaseCountW-1:0] CrossLow = 6'd5;
  localparam logic [PhaseCountW-1:0] CrossHigh = 6'd6;
  localparam logic [PhaseCountW-1:0] CrossAbs = 6'd7;
  localparam logic [PhaseCountW-1:0] ReachSum = 6'd0;
  // The second slant product lands in the cycle before ReachSlant reads it, so ReachSlant must
  // not move earlier
  localparam logic [PhaseCountW-1:0] ReachSlant = 6'd7;
  localparam logic [PhaseCountW-1:0] ReachMargin = 6'd8;
  localparam logic [PhaseCountW-1:0] ReachMax = 6'd9;
  localparam logic [PhaseCountW-1:0] ReachTransmit = 6'd13;

  localparam int unsigned ErrorProducts = SetupProducts + NumBeams;
  localparam int unsigned CrossProducts = ErrorProducts + NumBeams;
  localparam int unsigned SlantProducts = CrossProducts + NumBeams;
  localparam int unsigned ErrorW = GeomFracW + 1;
  localparam int unsigned ErrorSumW = ErrorW + TrigW + 1;
  localparam int unsigned ErrorSlot = ErrorProducts % 8;
  localparam int unsigned ProjectDropW = TrigFracW - GeomFracW;
  localparam int unsigned ReachW = FixIntW + 2;
  localparam int unsigned SlantMarginShift = 6;
  localparam int unsigned TrigDropW = TrigFracW - BoundTrigFracW;
  localparam int unsigned CorrectFracW = TrigFracW + GeomFracW;

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseAngle,
    PhaseTrig,
    PhaseArc,
    PhaseOrigin,
    PhaseProject,
    PhaseCross,
    PhaseReach,
    PhaseDone
  } phase_e;

  phase_e phase_q;
  logic [PhaseCountW-1:0] count_q;
  logic phase_last;
  logic running;

  logic is_linear;
  logic is_curved;

  logic angle_valid;
  logic signed [AngleW-1:0] phi_base_q;
  logic signed [AngleW-1:0] offset_q[NumBeams];
  logic signed [AngleW-1:0] theta_q[NumBeams];
  logic signed [AngleW-1:0] phi_q[NumBeams];
  logic signed [AngleW-1:0] difference_q[NumBeams];
  logic signed [AngleW-1:0] beta_q;

  logic trig_in_valid;
  logic signed [AngleW-1:0] trig_in_angle;
  logic trig_valid_q;
  logic signed [AngleW-1:0] trig_angle_q;
  logic trig_out_valid;
  logic signed [TrigW-1:0] trig_sin;
  logic signed [TrigW-1:0] trig_cos;
  logic signed [BoundTrigW-1:0] trig_sin_short;
  logic signed [BoundTrigW-1:0] trig_cos_short;
  logic [CountW-1:0] trig_index;
  logic [CountW-1:0] trig_count_q;

  logic signed [TrigW-1:0] phi_sin_q[NumBeams];

  logic signed [TrigW-1:0] phi_cos_q[NumBeams];
  logic signed [TrigW-1:0] beta_sin_q;
  logic signed [TrigW-1:0] beta_cos_q;
  logic signed [TrigW-1:0] origin_sin_q;
  logic signed [TrigW-1:0] origin_cos_q;

  logic [ProductCountW-1:0] product_count_q;
  logic [CountW-1:0] product_index;
  logic signed [ProductW-1:0] arc_x_q[SetupProducts];
  logic signed [ProductW-1:0] arc_z_q[SetupProducts];
  logic signed [ProductW-1:0] project_x_q[NumBeams];
  logic signed [ProductW-1:0] project_z_q[NumBeams];

  logic signed [FixIntW-1:0] firing_int_x_q;
  logic signed [FixIntW-1:0] firing_int_z_q;
  logic [GeomFracW-1:0] firing_frac_x_q;
  logic [GeomFracW-1:0] firing_frac_z_q;
  logic signed [FixIntW-1:0] lean_int_x_q;
  logic signed [FixIntW-1:0] lean_int_z_q;
  logic [GeomFracW-1:0] lean_frac_x_q;
  logic [GeomFracW-1:0] lean_frac_z_q;
  logic signed [PointW-1:0] firing_x_q;
  logic signed [PointW-1:0] firing_z_q;
  logic [GeomFracW:0] virtual_frac_sum_x_q;
  logic [GeomFracW:0] virtual_frac_sum_z_q;
  logic signed [FixIntW-1:0] virtual_int_x_q;
  logic signed [FixIntW-1:0] virtual_int_z_q;
  logic [GeomFracW:0] wave_frac_x_q[NumBeams];
  logic [GeomFracW:0] wave_frac_z_q[NumBeams];
  logic signed [PointW-1:0] offset_x_q[NumBeams];
  logic signed [PointW-1:0] offset_z_q[NumBeams];
  logic signed [ErrorW-1:0] error_x_q[NumBeams];
  logic signed [ErrorW-1:0] error_z_q[NumBeams];
  logic [TrigFracW:0] project_low_q[NumBeams];
  logic signed [ErrorSumW-1:0] correct_sum_q[NumBeams];
  logic correct_carry_q[NumBeams];

  logic [CountW-1:0] span_index;
  logic span_issue;
  logic [2:0] span_valid_q;
  logic signed [PointW-1:0] span_dx;
  logic signed [PointW-1:0] span_dz;
  logic [SpanW-1:0] span_abs_x_q1;
  logic [SpanW-1:0] span_abs_z_q1;
  logic [SpanW-1:0] span_major_q2;
  logic [SpanW-1:0] span_minor_q2;
  logic [SpanW-1:0] span_bound_q3;
  logic [SpanW-1:0] beam_span_q;

  logic [1:0] cross_index;
  logic signed [FixIntW:0] gap[NumBeams];
  logic signed [ReachW-1:0] reach_q[NumBeams];
  logic signed [ReachW-1:0] reach_max_q;
  logic [CountW-1:0] reach_index;

  assign is_linear = array_type == ArrayLinear;
  assign is_curved = array_type == ArrayCurved;

  // Step through the phases once per line, with a counter in each
  assign running   = phase_q != PhaseIdle;

  always_comb begin
    unique case (phase_q)
      PhaseAngle: phase_last = count_q == PhaseCountW'(AngleLength - 1);
      PhaseTrig: phase_last = count_q == PhaseCountW'(TrigLength - 1);
      PhaseArc: phase_last = count_q == PhaseCountW'(ArcLength - 1);
      PhaseOrigin: phase_last = count_q == PhaseCountW'(OriginLength - 1);
      PhaseProject: phase_last = count_q == PhaseCountW'(ProjectLength - 1);
      PhaseCross: phase_last = count_q == PhaseCountW'(CrossLength - 1);
      PhaseReach: phase_last = count_q == PhaseCountW'(ReachLength - 1);
      default: phase_last = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
      count_q <= '0;
      done <= 1'b0;
    end else if (start) begin
      phase_q <= PhaseAngle;
      count_q <= '0;
      done <= 1'b0;
    end else if (phase_q != PhaseIdle) begin
      count_q <= phase_last ? '0 : count_q + 1'b1;
      if (phase_last) begin
        unique case (phase_q)
          PhaseAngle: phase_q <= PhaseTrig;
          PhaseTrig: phase_q <= PhaseArc;
          PhaseArc: phase_q <= PhaseOrigin;
          PhaseOrigin: phase_q <= PhaseProject;
          PhaseProject: phase_q <= PhaseCross;
          PhaseCross: phase_q <= PhaseReach;
          PhaseReach: phase_q <= PhaseDone;
          default: begin
            phase_q <= PhaseIdle;
            done <= 1'b1;
          end
        endcase
      end
    end
  end

  // Form the beam angles
  assign angle_valid = phase_q == PhaseAngle;

  jbf_delay_angle u_angle (
      .clk       (clk),
      .step_valid(angle_valid),
      .step      (count_q[2:0]),
      .array_type(array_type),
      .mode      (mode),
      .origin    (origin),
      .angle     (angle),
      .tx_angle  (tx_angle),
      .beam_count(beam_count),
      .spacing   (spacing),
      .offset    (offset_q),
      .theta     (theta_q),
      .phi       (phi_q),
      .difference(difference_q),
      .phi_base  (phi_base_q),
      .beta      (beta_q)
  );

  // Request the sines and cosines, one angle per cycle
  assign trig_index = CountW'(count_q);
  assign trig_in_valid = phase_q == PhaseTrig && count_q < PhaseCountW'(TrigRequests);

  always_comb begin
    trig_in_angle = beta_q;
    if (trig_index < CountW'(NumBeams)) begin
      trig_in_angle = theta_q[trig_index[1:0]];
    end else if (trig_index < CountW'(2 * NumBeams)) begin
      trig_in_angle = phi_q[trig_index[1:0]];
    end else if (trig_index == CountW'(2 * NumBeams)) begin
      trig_in_angle = beta_q;
    end else if (trig_index == CountW'(2 * NumBeams + 1)) begin
      trig_in_angle = phi_base_q;
    end else begin
      trig_in_angle = difference_q[trig_index[1:0]-2'd2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_valid_q <= 1'b0;
    end else begin
      trig_valid_q <= trig_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trig_in_valid) begin
      trig_angle_q <= trig_in_angle;
    end
  end

  jbf_sincos u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trig_valid_q),
      .in_angle (trig_angle_q),
      .out_valid(trig_out_valid),
      .out_sin  (trig_sin),
      .out_cos  (trig_cos)
  );

  // Round to 22 fraction bits for the read-lag bound
  assign trig_sin_short = BoundTrigW'((trig_sin + TrigW'(1 << (TrigDropW - 1))) >>> TrigDropW);
  assign trig_cos_short = BoundTrigW'((trig_cos + TrigW'(1 << (TrigDropW - 1))) >>> TrigDropW);

  // Collect the results in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_count_q <= '0;
    end else if (start) begin
      trig_count_q <= '0;
    end else if (trig_out_valid) begin
      trig_count_q <= trig_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trig_out_valid) begin
      if (trig_count_q < CountW'(NumBeams)) begin
        step_x[trig_count_q[1:0]] <= trig_sin;
        step_z[trig_count_q[1:0]] <= trig_cos;
        bound_sine[trig_count_q[1:0]] <= trig_sin_short;
        bound_cosine[trig_count_q[1:0]] <= trig_cos_short;
      end else if (trig_count_q < CountW'(2 * NumBeams)) begin
        phi_sin_q[trig_count_q[1:0]] <= trig_sin;
        phi_cos_q[trig_count_q[1:0]] <= trig_cos;
      end else if (trig_count_q == CountW'(2 * NumBeams)) begin
        beta_sin_q <= trig_sin;
        beta_cos_q <= trig_cos;
      end else if (trig_count_q == CountW'(2 * NumBeams + 1)) begin
        origin_sin_q <= trig_sin;
        origin_cos_q <= trig_cos;
      end else begin
        gain[trig_count_q[1:0]-2'd2] <= trig_cos;
        bound_slant_cos[trig_count_q[1:0]-2'd2] <= trig_cos_short;
        slant_sin[trig_count_q[1:0]-2'd2] <= trig_sin_short[BoundTrigW-1]
            ? (BoundTrigFracW + 1)'(-trig_sin_short) : (BoundTrigFracW + 1)'(trig_sin_short);
      end
    end
  end

  // Issue the arc and source products, then the projections
  assign product_index = CountW'(count_q);

  always_comb begin
    mult_valid = 1'b0;
    mult_x_a   = MultW'(signed'({1'b0, curve_radius}));
    mult_z_a   = MultW'(signed'({1'b0, curve_radius}));
    mult_x_b   = MultW'(origin_sin_q);
    mult_z_b   = MultW'(origin_cos_q);
    if (phase_q == PhaseArc && count_q < PhaseCountW'(SetupProducts)) begin
      mult_valid = 1'b1;
      if (product_index < CountW'(NumBeams)) begin
        mult_x_b = MultW'(phi_sin_q[product_index[1:0]]);
        mult_z_b = MultW'(phi_cos_q[product_index[1:0]]);
      end else if (product_index == CountW'(NumBeams + 1)) begin
        mult_x_a = (mode == TxDiverging) ? -MultW'(focus) : MultW'(focus);
        mult_z_a = (mode == TxDiverging) ? -MultW'(focus) : MultW'(focus);
        mult_x_b = MultW'(beta_sin_q);
        mult_z_b = MultW'(beta_cos_q);
      end
    end else if (phase_q == PhaseProject && count_q < PhaseCountW'(NumBeams)) begin
      mult_valid = 1'b1;
      mult_x_a   = MultW'(offset_x_q[count_q[1:0]]);
      mult_z_a   = MultW'(offset_z_q[count_q[1:0]]);
      mult_x_b   = MultW'(beta_sin_q);
      mult_z_b   = MultW'(beta_cos_q);
    end else if (phase_q == PhaseProject && count_q >= ProjectError
        && count_q < ProjectError + PhaseCountW'(NumBeams)) begin
      mult_valid = 1'b1;
      mult_x_a   = MultW'(error_x_q[count_q[1:0]]);
      mult_z_a   = MultW'(error_z_q[count_q[1:0]]);
      mult_x_b   = MultW'(beta_sin_q);
      mult_z_b   = MultW'(beta_cos_q);
    end else if (phase_q == PhaseProject && count_q >= ProjectCross
        && count_q < ProjectCross + PhaseCountW'(NumBeams)) begin
      mult_valid = 1'b1;
      mult_x_a   = MultW'(offset_x_q[cross_index]);
      mult_z_a   = MultW'(offset_z_q[cross_index]);
      mult_x_b   = MultW'(beta_cos_q);
      mult_z_b   = MultW'(beta_sin_q);
    end else if (phase_q == PhaseReach && count_q < PhaseCountW'(NumBeams / 2)) begin
      mult_valid = 1'b1;
      mult_x_a   = MultW'(gap[{1'b0, count_q[0]}]);
      mult_z_a   = MultW'(gap[{1'b1, count_q[0]}]);
      mult_x_b   = MultW'(signed'({1'b0, slant_sin[{1'b0, count_q[0]}]}));
      mult_z_b   = MultW'(signed'({1'b0, slant_sin[{1'b1, count_q[0]}]}));
    end
  end

  assign cross_index = 2'(count_q - ProjectCross);

  // Distance from each beam origin to the focal plane, never negative
  always_comb begin
    for (int b = 0; b < NumBeams; b++) begin
      gap[b] = (FixIntW + 1)'(focus_fine) - (FixIntW + 1)'(project_int[b]);
      if (gap[b][FixIntW]) begin
        gap[b] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_count_q <= '0;
    end else if (start) begin
      product_count_q <= '0;
    end else if (running && product_valid) begin
      product_count_q <= product_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (running && product_valid) begin
      // The origin error products land in arc registers ErrorSlot on, which are free once the
      // origins are placed. The cross products reuse the projection registers, the slant
      // products the arc registers.
      if (product_count_q < ProductCountW'(SetupProducts)
          || (product_count_q >= ProductCountW'(ErrorProducts)
          && product_count_q < ProductCountW'(CrossProducts))) begin
        arc_x_q[product_count_q[2:0]] <= product_x;
        arc_z_q[product_count_q[2:0]] <= product_z;
      end else if (product_count_q < ProductCountW'(SlantProducts)) begin
        project_x_q[product_count_q[1:0]-2'd2] <= product_x;
        project_z_q[product_count_q[1:0]-2'd2] <= product_z;
      end else begin
        arc_x_q[{2'b00, product_count_q[0]}] <= product_x;
        arc_z_q[{2'b00, product_count_q[0]}] <= product_z;
      end
    end
  end

  // Place the beam origins and the firing origin
  always_ff @(posedge clk) begin
    if (phase_q == PhaseOrigin && count_q == OriginPlace) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (is_curved) begin
          point_int_x[b]  <= FixIntW'(arc_x_q[b] >>> TrigFracW);
          point_frac_x[b] <= arc_x_q[b][TrigFracW-1-:GeomFracW];
          point_int_z[b]  <= FixIntW'(arc_z_q[b] >>> TrigFracW) - FixIntW'(curve_radius);
          point_frac_z[b] <= arc_z_q[b][TrigFracW-1-:GeomFracW];
        end else begin
          point_int_x[b] <= (FixIntW'(origin) <<< 8)
              + (is_linear ? (FixIntW'(offset_q[b]) <<< 3) : '0);
          point_frac_x[b] <= '0;
          point_int_z[b] <= '0;
          point_frac_z[b] <= '0;
        end
      end
      if (is_curved) begin
        firing_int_x_q  <= FixIntW'(arc_x_q[NumBeams] >>> TrigFracW);
        firing_frac_x_q <= arc_x_q[NumBeams][TrigFracW-1-:GeomFracW];
        firing_int_z_q  <= FixIntW'(arc_z_q[NumBeams] >>> TrigFracW) - FixIntW'(curve_radius);
        firing_frac_z_q <= arc_z_q[NumBeams][TrigFracW-1-:GeomFracW];
      end else begin
        firing_int_x_q  <= FixIntW'(origin) <<< 8;
        firing_frac_x_q <= '0;
        firing_int_z_q  <= '0;
        firing_frac_z_q <= '0;
      end
      lean_int_x_q <= FixIntW'(arc_x_q[NumBeams+1] >>> (GeomFracW - 5));
      lean_frac_x_q <= {arc_x_q[NumBeams+1][GeomFracW-6:0], 5'b0};
      lean_int_z_q <= FixIntW'(arc_z_q[NumBeams+1] >>> (GeomFracW - 5));
      lean_frac_z_q <= {arc_z_q[NumBeams+1][GeomFracW-6:0], 5'b0};
      focus_fine <= {focus, 13'b0};
    end
  end

  // Round the origins and start the virtual source sum
  always_ff @(posedge clk) begin
    if (phase_q == PhaseOrigin && count_q == OriginRound) begin
      for (int b = 0; b < NumBeams; b++) begin
        origin_x[b] <= PointW'(point_int_x[b]) + PointW'(point_frac_x[b][GeomFracW-1]);
        origin_z[b] <= PointW'(point_int_z[b]) + PointW'(point_frac_z[b][GeomFracW-1]);
      end
      firing_x_q <= PointW'(firing_int_x_q) + PointW'(firing_frac_x_q[GeomFracW-1]);
      firing_z_q <= PointW'(firing_int_z_q) + PointW'(firing_frac_z_q[GeomFracW-1]);
      virtual_frac_sum_x_q <= {1'b0, firing_frac_x_q} + {1'b0, lean_frac_x_q};
      virtual_frac_sum_z_q <= {1'b0, firing_frac_z_q} + {1'b0, lean_frac_z_q};
    end
  end

  // Rounding error of an origin coordinate, the fraction read as a signed number
  function automatic logic signed [ErrorW-1:0] round_error(input logic [GeomFracW-1:0] fraction);
    round_error = {fraction[GeomFracW-1], fraction};
  endfunction

  // Finish the virtual source and the beam offsets from the firing origin
  always_ff @(posedge clk) begin
    if (phase_q == PhaseOrigin && count_q == OriginOffset) begin
      virtual_int_x_q <= firing_int_x_q + lean_int_x_q + FixIntW'(virtual_frac_sum_x_q[GeomFracW]);
      virtual_int_z_q <= firing_int_z_q + lean_int_z_q + FixIntW'(virtual_frac_sum_z_q[GeomFracW]);
      for (int b = 0; b < NumBeams; b++) begin
        offset_x_q[b] <= origin_x[b] - firing_x_q;
        offset_z_q[b] <= origin_z[b] - firing_z_q;
        error_x_q[b]  <= round_error(point_frac_x[b]) - round_error(firing_frac_x_q);
        error_z_q[b]  <= round_error(point_frac_z[b]) - round_error(firing_frac_z_q);
      end
    end
  end

  // Subtract the virtual source from each beam origin
  always_ff @(posedge clk) begin
    if (phase_q == PhaseOrigin && count_q == OriginWaveFrac) begin
      for (int b = 0; b < NumBeams; b++) begin
        wave_frac_x_q[b] <= {1'b0, point_frac_x[b]} - {1'b0, virtual_frac_sum_x_q[GeomFracW-1:0]};
        wave_frac_z_q[b] <= {1'b0, point_frac_z[b]} - {1'b0, virtual_frac_sum_z_q[GeomFracW-1:0]};
      end
    end
    if (phase_q == PhaseOrigin && count_q == OriginWaveInt) begin
      for (int b = 0; b < NumBeams; b++) begin
        source_int_x[b] <= point_int_x[b] - virtual_int_x_q - FixIntW'(wave_frac_x_q[b][GeomFracW]);
        source_int_z[b] <= point_int_z[b] - virtual_int_z_q - FixIntW'(wave_frac_z_q[b][GeomFracW]);
        source_frac_x[b] <= wave_frac_x_q[b][GeomFracW-1:0];
        source_frac_z[b] <= wave_frac_z_q[b][GeomFracW-1:0];
      end
    end
  end

  // Sum the projection products, split at the sine fraction
  always_ff @(posedge clk) begin
    if (phase_q == PhaseProject && count_q == ProjectLow) begin
      for (int b = 0; b < NumBeams; b++) begin
        project_low_q[b] <= {1'b0, project_x_q[b][TrigFracW-1:0]}
            + {1'b0, project_z_q[b][TrigFracW-1:0]};
      end
    end
    if (phase_q == PhaseProject && count_q == ProjectHigh) begin
      for (int b = 0; b < NumBeams; b++) begin
        project_int[b] <= FixIntW'(project_x_q[b] >>> TrigFracW)
            + FixIntW'(project_z_q[b] >>> TrigFracW) + FixIntW'(project_low_q[b][TrigFracW]);
        project_frac[b] <= project_low_q[b][TrigFracW-1-:GeomFracW];
      end
    end
    if (phase_q == PhaseCross && count_q == CorrectFrac) begin
      for (int b = 0; b < NumBeams; b++) begin
        {correct_carry_q[b], project_frac[b]} <= {1'b0, project_frac[b]}
            + {1'b0, correct_sum_q[b][TrigFracW+:GeomFracW]};
      end
    end
    if (phase_q == PhaseCross && count_q == CorrectInt) begin
      for (int b = 0; b < NumBeams; b++) begin
        project_int[b] <= project_int[b] + FixIntW'(correct_sum_q[b] >>> CorrectFracW)
            + FixIntW'(correct_carry_q[b]);
      end
    end
    if (phase_q == PhaseCross && count_q == CrossLow) begin
      for (int b = 0; b < NumBeams; b++) begin
        project_low_q[b] <= {1'b0, project_x_q[b][TrigFracW-1:0]}
            - {1'b0, project_z_q[b][TrigFracW-1:0]};
      end
    end
  end

  // Add the origin rounding errors to the projections
  always_ff @(posedge clk) begin
    if (phase_q == PhaseCross && count_q == CorrectSum) begin
      for (int b = 0; b < NumBeams; b++) begin
        correct_sum_q[b] <= ErrorSumW'(arc_x_q[ErrorSlot+b]) + ErrorSumW'(arc_z_q[ErrorSlot+b]);
      end
    end
    if (phase_q == PhaseCross && count_q == CorrectCarry) begin
      for (int b = 0; b < NumBeams; b++) begin
        correct_sum_q[b] <= correct_sum_q[b]
            + ErrorSumW'({project_low_q[b][ProjectDropW-1:0], GeomFracW'(0)});
      end
    end
  end

  // Product of a beam's focal gap and slant
  function automatic logic signed [ProductW-1:0] slant_product(input int unsigned beam);
    slant_product = (beam < NumBeams / 2) ? arc_x_q[beam] : arc_z_q[beam-NumBeams/2];
  endfunction

  // Reach of each focused beam past the focal plane: D_0 + |cross| + slant (1 + 2^-6)
  always_ff @(posedge clk) begin
    if (phase_q == PhaseCross && count_q == CrossHigh) begin
      for (int b = 0; b < NumBeams; b++) begin
        cross_offset[b] <= FixIntW'(project_x_q[b] >>> TrigFracW)
            - FixIntW'(project_z_q[b] >>> TrigFracW) - FixIntW'(project_low_q[b][TrigFracW]);
      end
    end
    if (phase_q == PhaseCross && count_q == CrossAbs) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (cross_offset[b][FixIntW-1]) cross_offset[b] <= -cross_offset[b];
      end
    end
    if (phase_q == PhaseReach && count_q == ReachSum) begin
      for (int b = 0; b < NumBeams; b++) begin
        reach_q[b] <= ReachW'(project_int[b]) + ReachW'(cross_offset[b]);
      end
    end
    if (phase_q == PhaseReach && count_q == ReachSlant) begin
      for (int b = 0; b < NumBeams; b++) begin
        reach_q[b] <= reach_q[b] + ReachW'(slant_product(b) >>> BoundTrigFracW);
      end
    end
    if (phase_q == PhaseReach && count_q == ReachMargin) begin
      for (int b = 0; b < NumBeams; b++) begin
        reach_q[b] <= reach_q[b] +
            ReachW'(slant_product(b) >>> (BoundTrigFracW + SlantMarginShift));
      end
    end
  end

  // Take the largest reach of the line's beams, for focused firings only
  assign reach_index = CountW'(count_q - ReachMax);

  always_ff @(posedge clk) begin
    if (phase_q == PhaseAngle && count_q == AngleBase) begin
      reach_max_q <= '0;
    end else if (phase_q == PhaseReach && count_q >= ReachMax
        && count_q < ReachMax + PhaseCountW'(NumBeams)) begin
      if (mode == TxFocused && reach_index < CountW'(beam_count)
          && reach_q[reach_index[1:0]] > reach_max_q) begin
        reach_max_q <= reach_q[reach_index[1:0]];
      end
    end
  end

  // Bound the distance from the firing origin to each beam origin
  assign span_index = CountW'(count_q);
  assign span_issue = phase_q == PhaseProject && count_q < PhaseCountW'(NumBeams);

  always_comb begin
    span_dx = '0;
    span_dz = '0;
    if ({1'b0, span_index} < {2'b0, beam_count}) begin
      span_dx = offset_x_q[span_index[1:0]];
      span_dz = offset_z_q[span_index[1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= '0;
    end else begin
      span_valid_q <= {span_valid_q[1:0], span_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (span_issue) begin
      span_abs_x_q1 <= span_dx[PointW-1] ? -SpanW'(span_dx) : SpanW'(span_dx);
      span_abs_z_q1 <= span_dz[PointW-1] ? -SpanW'(span_dz) : SpanW'(span_dz);
    end
    if (span_valid_q[0]) begin
      span_major_q2 <= (span_abs_x_q1 > span_abs_z_q1) ? span_abs_x_q1 : span_abs_z_q1;
      span_minor_q2 <= (span_abs_x_q1 > span_abs_z_q1) ? span_abs_z_q1 : span_abs_x_q1;
    end
    if (span_valid_q[1]) begin
      span_bound_q3 <= span_major_q2 + (span_minor_q2 >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PhaseAngle && count_q == AngleBase) begin
      beam_span_q <= '0;
    end else if (span_valid_q[2]) begin
      if (span_bound_q3 > beam_span_q) beam_span_q <= span_bound_q3;
    end
  end

  // Take the larger transmit term and the line's time offset
  always_ff @(posedge clk) begin
    if (phase_q == PhaseReach && count_q == ReachTransmit) begin
      transmit_reach <= (reach_max_q > signed'(ReachW'(beam_span_q))) ? SpanW'(reach_max_q)
          : beam_span_q;
      time_offset <= (TimeW'(t0) + TimeW'(sys_offset)) << TimeFracW;
    end
  end

endmodule
