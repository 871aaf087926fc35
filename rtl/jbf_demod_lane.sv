// Demodulator lane datapath

module jbf_demod_lane
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    localparam int unsigned ChannelIdxW = $clog2(Channels),
    localparam int unsigned RetimeDepth = 3,
    localparam int unsigned RetimeSelW = 2,
    localparam int unsigned StepW = 2,
    localparam int unsigned SameTaps = (Hb1Taps - 1) / 2,
    localparam int unsigned PairsPerStep = 2
) (
    input  logic                                         clk,
    input  logic                                         afe_lane_valid,
    input  logic signed [     SampleW-1:0]               afe_lane_sample,
    input  logic        [LaneChannels-1:0][   GainW-1:0] regs_lane_gain_trim,
    input  logic        [             3:0]               regs_lane_dc_shift,
    input  logic        [ ChannelIdxW-1:0]               ctrl_lane_channel_q2,
    input  logic                                         ctrl_lane_first_q1,
    input  logic                                         ctrl_lane_same_q9,
    input  logic                                         ctrl_lane_other_q9,
    input  logic        [    SameTaps-1:0]               ctrl_lane_same_valid_q9,
    input  logic                                         ctrl_lane_centre_valid_q9,
    input  logic signed [        NcoW-1:0]               nco_lane_cos_q6,
    input  logic signed [        NcoW-1:0]               nco_lane_nsin_q6,
    input  logic                                         ctrl_lane_b_push_q14,
    input  logic                                         ctrl_lane_a_push_q,
    input  logic        [  RetimeSelW-1:0]               ctrl_lane_a_select_q,
    input  logic        [       StepW-1:0]               ctrl_lane_step_q,
    input  logic        [PairsPerStep-1:0][HbCoeffW-1:0] ctrl_lane_hb2_coeff_h2,
    input  logic                                         ctrl_lane_acc_valid_h4,
    input  logic                                         ctrl_lane_acc_first_h4,
    input  logic                                         ctrl_lane_last_h5,
    input  logic        [PairsPerStep-1:0]               ctrl_lane_hb2_a_valid_q,
    input  logic        [PairsPerStep-1:0]               ctrl_lane_hb2_b_valid_q,
    input  logic                                         ctrl_lane_hb2_centre_valid_q,
    output logic signed [         IqW-1:0]               lane_echo_i_q,
    output logic signed [         IqW-1:0]               lane_echo_q_q
);

  // Widths
  localparam int unsigned MeanFracW = 16;
  localparam int unsigned MeanW = SampleW + MeanFracW;
  localparam int unsigned ErrorW = MeanW + 1;
  localparam int unsigned DcFracW = 4;
  localparam int unsigned DcShift = MeanFracW - DcFracW;
  localparam int unsigned MeanRoundW = MeanW - DcShift;
  localparam int unsigned DcW = SampleW + 1 + DcFracW;
  localparam int unsigned ProductW = DcW + GainW + 1;
  localparam int unsigned GainFracW = 10;
  // Products keep only the bits from the rounding position up
  localparam int unsigned TrimHighW = ProductW - GainFracW + 1;
  localparam int unsigned TrimW = DcW;
  // The mixer splits the NCO word into a signed high part and an unsigned
  // low part, so that each product stays within one multiplier stage
  localparam int unsigned MixSplitW = 9;
  localparam int unsigned MixHighW = TrimW + NcoW - MixSplitW;
  localparam int unsigned MixLowW = TrimW + MixSplitW + 1;
  localparam int unsigned MixLowKeepW = MixLowW - MixSplitW;
  localparam int unsigned MixFracW = 16;
  localparam int unsigned MixShift = MixFracW - MixSplitW;
  localparam int unsigned HbW = 20;
  localparam int unsigned PreW = HbW + 1;
  // Every tap but the centre is below one half, so its coefficient fits one
  // bit less than the stored word. The pre-added pair takes that bit, which
  // keeps the multiplier at 21 x 15.
  localparam int unsigned TapCoeffW = HbCoeffW - 1;
  localparam int unsigned HbProdW = PreW + TapCoeffW;
  localparam int unsigned AccW = 36;
  // HB2 rounds away the 3 fraction bits below the ring LSB as well
  localparam int unsigned RingFracW = 3;
  localparam int unsigned OutShift = HbFracW + RingFracW;
  localparam int unsigned Components = 2;

  // Filter geometry
  localparam int unsigned Hb1Span = Hb1Taps - 1;
  localparam int unsigned Hb1Pairs = (Hb1Taps + 1) / 4;
  localparam int unsigned Hb1Centre = Hb1Span / 2;
  // HB1 keeps the samples of the output's parity and, for the centre tap,
  // those of the other parity
  localparam int unsigned OtherTaps = (Hb1Centre + 1) / 2;
  localparam int unsigned Hb2ATaps = (Hb2Taps + 1) / 2;
  localparam int unsigned Hb2Pairs = Hb2ATaps / 2;
  localparam int unsigned Hb2ALen = (Hb2ATaps - 1) * Channels + 1;
  // The line is held as two arrays, the taps of the first pair members and
  // those of the second, to keep every array within 4,096 bits
  localparam int unsigned Hb2AHeadLen = Hb2Pairs * Channels;
  localparam int unsigned Hb2ATailLen = Hb2ALen - Hb2AHeadLen;
  // Pushes are retimed to every fourth cycle, which leaves the centre-phase
  // sample of every channel at the same depth of the B line.
  localparam int unsigned Hb2BTaps = (Hb2Taps + 1) / 4;

  localparam logic signed [HbW-1:0] HbMax = {1'b0, {(HbW - 1) {1'b1}}};
  localparam logic signed [HbW-1:0] HbMin = {1'b1, {(HbW - 1) {1'b0}}};
  localparam logic signed [IqW-1:0] IqMax = {1'b0, {(IqW - 1) {1'b1}}};
  localparam logic signed [IqW-1:0] IqMin = {1'b1, {(IqW - 1) {1'b0}}};
  localparam logic signed [TrimW-1:0] TrimMax = {1'b0, {(TrimW - 1) {1'b1}}};
  localparam logic signed [TrimW-1:0] TrimMin = {1'b1, {(TrimW - 1) {1'b0}}};
  localparam logic signed [PreW-1:0] Hb2Round = PreW'(1) <<< (OutShift - 1 - (HbFracW - 1));

  // Check the narrowed tap coefficients
  function automatic bit tap_coeffs_fit();
    bit fit = 1'b1;
    for (int j = 0; j < Hb1Taps; j++) begin
      if (j != Hb1Centre && (Hb1Coeff[j] >= (1 <<< (TapCoeffW - 1)) ||
                             Hb1Coeff[j] < -(1 <<< (TapCoeffW - 1)))) begin
        fit = 1'b0;
      end
    end
    for (int j = 0; j < Hb2Taps; j++) begin
      if (j != (Hb2Taps - 1) / 2 && (Hb2Coeff[j] >= (1 <<< (TapCoeffW - 1)) ||
                                     Hb2Coeff[j] < -(1 <<< (TapCoeffW - 1)))) begin
        fit = 1'b0;
      end
    end
    return fit;
  endfunction

  if (!tap_coeffs_fit()) begin : g_coeff_check
    $error("A half-band tap coefficient does not fit %0d bits", TapCoeffW);
  end

  // Clip a wider signed value to the filter or output width
  function automatic logic signed [HbW-1:0] clip_hb(input logic signed [AccW-1:0] value);
    if (value > AccW'(HbMax)) return HbMax;
    if (value < AccW'(HbMin)) return HbMin;
    return HbW'(value);
  endfunction

  function automatic logic signed [IqW-1:0] clip_iq(input logic signed [AccW-1:0] value);
    if (value > AccW'(IqMax)) return IqMax;
    if (value < AccW'(IqMin)) return IqMin;
    return IqW'(value);
  endfunction

  function automatic logic signed [TrimW-1:0] clip_trim(input logic signed [AccW-1:0] value);
    if (value > AccW'(TrimMax)) return TrimMax;
    if (value < AccW'(TrimMin)) return TrimMin;
    return TrimW'(value);
  endfunction

  logic signed [SampleW-1:0] sample_q1;
  logic signed [MeanW-1:0] mean_q1;
  logic signed [ErrorW-1:0] error_q2;
  logic signed [MeanRoundW-1:0] mean_round_q2;
  logic signed [SampleW-1:0] sample_q2;
  logic signed [MeanW-1:0] mean_q2;
  logic signed [MeanW-1:0] mean_next_d2;
  logic signed [MeanW-1:0] mean_q3;
  logic signed [DcW-1:0] dc_out_q3;
  logic [GainW-1:0] gain_q3;
  // Bits below the rounding position cannot change the rounded result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductW-1:0] trim_product_d3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TrimHighW-1:0] trim_product_q4;
  logic signed [AccW-1:0] trim_round_d4;
  logic signed [TrimW-1:0] trim_q5;
  logic signed [TrimW-1:0] trim_q6;
  logic signed [TrimW-1:0] trim_q7;
  logic signed [NcoW-1:0] cos_q7;
  logic signed [NcoW-1:0] nsin_q7;
  logic signed [MeanW-1:0] mean_used_q1;

  always_ff @(posedge clk) begin
    sample_q1 <= afe_lane_valid ? afe_lane_sample : '0;
  end

  // Start every cadence from a zero mean. What the loop holds from before the
  // cadence is never read.
  assign mean_used_q1 = ctrl_lane_first_q1 ? '0 : mean_q1;

  // Remove the running mean
  always_ff @(posedge clk) begin
    error_q2 <= {sample_q1[SampleW-1], sample_q1, MeanFracW'(0)} - ErrorW'(mean_used_q1);
    mean_round_q2 <= MeanRoundW'((mean_used_q1 + MeanW'(1 << (DcShift - 1))) >>> DcShift);
    sample_q2 <= sample_q1;
    mean_q2 <= mean_used_q1;
  end

  assign mean_next_d2 = MeanW'(ErrorW'(mean_q2) + (error_q2 >>> regs_lane_dc_shift));

  always_ff @(posedge clk) begin
    if (regs_lane_dc_shift == '0) begin
      mean_q3 <= '0;
    end else begin
      mean_q3 <= mean_next_d2;
    end
    dc_out_q3 <= DcW'(signed'({sample_q2, DcFracW'(0)})) - DcW'(mean_round_q2);
    gain_q3   <= regs_lane_gain_trim[ctrl_lane_channel_q2];
  end

  // Circulate each channel's mean back to its next sample. The loop is exactly one
  // slot long, so the update may take two stages for any channel count.
  if (Channels > 2) begin : g_mean_loop
    logic signed [MeanW-1:0] mean_loop_q[Channels-2];

    always_ff @(posedge clk) begin
      mean_loop_q[0] <= mean_q3;
      for (int k = 1; k < Channels - 2; k++) begin
        mean_loop_q[k] <= mean_loop_q[k-1];
      end
    end

    assign mean_q1 = mean_loop_q[Channels-3];
  end else begin : g_mean_short
    assign mean_q1 = mean_q3;
  end

  // Apply the gain trim
  assign trim_product_d3 = dc_out_q3 * signed'({1'b0, gain_q3});
  assign trim_round_d4   = (AccW'(trim_product_q4) + AccW'(1)) >>> 1;

  always_ff @(posedge clk) begin
    trim_product_q4 <= trim_product_d3[ProductW-1:GainFracW-1];
    trim_q5 <= clip_trim(trim_round_d4);
    trim_q6 <= trim_q5;
    trim_q7 <= trim_q6;
  end

  // Take the shared NCO into a register of this lane
  always_ff @(posedge clk) begin
    cos_q7  <= nco_lane_cos_q6;
    nsin_q7 <= nco_lane_nsin_q6;
  end

  for (genvar comp = 0; comp < Components; comp++) begin : g_comp
    logic signed [NcoW-1:0] lo_q7;
    logic signed [MixHighW-1:0] mix_high_d7;
    // The low bits of the low product cannot carry into the rounded result
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [MixLowW-1:0] mix_low_d7;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [MixHighW-1:0] mix_high_q8;
    logic signed [MixLowKeepW-1:0] mix_low_q8;
    logic signed [AccW-1:0] mix_sum_d8;
    logic signed [HbW-1:0] base_q9;
    logic signed [HbW-1:0] hb1_same_q[SameTaps][Channels];
    logic signed [HbW-1:0] hb1_other_q[OtherTaps][Channels];
    logic signed [HbW-1:0] hb1_tap_d9[Hb1Taps];
    logic signed [PreW-1:0] hb1_pre_q10[Hb1Pairs];
    logic signed [PreW-1:0] hb1_centre_q10;
    logic signed [HbProdW-1:0] hb1_prod_q11[Hb1Pairs];
    logic signed [PreW-1:0] hb1_centre_q11;
    logic signed [AccW-1:0] hb1_sum_a_q12;
    logic signed [AccW-1:0] hb1_sum_b_q12;
    logic signed [AccW-1:0] hb1_acc_q13;
    logic signed [HbW-1:0] half_q14;
    logic signed [HbW-1:0] retime_q[RetimeDepth];
    logic signed [HbW-1:0] push_value_d;
    logic signed [HbW-1:0] hb2_a_head_q[Hb2AHeadLen];
    logic signed [HbW-1:0] hb2_a_tail_q[Hb2ATailLen];
    logic signed [HbW-1:0] hb2_b_q[Hb2BTaps][Channels];
    logic signed [HbW-1:0] centre_d14;
    logic signed [HbW-1:0] centre_retime_q[RetimeDepth];
    logic signed [HbW-1:0] push_centre_d;
    logic signed [PreW-1:0] hb2_centre_q;
    logic signed [HbW-1:0] hb2_tap_a_d[PairsPerStep];
    logic signed [HbW-1:0] hb2_tap_b_d[PairsPerStep];
    logic signed [PreW-1:0] hb2_pre_h2[PairsPerStep];
    logic signed [HbProdW-1:0] hb2_prod_h3[PairsPerStep];
    logic signed [AccW-1:0] hb2_sum_h4;
    logic signed [AccW-1:0] hb2_acc_q;
    logic signed [AccW-1:0] hb2_centre_term_d;
    logic signed [IqW-1:0] baseband_q;

    assign lo_q7 = (comp == 0) ? cos_q7 : nsin_q7;

    // Mix down with the shared NCO, in two partial products
    assign mix_high_d7 = trim_q7 * signed'(lo_q7[NcoW-1:MixSplitW]);
    assign mix_low_d7 = trim_q7 * signed'({1'b0, lo_q7[MixSplitW-1:0]});

    // Add the rounding half of the 16-bit shift at the split position
    assign mix_sum_d8 = AccW'(mix_high_q8) + AccW'(mix_low_q8) + AccW'(1 << (MixShift - 1));

    always_ff @(posedge clk) begin
      mix_high_q8 <= mix_high_d7;
      mix_low_q8  <= mix_low_d7[MixLowW-1:MixSplitW];
      base_q9     <= clip_hb(mix_sum_d8 >>> MixShift);
    end

    // Rotate the HB1 history, one entry per channel in each register, so that
    // a channel's entries are at the last position whenever its sample is in
    // stage 9. A frame of the output's parity shifts the same-parity registers
    // and any other frame the other-parity ones.
    always_ff @(posedge clk) begin
      for (int t = 0; t < SameTaps; t++) begin
        if (!ctrl_lane_same_q9) begin
          hb1_same_q[t][0] <= hb1_same_q[t][Channels-1];
        end else if (t == 0) begin
          hb1_same_q[t][0] <= base_q9;
        end else begin
          hb1_same_q[t][0] <= hb1_same_q[t-1][Channels-1];
        end
        for (int k = 1; k < Channels; k++) begin
          hb1_same_q[t][k] <= hb1_same_q[t][k-1];
        end
      end
      for (int t = 0; t < OtherTaps; t++) begin
        if (!ctrl_lane_other_q9) begin
          hb1_other_q[t][0] <= hb1_other_q[t][Channels-1];
        end else if (t == 0) begin
          hb1_other_q[t][0] <= base_q9;
        end else begin
          hb1_other_q[t][0] <= hb1_other_q[t-1][Channels-1];
        end
        for (int k = 1; k < Channels; k++) begin
          hb1_other_q[t][k] <= hb1_other_q[t][k-1];
        end
      end
    end

    // Read the taps, zero for frames before the cadence
    always_comb begin
      hb1_tap_d9 = '{default: '0};
      hb1_tap_d9[0] = base_q9;
      for (int t = 0; t < SameTaps; t++) begin
        if (ctrl_lane_same_valid_q9[t]) begin
          hb1_tap_d9[2*t+2] = hb1_same_q[t][Channels-1];
        end
      end
      if (ctrl_lane_centre_valid_q9) begin
        hb1_tap_d9[Hb1Centre] = hb1_other_q[OtherTaps-1][Channels-1];
      end
    end

    // HB1 symmetric pre-add
    always_ff @(posedge clk) begin
      for (int p = 0; p < Hb1Pairs; p++) begin
        hb1_pre_q10[p] <= PreW'(hb1_tap_d9[2*p]) + PreW'(hb1_tap_d9[Hb1Span-2*p]);
      end
      hb1_centre_q10 <= PreW'(hb1_tap_d9[Hb1Centre]) + PreW'(1);
    end

    // HB1 products and centre term
    // The centre tap is one half, so adding one to its sample before the
    // scaling adds the 2^14 that rounds the 15-bit shift to nearest.
    always_ff @(posedge clk) begin
      for (int p = 0; p < Hb1Pairs; p++) begin
        hb1_prod_q11[p] <= hb1_pre_q10[p] * signed'(TapCoeffW'(Hb1Coeff[2*p]));
      end
      hb1_centre_q11 <= hb1_centre_q10;
    end

    // HB1 sum
    always_ff @(posedge clk) begin
      hb1_sum_a_q12 <= AccW'(hb1_prod_q11[0]) + AccW'(hb1_prod_q11[1]);
      hb1_sum_b_q12 <= AccW'(hb1_prod_q11[2]) + AccW'(signed'({hb1_centre_q11, (HbFracW - 1)'(0)}));
      hb1_acc_q13 <= hb1_sum_a_q12 + hb1_sum_b_q12;
      half_q14 <= clip_hb(hb1_acc_q13 >>> HbFracW);
    end

    // Rotate the centre-phase history like the HB1 history. The oldest entry
    // is the centre tap of the channel whose even-phase sample is in stage 14.
    always_ff @(posedge clk) begin
      for (int t = 0; t < Hb2BTaps; t++) begin
        if (!ctrl_lane_b_push_q14) begin
          hb2_b_q[t][0] <= hb2_b_q[t][Channels-1];
        end else if (t == 0) begin
          hb2_b_q[t][0] <= half_q14;
        end else begin
          hb2_b_q[t][0] <= hb2_b_q[t-1][Channels-1];
        end
        for (int k = 1; k < Channels; k++) begin
          hb2_b_q[t][k] <= hb2_b_q[t][k-1];
        end
      end
    end

    assign centre_d14 = hb2_b_q[Hb2BTaps-1][Channels-1];

    // Retime the HB2 input and its centre tap to one push every four cycles
    always_ff @(posedge clk) begin
      retime_q[0] <= half_q14;
      centre_retime_q[0] <= centre_d14;
      for (int k = 1; k < RetimeDepth; k++) begin
        retime_q[k] <= retime_q[k-1];
        centre_retime_q[k] <= centre_retime_q[k-1];
      end
    end

    always_comb begin
      push_value_d  = half_q14;
      push_centre_d = centre_d14;
      for (int k = 0; k < RetimeDepth; k++) begin
        if (ctrl_lane_a_select_q == RetimeSelW'(k + 1)) begin
          push_value_d  = retime_q[k];
          push_centre_d = centre_retime_q[k];
        end
      end
    end

    // HB2 even-phase history, and the centre tap of the push. The centre tap
    // is one half, so adding 8 to its sample adds the 2^17 that rounds the
    // 18-bit output shift to nearest.
    always_ff @(posedge clk) begin
      if (ctrl_lane_a_push_q) begin
        hb2_centre_q <= (ctrl_lane_hb2_centre_valid_q ? PreW'(push_centre_d) : '0) + Hb2Round;
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_lane_a_push_q) begin
        hb2_a_head_q[0] <= push_value_d;
        for (int k = 1; k < Hb2AHeadLen; k++) begin
          hb2_a_head_q[k] <= hb2_a_head_q[k-1];
        end
        hb2_a_tail_q[0] <= hb2_a_head_q[Hb2AHeadLen-1];
        for (int k = 1; k < Hb2ATailLen; k++) begin
          hb2_a_tail_q[k] <= hb2_a_tail_q[k-1];
        end
      end
    end

    // Pick this step's two symmetric pairs
    always_comb begin
      for (int s = 0; s < PairsPerStep; s++) begin
        hb2_tap_a_d[s] = '0;
        hb2_tap_b_d[s] = '0;
        for (int k = 0; k < Hb2Pairs / PairsPerStep; k++) begin
          if (ctrl_lane_step_q == StepW'(k) && ctrl_lane_hb2_a_valid_q[s]) begin
            hb2_tap_a_d[s] = hb2_a_head_q[(PairsPerStep*k+s)*Channels];
          end
          if (ctrl_lane_step_q == StepW'(k) && ctrl_lane_hb2_b_valid_q[s]) begin
            hb2_tap_b_d[s] = hb2_a_tail_q[(Hb2Pairs-1-PairsPerStep*k-s)*Channels];
          end
        end
      end
    end

    // HB2 pre-add and coefficient
    always_ff @(posedge clk) begin
      for (int s = 0; s < PairsPerStep; s++) begin
        hb2_pre_h2[s] <= PreW'(hb2_tap_a_d[s]) + PreW'(hb2_tap_b_d[s]);
      end
    end

    // HB2 products and pair sum
    always_ff @(posedge clk) begin
      for (int s = 0; s < PairsPerStep; s++) begin
        hb2_prod_h3[s] <= hb2_pre_h2[s] * signed'(ctrl_lane_hb2_coeff_h2[s][TapCoeffW-1:0]);
      end
      hb2_sum_h4 <= AccW'(hb2_prod_h3[0]) + AccW'(hb2_prod_h3[1]);
    end

    assign hb2_centre_term_d = AccW'(signed'({hb2_centre_q, (HbFracW - 1)'(0)}));

    // HB2 accumulate, rounding folded into the centre tap
    always_ff @(posedge clk) begin
      if (ctrl_lane_acc_valid_h4) begin
        hb2_acc_q <= (ctrl_lane_acc_first_h4 ? hb2_centre_term_d : hb2_acc_q) + hb2_sum_h4;
      end
    end

    // Round and clip the baseband sample
    always_ff @(posedge clk) begin
      if (ctrl_lane_last_h5) begin
        baseband_q <= clip_iq(hb2_acc_q >>> OutShift);
      end
    end
  end

  assign lane_echo_i_q = g_comp[0].baseband_q;
  assign lane_echo_q_q = g_comp[1].baseband_q;

endmodule
