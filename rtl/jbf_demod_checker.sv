// Demodulator checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_demod_checker
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned StepW = 2,
    parameter int unsigned Components = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input sched_t                       afe_all_sched_q,
    input afe_sample_t [     Lanes-1:0] afe_demod_sample_q,
    input logic                         seq_all_fire_q,
    input echo_write_t [     Lanes-1:0] demod_echo_write_q,
    input logic        [    PhaseW-1:0] demod_delay_nco_phase_q,
    input logic                         a_push_q,
    input logic                         step_valid_q,
    input logic        [     StepW-1:0] step_q,
    input logic                         demod_all_clipped_q,
    input logic                         lane_demod_trim_clip_q5[Lanes],
    input logic        [Components-1:0] lane_demod_mix_clip_q9 [Lanes],
    input logic        [Components-1:0] lane_demod_hb1_clip_q14[Lanes],
    input logic        [Components-1:0] lane_demod_hb2_clip_q  [Lanes]
);

  localparam int unsigned ChannelIdxW = $clog2(Channels);
  // Lane stages of the clamp flags, and the latest the pulse may follow one
  localparam int unsigned TrimStage = 5;
  localparam int unsigned MixStage = 9;
  localparam int unsigned Hb1Stage = 14;
  localparam int unsigned ClampBound = 48;
  localparam int unsigned SinceW = $clog2(ClampBound + 1);

  logic [Hb1Stage:1] run_q;
  logic [Hb1Stage:1] read_q;
  logic [ Lanes-1:0] clamp_event;
  logic [SinceW-1:0] since_clamp_q;

  // Shapes the datapath is built for
  initial begin
    assert (Channels >= 2 && (1 << ChannelIdxW) == Channels && Channels <= LaneChannels)
    else $error("Channels must be a power of two from 2 to %0d", LaneChannels);
    assert (Hb1Taps == 11)
    else $error("the HB1 sum tree is built for 11 taps");
    assert (Hb2Taps % 4 == 3 && (Hb2Taps + 1) / 4 == 2 * (1 << StepW))
    else $error("the HB2 MAC runs two pairs per step over four steps");
  end

  // Samples arrive in schedule order
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_sample_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_demod_sample_q[lane].valid |->
        afe_demod_sample_q[lane].channel[ChannelIdxW-1:0] ==
        afe_all_sched_q.cycle[ChannelIdxW-1:0]);

    // All lanes write together
    a_lanes_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        demod_echo_write_q[lane].valid == demod_echo_write_q[0].valid &&
        demod_echo_write_q[lane].channel == demod_echo_write_q[0].channel &&
        demod_echo_write_q[lane].index == demod_echo_write_q[0].index);
  end

  // Follow run, and the HB1 outputs of the channel's parity that HB2 reads,
  // down the lane stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= '0;
      read_q <= '0;
    end else begin
      run_q <= {run_q[Hb1Stage-1:1], afe_all_sched_q.run};
      read_q <= {
        read_q[Hb1Stage-1:1],
        afe_all_sched_q.run && afe_all_sched_q.cycle[ChannelIdxW] == afe_all_sched_q.cycle[0]
      };
    end
  end

  // Find the clamps of samples presented while run was high
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      clamp_event[lane] = (run_q[TrimStage] && lane_demod_trim_clip_q5[lane]) ||
          (run_q[MixStage] && |lane_demod_mix_clip_q9[lane]) ||
          (read_q[Hb1Stage] && |lane_demod_hb1_clip_q14[lane]) ||
          (demod_echo_write_q[lane].valid && |lane_demod_hb2_clip_q[lane]);
    end
  end

  // Count the cycles since the last clamp, saturating past the bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clamp_q <= SinceW'(ClampBound);
    end else if (|clamp_event) begin
      since_clamp_q <= '0;
    end else if (since_clamp_q != SinceW'(ClampBound)) begin
      since_clamp_q <= since_clamp_q + SinceW'(1);
    end
  end

  // Every clamp of a lane raises the pulse within the bound
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_clamp
    a_clamp_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        clamp_event[lane] |-> ##[1:ClampBound] demod_all_clipped_q);
  end

  // The pulse never comes without a clamp
  a_clamp_caused :
  assert property (@(posedge clk) disable iff (!rst_n)
      demod_all_clipped_q |-> since_clamp_q < SinceW'(ClampBound));

  // At most one write every four cycles
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      demod_echo_write_q[0].valid |=> !demod_echo_write_q[0].valid [* 3]);

  // A push never lands on a running MAC sequence
  a_push_idle_mac :
  assert property (@(posedge clk) disable iff (!rst_n) a_push_q |-> !step_valid_q || step_q == '1);

  // The captured phase changes only right after a fire
  a_phase_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      demod_delay_nco_phase_q
  ) |-> $past(
      seq_all_fire_q, 2
  ));

endmodule

bind jbf_demod jbf_demod_checker #(
    .Lanes   (Lanes),
    .Channels(Channels),
    .StepW   (StepW),
    .Components(Components)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .afe_all_sched_q        (afe_all_sched_q),
    .afe_demod_sample_q     (afe_demod_sample_q),
    .seq_all_fire_q         (seq_all_fire_q),
    .demod_echo_write_q     (demod_echo_write_q),
    .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
    .a_push_q               (a_push_q),
    .step_valid_q           (step_valid_q),
    .step_q                 (step_q),
    .demod_all_clipped_q    (demod_all_clipped_q),
    .lane_demod_trim_clip_q5(lane_demod_trim_clip_q5),
    .lane_demod_mix_clip_q9 (lane_demod_mix_clip_q9),
    .lane_demod_hb1_clip_q14(lane_demod_hb1_clip_q14),
    .lane_demod_hb2_clip_q  (lane_demod_hb2_clip_q)
);

`endif
