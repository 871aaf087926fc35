// Per-lane pair recurrence

module jbf_delay_lane
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int DemodDelayFine = 0,
    localparam int unsigned PairTagW = BeamW + LaneW + ChannelW
) (
    input logic clk,
    input logic rst_n,

    // Pair entry, one slot of the round per cycle
    input logic                   rotate,
    input logic                   live,
    input logic [RoundCycleW-1:0] cycle,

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

    // Per-beam values for the next round
    input logic                         beam_valid,
    input logic        [     BeamW-1:0] beam_index,
    input logic signed [    DeltaW-1:0] beam_delta_x,
    input logic signed [    DeltaW-1:0] beam_delta_z,
    input logic signed [      SumW-1:0] beam_sum_x,
    input logic signed [      SumW-1:0] beam_sum_z,
    input logic signed [HalfDelayW-1:0] beam_delay,
    input logic signed [HalfDelayW-1:0] beam_residual,

    // Line constants
    input logic [RingIndexW-1:0] window_base,
    input logic [    PhaseW-1:0] nco_phase,
    input logic [    PhaseW-1:0] nco_step,

    // Pair results
    output logic [RingIndexW-1:0] out_window_index,
    output logic [  TapCount-1:0] out_tap_before_start,
    output logic [     FracW-1:0] out_fraction,
    output logic [    PhaseW-1:0] out_phase,
    output logic [    RangeW-1:0] out_range
);

  localparam int unsigned RingSlots = RoundCycles;
  localparam int unsigned LoopStages = 6 + WindowBits;
  localparam int unsigned WritePos = RingSlots - 1 - LoopStages;
  localparam int unsigned PairSlotW = RoundCycleW;
  localparam int unsigned OffsetW = SumW + 1;
  localparam int unsigned OffsetLowW = 12;
  localparam int unsigned OffsetHighW = OffsetW - OffsetLowW;
  localparam int unsigned LowProductW = DeltaW + OffsetLowW + 1;
  localparam int unsigned HighProductW = DeltaW + OffsetHighW;
  localparam int unsigned SearchW = RangeW + 1;
  localparam int unsigned SmallRangeW = 9;
  localparam int unsigned KeepW = PhaseW + 8;
  localparam int unsigned PhaseHighW = KeepW - PhaseW;
  localparam int unsigned FloorW = HalfDelayW - 10;
  localparam logic [ResidualW-1:0] SmallCorrection = ResidualW'(RangeStep * RangeStep);

  // Ring of pair state, head at slot 0
  logic [RingSlots-1:0][RangeW-1:0] ring_range_q;
  logic [RingSlots-1:0][RemainderW-1:0] ring_remainder_q;

  // Element positions of this lane's channels
  logic signed [CoordW-1:0] element_x_q[LaneChannels];
  logic signed [CoordW-1:0] element_z_q[LaneChannels];

  // Per-beam values
  logic signed [DeltaW-1:0] delta_x_q[NumBeams];
  logic signed [DeltaW-1:0] delta_z_q[NumBeams];
  logic signed [SumW-1:0] sum_x_q[NumBeams];
  logic signed [SumW-1:0] sum_z_q[NumBeams];
  logic signed [HalfDelayW-1:0] delay_q[NumBeams];
  logic signed [HalfDelayW-1:0] residual_q[NumBeams];

  // Pipeline control
  logic [LoopStages+2:0] valid_q;
  logic [LoopStages+2:0] live_q;
  logic [PairSlotW-1:0] slot_q[LoopStages];

  // Stage 0
  logic [RangeW-1:0] range_q0;
  logic [RemainderW-1:0] remainder_q0;
  logic signed [OffsetW-1:0] offset_x_q0;
  logic signed [OffsetW-1:0] offset_z_q0;
  logic signed [DeltaW-1:0] delta_x_q0;
  logic signed [DeltaW-1:0] delta_z_q0;

  // Stage 1
  logic [RemainderW-1:0] remainder_q1;
  logic signed [LowProductW-1:0] low_x_q1;
  logic signed [LowProductW-1:0] low_z_q1;
  logic signed [HighProductW-1:0] high_x_q1;
  logic signed [HighProductW-1:0] high_z_q1;
  logic [ResidualW-1:0] scaled_range_q1;
  logic [2*SmallRangeW-1:0] small_square_q1;
  logic small_q1;
  logic [SearchW-1:0] base_q1;

  // Stage 2
  logic [RemainderW-1:0] remainder_q2;
  logic signed [LowProductW:0] low_q2;
  logic signed [HighProductW:0] high_q2;
  logic [ResidualW-1:0] correction_q2;
  logic [SearchW-1:0] base_q2;

  // Stage 3
  logic [RemainderW-1:0] remainder_q3;
  logic [ResidualW-1:0] change_q3;
  logic [ResidualW-1:0] correction_q3;
  logic [SearchW-1:0] base_q3;

  // Stage 4
  logic [ResidualW-1:0] moved_q4;
  logic [ResidualW-1:0] correction_q4;
  logic [SearchW-1:0] base_q4;
  logic [ResidualW-1:0] trial_q4;

  // Search stages, one root bit each
  logic [ResidualW-1:0] search_residual_q[WindowBits+1];
  logic [SearchW-1:0] search_root_q[WindowBits+1];
  logic [ResidualW-1:0] search_trial_q[WindowBits];

  // Delay and phase
  logic signed [HalfDelayW-1:0] window_offset_q;
  logic signed [HalfDelayW-1:0] phase_offset_q;
  logic signed [HalfDelayW-1:0] window_sum_q;
  logic [KeepW-1:0] phase_sum_q;
  logic [RangeW-1:0] range_out_q1;
  logic [RangeW-1:0] range_out_q2;
  logic [RangeW-1:0] range_out_q3;
  logic [RingIndexW-1:0] window_q;
  logic [TapCount-1:0] before_q;
  logic [FracW-1:0] fraction_q;
  logic [RingIndexW-1:0] window_q2;
  logic [TapCount-1:0] before_q2;
  logic [FracW-1:0] fraction_q2;
  // The low product bits fall below the rounding point of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KeepW-1:0] phase_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KeepW-1:7] phase_low_q;
  logic [PhaseHighW-1:0] phase_high_q;
  logic [KeepW-1:7] phase_product;
  logic [KeepW-1:7] phase_product_q;
  logic signed [FloorW-1:0] sample_floor;

  logic load_hit;
  logic [PairSlotW-1:0] load_slot;
  logic [RangeW-1:0] loop_range;
  logic [RemainderW-1:0] loop_remainder;

  // Window offset per residue, in half fine units: 2 DemodDelayFine + 3 - 256 (c mod 4)
  function automatic logic signed [HalfDelayW-1:0] residue_offset(input logic [1:0] residue);
    residue_offset = HalfDelayW'(2 * DemodDelayFine + 3) - (HalfDelayW'(residue) << (FineFracW + 1));
  endfunction

  // Take loads addressed to this lane
  assign load_hit = load_valid && load_tag[ChannelW+:LaneW] == LaneW'(LaneIndex);
  assign load_slot = {load_tag[ChannelW+LaneW+:BeamW], load_tag[ChannelW-1:0]};

  assign loop_range = search_root_q[WindowBits][RangeW-1:0];
  assign loop_remainder = search_residual_q[WindowBits][RemainderW-1:0];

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

  // Hold the element positions and per-beam values
  always_ff @(posedge clk) begin
    if (element_valid && element_lane == LaneW'(LaneIndex)) begin
      element_x_q[element_channel] <= element_pos_x;
      element_z_q[element_channel] <= element_pos_z;
    end
    if (beam_valid) begin
      delta_x_q[beam_index] <= beam_delta_x;
      delta_z_q[beam_index] <= beam_delta_z;
      sum_x_q[beam_index] <= beam_sum_x;
      sum_z_q[beam_index] <= beam_sum_z;
      delay_q[beam_index] <= beam_delay;
      residual_q[beam_index] <= beam_residual;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      live_q  <= '0;
    end else begin
      valid_q <= {valid_q[LoopStages+1:0], rotate};
      live_q  <= {live_q[LoopStages+1:0], rotate && live};
    end
  end

  always_ff @(posedge clk) begin
    if (rotate) begin
      slot_q[0] <= cycle;
    end
    for (int k = 1; k < LoopStages; k++) begin
      if (valid_q[k-1]) begin
        slot_q[k] <= slot_q[k-1];
      end
    end
  end

  // Stage 0: offsets of the summed points from twice the element
  always_ff @(posedge clk) begin
    if (rotate) begin
      range_q0 <= ring_range_q[0];
      remainder_q0 <= ring_remainder_q[0];
      offset_x_q0 <= OffsetW'(sum_x_q[cycle[PairSlotW-1-:BeamW]])
          - (OffsetW'(element_x_q[cycle[ChannelW-1:0]]) <<< 1);
      offset_z_q0 <= OffsetW'(sum_z_q[cycle[PairSlotW-1-:BeamW]])
          - (OffsetW'(element_z_q[cycle[ChannelW-1:0]]) <<< 1);
      delta_x_q0 <= delta_x_q[cycle[PairSlotW-1-:BeamW]];
      delta_z_q0 <= delta_z_q[cycle[PairSlotW-1-:BeamW]];
    end
  end

  // Stage 1: partial products of the squared-distance change
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      remainder_q1 <= remainder_q0;
      low_x_q1 <= delta_x_q0 * $signed({1'b0, offset_x_q0[OffsetLowW-1:0]});
      low_z_q1 <= delta_z_q0 * $signed({1'b0, offset_z_q0[OffsetLowW-1:0]});
      high_x_q1 <= delta_x_q0 * $signed(offset_x_q0[OffsetW-1:OffsetLowW]);
      high_z_q1 <= delta_z_q0 * $signed(offset_z_q0[OffsetW-1:OffsetLowW]);
      scaled_range_q1 <= (ResidualW'(range_q0) << 9) + (ResidualW'(range_q0) << 2);
      small_square_q1 <= range_q0[SmallRangeW-1:0] * range_q0[SmallRangeW-1:0];
      small_q1 <= range_q0 < RangeW'(RangeStep);
      base_q1 <= SearchW'(range_q0) - SearchW'(RangeStep);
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

  // Stage 3: change of the squared distance, modulo 2^32
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      remainder_q3 <= remainder_q2;
      change_q3 <= (ResidualW'(high_q2) << OffsetLowW) + ResidualW'(low_q2);
      correction_q3 <= correction_q2;
      base_q3 <= base_q2;
    end
  end

  // Stage 4: residual against the old root, first trial
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      moved_q4 <= ResidualW'(remainder_q3) + change_q3;
      correction_q4 <= correction_q3;
      base_q4 <= base_q3;
      trial_q4 <= (ResidualW'(base_q3) << WindowBits) + (ResidualW'(1) << (2 * (WindowBits - 1)));
    end
  end

  // Stage 5: residual against the window start
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      search_residual_q[0] <= moved_q4 + correction_q4;
      search_root_q[0] <= base_q4;
      search_trial_q[0] <= trial_q4;
    end
  end

  // Stages 6 to 15: conditional subtracts, most significant step first
  for (genvar i = 0; i < WindowBits; i++) begin : g_search
    localparam int unsigned Bit = WindowBits - 1 - i;

    logic fits;
    logic [ResidualW-1:0] difference;
    logic [SearchW-1:0] raised;

    assign fits = search_residual_q[i] >= search_trial_q[i];
    assign difference = search_residual_q[i] - search_trial_q[i];
    assign raised = search_root_q[i] + SearchW'(1 << Bit);

    always_ff @(posedge clk) begin
      if (valid_q[5+i]) begin
        search_residual_q[i+1] <= fits ? difference : search_residual_q[i];
        search_root_q[i+1] <= fits ? raised : search_root_q[i];
      end
    end

    // Prepare the next trial, (root << Bit) + 4^(Bit - 1), from the root before this step
    if (Bit > 0) begin : g_trial
      localparam logic [ResidualW-1:0] TrialBit = ResidualW'(1) << (2 * Bit - 2);
      localparam logic [ResidualW-1:0] RaisedBit = TrialBit + (ResidualW'(1) << (2 * Bit));

      always_ff @(posedge clk) begin
        if (valid_q[5+i]) begin
          if (fits) begin
            search_trial_q[i+1] <= (ResidualW'(search_root_q[i]) << Bit) + RaisedBit;
          end else begin
            search_trial_q[i+1] <= (ResidualW'(search_root_q[i]) << Bit) + TrialBit;
          end
        end
      end
    end
  end

  // Pick up the beam delay while the search runs
  always_ff @(posedge clk) begin
    if (valid_q[LoopStages-2]) begin
      window_offset_q <= delay_q[slot_q[LoopStages-2][PairSlotW-1-:BeamW]] + residue_offset(
          slot_q[LoopStages-2][1:0]
      );
      phase_offset_q <= residual_q[slot_q[LoopStages-2][PairSlotW-1-:BeamW]];
    end
  end

  // Add twice the range
  always_ff @(posedge clk) begin
    if (valid_q[LoopStages-1]) begin
      window_sum_q <= window_offset_q + HalfDelayW'({loop_range, 1'b0});
      phase_sum_q  <= KeepW'(phase_offset_q + HalfDelayW'({loop_range, 1'b0}));
      range_out_q1 <= loop_range;
    end
  end

  // Split the window position, multiply the phase residual
  assign sample_floor = FloorW'(window_sum_q >>> 10);

  assign phase_low = KeepW'(nco_step * phase_sum_q[PhaseW-1:0]);

  always_ff @(posedge clk) begin
    if (valid_q[LoopStages]) begin
      window_q   <= window_base + RingIndexW'(sample_floor);
      fraction_q <= window_sum_q[9:2];
      for (int t = 0; t < TapCount; t++) begin
        before_q[t] <= sample_floor < FloorW'(1 - t);
      end
      phase_low_q  <= phase_low[KeepW-1:7];
      phase_high_q <= PhaseHighW'(nco_step[PhaseHighW-1:0] * phase_sum_q[KeepW-1:PhaseW]);
      range_out_q2 <= range_out_q1;
    end
  end

  assign phase_product = phase_low_q + {phase_high_q, 9'b0};

  always_ff @(posedge clk) begin
    if (valid_q[LoopStages+1]) begin
      phase_product_q <= phase_product;
      window_q2 <= window_q;
      fraction_q2 <= fraction_q;
      before_q2 <= before_q;
      range_out_q3 <= range_out_q2;
    end
  end

  // Round the phase and register the results
  always_ff @(posedge clk) begin
    if (live_q[LoopStages+2]) begin
      out_phase <= nco_phase + phase_product_q[KeepW-1:8] + PhaseW'(phase_product_q[7]);
      out_window_index <= window_q2;
      out_fraction <= fraction_q2;
      out_tap_before_start <= before_q2;
      out_range <= range_out_q3;
    end
  end

endmodule
