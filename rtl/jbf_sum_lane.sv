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
  localparam int unsigned ValueW = IqW;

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
  logic [SinCosPhaseW-1:0] phase_1_q;

  always_ff @(posedge clk) begin
    if (pair_token) begin
      taps_1_q     <= echo_sum_pair_q.taps;
      fraction_1_q <= echo_sum_pair_q.wpair.pair.fraction;
      phase_1_q    <= echo_sum_pair_q.wpair.pair.phase[PhaseW-1-:SinCosPhaseW];
    end
  end

  // Read coefficient and rotation tables
  logic [2:0] octant_1;
  logic [SinCosIndexW-1:0] sincos_index_1;
  iq_t [TapCount-1:0] taps_2_q;
  logic [TapCount-1:0][InterpCoefW-1:0] coef_2_q;
  logic [2*SinCosW-1:0] sincos_2_q;
  logic [2:0] octant_2_q;

  assign octant_1 = phase_1_q[SinCosPhaseW-1-:3];
  assign sincos_index_1 = phase_1_q[SinCosIndexW-1:0] ^ {SinCosIndexW{octant_1[0]}};

  always_ff @(posedge clk) begin
    if (token_q[1]) begin
      taps_2_q <= taps_1_q;
      coef_2_q <= {
        InterpTap3[fraction_1_q],
        InterpTap2[fraction_1_q],
        InterpTap1[fraction_1_q],
        InterpTap0[fraction_1_q]
      };
      sincos_2_q <= sincos_index_1[SinCosIndexW-1] ?
          {CosTable1[sincos_index_1[SinCosIndexW-2:0]], SinTable1[sincos_index_1[SinCosIndexW-2:0]]} :
          {CosTable0[sincos_index_1[SinCosIndexW-2:0]], SinTable0[sincos_index_1[SinCosIndexW-2:0]]};
      octant_2_q <= octant_1;
    end
  end

  // Fold the octant
  logic signed [SinCosW-1:0] table_cos_2;
  logic signed [SinCosW-1:0] table_sin_2;
  logic signed [SinCosW-1:0] swap_cos_2;
  logic signed [SinCosW-1:0] swap_sin_2;
  iq_t [TapCount-1:0] taps_3_q;
  logic [TapCount-1:0][InterpCoefW-1:0] coef_3_q;
  logic signed [SinCosW-1:0] cos_3_q;
  logic signed [SinCosW-1:0] sin_3_q;

  assign {table_cos_2, table_sin_2} = sincos_2_q;
  assign swap_cos_2 = (octant_2_q[0] ^ octant_2_q[1]) ? table_sin_2 : table_cos_2;
  assign swap_sin_2 = (octant_2_q[0] ^ octant_2_q[1]) ? table_cos_2 : table_sin_2;

  always_ff @(posedge clk) begin
    if (token_q[2]) begin
      taps_3_q <= taps_2_q;
      coef_3_q <= coef_2_q;
      cos_3_q  <= (octant_2_q[2] ^ octant_2_q[1]) ? -swap_cos_2 : swap_cos_2;
      sin_3_q  <= octant_2_q[2] ? -swap_sin_2 : swap_sin_2;
    end
  end

  // Multiply taps and weight
  logic signed [TapCount-1:0][ProductW-1:0] interp_i_4_q;
  logic signed [TapCount-1:0][ProductW-1:0] interp_q_4_q;
  logic signed [ProductW-1:0] weight_cos_4_q;
  logic signed [ProductW-1:0] weight_sin_4_q;
  logic signed [WeightW:0] live_weight_3;

  assign live_weight_3 = signed'({1'b0, live_weight_q[3]});

  always_ff @(posedge clk) begin
    if (token_q[3]) begin
      for (int tap = 0; tap < TapCount; tap++) begin
        interp_i_4_q[tap] <= taps_3_q[tap].i * signed'(coef_3_q[tap]);
        interp_q_4_q[tap] <= taps_3_q[tap].q * signed'(coef_3_q[tap]);
      end
      weight_cos_4_q <= ProductW'(live_weight_3 * cos_3_q);
      weight_sin_4_q <= ProductW'(live_weight_3 * sin_3_q);
    end
  end

  // Add tap pairs, round the rotation
  logic signed [ProductW-1:0] interp_i_low_5_q;
  logic signed [ProductW-1:0] interp_i_high_5_q;
  logic signed [ProductW-1:0] interp_q_low_5_q;
  logic signed [ProductW-1:0] interp_q_high_5_q;
  logic signed [ SinCosW-1:0] rotate_cos_5_q;
  logic signed [ SinCosW-1:0] rotate_sin_5_q;

  always_ff @(posedge clk) begin
    if (token_q[4]) begin
      interp_i_low_5_q  <= interp_i_4_q[0] + interp_i_4_q[1];
      interp_i_high_5_q <= interp_i_4_q[2] + interp_i_4_q[3];
      interp_q_low_5_q  <= interp_q_4_q[0] + interp_q_4_q[1];
      interp_q_high_5_q <= interp_q_4_q[2] + interp_q_4_q[3];
      rotate_cos_5_q    <= SinCosW'((weight_cos_4_q + ProductW'(1 << 14)) >>> 15);
      rotate_sin_5_q    <= SinCosW'((weight_sin_4_q + ProductW'(1 << 14)) >>> 15);
    end
  end

  // Add the tap sums
  logic signed [ProductW-1:0] interp_i_6_q;
  logic signed [ProductW-1:0] interp_q_6_q;
  logic signed [ SinCosW-1:0] rotate_cos_6_q;
  logic signed [ SinCosW-1:0] rotate_sin_6_q;

  always_ff @(posedge clk) begin
    if (token_q[5]) begin
      interp_i_6_q   <= interp_i_low_5_q + interp_i_high_5_q;
      interp_q_6_q   <= interp_q_low_5_q + interp_q_high_5_q;
      rotate_cos_6_q <= rotate_cos_5_q;
      rotate_sin_6_q <= rotate_sin_5_q;
    end
  end

  // Round and saturate the sample
  logic signed [ ValueW-1:0] value_i_7_q;
  logic signed [ ValueW-1:0] value_q_7_q;
  logic signed [SinCosW-1:0] rotate_cos_7_q;
  logic signed [SinCosW-1:0] rotate_sin_7_q;

  function automatic logic signed [ValueW-1:0] round_sample(input logic signed [ProductW-1:0] sum);
    logic signed [ProductW-1:0] rounded;
    rounded = (sum + ProductW'(1 << (InterpCoefFracW - 1))) >>> InterpCoefFracW;
    if (rounded > ProductW'(2 ** (ValueW - 1) - 1)) begin
      return ValueW'(2 ** (ValueW - 1) - 1);
    end else if (rounded < -ProductW'(2 ** (ValueW - 1))) begin
      return ValueW'(-(2 ** (ValueW - 1)));
    end
    return ValueW'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (token_q[6]) begin
      value_i_7_q    <= round_sample(interp_i_6_q);
      value_q_7_q    <= round_sample(interp_q_6_q);
      rotate_cos_7_q <= rotate_cos_6_q;
      rotate_sin_7_q <= rotate_sin_6_q;
    end
  end

  // Multiply by the rotation
  logic signed [ProductW-1:0] rotate_ic_8_q;
  logic signed [ProductW-1:0] rotate_qs_8_q;
  logic signed [ProductW-1:0] rotate_is_8_q;
  logic signed [ProductW-1:0] rotate_qc_8_q;

  always_ff @(posedge clk) begin
    if (token_q[7]) begin
      rotate_ic_8_q <= value_i_7_q * rotate_cos_7_q;
      rotate_qs_8_q <= value_q_7_q * rotate_sin_7_q;
      rotate_is_8_q <= value_i_7_q * rotate_sin_7_q;
      rotate_qc_8_q <= value_q_7_q * rotate_cos_7_q;
    end
  end

  // Add rotation products
  logic signed [ProductW-1:0] rotated_i_9_q;
  logic signed [ProductW-1:0] rotated_q_9_q;

  always_ff @(posedge clk) begin
    if (token_q[8]) begin
      rotated_i_9_q <= rotate_ic_8_q - rotate_qs_8_q;
      rotated_q_9_q <= rotate_is_8_q + rotate_qc_8_q;
    end
  end

  // Round to the accumulator scale
  logic signed [ProductW-1:0] term_i_10_q;
  logic signed [ProductW-1:0] term_q_10_q;

  always_ff @(posedge clk) begin
    if (token_q[9]) begin
      term_i_10_q <= (rotated_i_9_q + ProductW'(1 << 6)) >>> 7;
      term_q_10_q <= (rotated_q_9_q + ProductW'(1 << 6)) >>> 7;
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
