// Demodulator DC removal and gain trim

module jbf_demod_trim
  import jbf_pkg::*;
  import jbf_demod_pkg::*;
#(
    parameter  int unsigned Channels    = LaneChannels,
    localparam int unsigned ChannelIdxW = $clog2(Channels)
) (
    input  logic                                      clk,
    input  logic                                      afe_lane_valid,
    input  logic signed [     SampleW-1:0]            afe_lane_sample,
    input  logic        [LaneChannels-1:0][GainW-1:0] regs_lane_gain_trim,
    input  logic        [             3:0]            regs_lane_dc_shift,
    input  logic        [ ChannelIdxW-1:0]            ctrl_lane_channel_q2,
    input  logic                                      ctrl_lane_first_q1,
    output logic signed [       TrimW-1:0]            trim_mix_sample_q7,
    output logic                                      trim_lane_clip_q5
);

  // Widths
  localparam int unsigned MeanFracW = 16;
  localparam int unsigned MeanW = SampleW + MeanFracW;
  localparam int unsigned ErrorW = MeanW + 1;
  localparam int unsigned DcShift = MeanFracW - DcFracW;
  localparam int unsigned MeanRoundW = MeanW - DcShift;
  localparam int unsigned DcW = TrimW;
  localparam int unsigned ProductW = DcW + GainW + 1;
  localparam int unsigned GainFracW = 10;
  // Products keep only the bits from the rounding position up
  localparam int unsigned TrimHighW = ProductW - GainFracW + 1;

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
    trim_mix_sample_q7 <= trim_q6;
  end

  // Flag a trimmed value that the clip changes
  always_ff @(posedge clk) begin
    trim_lane_clip_q5 <= trim_round_d4 > AccW'(TrimMax) || trim_round_d4 < AccW'(TrimMin);
  end

endmodule
