// Per-round beam geometry

module jbf_delay_beam
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int DemodDelayFine = 0
) (
    input logic clk,
    input logic rst_n,

    // One beam per call, in cycle 16b of the round before its pairs
    input logic              go,
    input logic [ BeamW-1:0] go_beam,
    input logic              go_first,
    input logic [DepthW-1:0] go_sample,

    // Line constants from the setup
    input array_type_e                  array_type,
    input tx_mode_e                     mode,
    input logic signed [     TrigW-1:0] step_x       [NumBeams],
    input logic signed [     TrigW-1:0] step_z       [NumBeams],
    input logic signed [     TrigW-1:0] gain         [NumBeams],
    input logic signed [   FixIntW-1:0] point_int_x  [NumBeams],
    input logic signed [   FixIntW-1:0] point_int_z  [NumBeams],
    input logic        [ GeomFracW-1:0] point_frac_x [NumBeams],
    input logic        [ GeomFracW-1:0] point_frac_z [NumBeams],
    input logic signed [    PointW-1:0] origin_x     [NumBeams],
    input logic signed [    PointW-1:0] origin_z     [NumBeams],
    input logic signed [   FixIntW-1:0] source_int_x [NumBeams],
    input logic signed [   FixIntW-1:0] source_int_z [NumBeams],
    input logic        [ GeomFracW-1:0] source_frac_x[NumBeams],
    input logic        [ GeomFracW-1:0] source_frac_z[NumBeams],
    input logic signed [   FixIntW-1:0] project_int  [NumBeams],
    input logic        [ GeomFracW-1:0] project_frac [NumBeams],
    input logic        [          19:0] focus_fine,
    input logic        [     TimeW-1:0] time_offset,
    input logic signed [    CoordW-1:0] first_x,
    input logic signed [    CoordW-1:0] last_x,
    input logic signed [CoordFracW-1:0] first_x_frac,
    input logic signed [CoordFracW-1:0] last_x_frac,

    // Shared multipliers
    output logic                       mult_valid,
    output logic signed [   MultW-1:0] mult_x_a,
    output logic signed [   MultW-1:0] mult_x_b,
    output logic signed [   MultW-1:0] mult_z_a,
    output logic signed [   MultW-1:0] mult_z_b,
    input  logic                       product_valid,
    input  logic signed [ProductW-1:0] product_x,
    input  logic signed [ProductW-1:0] product_z,

    // Transmit distance through the square-root unit
    output logic                  sqrt_valid,
    output logic [     BeamW-1:0] sqrt_beam,
    output logic [TxOperandW-1:0] sqrt_operand,
    input  logic                  root_valid,
    input  logic [     BeamW-1:0] root_beam,
    input  logic [   TxRootW-1:0] root,
    input  logic                  root_up,
    input  logic [     TxRootW:0] root_remainder,

    // Line constants of the phase
    input logic [PhaseW-1:0] nco_phase,
    input logic [PhaseW-1:0] nco_step,

    // Slots as they enter the lanes, and as they reach the window and phase stages
    input logic             slot_enter,
    input logic [BeamW-1:0] slot_enter_beam,
    input logic             slot_rotate,
    input logic             slot_error_valid,
    input logic [BeamW-1:0] slot_error_beam,
    input logic             slot_window_valid,
    input logic [BeamW-1:0] slot_window_beam,
    input logic [      1:0] slot_window_residue,
    input logic             slot_phase_valid,
    input logic [BeamW-1:0] slot_phase_beam,

    // Beam values taken over for the lanes, and the phase of each beam
    output logic             lane_valid,
    output logic [BeamW-1:0] lane_beam,
    output logic             phase_valid,
    output logic [BeamW-1:0] phase_beam,

    // Slot values shared by every lane
    output logic signed [      SumW-1:0] slot_sum_x,
    output logic signed [      SumW-1:0] slot_sum_z,
    output logic signed [    DeltaW-1:0] slot_delta_x,
    output logic signed [    DeltaW-1:0] slot_delta_z,
    output logic signed [  FixFracW-1:0] slot_error_x,
    output logic signed [  FixFracW-1:0] slot_error_z,
    output logic signed [     TimeW-1:0] slot_window,
    output logic        [SlotPhaseW-1:0] slot_phase,

    // Aperture geometry for the apodization unit
    output beam_geom_t geom
);

  localparam int unsigned StepIntW = TrigW - GeomFracW;
  localparam int unsigned TimeRoundW = GeomFracW - TimeFracW;
  localparam int unsigned PhaseTimeW = SlotPhaseW;
  localparam int unsigned PhaseRoundW = GeomFracW - PairFracW;
  localparam int unsigned GeomHold = 32;
  localparam int unsigned SampleTimeShift = FineFracW + 2 + PairFracW;

  // Per-beam state
  logic signed [FixIntW-1:0] state_point_int_x_q[NumBeams];
  logic signed [FixIntW-1:0] state_point_int_z_q[NumBeams];
  logic [GeomFracW-1:0] state_point_frac_x_q[NumBeams];
  logic [GeomFracW-1:0] state_point_frac_z_q[NumBeams];
  logic signed [FixIntW-1:0] state_source_int_x_q[NumBeams];
  logic signed [FixIntW-1:0] state_source_int_z_q[NumBeams];
  logic [GeomFracW-1:0] state_source_frac_x_q[NumBeams];
  logic [GeomFracW-1:0] state_source_frac_z_q[NumBeams];
  logic signed [FixIntW-1:0] state_project_int_q[NumBeams];
  logic [GeomFracW-1:0] state_project_frac_q[NumBeams];
  logic signed [PointW-1:0] previous_x_q[NumBeams];
  logic signed [PointW-1:0] previous_z_q[NumBeams];

  // Held between the square-root request and its result
  logic signed [TimeW-1:0] plane_time_q[NumBeams];
  logic [PhaseTimeW-1:0] plane_phase_q[NumBeams];
  logic [NumBeams-1:0] before_focus_q;
  logic [PhaseTimeW-1:0] sample_term_q[NumBeams];
  logic signed [DeltaW-1:0] delta_x_q[NumBeams];
  logic signed [DeltaW-1:0] delta_z_q[NumBeams];
  logic signed [SumW-1:0] sum_x_q[NumBeams];
  logic signed [SumW-1:0] sum_z_q[NumBeams];
  logic signed [FixFracW-1:0] error_x_q[NumBeams];
  logic signed [FixFracW-1:0] error_z_q[NumBeams];

  // Stage 0: read the beam state and its increments
  logic valid_q0;
  logic [BeamW-1:0] beam_q0;
  logic first_q0;
  logic [DepthW-1:0] sample_q0;
  logic signed [FixIntW-1:0] point_int_x_q0;
  logic signed [FixIntW-1:0] point_int_z_q0;
  logic [GeomFracW-1:0] point_frac_x_q0;
  logic [GeomFracW-1:0] point_frac_z_q0;
  logic signed [FixIntW-1:0] source_int_x_q0;
  logic signed [FixIntW-1:0] source_int_z_q0;
  logic [GeomFracW-1:0] source_frac_x_q0;
  logic [GeomFracW-1:0] source_frac_z_q0;
  logic signed [FixIntW-1:0] project_int_q0;
  logic [GeomFracW-1:0] project_frac_q0;
  logic signed [StepIntW-1:0] step_int_x_q0;
  logic signed [StepIntW-1:0] step_int_z_q0;
  logic [GeomFracW-1:0] step_frac_x_q0;
  logic [GeomFracW-1:0] step_frac_z_q0;
  logic signed [StepIntW-1:0] gain_int_q0;
  logic [GeomFracW-1:0] gain_frac_q0;

  // Stage 1: fraction sums
  logic valid_q1;
  logic [BeamW-1:0] beam_q1;
  logic first_q1;
  logic [GeomFracW:0] point_frac_x_q1;
  logic [GeomFracW:0] point_frac_z_q1;
  logic [GeomFracW:0] source_frac_x_q1;
  logic [GeomFracW:0] source_frac_z_q1;
  logic [GeomFracW:0] project_frac_q1;
  logic signed [FixIntW-1:0] point_int_x_q1;
  logic signed [FixIntW-1:0] point_int_z_q1;
  logic signed [FixIntW-1:0] source_int_x_q1;
  logic signed [FixIntW-1:0] source_int_z_q1;
  logic signed [FixIntW-1:0] project_int_q1;
  logic signed [StepIntW-1:0] step_int_x_q1;
  logic signed [StepIntW-1:0] step_int_z_q1;
  logic signed [StepIntW-1:0] gain_int_q1;

  // Stage 2: integer sums
  logic valid_q2;
  logic [BeamW-1:0] beam_q2;
  logic first_q2;
  logic signed [FixIntW-1:0] point_int_x_q2;
  logic signed [FixIntW-1:0] point_int_z_q2;
  logic [GeomFracW-1:0] point_frac_x_q2;
  logic [GeomFracW-1:0] point_frac_z_q2;
  logic signed [FixIntW-1:0] source_int_x_q2;
  logic signed [FixIntW-1:0] source_int_z_q2;
  logic [GeomFracW-1:0] source_frac_x_q2;
  logic [GeomFracW-1:0] source_frac_z_q2;
  logic signed [FixIntW-1:0] project_int_q2;
  logic [GeomFracW-1:0] project_frac_q2;

  // Stage 3: rounded point and source distance, plane transmit time
  logic valid_q3;
  logic [BeamW-1:0] beam_q3;
  logic first_q3;
  logic signed [PointW-1:0] point_x_q3;
  logic signed [PointW-1:0] point_z_q3;
  logic signed [TxSourceW-1:0] source_x_q3;
  logic signed [TxSourceW-1:0] source_z_q3;
  logic signed [CoordW-1:0] aperture_low_q3;
  logic signed [CoordW-1:0] aperture_high_q3;

  // Point and array ends in 1/64 fine unit for the aperture centre
  localparam int unsigned PointFineW = PointW + CoordFracW;
  localparam int unsigned EndFineW = CoordW + CoordFracW;
  localparam int unsigned FineDropW = GeomFracW - CoordFracW;
  logic signed [PointFineW-1:0] point_fine_x_q3;
  logic signed [EndFineW-1:0] first_fine_x;
  logic signed [EndFineW-1:0] last_fine_x;
  logic signed [EndFineW-1:0] aperture_fine_low_q3;
  logic signed [EndFineW-1:0] aperture_fine_high_q3;
  logic signed [PointFineW-1:0] origin_fine_x;
  logic signed [CoordW-1:0] center_whole_3;
  logic signed [PointFineW-1:0] center_fine_3;
  logic signed [CenterFracW-1:0] center_offset_3;

  // Rounding error of the point, (P - Pi) >> 3 in Q14
  logic signed [FixFracW-1:0] point_error_x_q3;
  logic signed [FixFracW-1:0] point_error_z_q3;

  // Aperture geometry, held per beam
  logic signed [CoordW-1:0] geom_point_x_q[NumBeams];
  logic signed [CoordW-1:0] geom_point_z_q[NumBeams];
  logic signed [CoordW-1:0] geom_center_x_q[NumBeams];
  logic signed [CoordW-1:0] geom_center_z_q[NumBeams];
  logic signed [CenterFracW-1:0] geom_center_frac_q[NumBeams];
  logic [GeomHold-1:0] hold_valid_q;
  logic [BeamW-1:0] hold_beam_q[GeomHold];
  logic geom_valid_q;
  logic [BeamW-1:0] geom_beam_q;
  logic signed [CoordW-1:0] geom_x_q;
  logic signed [CoordW-1:0] geom_z_q;
  logic signed [CoordW-1:0] geom_center_x_out_q;
  logic signed [CoordW-1:0] geom_center_z_out_q;
  logic signed [CenterFracW-1:0] geom_center_frac_out_q;

  // After the square root
  logic time_valid_q;
  logic [BeamW-1:0] time_beam_q;
  logic signed [TimeW-1:0] time_q;
  logic delay_valid_q;
  logic [BeamW-1:0] delay_beam_q;
  logic signed [TimeW-1:0] delay_q;
  logic phase_valid_q;
  logic [BeamW-1:0] phase_beam_q;
  logic [PhaseTimeW-1:0] phase_delay_q;

  // Beam values the lanes read in this round
  logic signed [DeltaW-1:0] lane_delta_x_q[NumBeams];
  logic signed [DeltaW-1:0] lane_delta_z_q[NumBeams];
  logic signed [SumW-1:0] lane_sum_x_q[NumBeams];
  logic signed [SumW-1:0] lane_sum_z_q[NumBeams];
  logic signed [FixFracW-1:0] lane_error_x_q[NumBeams];
  logic signed [FixFracW-1:0] lane_error_z_q[NumBeams];
  logic signed [TimeW-1:0] lane_delay_q[NumBeams];
  logic [BeamW-1:0] slot_beam_q;


  // Window offset per residue in 1/32 unit, 32 DemodDelayFine - 4096 (c mod 4)
  function automatic logic signed [TimeW-1:0] residue_offset(input logic [1:0] residue);
    residue_offset = TimeW'(DemodDelayFine << TimeFracW)
        - (TimeW'(residue) << (FineFracW + TimeFracW));
  endfunction

  // Round a point value to 1/32 unit: the top fraction bits join the integer, the next one rounds
  function automatic logic signed [TimeW-1:0] round_time(input logic signed [FixIntW-1:0] whole,
                                                         input logic [GeomFracW-1:0] fraction);
    round_time = TimeW'(signed'({whole, fraction[GeomFracW-1-:TimeFracW]}))
        + TimeW'(fraction[TimeRoundW-1]);
  endfunction

  // Round a point value to 1/256 unit, modulo the phase width
  function automatic logic [PhaseTimeW-1:0] round_phase_time(input logic signed [FixIntW-1:0] whole,
                                                             input logic [GeomFracW-1:0] fraction);
    round_phase_time = PhaseTimeW'({whole, fraction[GeomFracW-1-:PairFracW]})
        + PhaseTimeW'(fraction[PhaseRoundW-1]);
  endfunction

  // Round a point value to 1/256 unit, signed
  function automatic logic signed [TxSourceW-1:0] round_source(
      input logic signed [FixIntW-1:0] whole, input logic [GeomFracW-1:0] fraction);
    round_source = signed'({whole, fraction[GeomFracW-1-:PairFracW]})
        + TxSourceW'(fraction[PhaseRoundW-1]);
  endfunction

  // Stage 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q0 <= 1'b0;
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else begin
      valid_q0 <= go;
      valid_q1 <= valid_q0;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      beam_q0   <= go_beam;
      first_q0  <= go_first;
      sample_q0 <= go_sample;
      if (go_first) begin
        point_int_x_q0 <= point_int_x[go_beam];
        point_int_z_q0 <= point_int_z[go_beam];
        point_frac_x_q0 <= point_frac_x[go_beam];
        point_frac_z_q0 <= point_frac_z[go_beam];
        source_int_x_q0 <= source_int_x[go_beam];
        source_int_z_q0 <= source_int_z[go_beam];
        source_frac_x_q0 <= source_frac_x[go_beam];
        source_frac_z_q0 <= source_frac_z[go_beam];
        project_int_q0 <= project_int[go_beam];
        project_frac_q0 <= project_frac[go_beam];
        step_int_x_q0 <= '0;
        step_int_z_q0 <= '0;
        step_frac_x_q0 <= '0;
        step_frac_z_q0 <= '0;
        gain_int_q0 <= '0;
        gain_frac_q0 <= '0;
      end else begin
        point_int_x_q0 <= state_point_int_x_q[go_beam];
        point_int_z_q0 <= state_point_int_z_q[go_beam];
        point_frac_x_q0 <= state_point_frac_x_q[go_beam];
        point_frac_z_q0 <= state_point_frac_z_q[go_beam];
        source_int_x_q0 <= state_source_int_x_q[go_beam];
        source_int_z_q0 <= state_source_int_z_q[go_beam];
        source_frac_x_q0 <= state_source_frac_x_q[go_beam];
        source_frac_z_q0 <= state_source_frac_z_q[go_beam];
        project_int_q0 <= state_project_int_q[go_beam];
        project_frac_q0 <= state_project_frac_q[go_beam];
        step_int_x_q0 <= StepIntW'(step_x[go_beam] >>> GeomFracW);
        step_int_z_q0 <= StepIntW'(step_z[go_beam] >>> GeomFracW);
        step_frac_x_q0 <= step_x[go_beam][GeomFracW-1:0];
        step_frac_z_q0 <= step_z[go_beam][GeomFracW-1:0];
        gain_int_q0 <= StepIntW'(gain[go_beam] >>> GeomFracW);
        gain_frac_q0 <= gain[go_beam][GeomFracW-1:0];
      end
    end
  end

  // Stage 1: add the fractions
  always_ff @(posedge clk) begin
    if (valid_q0) begin
      beam_q1 <= beam_q0;
      first_q1 <= first_q0;
      point_frac_x_q1 <= {1'b0, point_frac_x_q0} + {1'b0, step_frac_x_q0};
      point_frac_z_q1 <= {1'b0, point_frac_z_q0} + {1'b0, step_frac_z_q0};
      source_frac_x_q1 <= {1'b0, source_frac_x_q0} + {1'b0, step_frac_x_q0};
      source_frac_z_q1 <= {1'b0, source_frac_z_q0} + {1'b0, step_frac_z_q0};
      project_frac_q1 <= {1'b0, project_frac_q0} + {1'b0, gain_frac_q0};
      point_int_x_q1 <= point_int_x_q0;
      point_int_z_q1 <= point_int_z_q0;
      source_int_x_q1 <= source_int_x_q0;
      source_int_z_q1 <= source_int_z_q0;
      project_int_q1 <= project_int_q0;
      step_int_x_q1 <= step_int_x_q0;
      step_int_z_q1 <= step_int_z_q0;
      gain_int_q1 <= gain_int_q0;
      sample_term_q[beam_q0] <= -(PhaseTimeW'(sample_q0) << SampleTimeShift);
    end
  end

  // Stage 2: add the integer parts with the carries
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      beam_q2 <= beam_q1;
      first_q2 <= first_q1;
      point_int_x_q2 <= point_int_x_q1 + FixIntW'(step_int_x_q1)
          + FixIntW'(point_frac_x_q1[GeomFracW]);
      point_int_z_q2 <= point_int_z_q1 + FixIntW'(step_int_z_q1)
          + FixIntW'(point_frac_z_q1[GeomFracW]);
      source_int_x_q2 <= source_int_x_q1 + FixIntW'(step_int_x_q1)
          + FixIntW'(source_frac_x_q1[GeomFracW]);
      source_int_z_q2 <= source_int_z_q1 + FixIntW'(step_int_z_q1)
          + FixIntW'(source_frac_z_q1[GeomFracW]);
      project_int_q2 <= project_int_q1 + FixIntW'(gain_int_q1)
          + FixIntW'(project_frac_q1[GeomFracW]);
      point_frac_x_q2 <= point_frac_x_q1[GeomFracW-1:0];
      point_frac_z_q2 <= point_frac_z_q1[GeomFracW-1:0];
      source_frac_x_q2 <= source_frac_x_q1[GeomFracW-1:0];
      source_frac_z_q2 <= source_frac_z_q1[GeomFracW-1:0];
      project_frac_q2 <= project_frac_q1[GeomFracW-1:0];
    end
  end

  // Write the state back
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      state_point_int_x_q[beam_q2]   <= point_int_x_q2;
      state_point_int_z_q[beam_q2]   <= point_int_z_q2;
      state_point_frac_x_q[beam_q2]  <= point_frac_x_q2;
      state_point_frac_z_q[beam_q2]  <= point_frac_z_q2;
      state_source_int_x_q[beam_q2]  <= source_int_x_q2;
      state_source_int_z_q[beam_q2]  <= source_int_z_q2;
      state_source_frac_x_q[beam_q2] <= source_frac_x_q2;
      state_source_frac_z_q[beam_q2] <= source_frac_z_q2;
      state_project_int_q[beam_q2]   <= project_int_q2;
      state_project_frac_q[beam_q2]  <= project_frac_q2;
    end
  end

  // Stage 3: round to whole and half fine units
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      beam_q3 <= beam_q2;
      first_q3 <= first_q2;
      point_x_q3 <= PointW'(point_int_x_q2) + PointW'(point_frac_x_q2[GeomFracW-1]);
      point_z_q3 <= PointW'(point_int_z_q2) + PointW'(point_frac_z_q2[GeomFracW-1]);
      source_x_q3 <= round_source(source_int_x_q2, source_frac_x_q2);
      source_z_q3 <= round_source(source_int_z_q2, source_frac_z_q2);
      plane_time_q[beam_q2] <= round_time(project_int_q2, project_frac_q2);
      plane_phase_q[beam_q2] <= round_phase_time(project_int_q2, project_frac_q2);
      point_error_x_q3 <= signed'(point_frac_x_q2[GeomFracW-1-:FixFracW]);
      point_error_z_q3 <= signed'(point_frac_z_q2[GeomFracW-1-:FixFracW]);
      before_focus_q[beam_q2] <= project_int_q2 < signed'(FixIntW'(focus_fine));
      aperture_low_q3 <= (first_x < last_x) ? first_x : last_x;
      aperture_high_q3 <= (first_x < last_x) ? last_x : first_x;
      point_fine_x_q3 <= round_fine(point_int_x_q2, point_frac_x_q2);
      aperture_fine_low_q3 <= (first_fine_x < last_fine_x) ? first_fine_x : last_fine_x;
      aperture_fine_high_q3 <= (first_fine_x < last_fine_x) ? last_fine_x : first_fine_x;
    end
  end

  // Round a Q17 coordinate to 1/64 fine unit, half up
  function automatic logic signed [PointFineW-1:0] round_fine(
      input logic signed [FixIntW-1:0] whole, input logic [GeomFracW-1:0] fraction);
    return PointFineW'({whole, fraction[GeomFracW-1-:CoordFracW]}) +
        PointFineW'({1'b0, fraction[FineDropW-1]});
  endfunction

  assign first_fine_x = (EndFineW'(first_x) <<< CoordFracW) + EndFineW'(first_x_frac);
  assign last_fine_x  = (EndFineW'(last_x) <<< CoordFracW) + EndFineW'(last_x_frac);

  // Stage 4: step, sum and rounding error for the lanes, aperture centre
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      previous_x_q[beam_q3] <= point_x_q3;
      previous_z_q[beam_q3] <= point_z_q3;
      error_x_q[beam_q3] <= point_error_x_q3;
      error_z_q[beam_q3] <= point_error_z_q3;
      if (first_q3) begin
        delta_x_q[beam_q3] <= '0;
        delta_z_q[beam_q3] <= '0;
        sum_x_q[beam_q3]   <= SumW'(point_x_q3) <<< 1;
        sum_z_q[beam_q3]   <= SumW'(point_z_q3) <<< 1;
      end else begin
        delta_x_q[beam_q3] <= DeltaW'(point_x_q3 - previous_x_q[beam_q3]);
        delta_z_q[beam_q3] <= DeltaW'(point_z_q3 - previous_z_q[beam_q3]);
        sum_x_q[beam_q3]   <= SumW'(point_x_q3) + SumW'(previous_x_q[beam_q3]);
        sum_z_q[beam_q3]   <= SumW'(point_z_q3) + SumW'(previous_z_q[beam_q3]);
      end
    end
  end

  // Clip the centre to the array, in whole units and in 1/64 unit
  assign origin_fine_x = round_fine(point_int_x[beam_q3], point_frac_x[beam_q3]);

  always_comb begin
    if (array_type == ArrayCurved) begin
      center_whole_3 = CoordW'(origin_x[beam_q3]);
      center_fine_3  = origin_fine_x;
    end else begin
      if (point_x_q3 < PointW'(aperture_low_q3)) begin
        center_whole_3 = aperture_low_q3;
      end else if (point_x_q3 > PointW'(aperture_high_q3)) begin
        center_whole_3 = aperture_high_q3;
      end else begin
        center_whole_3 = CoordW'(point_x_q3);
      end
      if (point_fine_x_q3 < PointFineW'(aperture_fine_low_q3)) begin
        center_fine_3 = PointFineW'(aperture_fine_low_q3);
      end else if (point_fine_x_q3 > PointFineW'(aperture_fine_high_q3)) begin
        center_fine_3 = PointFineW'(aperture_fine_high_q3);
      end else begin
        center_fine_3 = point_fine_x_q3;
      end
    end
  end

  assign center_offset_3 = CenterFracW'(center_fine_3 - (PointFineW'(center_whole_3) <<< CoordFracW));

  // Hold each beam's aperture geometry until its slot is close
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      geom_point_x_q[beam_q3] <= CoordW'(point_x_q3);
      geom_point_z_q[beam_q3] <= CoordW'(point_z_q3);
      geom_center_x_q[beam_q3] <= center_whole_3;
      geom_center_frac_q[beam_q3] <= center_offset_3;
      if (array_type == ArrayCurved) begin
        geom_center_z_q[beam_q3] <= CoordW'(origin_z[beam_q3]);
      end else begin
        geom_center_z_q[beam_q3] <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      geom_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= {hold_valid_q[GeomHold-2:0], valid_q3};
      geom_valid_q <= hold_valid_q[GeomHold-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      hold_beam_q[0] <= beam_q3;
    end
    for (int k = 1; k < GeomHold; k++) begin
      if (hold_valid_q[k-1]) begin
        hold_beam_q[k] <= hold_beam_q[k-1];
      end
    end
    if (hold_valid_q[GeomHold-1]) begin
      geom_beam_q <= hold_beam_q[GeomHold-1];
      geom_x_q <= geom_point_x_q[hold_beam_q[GeomHold-1]];
      geom_z_q <= geom_point_z_q[hold_beam_q[GeomHold-1]];
      geom_center_x_out_q <= geom_center_x_q[hold_beam_q[GeomHold-1]];
      geom_center_z_out_q <= geom_center_z_q[hold_beam_q[GeomHold-1]];
      geom_center_frac_out_q <= geom_center_frac_q[hold_beam_q[GeomHold-1]];
    end
  end

  always_comb begin
    geom.valid = geom_valid_q;
    geom.beam = geom_beam_q;
    geom.point_x = geom_x_q;
    geom.point_z = geom_z_q;
    geom.center_x = geom_center_x_out_q;
    geom.center_z = geom_center_z_out_q;
    geom.center_x_frac = geom_center_frac_out_q;
  end

  // Form the transmit time and the phase term from the distance to the source
  jbf_delay_distance u_distance (
      .clk           (clk),
      .rst_n         (rst_n),
      .mode          (mode),
      .focus_fine    (focus_fine),
      .time_offset   (SlotPhaseW'(time_offset)),
      .source_valid  (valid_q3),
      .source_beam   (beam_q3),
      .source_x      (source_x_q3),
      .source_z      (source_z_q3),
      .before_focus  (before_focus_q),
      .plane_time    (plane_time_q),
      .plane_phase   (plane_phase_q),
      .mult_valid    (mult_valid),
      .mult_x_a      (mult_x_a),
      .mult_x_b      (mult_x_b),
      .mult_z_a      (mult_z_a),
      .mult_z_b      (mult_z_b),
      .product_valid (product_valid),
      .product_x     (product_x),
      .product_z     (product_z),
      .sqrt_valid    (sqrt_valid),
      .sqrt_beam     (sqrt_beam),
      .sqrt_operand  (sqrt_operand),
      .root_valid    (root_valid),
      .root_beam     (root_beam),
      .root          (root),
      .root_up       (root_up),
      .root_remainder(root_remainder),
      .time_valid    (time_valid_q),
      .time_beam     (time_beam_q),
      .transmit_time (time_q),
      .phase_valid   (phase_valid_q),
      .phase_beam    (phase_beam_q),
      .phase_delay   (phase_delay_q)
  );

  // Add the line offset and hand the beam values to the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= 1'b0;
      lane_valid <= 1'b0;
    end else begin
      delay_valid_q <= time_valid_q;
      lane_valid <= delay_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (time_valid_q) begin
      delay_beam_q <= time_beam_q;
      delay_q <= signed'(time_offset) + time_q;
    end
    if (delay_valid_q) begin
      lane_beam <= delay_beam_q;
      lane_delay_q[delay_beam_q] <= delay_q;
      lane_delta_x_q[delay_beam_q] <= delta_x_q[delay_beam_q];
      lane_delta_z_q[delay_beam_q] <= delta_z_q[delay_beam_q];
      lane_sum_x_q[delay_beam_q] <= sum_x_q[delay_beam_q];
      lane_sum_z_q[delay_beam_q] <= sum_z_q[delay_beam_q];
      lane_error_x_q[delay_beam_q] <= error_x_q[delay_beam_q];
      lane_error_z_q[delay_beam_q] <= error_z_q[delay_beam_q];
    end
  end

  // Form the phase of each beam
  jbf_delay_turn u_turn (
      .clk             (clk),
      .rst_n           (rst_n),
      .delay_valid_q   (phase_valid_q),
      .delay_beam_q    (phase_beam_q),
      .delay_q         (phase_delay_q),
      .sample_term_q   (sample_term_q),
      .nco_phase       (nco_phase),
      .nco_step        (nco_step),
      .slot_phase_valid(slot_phase_valid),
      .slot_phase_beam (slot_phase_beam),
      .phase_valid     (phase_valid),
      .phase_beam      (phase_beam),
      .slot_phase      (slot_phase)
  );

  // Hand each slot its beam values, one stage ahead of the lane that takes them
  always_ff @(posedge clk) begin
    if (slot_enter) begin
      slot_beam_q <= slot_enter_beam;
      slot_sum_x  <= lane_sum_x_q[slot_enter_beam];
      slot_sum_z  <= lane_sum_z_q[slot_enter_beam];
    end
    if (slot_rotate) begin
      slot_delta_x <= lane_delta_x_q[slot_beam_q];
      slot_delta_z <= lane_delta_z_q[slot_beam_q];
    end
    if (slot_error_valid) begin
      slot_error_x <= lane_error_x_q[slot_error_beam];
      slot_error_z <= lane_error_z_q[slot_error_beam];
    end
    if (slot_window_valid) begin
      slot_window <= lane_delay_q[slot_window_beam] + residue_offset(slot_window_residue);
    end
  end

endmodule
