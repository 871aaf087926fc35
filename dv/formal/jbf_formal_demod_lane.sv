// Demodulator lane abstraction

// This module replaces rtl/jbf_demod_lane.sv in the ring proof. The write
// timing, channel and index come from jbf_demod itself, so only the baseband
// value is left to the solver.
module jbf_demod_lane
  import jbf_pkg::*;
#(
    parameter  int unsigned Channels     = LaneChannels,
    localparam int unsigned ChannelIdxW  = $clog2(Channels),
    localparam int unsigned RetimeSelW   = 2,
    localparam int unsigned StepW        = 2,
    localparam int unsigned SameTaps     = (jbf_filter_pkg::Hb1Taps - 1) / 2,
    localparam int unsigned PairsPerStep = 2,
    localparam int unsigned HbCoeffW     = jbf_filter_pkg::HbCoeffW,
    localparam int unsigned NcoW         = jbf_filter_pkg::NcoW,
    localparam int unsigned Components   = 2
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
    input  logic        [PairsPerStep-1:0]               ctrl_lane_hb2_a_valid_q,
    input  logic        [PairsPerStep-1:0]               ctrl_lane_hb2_b_valid_q,
    input  logic                                         ctrl_lane_hb2_centre_valid_q,
    input  logic        [PairsPerStep-1:0][HbCoeffW-1:0] ctrl_lane_hb2_coeff_h2,
    input  logic                                         ctrl_lane_acc_valid_h4,
    input  logic                                         ctrl_lane_acc_first_h4,
    input  logic                                         ctrl_lane_last_h5,
    output logic signed [         IqW-1:0]               lane_echo_i_q,
    output logic signed [         IqW-1:0]               lane_echo_q_q,
    output logic                                         lane_demod_trim_clip_q5,
    output logic        [  Components-1:0]               lane_demod_hb1_clip_q14,
    output logic        [  Components-1:0]               lane_demod_hb2_clip_h6
);

  (* anyseq *)logic signed [IqW-1:0] free_i;
  (* anyseq *)logic signed [IqW-1:0] free_q;

  // Register the free value so that every reader sees the same one
  always_ff @(posedge clk) begin
    lane_echo_i_q <= free_i;
    lane_echo_q_q <= free_q;
  end

  // Leave out the clamps, which the proofs do not read
  assign lane_demod_trim_clip_q5 = 1'b0;
  assign lane_demod_hb1_clip_q14 = '0;
  assign lane_demod_hb2_clip_h6  = '0;

endmodule
