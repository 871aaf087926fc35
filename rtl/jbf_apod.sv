// Apodization

module jbf_apod
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the array, element and apodization fields are used, and the
    // aperture test needs no axial centre.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apod_cfg_t                  regs_apod_cfg_q,
    input  pair_t          [Lanes-1:0] delay_apod_pair_q,
    input  beam_geom_t                 delay_apod_beam_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output weighted_pair_t [Lanes-1:0] apod_echo_pair_q
);

  localparam int unsigned Latency = 15;
  localparam int unsigned LaneIndexW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned ChannelIndexW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned NormalW = 16;
  localparam int unsigned NuW = 18;
  localparam int unsigned TaperStepW = NuW - 8;
  localparam int unsigned MantW = 20;
  localparam int unsigned RecipShiftW = $clog2(DepthW);
  localparam int unsigned TaperShiftW = 3;
  localparam int unsigned RadiusBitsW = $clog2(CurveW + 1);
  localparam int unsigned RadiusShiftW = RadiusBitsW;
  localparam int unsigned ScaledRadiusW = 15;
  localparam int unsigned GeomAgeW = 7;
  localparam logic [GeomAgeW-1:0] GeomLead = GeomAgeW'(2 * Channels);
  localparam logic signed [NormalW-1:0] NormalMax = NormalW'(16'sh7fff);
  localparam logic signed [NormalW-1:0] NormalMin = NormalW'(-16'sh7fff);
  localparam logic signed [NormalW-1:0] NormalOne = NormalW'(16'sh4000);

  typedef struct packed {
    logic signed [CoordW-1:0] point_x;
    logic signed [CoordW-1:0] point_z;
    logic signed [CoordW-1:0] center_x;
    logic signed [CenterFracW-1:0] center_x_frac;
  } beam_terms_t;

  // Register the configuration fields
  logic curved_q;
  logic [CurveW-1:0] curve_radius_q;
  logic [7:0] fnumber_q;
  window_e window_q;
  logic [7:0] tukey_taper_q;
  logic [15:0] cos_limit_q;

  always_ff @(posedge clk) begin
    curved_q       <= (regs_apod_cfg_q.array_type == ArrayCurved);
    curve_radius_q <= regs_apod_cfg_q.curve_radius;
    fnumber_q      <= regs_apod_cfg_q.fnumber;
    window_q       <= regs_apod_cfg_q.window;
    tukey_taper_q  <= regs_apod_cfg_q.tukey_taper;
    cos_limit_q    <= regs_apod_cfg_q.cos_limit;
  end

  // Derive configuration terms
  logic [RadiusBitsW-1:0] radius_bits;
  logic [RadiusBitsW-1:0] radius_bits_q;
  logic [RadiusShiftW-1:0] radius_shift_q;
  logic [ScaledRadiusW-1:0] radius_scaled_q;
  logic [14:0] cos_scaled_q;
  logic [NuW:0] taper_threshold_q;

  // Find the bit length of the radius
  always_comb begin
    radius_bits = '0;
    for (int bit_index = 0; bit_index < CurveW; bit_index++) begin
      if (curve_radius_q[bit_index]) begin
        radius_bits = RadiusBitsW'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    radius_bits_q <= radius_bits;
  end

  // Scale the radius below 2^15
  always_ff @(posedge clk) begin
    if (!curved_q) begin
      radius_shift_q  <= '0;
      radius_scaled_q <= ScaledRadiusW'(NormalOne);
    end else if (radius_bits_q > RadiusBitsW'(ScaledRadiusW)) begin
      radius_shift_q <= radius_bits_q - RadiusShiftW'(ScaledRadiusW);
      radius_scaled_q <= ScaledRadiusW'(curve_radius_q >>
          (radius_bits_q - RadiusShiftW'(ScaledRadiusW)));
    end else begin
      radius_shift_q  <= '0;
      radius_scaled_q <= ScaledRadiusW'(curve_radius_q);
    end
  end

  // Scale the directivity limit by the radius
  // Bit 31 is never set, because the scaled radius is below 2^15, and the
  // low half is dropped by the scaling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] cos_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cos_product = cos_limit_q * radius_scaled_q;

  always_ff @(posedge clk) begin
    cos_scaled_q      <= cos_product[30:16];
    taper_threshold_q <= ((NuW + 1)'(1) << NuW) - ((NuW + 1)'(tukey_taper_q) << TaperStepW);
  end

  // Sweep the lane-channel slots
  logic [LaneIndexW-1:0] refresh_lane_q;
  logic [ChannelIndexW-1:0] refresh_channel_q;
  logic [4:1] refresh_valid_q;
  logic [4:1][LaneIndexW-1:0] refresh_lane_stage_q;
  logic [4:1][ChannelIndexW-1:0] refresh_channel_stage_q;
  logic [ElementW-1:0] refresh_element_1_q;
  logic signed [CoordW-1:0] refresh_x_2_q;
  logic signed [CoordW-1:0] refresh_z_2_q;
  logic signed [CoordFracW-1:0] refresh_x_frac_2_q;
  logic signed [CoordFracW-1:0] refresh_x_frac_3_q;
  logic signed [CoordFracW-1:0] refresh_x_frac_4_q;
  logic refresh_dead_2_q;
  logic signed [CoordW-1:0] refresh_x_3_q;
  logic signed [CurveW:0] refresh_normal_z_3_q;
  logic refresh_dead_3_q;
  logic signed [CoordW-1:0] refresh_x_4_q;
  logic signed [CoordW-1:0] refresh_z_4_q;
  logic signed [CoordW-1:0] refresh_z_3_q;
  logic signed [NormalW-1:0] refresh_normal_x_4_q;
  logic signed [NormalW-1:0] refresh_normal_z_4_q;
  logic refresh_dead_4_q;
  logic [ElementW-1:0] refresh_map_index;
  logic signed [CurveW:0] refresh_normal_x_shifted;
  logic signed [CurveW:0] refresh_normal_z_shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_lane_q    <= '0;
      refresh_channel_q <= '0;
      refresh_valid_q   <= '0;
    end else begin
      refresh_valid_q <= {refresh_valid_q[3:1], 1'b1};
      if (refresh_channel_q == ChannelIndexW'(Channels - 1)) begin
        refresh_channel_q <= '0;
        refresh_lane_q    <= (refresh_lane_q == LaneIndexW'(Lanes - 1)) ? '0 :
            refresh_lane_q + LaneIndexW'(1);
      end else begin
        refresh_channel_q <= refresh_channel_q + ChannelIndexW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    refresh_lane_stage_q    <= {refresh_lane_stage_q[3:1], refresh_lane_q};
    refresh_channel_stage_q <= {refresh_channel_stage_q[3:1], refresh_channel_q};
  end

  assign refresh_map_index = ElementW'(refresh_lane_q * LaneChannels) +
      ElementW'(refresh_channel_q);

  // Look up the element of the slot
  always_ff @(posedge clk) begin
    refresh_element_1_q <= regs_apod_cfg_q.channel_map[refresh_map_index];
  end

  // Look up the element position
  always_ff @(posedge clk) begin
    refresh_x_2_q    <= regs_apod_cfg_q.element_x[refresh_element_1_q];
    refresh_z_2_q    <= regs_apod_cfg_q.element_z[refresh_element_1_q];
    refresh_x_frac_2_q <= regs_apod_cfg_q.element_x_frac[refresh_element_1_q];
    refresh_dead_2_q <= regs_apod_cfg_q.dead_mask[refresh_element_1_q];
  end

  // Offset from the centre of curvature
  always_ff @(posedge clk) begin
    refresh_x_3_q <= refresh_x_2_q;
    refresh_z_3_q <= refresh_z_2_q;
    refresh_x_frac_3_q <= refresh_x_frac_2_q;
    refresh_normal_z_3_q <= (CurveW + 1)'(refresh_z_2_q) + signed'({1'b0, curve_radius_q});
    refresh_dead_3_q <= refresh_dead_2_q;
  end

  // Scale and saturate the element normal
  assign refresh_normal_x_shifted = (CurveW + 1)'(refresh_x_3_q) >>> radius_shift_q;
  assign refresh_normal_z_shifted = refresh_normal_z_3_q >>> radius_shift_q;

  always_ff @(posedge clk) begin
    refresh_x_4_q    <= refresh_x_3_q;
    refresh_z_4_q    <= refresh_z_3_q;
    refresh_x_frac_4_q <= refresh_x_frac_3_q;
    refresh_dead_4_q <= refresh_dead_3_q;
    if (!curved_q) begin
      refresh_normal_x_4_q <= '0;
      refresh_normal_z_4_q <= NormalOne;
    end else begin
      refresh_normal_x_4_q <= saturate_normal(refresh_normal_x_shifted);
      refresh_normal_z_4_q <= saturate_normal(refresh_normal_z_shifted);
    end
  end

  function automatic logic signed [NormalW-1:0] saturate_normal(
      input logic signed [CurveW:0] value);
    if (value > (CurveW + 1)'(NormalMax)) begin
      return NormalMax;
    end else if (value < (CurveW + 1)'(NormalMin)) begin
      return NormalMin;
    end
    return NormalW'(value);
  endfunction

  // Hold beam geometry until its slot starts
  beam_terms_t [Beams-1:0] pending_q;
  beam_terms_t [Beams-1:0] active_q;
  logic [Beams-1:0] pending_valid_q;
  logic [Beams-1:0][GeomAgeW-1:0] pending_age_q;
  logic slot_start;
  logic pair_abort;
  logic [BeamW-1:0] slot_beam;

  assign slot_start = (delay_apod_pair_q[0].kind == PairData) &&
      (delay_apod_pair_q[0].channel == '0);
  assign pair_abort = (delay_apod_pair_q[0].kind == PairAbort);
  assign slot_beam = delay_apod_pair_q[0].beam;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_age_q   <= '0;
    end else begin
      for (int beam = 0; beam < Beams; beam++) begin
        if (delay_apod_beam_q.valid && (delay_apod_beam_q.beam == BeamW'(beam))) begin
          pending_valid_q[beam] <= 1'b1;
          pending_age_q[beam]   <= GeomAgeW'(1);
        end else begin
          if (pair_abort || (slot_start && (slot_beam == BeamW'(beam)) &&
                             (pending_age_q[beam] >= GeomLead))) begin
            pending_valid_q[beam] <= 1'b0;
          end
          if (pending_age_q[beam] != '1) begin
            pending_age_q[beam] <= pending_age_q[beam] + GeomAgeW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < Beams; beam++) begin
      if (delay_apod_beam_q.valid && (delay_apod_beam_q.beam == BeamW'(beam))) begin
        pending_q[beam] <= '{
            point_x: delay_apod_beam_q.point_x,
            point_z: delay_apod_beam_q.point_z,
            center_x: delay_apod_beam_q.center_x,
            center_x_frac: delay_apod_beam_q.center_x_frac
        };
      end
      if (slot_start && (slot_beam == BeamW'(beam)) && pending_valid_q[beam] &&
          (pending_age_q[beam] >= GeomLead)) begin
        active_q[beam] <= pending_q[beam];
      end
    end
  end

  // Share the reciprocal between slot ranges and the taper
  logic [DepthW-1:0] recip_value;
  logic recip_valid;
  logic [MantW-1:0] recip_mantissa;
  // The lanes find the range exponent themselves, and the taper exponent
  // never exceeds 7.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RecipShiftW-1:0] recip_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic recip_slot;
  logic slot_recip_valid;
  logic [MantW-1:0] taper_recip_mantissa_q;
  logic [TaperShiftW-1:0] taper_recip_shift_q;

  assign recip_value = slot_start ? delay_apod_pair_q[0].sample : DepthW'(tukey_taper_q);

  jbf_recip #(
      .InW     (DepthW),
      .PayloadW(1),
      .MantW   (MantW)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (1'b1),
      .in_value    (recip_value),
      .in_payload  (slot_start),
      .out_valid   (recip_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift),
      .out_payload (recip_slot)
  );

  // Slots follow one another, so the lanes keep only the latest range
  // reciprocal. It arrives before the first pair of its slot needs it and
  // after the last pair of the previous slot has used its own.
  assign slot_recip_valid = recip_valid && recip_slot;

  always_ff @(posedge clk) begin
    if (recip_valid && !recip_slot) begin
      taper_recip_mantissa_q <= recip_mantissa;
      taper_recip_shift_q    <= recip_shift[TaperShiftW-1:0];
    end
  end

  // Build the lane slices
  logic [Beams-1:0][CoordW-1:0] beam_point_x;
  logic [Beams-1:0][CoordW-1:0] beam_point_z;
  logic [Beams-1:0][CoordW-1:0] beam_center_x;
  logic [Beams-1:0][CenterFracW-1:0] beam_center_x_frac;

  for (genvar beam = 0; beam < Beams; beam++) begin : gen_beam
    assign beam_point_x[beam] = active_q[beam].point_x;
    assign beam_point_z[beam] = active_q[beam].point_z;
    assign beam_center_x[beam] = active_q[beam].center_x;
    assign beam_center_x_frac[beam] = active_q[beam].center_x_frac;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    jbf_apod_lane #(
        .Channels(Channels),
        .Beams   (Beams)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .delay_apod_pair_q(delay_apod_pair_q[lane]),
        .apod_echo_pair_q(apod_echo_pair_q[lane]),
        .table_write_en(refresh_valid_q[4] && (refresh_lane_stage_q[4] == LaneIndexW'(lane))),
        .table_write_channel(refresh_channel_stage_q[4]),
        .table_write_x(refresh_x_4_q),
        .table_write_x_frac(refresh_x_frac_4_q),
        .table_write_z(refresh_z_4_q),
        .table_write_normal_x(refresh_normal_x_4_q),
        .table_write_normal_z(refresh_normal_z_4_q),
        .table_write_dead(refresh_dead_4_q),
        .beam_point_x(beam_point_x),
        .beam_point_z(beam_point_z),
        .beam_center_x(beam_center_x),
        .beam_center_x_frac(beam_center_x_frac),
        .slot_recip_valid(slot_recip_valid),
        .slot_recip_mantissa(recip_mantissa),
        .cfg_fnumber(fnumber_q),
        .cfg_window(window_q),
        .cfg_cos_scaled(cos_scaled_q),
        .cfg_taper_threshold(taper_threshold_q),
        .cfg_taper_recip_mantissa(taper_recip_mantissa_q),
        .cfg_taper_recip_shift(taper_recip_shift_q)
    );
  end

endmodule
