// Apodization lane slice

module jbf_apod_lane
  import jbf_pkg::*;
  import jbf_window_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams,
    localparam int unsigned ChannelIndexW = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned NormalW = 16,
    localparam int unsigned MantW = 20,
    localparam int unsigned NuW = 18,
    localparam int unsigned NuShiftW = $clog2(DepthW),
    localparam int unsigned TaperShiftW = 3
) (
    input logic clk,
    input logic rst_n,

    // Pair stream
    input  pair_t          delay_apod_pair_q,
    output weighted_pair_t apod_echo_pair_q,

    // Element table write
    input logic                            table_write_en,
    input logic        [ChannelIndexW-1:0] table_write_channel,
    input logic signed [       CoordW-1:0] table_write_x,
    input logic signed [   CoordFracW-1:0] table_write_x_frac,
    input logic signed [       CoordW-1:0] table_write_z,
    input logic signed [      NormalW-1:0] table_write_normal_x,
    input logic signed [      NormalW-1:0] table_write_normal_z,
    input logic                            table_write_dead,

    // Per-beam terms of the current slot
    input logic [Beams-1:0][CoordW-1:0] beam_point_x,
    input logic [Beams-1:0][CoordW-1:0] beam_point_z,
    input logic [Beams-1:0][CoordW-1:0] beam_center_x,
    input logic [Beams-1:0][CenterFracW-1:0] beam_center_x_frac,

    // Range reciprocal of the slot
    input logic             slot_recip_valid,
    input logic [MantW-1:0] slot_recip_mantissa,

    // Configuration terms
    input logic    [            7:0] cfg_fnumber,
    input window_e                   cfg_window,
    input logic    [           14:0] cfg_cos_scaled,
    input logic    [          NuW:0] cfg_taper_threshold,
    input logic    [      MantW-1:0] cfg_taper_recip_mantissa,
    input logic    [TaperShiftW-1:0] cfg_taper_recip_shift
);

  localparam int unsigned Latency = 15;
  localparam int unsigned DiffW = CoordW + 1;
  localparam int unsigned FineDiffW = DiffW + CoordFracW + 1;
  localparam int unsigned LateralW = FineDiffW - 1;
  localparam int unsigned LateralLowW = 16;
  localparam int unsigned ApertureW = LateralW + 8;
  localparam int unsigned LateralShift = 17;
  localparam int unsigned DotW = 32;
  localparam int unsigned ScaledRangeW = RangeW - 6;
  localparam int unsigned NuProductW = NuW + MantW;
  localparam int unsigned NuDrop = MantW - 1 + LateralShift - NuW;
  localparam int unsigned TaperDrop = MantW - 9;
  localparam int unsigned StepW = NuW - WindowSegmentW;
  localparam logic [WeightW-1:0] WeightOne = WeightW'(1) << (WeightW - 1);

  typedef struct packed {
    logic signed [CoordW-1:0] x;
    logic signed [CoordFracW-1:0] x_frac;
    logic signed [CoordW-1:0] z;
    logic signed [NormalW-1:0] normal_x;
    logic signed [NormalW-1:0] normal_z;
    logic dead;
  } element_t;

  element_t [Channels-1:0] element_q;

  pair_kind_e [Latency:1] kind_q;
  pair_t [Latency:1] pair_q;
  logic [Latency:1] live_q;

  // Store element data
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (table_write_en && (table_write_channel == ChannelIndexW'(channel))) begin
        element_q[channel] <= '{
            x: table_write_x,
            x_frac: table_write_x_frac,
            z: table_write_z,
            normal_x: table_write_normal_x,
            normal_z: table_write_normal_z,
            dead: table_write_dead
        };
      end
    end
  end

  // Track token kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= {Latency{PairIdle}};
    end else begin
      kind_q <= {kind_q[Latency-1:1], delay_apod_pair_q.kind};
    end
  end

  for (genvar stage = 1; stage <= Latency; stage++) begin : gen_live
    assign live_q[stage] = (kind_q[stage] != PairIdle);
  end

  // Carry the pair through
  always_ff @(posedge clk) begin
    if (delay_apod_pair_q.kind != PairIdle) begin
      pair_q[1] <= delay_apod_pair_q;
    end
    for (int stage = 2; stage <= Latency; stage++) begin
      if (live_q[stage-1]) begin
        pair_q[stage] <= pair_q[stage-1];
      end
    end
  end

  // Look up element and beam, find the range exponent
  logic [ChannelIndexW-1:0] channel_1;
  logic [BeamW-1:0] beam_1;
  logic [NuShiftW-1:0] nu_shift_1;
  element_t element_2_q;
  logic signed [CoordW-1:0] point_x_2_q;
  logic signed [CoordW-1:0] point_z_2_q;
  logic signed [CoordW-1:0] center_x_2_q;
  logic signed [CenterFracW-1:0] center_x_frac_2_q;
  logic [NuShiftW-1:0] nu_shift_2_q;

  assign channel_1 = ChannelIndexW'(pair_q[1].channel);
  assign beam_1 = pair_q[1].beam;

  always_comb begin
    nu_shift_1 = '0;
    for (int bit_index = 0; bit_index < DepthW; bit_index++) begin
      if (pair_q[1].sample[bit_index]) begin
        nu_shift_1 = NuShiftW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live_q[1]) begin
      element_2_q <= element_q[channel_1];
      point_x_2_q <= beam_point_x[beam_1];
      point_z_2_q <= beam_point_z[beam_1];
      center_x_2_q <= beam_center_x[beam_1];
      center_x_frac_2_q <= beam_center_x_frac[beam_1];
      nu_shift_2_q <= nu_shift_1;
    end
  end

  // Carry the dead flag
  logic [Latency-1:3] element_dead_q;

  always_ff @(posedge clk) begin
    if (live_q[2]) begin
      element_dead_q[3] <= element_2_q.dead;
    end
    for (int stage = 4; stage < Latency; stage++) begin
      if (live_q[stage-1]) begin
        element_dead_q[stage] <= element_dead_q[stage-1];
      end
    end
  end

  // Form the lateral distance and the scaled offsets
  // The sign of the right difference picks the magnitude, and offsets below
  // half an RF sample are not needed by the directivity test.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [FineDiffW-1:0] lateral_right_2;
  logic signed [FineDiffW-1:0] lateral_left_2;
  logic signed [DiffW-1:0] delta_x_2;
  logic signed [DiffW-1:0] delta_z_2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LateralW-1:0] lateral_3_q;
  logic signed [NormalW-1:0] delta_x_3_q;
  logic signed [NormalW-1:0] delta_z_3_q;
  logic signed [NormalW-1:0] normal_x_3_q;
  logic signed [NormalW-1:0] normal_z_3_q;
  logic [ScaledRangeW-1:0] range_3_q;
  logic [NuShiftW-1:0] nu_shift_3_q;

  assign lateral_right_2 = ((FineDiffW'(element_2_q.x) - FineDiffW'(center_x_2_q)) <<< CoordFracW) +
      FineDiffW'(element_2_q.x_frac) - FineDiffW'(center_x_frac_2_q);
  assign lateral_left_2 = ((FineDiffW'(center_x_2_q) - FineDiffW'(element_2_q.x)) <<< CoordFracW) +
      FineDiffW'(center_x_frac_2_q) - FineDiffW'(element_2_q.x_frac);
  assign delta_x_2 = DiffW'(point_x_2_q) - DiffW'(element_2_q.x);
  assign delta_z_2 = DiffW'(point_z_2_q) - DiffW'(element_2_q.z);

  always_ff @(posedge clk) begin
    if (live_q[2]) begin
      lateral_3_q  <= lateral_right_2[FineDiffW-1] ? lateral_left_2[LateralW-1:0] :
          lateral_right_2[LateralW-1:0];
      delta_x_3_q <= delta_x_2[DiffW-1:6];
      delta_z_3_q <= delta_z_2[DiffW-1:6];
      normal_x_3_q <= element_2_q.normal_x;
      normal_z_3_q <= element_2_q.normal_z;
      range_3_q <= pair_q[2].range[RangeW-1:6];
      nu_shift_3_q <= nu_shift_2_q;
    end
  end

  // Multiply aperture and directivity terms
  logic [LateralLowW+7:0] aperture_low_4_q;
  logic [LateralW-LateralLowW+7:0] aperture_high_4_q;
  logic signed [DotW-1:0] dot_x_4_q;
  logic signed [DotW-1:0] dot_z_4_q;
  logic [DotW-1:0] limit_4_q;
  logic [NuShiftW-1:0] nu_shift_4_q;

  always_ff @(posedge clk) begin
    if (live_q[3]) begin
      aperture_low_4_q  <= lateral_3_q[LateralLowW-1:0] * cfg_fnumber;
      aperture_high_4_q <= lateral_3_q[LateralW-1:LateralLowW] * cfg_fnumber;
      dot_x_4_q         <= delta_x_3_q * normal_x_3_q;
      dot_z_4_q         <= delta_z_3_q * normal_z_3_q;
      limit_4_q         <= DotW'(cfg_cos_scaled * range_3_q);
      nu_shift_4_q      <= nu_shift_3_q;
    end
  end

  // Add partial products
  logic [ApertureW-1:0] aperture_5_q;
  logic signed [DotW-1:0] dot_5_q;
  logic [DotW-1:0] limit_5_q;
  logic [NuShiftW-1:0] nu_shift_5_q;

  always_ff @(posedge clk) begin
    if (live_q[4]) begin
      aperture_5_q <= ApertureW'(aperture_low_4_q) + (ApertureW'(aperture_high_4_q) << LateralLowW);
      dot_5_q <= dot_x_4_q + dot_z_4_q;
      limit_5_q <= limit_4_q;
      nu_shift_5_q <= nu_shift_4_q;
    end
  end

  // Test aperture and directivity, normalize the aperture term
  logic [NuW-1:0] nu_aperture_6_q;
  logic in_aperture_6_q;

  always_ff @(posedge clk) begin
    if (live_q[5]) begin
      nu_aperture_6_q <= NuW'(aperture_5_q >> nu_shift_5_q);
      in_aperture_6_q <= (kind_q[5] == PairData) &&
          (aperture_5_q <= (ApertureW'(pair_q[5].sample) << LateralShift)) &&
          (dot_5_q >= signed'(limit_5_q));
    end
  end

  // Wait for the slot reciprocal
  logic [8:7][NuW-1:0] nu_aperture_wait_q;
  logic [8:7] in_aperture_wait_q;

  always_ff @(posedge clk) begin
    if (live_q[6]) begin
      nu_aperture_wait_q[7] <= nu_aperture_6_q;
      in_aperture_wait_q[7] <= in_aperture_6_q;
    end
    if (live_q[7]) begin
      nu_aperture_wait_q[8] <= nu_aperture_wait_q[7];
      in_aperture_wait_q[8] <= in_aperture_wait_q[7];
    end
  end

  // Hold the range reciprocal of the slot
  logic [MantW-1:0] nu_recip_q;

  always_ff @(posedge clk) begin
    if (slot_recip_valid) begin
      nu_recip_q <= slot_recip_mantissa;
    end
  end

  // Multiply by the range reciprocal
  // Product bits below 2^-18 of the position are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NuProductW-1:0] nu_product_9_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_aperture_9_q;

  always_ff @(posedge clk) begin
    if (live_q[8]) begin
      nu_product_9_q  <= nu_aperture_wait_q[8] * nu_recip_q;
      in_aperture_9_q <= in_aperture_wait_q[8];
    end
  end

  // Clamp the position, subtract the taper threshold
  logic [NuW-1:0] nu_9;
  logic signed [NuW+1:0] taper_offset_10_q;
  logic [NuW-1:0] nu_10_q;
  logic in_aperture_10_q;

  assign nu_9 = (nu_product_9_q[NuProductW-1:NuW+NuDrop] != '0) ? '1 :
      nu_product_9_q[NuW+NuDrop-1:NuDrop];

  always_ff @(posedge clk) begin
    if (live_q[9]) begin
      taper_offset_10_q <= signed'({2'b00, nu_9}) - signed'({1'b0, cfg_taper_threshold});
      nu_10_q           <= nu_9;
      in_aperture_10_q  <= in_aperture_9_q;
    end
  end

  // Multiply by the taper reciprocal
  logic [NuProductW-1:0] taper_product_11_q;
  logic taper_flat_11_q;
  logic [NuW-1:0] nu_11_q;
  logic in_aperture_11_q;

  always_ff @(posedge clk) begin
    if (live_q[10]) begin
      taper_product_11_q <= NuW'(taper_offset_10_q) * cfg_taper_recip_mantissa;
      taper_flat_11_q    <= (taper_offset_10_q <= 0);
      nu_11_q            <= nu_10_q;
      in_aperture_11_q   <= in_aperture_10_q;
    end
  end

  // Select the window argument
  logic [NuProductW-1:0] taper_scaled_11;
  logic [NuW-1:0] argument_12_q;
  logic flat_12_q;
  logic in_aperture_12_q;

  assign taper_scaled_11 = taper_product_11_q >> (5'(TaperDrop) + 5'(cfg_taper_recip_shift));

  always_ff @(posedge clk) begin
    if (live_q[11]) begin
      unique case (cfg_window)
        WindowHann: begin
          argument_12_q <= nu_11_q;
          flat_12_q     <= 1'b0;
        end
        WindowTukey: begin
          argument_12_q <= (taper_scaled_11[NuProductW-1:NuW] != '0) ? '1 :
              taper_scaled_11[NuW-1:0];
          flat_12_q <= taper_flat_11_q;
        end
        default: begin
          argument_12_q <= nu_11_q;
          flat_12_q     <= 1'b1;
        end
      endcase
      in_aperture_12_q <= in_aperture_11_q;
    end
  end

  // Read the window table
  logic [WindowValueW-1:0] window_value_13_q;
  logic signed [WindowSlopeW-1:0] window_slope_13_q;
  logic [StepW-1:0] window_step_13_q;
  logic flat_13_q;
  logic in_aperture_13_q;

  always_ff @(posedge clk) begin
    if (live_q[12]) begin
      window_value_13_q <= WindowValue[argument_12_q[NuW-1-:WindowSegmentW]];
      window_slope_13_q <= WindowSlope[argument_12_q[NuW-1-:WindowSegmentW]];
      window_step_13_q  <= argument_12_q[StepW-1:0];
      flat_13_q         <= flat_12_q;
      in_aperture_13_q  <= in_aperture_12_q;
    end
  end

  // Scale the segment slope, with half an LSB for rounding
  localparam int unsigned StepProductW = WindowSlopeW + StepW + 1;
  localparam logic signed [StepProductW-1:0] StepHalf = StepProductW'(1) << (StepW - 1);
  logic [WindowValueW-1:0] window_value_14_q;
  logic signed [StepProductW-1:0] window_delta_14_q;
  logic flat_14_q;
  logic in_aperture_14_q;

  always_ff @(posedge clk) begin
    if (live_q[13]) begin
      window_value_14_q <= window_value_13_q;
      window_delta_14_q <= window_slope_13_q * signed'({1'b0, window_step_13_q}) + StepHalf;
      flat_14_q         <= flat_13_q;
      in_aperture_14_q  <= in_aperture_13_q;
    end
  end

  // Interpolate the weight
  logic [WeightW-1:0] window_weight_14;
  logic [WeightW-1:0] window_delta_scaled_14;
  logic in_aperture_15_q;
  logic dead_15_q;
  logic [WeightW-1:0] weight_15_q;

  assign window_delta_scaled_14 = WeightW'(window_delta_14_q >>> StepW);
  assign window_weight_14 = flat_14_q ? WeightOne : window_value_14_q + window_delta_scaled_14;

  // Register flags and weight, zero on idle tokens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_aperture_15_q <= 1'b0;
      dead_15_q        <= 1'b0;
      weight_15_q      <= '0;
    end else begin
      in_aperture_15_q <= live_q[14] && in_aperture_14_q;
      dead_15_q        <= (kind_q[14] == PairData) && element_dead_q[14];
      weight_15_q      <= (live_q[14] && in_aperture_14_q) ? window_weight_14 : '0;
    end
  end

  always_comb begin
    apod_echo_pair_q.pair = pair_q[Latency];
    apod_echo_pair_q.pair.kind = kind_q[Latency];
    apod_echo_pair_q.in_aperture = in_aperture_15_q;
    apod_echo_pair_q.dead = dead_15_q;
    apod_echo_pair_q.weight = weight_15_q;
  end

endmodule
