// Per-lane pair recurrence

module jbf_delay_lane
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter  int unsigned LaneIndex = 0,
    localparam int unsigned PairTagW  = BeamW + LaneW + ChannelW
) (
    input logic clk,
    input logic rst_n,

    // Pair entry, one slot of the round per cycle
    input logic                rotate,
    input logic                live,
    input logic [ChannelW-1:0] channel,

    // Line-start loads
    input logic                         load_valid,
    input logic        [  PairTagW-1:0] load_tag,
    input logic        [    RangeW-1:0] load_root,
    input logic        [RemainderW-1:0] load_remainder,
    input logic                         element_valid,
    input logic        [     LaneW-1:0] element_lane,
    input logic        [  ChannelW-1:0] element_channel,
    input logic signed [    CoordW-1:0] element_pos_x,
    input logic signed [    CoordW-1:0] element_pos_z,
    input logic        [CoordFracW-1:0] element_frac_x,
    input logic        [CoordFracW-1:0] element_frac_z,

    // Slot values shared by every lane, each in the cycle its stage takes it
    input logic signed [      SumW-1:0] slot_sum_x,
    input logic signed [      SumW-1:0] slot_sum_z,
    input logic signed [    DeltaW-1:0] slot_delta_x,
    input logic signed [    DeltaW-1:0] slot_delta_z,
    input logic signed [  FixFracW-1:0] slot_error_x,
    input logic signed [  FixFracW-1:0] slot_error_z,
    input logic signed [     TimeW-1:0] slot_window,
    input logic        [SlotPhaseW-1:0] slot_phase,

    // Line constants
    input logic [RingIndexW-1:0] window_base,
    input logic [    PhaseW-1:0] nco_step,

    // Pair results
    output logic [RingIndexW-1:0] out_window_index,
    output logic [  TapCount-1:0] out_tap_before_start,
    output logic [     FracW-1:0] out_fraction,
    output logic [    PhaseW-1:0] out_phase,
    output logic [    RangeW-1:0] out_range
);

  localparam int unsigned RingSlots = RoundCycles;
  localparam int unsigned LoopStages = 5 + WindowBits;
  localparam int unsigned WritePos = RingSlots - 1 - LoopStages;
  localparam int unsigned OffsetW = SumW + 1;
  localparam int unsigned OffsetLowW = 12;
  localparam int unsigned OffsetHighW = OffsetW - OffsetLowW;
  localparam int unsigned LowProductW = DeltaW + OffsetLowW + 1;
  localparam int unsigned HighProductW = DeltaW + OffsetHighW;
  localparam int unsigned SmallRangeW = 9;
  localparam int unsigned DiffW = PointW + 1;
  localparam int unsigned FracShift = FixFracW - CoordFracW;
  localparam int unsigned ErrorStage = 8;
  localparam int unsigned KappaStage = 12;
  localparam int unsigned GainStage = LoopStages - 1;
  localparam int unsigned FineStage = LoopStages;
  localparam int unsigned FineW = KappaW + 1;
  localparam int unsigned RootProductW = RemainderW + RootGainW;
  localparam int unsigned RootFracMax = (1 << PairFracW) - 1;
  localparam int unsigned WindowRound = 1 << (PairFracW - TimeFracW - 1);
  localparam int unsigned TurnLowW = PhaseW;
  localparam int unsigned RangeTurnW = SlotPhaseW - PairFracW;
  localparam int unsigned TurnHighW = RangeTurnW - TurnLowW;
  localparam int unsigned FineTurnW = PhaseW + FineW + 1;
  localparam int unsigned SampleShift = FineFracW + 2 + TimeFracW;
  localparam int unsigned FloorW = TimeW - SampleShift;
  localparam logic [ResidualW-1:0] SmallCorrection = ResidualW'(RangeStep * RangeStep);

  // Ring of pair state, head at slot 0
  logic [RingSlots-1:0][RangeW-1:0] ring_range_q;
  logic [RingSlots-1:0][RemainderW-1:0] ring_remainder_q;

  // Element positions of this lane's channels
  logic signed [CoordW-1:0] element_x_q[LaneChannels];
  logic signed [CoordW-1:0] element_z_q[LaneChannels];
  logic [CoordFracW-1:0] element_frac_x_q[LaneChannels];
  logic [CoordFracW-1:0] element_frac_z_q[LaneChannels];

  // Pipeline control
  logic [LoopStages+3:0] valid_q;
  logic [LoopStages+3:0] live_q;

  // Stage 0
  logic [RangeW-1:0] range_q0;
  logic [RemainderW-1:0] remainder_q0;
  logic signed [OffsetW-1:0] offset_x_q0;
  logic signed [OffsetW-1:0] offset_z_q0;

  // Rounding correction of the pair, from stage 1 on
  logic [CoordFracW-1:0] frac_x_q[ErrorStage+1];
  logic [CoordFracW-1:0] frac_z_q[ErrorStage+1];
  logic signed [DiffW-1:0] diff_x_q1;
  logic signed [DiffW-1:0] diff_z_q1;
  logic signed [PairErrorW-1:0] pair_error_x_q;
  logic signed [PairErrorW-1:0] pair_error_z_q;
  logic kappa_valid;
  logic signed [KappaW-1:0] kappa;
  logic [RootGainW-1:0] root_gain;
  logic [RootShiftW-1:0] root_shift;
  logic signed [KappaW-1:0] kappa_q[KappaStage:FineStage];
  logic signed [KappaW-1:0] kappa_round_q[KappaStage:FineStage];
  logic [RootGainW-1:0] root_gain_q[KappaStage:GainStage];
  logic [RootShiftW-1:0] root_shift_q[KappaStage:FineStage];

  // Stage 1
  logic [RemainderW-1:0] remainder_q1;
  logic signed [LowProductW-1:0] low_x_q1;
  logic signed [LowProductW-1:0] low_z_q1;
  logic signed [HighProductW-1:0] high_x_q1;
  logic signed [HighProductW-1:0] high_z_q1;
  logic [ResidualW-1:0] scaled_range_q1;
  logic [2*SmallRangeW-1:0] small_square_q1;
  logic small_q1;
  logic [RangeW-1:0] base_q1;

  // Stage 2
  logic [RemainderW-1:0] remainder_q2;
  logic signed [LowProductW:0] low_q2;
  logic signed [HighProductW:0] high_q2;
  logic [ResidualW-1:0] correction_q2;
  logic [RangeW-1:0] base_q2;

  // Stage 3
  logic [ResidualW-1:0] change_q3;
  logic [ResidualW-1:0] start_q3;
  logic [RangeW-1:0] base_q3;
  logic [ResidualW-1:0] trial_q3;

  // Search entry
  logic [ResidualW-1:0] search_residual_q;
  logic [RangeW-1:0] search_root_q;
  logic [ResidualW-1:0] search_trial_q;

  // Root fraction and range turn
  logic [RangeW-1:0] range_out_q0;
  logic [RootProductW-1:0] root_product_q;
  logic [RangeTurnW-1:0] turn_low_q;
  logic [TurnHighW-1:0] turn_high_q;

  // Window position and phase
  logic signed [TimeW-1:0] window_sum_q;
  logic [RangeTurnW-1:0] range_turn_q1;
  logic signed [FineW-1:0] fine_q;
  logic signed [FineW-1:0] fine_round_q;
  logic [RangeW-1:0] range_out_q1;
  logic signed [TimeW-1:0] window_round_q;
  logic [RangeTurnW-1:0] range_turn_q2;
  logic signed [FineTurnW-1:0] fine_turn_q;
  logic [RangeW-1:0] range_out_q2;
  logic [RingIndexW-1:0] window_q;
  logic [TapCount-1:0] before_q;
  logic [FracW-1:0] fraction_q;
  logic [SlotPhaseW-1:0] phase_base_q;
  logic signed [FineTurnW-1:0] fine_turn_q3;
  logic [RangeW-1:0] range_out_q3;
  // The low bits of the phase sum only carry into the kept bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotPhaseW-1:0] phase_sum;
  logic [RootProductW-1:0] root_scaled;
  logic [2*PhaseW-1:0] turn_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PairFracW-1:0] root_frac;
  logic signed [FloorW-1:0] sample_floor;

  logic load_hit;
  logic [RoundCycleW-1:0] load_slot;
  logic [RangeW-1:0] loop_range;
  logic [RemainderW-1:0] loop_remainder;

  // Take loads addressed to this lane
  assign load_hit  = load_valid && load_tag[ChannelW+:LaneW] == LaneW'(LaneIndex);
  assign load_slot = {load_tag[ChannelW+LaneW+:BeamW], load_tag[ChannelW-1:0]};

  // Rotate the ring and write each updated pair back behind its old copy
  always_ff @(posedge clk) begin
    if (load_hit) begin
      ring_range_q[load_slot] <= load_root;
      ring_remainder_q[load_slot] <= load_remainder;
    end else if (rotate) begin
      for (int i = 0; i < RingSlots - 1; i++) begin
        ring_range_q[i] <= ring_range_q[i+1];
        ring_remainder_q[i] <= ring_remainder_q[i+1];
      end
      ring_range_q[RingSlots-1] <= ring_range_q[0];
      ring_remainder_q[RingSlots-1] <= ring_remainder_q[0];
      if (valid_q[LoopStages-1] && live_q[LoopStages-1]) begin
        ring_range_q[WritePos] <= loop_range;
        ring_remainder_q[WritePos] <= loop_remainder;
      end
    end
  end

  // Hold the element positions
  always_ff @(posedge clk) begin
    if (element_valid && element_lane == LaneW'(LaneIndex)) begin
      element_x_q[element_channel] <= element_pos_x;
      element_z_q[element_channel] <= element_pos_z;
      element_frac_x_q[element_channel] <= element_frac_x;
      element_frac_z_q[element_channel] <= element_frac_z;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      live_q  <= '0;
    end else begin
      valid_q <= {valid_q[LoopStages+2:0], rotate};
      live_q  <= {live_q[LoopStages+2:0], rotate && live};
    end
  end

  // Stage 0: offsets of the summed points from twice the element
  always_ff @(posedge clk) begin
    if (rotate) begin
      range_q0 <= ring_range_q[0];
      remainder_q0 <= ring_remainder_q[0];
      offset_x_q0 <= OffsetW'(slot_sum_x) - (OffsetW'(element_x_q[channel]) <<< 1);
      offset_z_q0 <= OffsetW'(slot_sum_z) - (OffsetW'(element_z_q[channel]) <<< 1);
      frac_x_q[0] <= element_frac_x_q[channel];
      frac_z_q[0] <= element_frac_z_q[channel];
    end
  end

  // Stage 1: point less element, Pi - X = (Sigma + Delta - 2X) / 2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      diff_x_q1 <= DiffW'((offset_x_q0 + OffsetW'(slot_delta_x)) >>> 1);
      diff_z_q1 <= DiffW'((offset_z_q0 + OffsetW'(slot_delta_z)) >>> 1);
    end
  end

  // Carry the element fractions to stage 9, where the slot error joins them
  always_ff @(posedge clk) begin
    for (int k = 1; k <= ErrorStage; k++) begin
      if (valid_q[k-1]) begin
        frac_x_q[k] <= frac_x_q[k-1];
        frac_z_q[k] <= frac_z_q[k-1];
      end
    end
    if (valid_q[ErrorStage]) begin
      pair_error_x_q <= PairErrorW'(slot_error_x)
          - PairErrorW'(signed'({frac_x_q[ErrorStage], FracShift'(0)}));
      pair_error_z_q <= PairErrorW'(slot_error_z)
          - PairErrorW'(signed'({frac_z_q[ErrorStage], FracShift'(0)}));
    end
  end

  // Stages 2 to 11: projection of the error on the direction from the element
  jbf_delay_nudge u_nudge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_q[1]),
      .in_diff_x (diff_x_q1),
      .in_diff_z (diff_z_q1),
      .in_error_x(pair_error_x_q),
      .in_error_z(pair_error_z_q),
      .out_valid (kappa_valid),
      .out_nudge (kappa),
      .out_gain  (root_gain),
      .out_shift (root_shift)
  );

  // Carry the correction and the reciprocal length to the fraction stages
  always_ff @(posedge clk) begin
    if (kappa_valid) begin
      kappa_q[KappaStage] <= kappa;
      kappa_round_q[KappaStage] <= kappa + KappaW'(WindowRound);
      root_gain_q[KappaStage] <= root_gain;
      root_shift_q[KappaStage] <= root_shift;
    end
    for (int k = KappaStage + 1; k <= FineStage; k++) begin
      if (valid_q[k-1]) begin
        kappa_q[k] <= kappa_q[k-1];
        kappa_round_q[k] <= kappa_round_q[k-1];
        root_shift_q[k] <= root_shift_q[k-1];
      end
    end
    for (int k = KappaStage + 1; k <= GainStage; k++) begin
      if (valid_q[k-1]) begin
        root_gain_q[k] <= root_gain_q[k-1];
      end
    end
  end

  // Stage 1: partial products of the squared-distance change
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      remainder_q1 <= remainder_q0;
      low_x_q1 <= slot_delta_x * $signed({1'b0, offset_x_q0[OffsetLowW-1:0]});
      low_z_q1 <= slot_delta_z * $signed({1'b0, offset_z_q0[OffsetLowW-1:0]});
      high_x_q1 <= slot_delta_x * $signed(offset_x_q0[OffsetW-1:OffsetLowW]);
      high_z_q1 <= slot_delta_z * $signed(offset_z_q0[OffsetW-1:OffsetLowW]);
      scaled_range_q1 <= (ResidualW'(range_q0) << 9) + (ResidualW'(range_q0) << 2);
      small_square_q1 <= range_q0[SmallRangeW-1:0] * range_q0[SmallRangeW-1:0];
      small_q1 <= range_q0 < RangeW'(RangeStep);
      base_q1 <= range_q0 - RangeW'(RangeStep);
    end
  end

  // Stage 2: sum the partial products, pick the window start
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      remainder_q2 <= remainder_q1;
      low_q2 <= (LowProductW + 1)'(low_x_q1) + (LowProductW + 1)'(low_z_q1);
      high_q2 <= (HighProductW + 1)'(high_x_q1) + (HighProductW + 1)'(high_z_q1);
      if (small_q1) begin
        correction_q2 <= ResidualW'(small_square_q1);
        base_q2 <= '0;
      end else begin
        correction_q2 <= scaled_range_q1 - SmallCorrection;
        base_q2 <= base_q1;
      end
    end
  end

  // Stage 3: change of the squared distance modulo 2^32, old residual against the window start
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      change_q3 <= (ResidualW'(high_q2) << OffsetLowW) + ResidualW'(low_q2);
      start_q3  <= ResidualW'(remainder_q2) + correction_q2;
      base_q3   <= base_q2;
      trial_q3  <= (ResidualW'(base_q2) << WindowBits) + (ResidualW'(1) << (2 * (WindowBits - 1)));
    end
  end

  // Stage 4: residual against the window start
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      search_residual_q <= start_q3 + change_q3;
      search_root_q <= base_q3;
      search_trial_q <= trial_q3;
    end
  end

  // Stages 5 to 14: conditional subtracts, most significant step first. The
  // residual before the step for root bit b is below 2^(b + 23), because the
  // root stays below 2^21, so each stage is one bit narrower than the last.
  for (genvar i = 0; i < WindowBits; i++) begin : g_search
    localparam int unsigned Bit = WindowBits - 1 - i;
    localparam int unsigned InW = ResidualW - i;
    localparam int unsigned OutW = InW - 1;

    logic [InW-1:0] residual_in;
    logic [InW-1:0] trial_in;
    logic [RangeW-1:0] root_in;
    logic fits;
    logic [InW-1:0] difference;
    logic [RangeW-1:0] raised;
    logic [OutW-1:0] residual_q;
    logic [RangeW-1:0] root_q;

    if (i == 0) begin : g_entry
      assign residual_in = search_residual_q;
      assign trial_in = search_trial_q;
      assign root_in = search_root_q;
    end else begin : g_chain
      assign residual_in = g_search[i-1].residual_q;
      assign trial_in = g_search[i-1].g_trial.trial_q;
      assign root_in = g_search[i-1].root_q;
    end

    assign fits = residual_in >= trial_in;
    assign difference = residual_in - trial_in;
    assign raised = root_in + RangeW'(1 << Bit);

    always_ff @(posedge clk) begin
      if (valid_q[4+i]) begin
        residual_q <= OutW'(fits ? difference : residual_in);
        root_q <= fits ? raised : root_in;
      end
    end

    // Prepare the next trial, (root << Bit) + 4^(Bit - 1), from the root before this step
    if (Bit > 0) begin : g_trial
      localparam logic [OutW-1:0] TrialBit = OutW'(1) << (2 * Bit - 2);
      localparam logic [OutW-1:0] RaisedBit = TrialBit + (OutW'(1) << (2 * Bit));

      logic [OutW-1:0] trial_q;

      always_ff @(posedge clk) begin
        if (valid_q[4+i]) begin
          if (fits) begin
            trial_q <= (OutW'(root_in) << Bit) + RaisedBit;
          end else begin
            trial_q <= (OutW'(root_in) << Bit) + TrialBit;
          end
        end
      end
    end
  end

  assign loop_range = g_search[WindowBits-1].root_q;
  assign loop_remainder = g_search[WindowBits-1].residual_q;

  assign turn_low = nco_step * loop_range[TurnLowW-1:0];

  // Stage 15: remainder times the reciprocal length, partial products of the range turn
  always_ff @(posedge clk) begin
    if (valid_q[LoopStages-1]) begin
      range_out_q0 <= loop_range;
      root_product_q <= loop_remainder * root_gain_q[GainStage];
      turn_low_q <= turn_low[RangeTurnW-1:0];
      turn_high_q <= TurnHighW'(nco_step[TurnHighW-1:0] * loop_range[RangeW-1:TurnLowW]);
    end
  end

  // Stage 16: root fraction F and the correction, the range in 1/32 units, the range turn
  assign root_scaled = root_product_q >> root_shift_q[FineStage];
  assign root_frac = (root_scaled > RootProductW'(RootFracMax)) ? PairFracW'(RootFracMax)
      : root_scaled[PairFracW-1:0];

  always_ff @(posedge clk) begin
    if (valid_q[LoopStages]) begin
      window_sum_q <= slot_window + (TimeW'(range_out_q0) << TimeFracW);
      fine_q <= signed'(FineW'(root_frac)) + FineW'(kappa_q[FineStage]);
      fine_round_q <= signed'(FineW'(root_frac)) + FineW'(kappa_round_q[FineStage]);
      range_turn_q1 <= turn_low_q + {turn_high_q, TurnLowW'(0)};
      range_out_q1 <= range_out_q0;
    end
  end

  // Stage 17: round the fraction into the window, phase of the fraction
  always_ff @(posedge clk) begin
    if (valid_q[LoopStages+1]) begin
      window_round_q <= window_sum_q + TimeW'(fine_round_q >>> (PairFracW - TimeFracW));
      fine_turn_q <= signed'({1'b0, nco_step}) * fine_q;
      range_turn_q2 <= range_turn_q1;
      range_out_q2 <= range_out_q1;
    end
  end

  // Stage 18: split the window position, add the range turn to the slot phase
  assign sample_floor = FloorW'(window_round_q >>> SampleShift);

  always_ff @(posedge clk) begin
    if (valid_q[LoopStages+2]) begin
      window_q   <= window_base + RingIndexW'(sample_floor);
      fraction_q <= window_round_q[SampleShift-1:0];
      for (int t = 0; t < TapCount; t++) begin
        before_q[t] <= sample_floor < FloorW'(1 - t);
      end
      phase_base_q <= slot_phase + {range_turn_q2, PairFracW'(0)};
      fine_turn_q3 <= fine_turn_q;
      range_out_q3 <= range_out_q2;
    end
  end

  // Add the fraction turn and register the results
  assign phase_sum = phase_base_q + SlotPhaseW'(fine_turn_q3);

  always_ff @(posedge clk) begin
    if (live_q[LoopStages+3]) begin
      out_phase <= phase_sum[SlotPhaseW-1-:PhaseW];
      out_window_index <= window_q;
      out_fraction <= fraction_q;
      out_tap_before_start <= before_q;
      out_range <= range_out_q3;
    end
  end

endmodule
