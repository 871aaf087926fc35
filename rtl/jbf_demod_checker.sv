// Demodulator checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_demod_checker
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
  import jbf_demod_pkg::*;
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
    input logic                         step_valid_h2_q,
    input logic        [     StepW-1:0] step_h2_q,
    input logic                         step_valid_h3_q,
    input logic        [     StepW-1:0] step_h3_q,
    input logic                         step_valid_h4_q,
    input logic        [     StepW-1:0] step_h4_q,
    input logic signed [      NcoW-1:0] nco_lane_cos_q6,
    input logic signed [      NcoW-1:0] nco_lane_nsin_q6,
    input logic                         demod_all_clipped_q,
    input logic                         lane_demod_trim_clip_q5[Lanes],
    input logic        [Components-1:0] lane_demod_hb1_clip_q14[Lanes],
    input logic        [Components-1:0] lane_demod_hb2_clip_h6 [Lanes]
);

  localparam int unsigned ChannelIdxW = $clog2(Channels);
  localparam int unsigned PairsPerStep = 2;
  // Lane stages of the checked values, and the latest the pulse may follow a clamp
  localparam int unsigned TrimStage = 5;
  localparam int unsigned MixStage = 9;
  localparam int unsigned Hb1Stage = 14;
  localparam int unsigned ClampBound = 48;
  localparam int unsigned SinceW = $clog2(ClampBound + 1);
  // Reference arithmetic is exact in 64 bits
  localparam int unsigned WideW = 64;
  localparam int unsigned GainFracW = 10;
  localparam int unsigned MixFracW = 16;
  localparam int unsigned Hb2Shift = HbFracW + RingFracW;
  // The ring word is written three cycles after the HB2 sum is complete
  localparam int unsigned RingDelay = 3;

  typedef logic signed [WideW-1:0] wide_t;

  localparam wide_t TrimHigh = wide_t'(TrimMax);
  localparam wide_t TrimLow = wide_t'(TrimMin);
  localparam wide_t HbHigh = wide_t'(HbMax);
  localparam wide_t HbLow = wide_t'(HbMin);
  localparam wide_t RingHigh = wide_t'(IqMax);
  localparam wide_t RingLow = wide_t'(IqMin);

  logic [Hb1Stage:1] run_q;
  logic [Hb1Stage:1] read_q;
  logic [ Lanes-1:0] clamp_event;
  logic [SinceW-1:0] since_clamp_q;
  logic [ Lanes-1:0] trim_event;
  logic [ Lanes-1:0] hb1_event;
  logic [ Lanes-1:0] ring_event;

  function automatic wide_t saturate(input wide_t value, input wide_t low, input wide_t high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic logic outside(input wide_t value, input wide_t low, input wide_t high);
    return value > high || value < low;
  endfunction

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

  // Each saturating stage is judged on a value formed here from the stage's
  // own inputs. The flag must be set exactly when that value is outside the
  // stage's range, and the output must be the value saturated to the range.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_stage
    wide_t trim_value_d3;
    wide_t trim_value_q4;
    wide_t trim_value_q5;
    logic trim_over_q5;
    wide_t trim_expected_q5;
    logic [Components-1:0] hb1_over_q14;
    logic [Components-1:0] ring_over_q;

    // Form the gain trim from the DC-removed sample and the channel's trim
    assign trim_value_d3 = (wide_t'(jbf_demod.g_lane[lane].u_lane.u_trim.dc_out_q3) *
                            wide_t'({1'b0, jbf_demod.g_lane[lane].u_lane.u_trim.gain_q3}) +
                            (wide_t'(1) <<< (GainFracW - 1))) >>> GainFracW;

    always_ff @(posedge clk) begin
      trim_value_q4 <= trim_value_d3;
      trim_value_q5 <= trim_value_q4;
    end

    assign trim_over_q5 = outside(trim_value_q5, TrimLow, TrimHigh);
    assign trim_expected_q5 = saturate(trim_value_q5, TrimLow, TrimHigh);

    a_trim_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_q[TrimStage] |-> lane_demod_trim_clip_q5[lane] == trim_over_q5);

    a_trim_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_q[TrimStage] |->
        wide_t'(jbf_demod.g_lane[lane].u_lane.u_trim.trim_q5) == trim_expected_q5);

    assign trim_event[lane] = run_q[TrimStage] && trim_over_q5;

    for (genvar comp = 0; comp < Components; comp++) begin : g_comp
      logic signed [NcoW-1:0] lo_q7;
      wide_t mix_value_d7;
      wide_t mix_value_q8;
      wide_t mix_value_q9;
      logic mix_over_q9;
      wide_t hb1_value_d9;
      wide_t hb1_value_q[10:Hb1Stage];
      wide_t hb1_expected_q14;
      wide_t hb2_step_d2;
      wide_t hb2_sum_q;
      logic signed [PreW-1:0] hb2_centre_q;
      wide_t ring_value_d;
      wide_t ring_value_q[1:RingDelay];
      wide_t ring_expected;
      wide_t ring_sample;

      // Mix the trimmed sample with this component's NCO word
      always_ff @(posedge clk) begin
        lo_q7 <= (comp == 0) ? nco_lane_cos_q6 : nco_lane_nsin_q6;
      end

      assign mix_value_d7 = (wide_t'(jbf_demod.g_lane[lane].u_lane.trim_mix_sample_q7) *
                             wide_t'(lo_q7) + (wide_t'(1) <<< (MixFracW - 1))) >>> MixFracW;

      always_ff @(posedge clk) begin
        mix_value_q8 <= mix_value_d7;
        mix_value_q9 <= mix_value_q8;
      end

      // The mixer has no saturation. Its rounded product must fit the
      // half-band input, which a wider trim or NCO word would break.
      assign mix_over_q9 = outside(mix_value_q9, HbLow, HbHigh);

      a_mix_range :
      assert property (@(posedge clk) disable iff (!rst_n) run_q[MixStage] |-> !mix_over_q9);

      a_mix_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          run_q[MixStage] |->
          wide_t'(jbf_demod.g_lane[lane].u_lane.g_comp[comp].mix_hb1_sample_q9) == mix_value_q9);

      // Sum the HB1 taps with the coefficients of the specification
      always_comb begin
        hb1_value_d9 = wide_t'(1) <<< (HbFracW - 1);
        for (int j = 0; j < Hb1Taps; j++) begin
          hb1_value_d9 += wide_t'(Hb1Coeff[j]) *
              wide_t'(jbf_demod.g_lane[lane].u_lane.g_comp[comp].u_hb1.hb1_tap_d9[j]);
        end
        hb1_value_d9 = hb1_value_d9 >>> HbFracW;
      end

      always_ff @(posedge clk) begin
        hb1_value_q[10] <= hb1_value_d9;
        for (int k = 11; k <= Hb1Stage; k++) begin
          hb1_value_q[k] <= hb1_value_q[k-1];
        end
      end

      assign hb1_over_q14[comp] = outside(hb1_value_q[Hb1Stage], HbLow, HbHigh);
      assign hb1_expected_q14   = saturate(hb1_value_q[Hb1Stage], HbLow, HbHigh);

      a_hb1_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          run_q[Hb1Stage] |-> lane_demod_hb1_clip_q14[lane][comp] == hb1_over_q14[comp]);

      a_hb1_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          run_q[Hb1Stage] |->
          wide_t'(jbf_demod.g_lane[lane].u_lane.g_comp[comp].hb1_hb2_sample_q14) ==
          hb1_expected_q14);

      // Accumulate the pre-added HB2 pairs of each step with the coefficients
      // of the specification, and take the centre term of the first step
      always_comb begin
        hb2_step_d2 = '0;
        for (int p = 0; p < PairsPerStep; p++) begin
          hb2_step_d2 += wide_t'(Hb2Coeff[2*(PairsPerStep*int'(step_h2_q)+p)]) *
              wide_t'(signed'(jbf_demod.g_lane[lane].u_lane.g_comp[comp].line_mac_pair_h2[p]));
        end
      end

      always_ff @(posedge clk) begin
        if (step_valid_h2_q) begin
          hb2_sum_q <= (step_h2_q == '0 ? wide_t'(0) : hb2_sum_q) + hb2_step_d2;
        end
        if (step_valid_h4_q && step_h4_q == '0) begin
          hb2_centre_q <= jbf_demod.g_lane[lane].u_lane.g_comp[comp].line_mac_centre_q;
        end
      end

      // The centre sample carries the rounding half of the output shift
      assign ring_value_d = (hb2_sum_q + wide_t'(Hb2Coeff[(Hb2Taps-1)/2]) * wide_t'(hb2_centre_q))
          >>> Hb2Shift;

      always_ff @(posedge clk) begin
        if (step_valid_h3_q && step_h3_q == '1) begin
          ring_value_q[1] <= ring_value_d;
        end else begin
          ring_value_q[1] <= '0;
        end
        for (int k = 2; k <= RingDelay; k++) begin
          ring_value_q[k] <= ring_value_q[k-1];
        end
      end

      assign ring_sample = (comp == 0) ? wide_t'(demod_echo_write_q[lane].i) :
          wide_t'(demod_echo_write_q[lane].q);

      assign ring_over_q[comp] = outside(ring_value_q[RingDelay], RingLow, RingHigh);
      assign ring_expected = saturate(ring_value_q[RingDelay], RingLow, RingHigh);

      a_ring_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          demod_echo_write_q[lane].valid |-> lane_demod_hb2_clip_h6[lane][comp] == ring_over_q[comp]);

      a_ring_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          demod_echo_write_q[lane].valid |-> ring_sample == ring_expected);
    end

    assign hb1_event[lane]  = read_q[Hb1Stage] && |hb1_over_q14;
    assign ring_event[lane] = demod_echo_write_q[lane].valid && |ring_over_q;
  end

  // Find the clamps of samples presented while run was high, from the
  // values formed above
  assign clamp_event = trim_event | hb1_event | ring_event;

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
    .Lanes     (Lanes),
    .Channels  (Channels),
    .StepW     (StepW),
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
    .step_valid_h2_q        (step_valid_h2_q),
    .step_h2_q              (step_h2_q),
    .step_valid_h3_q        (step_valid_h3_q),
    .step_h3_q              (step_h3_q),
    .step_valid_h4_q        (step_valid_h4_q),
    .step_h4_q              (step_h4_q),
    .nco_lane_cos_q6        (nco_lane_cos_q6),
    .nco_lane_nsin_q6       (nco_lane_nsin_q6),
    .demod_all_clipped_q    (demod_all_clipped_q),
    .lane_demod_trim_clip_q5(lane_demod_trim_clip_q5),
    .lane_demod_hb1_clip_q14(lane_demod_hb1_clip_q14),
    .lane_demod_hb2_clip_h6 (lane_demod_hb2_clip_h6)
);

`endif
