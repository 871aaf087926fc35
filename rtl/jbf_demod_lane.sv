// Demodulator lane datapath

module jbf_demod_lane
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
  import jbf_demod_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    localparam int unsigned ChannelIdxW = $clog2(Channels),
    localparam int unsigned RetimeSelW = 2,
    localparam int unsigned StepW = 2,
    localparam int unsigned SameTaps = (Hb1Taps - 1) / 2,
    localparam int unsigned PairsPerStep = 2,
    localparam int unsigned Components = 2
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
    output logic signed [         IqW-1:0]               lane_echo_q_q,
    output logic                                         lane_demod_trim_clip_q5,
    output logic        [  Components-1:0]               lane_demod_hb1_clip_q14,
    output logic        [  Components-1:0]               lane_demod_hb2_clip_h6
);

  if (!tap_coeffs_fit()) begin : g_coeff_check
    $error("A half-band tap coefficient does not fit %0d bits", TapCoeffW);
  end

  logic signed [TrimW-1:0] trim_mix_sample_q7;
  logic signed [  IqW-1:0] mac_lane_sample_q  [Components];

  jbf_demod_trim #(
      .Channels(Channels)
  ) u_trim (
      .clk                 (clk),
      .afe_lane_valid      (afe_lane_valid),
      .afe_lane_sample     (afe_lane_sample),
      .regs_lane_gain_trim (regs_lane_gain_trim),
      .regs_lane_dc_shift  (regs_lane_dc_shift),
      .ctrl_lane_channel_q2(ctrl_lane_channel_q2),
      .ctrl_lane_first_q1  (ctrl_lane_first_q1),
      .trim_mix_sample_q7  (trim_mix_sample_q7),
      .trim_lane_clip_q5   (lane_demod_trim_clip_q5)
  );

  // Filter I on the cosine and Q on the negative sine
  for (genvar comp = 0; comp < Components; comp++) begin : g_comp
    logic signed [NcoW-1:0] nco_mix_lo_q6;
    logic signed [HbW-1:0] mix_hb1_sample_q9;
    logic signed [HbW-1:0] hb1_hb2_sample_q14;
    logic [PairsPerStep-1:0][PreW-1:0] line_mac_pair_h2;
    logic signed [PreW-1:0] line_mac_centre_q;

    assign nco_mix_lo_q6 = (comp == 0) ? nco_lane_cos_q6 : nco_lane_nsin_q6;

    jbf_demod_mix u_mix (
        .clk               (clk),
        .trim_mix_sample_q7(trim_mix_sample_q7),
        .nco_mix_lo_q6     (nco_mix_lo_q6),
        .mix_hb1_sample_q9 (mix_hb1_sample_q9)
    );

    jbf_demod_hb1 #(
        .Channels(Channels)
    ) u_hb1 (
        .clk                      (clk),
        .mix_hb1_sample_q9        (mix_hb1_sample_q9),
        .ctrl_lane_same_q9        (ctrl_lane_same_q9),
        .ctrl_lane_other_q9       (ctrl_lane_other_q9),
        .ctrl_lane_same_valid_q9  (ctrl_lane_same_valid_q9),
        .ctrl_lane_centre_valid_q9(ctrl_lane_centre_valid_q9),
        .hb1_hb2_sample_q14       (hb1_hb2_sample_q14),
        .hb1_lane_clip_q14        (lane_demod_hb1_clip_q14[comp])
    );

    jbf_demod_hb2_line #(
        .Channels(Channels)
    ) u_hb2_line (
        .clk                         (clk),
        .hb1_hb2_sample_q14          (hb1_hb2_sample_q14),
        .ctrl_lane_b_push_q14        (ctrl_lane_b_push_q14),
        .ctrl_lane_a_push_q          (ctrl_lane_a_push_q),
        .ctrl_lane_a_select_q        (ctrl_lane_a_select_q),
        .ctrl_lane_step_q            (ctrl_lane_step_q),
        .ctrl_lane_hb2_a_valid_q     (ctrl_lane_hb2_a_valid_q),
        .ctrl_lane_hb2_b_valid_q     (ctrl_lane_hb2_b_valid_q),
        .ctrl_lane_hb2_centre_valid_q(ctrl_lane_hb2_centre_valid_q),
        .line_mac_pair_h2            (line_mac_pair_h2),
        .line_mac_centre_q           (line_mac_centre_q)
    );

    jbf_demod_hb2_mac u_hb2_mac (
        .clk                   (clk),
        .line_mac_pair_h2      (line_mac_pair_h2),
        .line_mac_centre_q     (line_mac_centre_q),
        .ctrl_lane_hb2_coeff_h2(ctrl_lane_hb2_coeff_h2),
        .ctrl_lane_acc_valid_h4(ctrl_lane_acc_valid_h4),
        .ctrl_lane_acc_first_h4(ctrl_lane_acc_first_h4),
        .ctrl_lane_last_h5     (ctrl_lane_last_h5),
        .mac_lane_sample_q     (mac_lane_sample_q[comp]),
        .mac_lane_clip_q       (lane_demod_hb2_clip_h6[comp])
    );
  end

  assign lane_echo_i_q = mac_lane_sample_q[0];
  assign lane_echo_q_q = mac_lane_sample_q[1];

endmodule
