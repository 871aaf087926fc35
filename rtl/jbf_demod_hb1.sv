// Demodulator first half-band

module jbf_demod_hb1
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
  import jbf_demod_pkg::*;
#(
    parameter  int unsigned Channels = LaneChannels,
    localparam int unsigned SameTaps = (Hb1Taps - 1) / 2
) (
    input  logic                       clk,
    input  logic signed [     HbW-1:0] mix_hb1_sample_q9,
    input  logic                       ctrl_lane_same_q9,
    input  logic                       ctrl_lane_other_q9,
    input  logic        [SameTaps-1:0] ctrl_lane_same_valid_q9,
    input  logic                       ctrl_lane_centre_valid_q9,
    output logic signed [     HbW-1:0] hb1_hb2_sample_q14,
    output logic                       hb1_lane_clip_q14
);

  // Filter geometry
  localparam int unsigned Hb1Span = Hb1Taps - 1;
  localparam int unsigned Hb1Pairs = (Hb1Taps + 1) / 4;
  localparam int unsigned Hb1Centre = Hb1Span / 2;
  // HB1 keeps the samples of the output's parity and, for the centre tap,
  // those of the other parity
  localparam int unsigned OtherTaps = (Hb1Centre + 1) / 2;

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
  logic signed [AccW-1:0] hb1_value_d13;

  // Rotate the HB1 history, one entry per channel in each register, so that
  // a channel's entries are at the last position whenever its sample is in
  // stage 9. A frame of the output's parity shifts the same-parity registers
  // and any other frame the other-parity ones.
  always_ff @(posedge clk) begin
    for (int t = 0; t < SameTaps; t++) begin
      if (!ctrl_lane_same_q9) begin
        hb1_same_q[t][0] <= hb1_same_q[t][Channels-1];
      end else if (t == 0) begin
        hb1_same_q[t][0] <= mix_hb1_sample_q9;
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
        hb1_other_q[t][0] <= mix_hb1_sample_q9;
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
    hb1_tap_d9[0] = mix_hb1_sample_q9;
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
  assign hb1_value_d13 = hb1_acc_q13 >>> HbFracW;

  always_ff @(posedge clk) begin
    hb1_sum_a_q12 <= AccW'(hb1_prod_q11[0]) + AccW'(hb1_prod_q11[1]);
    hb1_sum_b_q12 <= AccW'(hb1_prod_q11[2]) + AccW'(signed'({hb1_centre_q11, (HbFracW - 1)'(0)}));
    hb1_acc_q13 <= hb1_sum_a_q12 + hb1_sum_b_q12;
    hb1_hb2_sample_q14 <= clip_hb(hb1_value_d13);
  end

  // Flag an HB1 output that the clip changes
  always_ff @(posedge clk) begin
    hb1_lane_clip_q14 <= hb1_value_d13 > AccW'(HbMax) || hb1_value_d13 < AccW'(HbMin);
  end

endmodule
