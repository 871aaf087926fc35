// Beamforming lane slice

module jbf_sum_lane
  import jbf_pkg::*;
  import jbf_interp_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    localparam int unsigned AccW = 32,
    localparam int unsigned LaneWeightW = WeightW + 4
) (
    input logic         clk,
    input logic         rst_n,
    input window_pair_t echo_sum_pair_q,

    // Slot total, valid for one cycle
    output logic                          lane_data_q,
    output logic                          lane_abort_q,
    output logic        [      BeamW-1:0] lane_beam_q,
    output logic                          lane_first_q,
    output logic                          lane_last_q,
    output logic signed [       AccW-1:0] lane_i_q,
    output logic signed [       AccW-1:0] lane_q_q,
    output logic        [LaneWeightW-1:0] lane_all_q,
    output logic        [LaneWeightW-1:0] lane_live_q
);

  localparam int unsigned Latency = 10;
  localparam int unsigned ProductW = 32;

  // Residual correction of the rotation table
  localparam int unsigned CorrectFracW = 8;
  localparam int unsigned CorrectW = SinCosW + CorrectFracW;

  // Weighted rotation, 15 fraction bits
  localparam int unsigned RotateShift = SinCosW - 1;
  localparam int RotateHalf = 1 << (RotateShift - 1);

  // Coefficient interpolation between table points
  localparam int unsigned InterpLowW = InterpFractionW - InterpPointW;
  localparam int unsigned InterpSlopeW = InterpStepW + InterpLowW + 1;
  localparam int InterpLowHalf = 1 << (InterpLowW - 1);
  localparam int unsigned InterpProductW = IqW + InterpCoefW;
  localparam int unsigned InterpSumW = InterpProductW + 2;

  // Interpolated sample with 14 fraction bits, split into high and low parts
  localparam int unsigned ValueLowW = 14;
  localparam int unsigned ValueHighW = IqW;
  localparam int unsigned ValueW = ValueHighW + ValueLowW;
  localparam int ValueMax = (1 << (ValueW - 1)) - 1;
  localparam int unsigned ValueShift = InterpCoefFracW - ValueLowW;
  localparam int ValueHalf = 1 << (ValueShift - 1);

  // Pair term with 8 fraction bits
  localparam int unsigned TermFracW = 8;
  localparam int unsigned TermShift = SinCosW - 1 - TermFracW;
  localparam int TermHalf = 1 << (ValueLowW + TermShift - 1);

  typedef struct packed {
    logic [BeamW-1:0] beam;
    logic [ChannelW-1:0] channel;
    logic sample_first;
    logic sample_last;
  } slot_meta_t;

  pair_kind_e [Latency:1] kind_q;
  slot_meta_t [Latency:1] meta_q;
  logic [Latency:1] token_q;
  logic [Latency:1][WeightW-1:0] all_weight_q;
  logic [Latency:1][WeightW-1:0] live_weight_q;

  // Track token kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= {Latency{PairIdle}};
    end else begin
      kind_q <= {kind_q[Latency-1:1], echo_sum_pair_q.wpair.pair.kind};
    end
  end

  for (genvar stage = 1; stage <= Latency; stage++) begin : gen_token
    assign token_q[stage] = (kind_q[stage] != PairIdle);
  end

  // Carry slot fields and weights
  logic pair_token;
  logic pair_data;
  logic pair_live;

  assign pair_token = (echo_sum_pair_q.wpair.pair.kind != PairIdle);
  assign pair_data = (echo_sum_pair_q.wpair.pair.kind == PairData);
  assign pair_live = pair_data && echo_sum_pair_q.wpair.in_aperture &&
      !echo_sum_pair_q.wpair.dead && !echo_sum_pair_q.out_of_window;

  always_ff @(posedge clk) begin
    if (pair_token) begin
      meta_q[1] <= '{
          beam: echo_sum_pair_q.wpair.pair.beam,
          channel: echo_sum_pair_q.wpair.pair.channel,
          sample_first: echo_sum_pair_q.wpair.pair.sample_first,
          sample_last: echo_sum_pair_q.wpair.pair.sample_last
      };
      all_weight_q[1] <= (pair_data && echo_sum_pair_q.wpair.in_aperture) ?
          echo_sum_pair_q.wpair.weight : '0;
      live_weight_q[1] <= pair_live ? echo_sum_pair_q.wpair.weight : '0;
    end
    for (int stage = 2; stage <= Latency; stage++) begin
      if (token_q[stage-1]) begin
        meta_q[stage]        <= meta_q[stage-1];
        all_weight_q[stage]  <= all_weight_q[stage-1];
        live_weight_q[stage] <= live_weight_q[stage-1];
      end
    end
  end

  // Register the pair
  iq_t [TapCount-1:0] taps_1_q;
  logic [InterpFractionW-1:0] fraction_1_q;
  logic [PhaseW-1:0] phase_1_q;

  always_ff @(posedge clk) begin
    if (pair_token) begin
      taps_1_q     <= echo_sum_pair_q.taps;
      fraction_1_q <= echo_sum_pair_q.wpair.pair.fraction;
      phase_1_q    <= echo_sum_pair_q.wpair.pair.phase;
    end
  end

  // Read coefficient, rotation and step tables
  logic [2:0] octant_1;
  logic [SinCosIndexW-1:0] sincos_index_1;
  logic [SinCosResidualW:0] step_index_1;
  logic [InterpPointW-1:0] point_1;
  iq_t [TapCount-1:0] taps_2_q;
  logic [TapCount-1:0][InterpCoefW-1:0] point_coef_2_q;
  logic [TapCount-1:0][InterpStepW-1:0] point_step_2_q;
  logic [InterpLowW-1:0] point_low_2_q;
  logic [2*SinCosW-1:0] sincos_2_q;
  logic signed [SinCosW-1:0] step_2_q;
  logic [2:0] octant_2_q;

  assign octant_1 = phase_1_q[PhaseW-1-:3];
  assign sincos_index_1 = phase_1_q[SinCosResidualW+:SinCosIndexW] ^ {SinCosIndexW{octant_1[0]}};
  assign step_index_1 = {octant_1[1], phase_1_q[SinCosResidualW-1:0]};
  assign point_1 = fraction_1_q[InterpLowW+:InterpPointW];

  always_ff @(posedge clk) begin
    if (token_q[1]) begin
      taps_2_q <= taps_1_q;
      point_coef_2_q <= {
        InterpTap3[point_1], InterpTap2[point_1], InterpTap1[point_1], InterpTap0[point_1]
      };
      point_step_2_q <= {
        InterpStep3[point_1], InterpStep2[point_1], InterpStep1[point_1], InterpStep0[point_1]
      };
      point_low_2_q <= fraction_1_q[InterpLowW-1:0];
      sincos_2_q <= sincos_index_1[SinCosIndexW-1] ?
          {CosTable1[sincos_index_1[SinCosIndexW-2:0]], SinTable1[sincos_index_1[SinCosIndexW-2:0]]} :
          {CosTable0[sincos_index_1[SinCosIndexW-2:0]], SinTable0[sincos_index_1[SinCosIndexW-2:0]]};
      step_2_q <= signed'(SinCosStep[step_index_1]);
      octant_2_q <= octant_1;
    end
  end

  // Interpolate the coefficients, multiply the folded table by the residual step
  logic signed [SinCosW-1:0] table_cos_2;
  logic signed [SinCosW-1:0] table_sin_2;
  logic signed [SinCosW-1:0] near_2;
  logic signed [SinCosW-1:0] far_2;
  logic signed [TapCount-1:0][InterpSlopeW-1:0] slope_2;
  iq_t [TapCount-1:0] taps_3_q;
  logic signed [TapCount-1:0][InterpCoefW-1:0] coef_3_q;
  logic signed [SinCosW-1:0] near_3_q;
  logic signed [SinCosW-1:0] far_3_q;
  logic signed [ProductW-1:0] near_step_3_q;
  logic signed [ProductW-1:0] far_step_3_q;
  logic cos_negate_3_q;
  logic sin_negate_3_q;

  assign {table_cos_2, table_sin_2} = sincos_2_q;
  assign near_2 = (octant_2_q[0] ^ octant_2_q[1]) ? table_sin_2 : table_cos_2;
  assign far_2 = (octant_2_q[0] ^ octant_2_q[1]) ? table_cos_2 : table_sin_2;

  for (genvar tap = 0; tap < TapCount; tap++) begin : gen_slope
    assign slope_2[tap] = signed'(point_step_2_q[tap]) * signed'({1'b0, point_low_2_q})
        + InterpSlopeW'(InterpLowHalf);
  end

  always_ff @(posedge clk) begin
    if (token_q[2]) begin
      taps_3_q <= taps_2_q;
      for (int tap = 0; tap < TapCount; tap++) begin
        coef_3_q[tap] <= signed'(point_coef_2_q[tap]) + InterpCoefW'(signed'(slope_2[tap]) >>> InterpLowW);
      end
      near_3_q       <= near_2;
      far_3_q        <= far_2;
      near_step_3_q  <= near_2 * step_2_q;
      far_step_3_q   <= far_2 * step_2_q;
      cos_negate_3_q <= octant_2_q[2] ^ octant_2_q[1];
      sin_negate_3_q <= octant_2_q[2];
    end
  end

  // Multiply taps by coefficients, correct the table by the residual angle
  logic signed [TapCount-1:0][InterpProductW-1:0] interp_i_4_q;
  logic signed [TapCount-1:0][InterpProductW-1:0] interp_q_4_q;
  logic signed [SinCosW-1:0] near_4_q;
  logic signed [SinCosW-1:0] far_4_q;
  logic cos_negate_4_q;
  logic sin_negate_4_q;

  function automatic logic signed [SinCosW-1:0] correct(input logic signed [SinCosW-1:0] value,
                                                        input logic signed [ProductW-1:0] step,
                                                        input logic subtract);
    logic signed [CorrectW-1:0] shifted;
    logic signed [CorrectW-1:0] delta;
    shifted = {value, 1'b1, {(CorrectFracW - 1) {1'b0}}};
    delta   = CorrectW'(step >>> SinCosStepShift);
    return SinCosW'((subtract ? shifted - delta : shifted + delta) >>> CorrectFracW);
  endfunction

  always_ff @(posedge clk) begin
    if (token_q[3]) begin
      for (int tap = 0; tap < TapCount; tap++) begin
        interp_i_4_q[tap] <= taps_3_q[tap].i * signed'(coef_3_q[tap]);
        interp_q_4_q[tap] <= taps_3_q[tap].q * signed'(coef_3_q[tap]);
      end
      near_4_q       <= correct(near_3_q, far_step_3_q, 1'b1);
      far_4_q        <= correct(far_3_q, near_step_3_q, 1'b0);
      cos_negate_4_q <= cos_negate_3_q;
      sin_negate_4_q <= sin_negate_3_q;
    end
  end

  // Add the taps with the rounding bias, multiply the weight
  logic signed [InterpSumW-1:0] interp_i_5_q;
  logic signed [InterpSumW-1:0] interp_q_5_q;
  logic signed [ProductW-1:0] weight_cos_5_q;
  logic signed [ProductW-1:0] weight_sin_5_q;
  logic cos_negate_5_q;
  logic sin_negate_5_q;
  logic signed [WeightW:0] live_weight_4;

  assign live_weight_4 = signed'({1'b0, live_weight_q[4]});

  function automatic logic signed [InterpSumW-1:0] sum_taps(
      input logic signed [TapCount-1:0][InterpProductW-1:0] product);
    logic signed [InterpSumW-1:0] sum;
    sum = InterpSumW'(ValueHalf);
    for (int tap = 0; tap < TapCount; tap++) begin
      sum = sum + InterpSumW'(signed'(product[tap]));
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (token_q[4]) begin
      interp_i_5_q   <= sum_taps(interp_i_4_q);
      interp_q_5_q   <= sum_taps(interp_q_4_q);
      weight_cos_5_q <= ProductW'(live_weight_4 * near_4_q);
      weight_sin_5_q <= ProductW'(live_weight_4 * far_4_q);
      cos_negate_5_q <= cos_negate_4_q;
      sin_negate_5_q <= sin_negate_4_q;
    end
  end

  // Round and clamp the sample, sign and round the rotation
  logic signed [ ValueW-1:0] value_i_6_q;
  logic signed [ ValueW-1:0] value_q_6_q;
  logic signed [SinCosW-1:0] rotate_cos_6_q;
  logic signed [SinCosW-1:0] rotate_sin_6_q;

  function automatic logic signed [ValueW-1:0] clamp_sample(
      input logic signed [InterpSumW-1:0] sum);
    logic signed [InterpSumW-1:0] value;
    value = sum >>> ValueShift;
    if (value > InterpSumW'(ValueMax)) begin
      return ValueW'(ValueMax);
    end else if (value < -InterpSumW'(ValueMax) - InterpSumW'(1)) begin
      return ValueW'(-ValueMax - 1);
    end
    return ValueW'(value);
  endfunction

  // A negated product takes its two's complement inside the rounding adder, so that the sign
  // costs no extra stage.
  function automatic logic signed [SinCosW-1:0] round_rotation(
      input logic signed [ProductW-1:0] product, input logic negate);
    logic signed [ProductW-1:0] operand;
    logic signed [ProductW-1:0] bias;
    operand = negate ? ~product : product;
    bias = negate ? ProductW'(RotateHalf + 1) : ProductW'(RotateHalf);
    return SinCosW'((operand + bias) >>> RotateShift);
  endfunction

  always_ff @(posedge clk) begin
    if (token_q[5]) begin
      value_i_6_q    <= clamp_sample(interp_i_5_q);
      value_q_6_q    <= clamp_sample(interp_q_5_q);
      rotate_cos_6_q <= round_rotation(weight_cos_5_q, cos_negate_5_q);
      rotate_sin_6_q <= round_rotation(weight_sin_5_q, sin_negate_5_q);
    end
  end

  // Multiply the high and low parts of the sample by the rotation
  logic signed [ValueHighW-1:0] value_i_high_6;
  logic signed [ValueHighW-1:0] value_q_high_6;
  logic signed [ValueLowW:0] value_i_low_6;
  logic signed [ValueLowW:0] value_q_low_6;
  logic signed [ProductW-1:0] high_ic_7_q;
  logic signed [ProductW-1:0] high_qs_7_q;
  logic signed [ProductW-1:0] high_is_7_q;
  logic signed [ProductW-1:0] high_qc_7_q;
  logic signed [ProductW-1:0] low_ic_7_q;
  logic signed [ProductW-1:0] low_qs_7_q;
  logic signed [ProductW-1:0] low_is_7_q;
  logic signed [ProductW-1:0] low_qc_7_q;

  assign value_i_high_6 = value_i_6_q[ValueLowW+:ValueHighW];
  assign value_q_high_6 = value_q_6_q[ValueLowW+:ValueHighW];
  assign value_i_low_6  = signed'({1'b0, value_i_6_q[ValueLowW-1:0]});
  assign value_q_low_6  = signed'({1'b0, value_q_6_q[ValueLowW-1:0]});

  always_ff @(posedge clk) begin
    if (token_q[6]) begin
      high_ic_7_q <= ProductW'(value_i_high_6 * rotate_cos_6_q);
      high_qs_7_q <= ProductW'(value_q_high_6 * rotate_sin_6_q);
      high_is_7_q <= ProductW'(value_i_high_6 * rotate_sin_6_q);
      high_qc_7_q <= ProductW'(value_q_high_6 * rotate_cos_6_q);
      low_ic_7_q  <= ProductW'(value_i_low_6 * rotate_cos_6_q);
      low_qs_7_q  <= ProductW'(value_q_low_6 * rotate_sin_6_q);
      low_is_7_q  <= ProductW'(value_i_low_6 * rotate_sin_6_q);
      low_qc_7_q  <= ProductW'(value_q_low_6 * rotate_cos_6_q);
    end
  end

  // Add rotation products
  logic signed [ProductW-1:0] high_i_8_q;
  logic signed [ProductW-1:0] high_q_8_q;
  logic signed [ProductW-1:0] low_i_8_q;
  logic signed [ProductW-1:0] low_q_8_q;

  always_ff @(posedge clk) begin
    if (token_q[7]) begin
      high_i_8_q <= high_ic_7_q - high_qs_7_q;
      high_q_8_q <= high_is_7_q + high_qc_7_q;
      low_i_8_q  <= low_ic_7_q - low_qs_7_q;
      low_q_8_q  <= low_is_7_q + low_qc_7_q;
    end
  end

  // Round the low part to the high scale. Adding it to the high part and dropping the last
  // TermShift bits then gives exactly the rounding of the full product sum.
  logic signed [ProductW-1:0] high_i_9_q;
  logic signed [ProductW-1:0] high_q_9_q;
  logic signed [ProductW-1:0] carry_i_9_q;
  logic signed [ProductW-1:0] carry_q_9_q;

  always_ff @(posedge clk) begin
    if (token_q[8]) begin
      high_i_9_q  <= high_i_8_q;
      high_q_9_q  <= high_q_8_q;
      carry_i_9_q <= (low_i_8_q + ProductW'(TermHalf)) >>> ValueLowW;
      carry_q_9_q <= (low_q_8_q + ProductW'(TermHalf)) >>> ValueLowW;
    end
  end

  // Round to the accumulator scale
  logic signed [ProductW-1:0] term_i_10_q;
  logic signed [ProductW-1:0] term_q_10_q;

  always_ff @(posedge clk) begin
    if (token_q[9]) begin
      term_i_10_q <= (high_i_9_q + carry_i_9_q) >>> TermShift;
      term_q_10_q <= (high_q_9_q + carry_q_9_q) >>> TermShift;
    end
  end

  // Accumulate the slot
  logic slot_open_q;
  logic slot_start_10_q;
  logic slot_end_10;
  logic data_10;

  assign data_10 = (kind_q[Latency] == PairData);

  // Decode the slot start a stage early, to keep the accumulator path to one adder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_start_10_q <= 1'b0;
    end else begin
      slot_start_10_q <= (kind_q[Latency-1] == PairData) && (meta_q[Latency-1].channel == '0);
    end
  end

  assign slot_end_10 = data_10 && (meta_q[Latency].channel == ChannelW'(Channels - 1)) &&
      (slot_open_q || slot_start_10_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q  <= 1'b0;
      lane_data_q  <= 1'b0;
      lane_abort_q <= 1'b0;
    end else begin
      lane_data_q  <= slot_end_10;
      lane_abort_q <= (kind_q[Latency] == PairAbort);
      if (kind_q[Latency] == PairAbort || slot_end_10) begin
        slot_open_q <= 1'b0;
      end else if (slot_start_10_q) begin
        slot_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_10) begin
      lane_i_q    <= (slot_start_10_q ? '0 : lane_i_q) + term_i_10_q;
      lane_q_q    <= (slot_start_10_q ? '0 : lane_q_q) + term_q_10_q;
      lane_all_q  <= (slot_start_10_q ? '0 : lane_all_q) + LaneWeightW'(all_weight_q[Latency]);
      lane_live_q <= (slot_start_10_q ? '0 : lane_live_q) + LaneWeightW'(live_weight_q[Latency]);
    end
    if (slot_end_10) begin
      lane_beam_q  <= meta_q[Latency].beam;
      lane_first_q <= meta_q[Latency].sample_first;
      lane_last_q  <= meta_q[Latency].sample_last;
    end
  end

endmodule
