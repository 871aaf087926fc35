// Demodulator

module jbf_demod
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Only nco_step, dc_shift and gain_trim are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  demod_cfg_t               regs_demod_cfg_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sched_t                   afe_all_sched_q,
    // The channel and zeroed fields repeat what the schedule already says
    /* verilator lint_off UNUSEDSIGNAL */
    input  afe_sample_t [ Lanes-1:0] afe_demod_sample_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     seq_all_fire_q,
    output echo_write_t [ Lanes-1:0] demod_echo_write_q,
    output logic        [PhaseW-1:0] demod_delay_nco_phase_q,
    output logic                     demod_all_clipped_q
);

  localparam int unsigned ChannelIdxW = $clog2(Channels);
  localparam int unsigned SchedStages = 13;
  localparam int unsigned EntryStage = 13;
  localparam int unsigned RetimeDepth = 3;
  localparam int unsigned RetimeSelW = 2;
  localparam int unsigned StepW = 2;
  localparam int unsigned Steps = 4;
  localparam int unsigned MacStages = 9;
  localparam int unsigned FrameW = PhaseW - SlotW;
  localparam int unsigned PairsPerStep = 2;
  localparam int unsigned SameTaps = (Hb1Taps - 1) / 2;
  localparam int unsigned Hb1Centre = (Hb1Taps - 1) / 2;
  localparam int unsigned Hb2ATaps = (Hb2Taps + 1) / 2;
  // Rounds since the cadence started, counted up to this value
  localparam int unsigned AgeLimit = 16;
  localparam int unsigned AgeW = $clog2(AgeLimit) + 1;
  localparam int unsigned EarlyW = AgeW + SlotW;
  localparam int unsigned Components = 2;
  // Lane stage of the gain trim clamp
  localparam int unsigned TrimStage = 5;

  typedef struct packed {
    logic valid;
    logic [RetimeSelW-1:0] delay;
    logic [ChannelW-1:0] channel;
    logic [RoundW-1:0] round;
    logic [AgeW-1:0] age;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic [ChannelW-1:0] channel;
    logic [RoundW-1:0] round;
  } meta_t;

  sched_t sched_q[1:SchedStages];
  logic [AgeW-1:0] age_q[1:SchedStages];
  logic [AgeW-1:0] age_d0;
  logic first_q1;
  logic [EarlyW-1:0] frame_d8;
  logic same_q9;
  logic other_q9;
  logic [SameTaps-1:0] same_valid_q9;
  logic centre_valid_q9;
  logic [AgeW-1:0] push_age_d;
  logic [AgeW-1:0] push_age_q;
  logic [AgeW-1:0] mac_age_q;
  logic [StepW-1:0] step_next;
  logic [AgeW-1:0] step_age;
  logic [PairsPerStep-1:0] hb2_a_valid_q;
  logic [PairsPerStep-1:0] hb2_b_valid_q;
  logic hb2_centre_valid_q;
  logic [PairsPerStep-1:0][HbCoeffW-1:0] hb2_coeff_h2;
  logic [StepW-1:0] step_h2_q;
  logic [StepW-1:0] step_h3_q;
  logic [StepW-1:0] step_h4_q;
  logic step_valid_h2_q;
  logic step_valid_h3_q;
  logic step_valid_h4_q;
  logic acc_first_h4;
  logic last_h5_q;
  logic [ChannelIdxW-1:0] channel_d13;
  logic [SlotW-1:0] slot_d13;
  logic [SlotW-1:0] phase_d13;
  entry_t entry_d13;
  logic b_entry_d13;
  entry_t pend_q[0:RetimeDepth-1];
  logic b_push_q14;
  logic a_push_d;
  logic a_push_q;
  logic [RetimeSelW-1:0] a_select_d;
  logic [RetimeSelW-1:0] a_select_q;
  meta_t push_meta_d;
  meta_t push_meta_q;
  logic step_valid_q;
  logic [StepW-1:0] step_q;
  meta_t meta_q[1:MacStages];
  logic [FrameW-1:0] fire_round_q;
  logic [PhaseW-1:0] fire_step_q;
  logic [PhaseW-1:0] frame_d0;
  logic fire_pending_q;
  logic signed [NcoW-1:0] nco_lane_cos_q6;
  logic signed [NcoW-1:0] nco_lane_nsin_q6;
  logic signed [IqW-1:0] lane_echo_i_q[Lanes];
  logic signed [IqW-1:0] lane_echo_q_q[Lanes];
  logic lane_demod_trim_clip_q5[Lanes];
  logic [Components-1:0] lane_demod_hb1_clip_q14[Lanes];
  logic [Components-1:0] lane_demod_hb2_clip_h6[Lanes];
  logic hb1_read_q14;
  logic [Lanes-1:0] clipped_lane_q;

  // Carry the schedule along the lane pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q <= '{default: '0};
    end else begin
      sched_q[1] <= afe_all_sched_q;
      for (int k = 2; k <= SchedStages; k++) begin
        sched_q[k] <= sched_q[k-1];
      end
    end
  end

  // Count the rounds since run rose, up to 16, for the taps that would reach
  // before the cadence
  always_comb begin
    age_d0 = '0;
    if (afe_all_sched_q.run && sched_q[1].run) begin
      age_d0 = age_q[1];
      if (afe_all_sched_q.cycle == '0 && age_q[1] != AgeW'(AgeLimit)) begin
        age_d0 = age_q[1] + AgeW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '{default: '0};
      first_q1 <= 1'b0;
    end else begin
      age_q[1] <= age_d0;
      for (int k = 2; k <= SchedStages; k++) begin
        age_q[k] <= age_q[k-1];
      end
      first_q1 <= afe_all_sched_q.run && age_d0 == '0 &&
          afe_all_sched_q.cycle[ChannelIdxW+:SlotW] == '0;
    end
  end

  // Frame number within the cadence, saturating, for the HB1 taps
  assign frame_d8 = {age_q[8], sched_q[8].cycle[ChannelIdxW+:SlotW]};

  // Tell the lanes which HB1 history registers to shift and which taps hold
  // frames of this cadence. A frame has the output's parity when its slot and
  // its channel have the same parity.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_q9 <= 1'b0;
      other_q9 <= 1'b0;
      same_valid_q9 <= '0;
      centre_valid_q9 <= 1'b0;
    end else begin
      same_q9  <= sched_q[8].run && (sched_q[8].cycle[ChannelIdxW] == sched_q[8].cycle[0]);
      other_q9 <= sched_q[8].run && (sched_q[8].cycle[ChannelIdxW] != sched_q[8].cycle[0]);
      for (int t = 0; t < SameTaps; t++) begin
        same_valid_q9[t] <= frame_d8 >= EarlyW'(2 * t + 2);
      end
      centre_valid_q9 <= frame_d8 >= EarlyW'(Hb1Centre);
    end
  end

  // Classify the HB1 output arriving next cycle. Even-phase entries arrive at
  // cycle 17s + 4n of a round and are delayed by 3 - s, so one HB2 MAC of four
  // steps serves every channel without overlap.
  assign channel_d13 = sched_q[EntryStage].cycle[ChannelIdxW-1:0];
  assign slot_d13 = sched_q[EntryStage].cycle[ChannelIdxW+:SlotW];
  assign phase_d13 = SlotW'(channel_d13);

  always_comb begin
    entry_d13 = '0;
    entry_d13.valid = sched_q[EntryStage].run && slot_d13 == phase_d13;
    entry_d13.channel = ChannelW'(channel_d13);
    entry_d13.round = sched_q[EntryStage].round;
    entry_d13.age = age_q[EntryStage];
    if (Channels == 2) begin
      entry_d13.delay = RetimeSelW'(2) + RetimeSelW'(slot_d13);
    end else begin
      entry_d13.delay = RetimeSelW'(3) - RetimeSelW'(slot_d13);
    end
    b_entry_d13 = sched_q[EntryStage].run && slot_d13 == phase_d13 + SlotW'(2);
  end

  // Hold even-phase entries until their push slot. Mark the HB1 outputs
  // that either HB2 line takes, the only ones whose clamps count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '{default: '0};
      b_push_q14 <= 1'b0;
      hb1_read_q14 <= 1'b0;
    end else begin
      pend_q[0] <= entry_d13;
      for (int k = 1; k < RetimeDepth; k++) begin
        pend_q[k] <= pend_q[k-1];
      end
      b_push_q14   <= b_entry_d13;
      hb1_read_q14 <= entry_d13.valid || b_entry_d13;
    end
  end

  // Decide the push one cycle early so that it leaves a register
  always_comb begin
    a_push_d = 1'b0;
    a_select_d = '0;
    push_meta_d = '0;
    push_age_d = '0;
    if (entry_d13.valid && entry_d13.delay == '0) begin
      a_push_d = 1'b1;
      push_meta_d = '{valid: 1'b1, channel: entry_d13.channel, round: entry_d13.round};
      push_age_d = entry_d13.age;
    end
    for (int k = 0; k < RetimeDepth; k++) begin
      if (pend_q[k].valid && pend_q[k].delay == RetimeSelW'(k + 1)) begin
        a_push_d = 1'b1;
        a_select_d = RetimeSelW'(k + 1);
        push_meta_d = '{valid: 1'b1, channel: pend_q[k].channel, round: pend_q[k].round};
        push_age_d = pend_q[k].age;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_push_q <= 1'b0;
      a_select_q <= '0;
      push_meta_q <= '0;
      push_age_q <= '0;
    end else begin
      a_push_q <= a_push_d;
      a_select_q <= a_select_d;
      push_meta_q <= push_meta_d;
      push_age_q <= push_age_d;
    end
  end

  // Step the shared HB2 MAC four times per push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_q <= '0;
      mac_age_q <= '0;
    end else if (a_push_q) begin
      step_valid_q <= 1'b1;
      step_q <= '0;
      mac_age_q <= push_age_q;
    end else if (step_valid_q) begin
      step_valid_q <= step_q != StepW'(Steps - 1);
      step_q <= step_q + StepW'(1);
    end
  end

  // Zero the HB2 taps that reach before the cadence. Output frame 4r + q
  // reads HB1 outputs back to frame 4r + q - 60, and tap m of a pair needs
  // r >= m. The centre tap needs 4r + q >= 30.
  assign step_next = a_push_q ? '0 : step_q + StepW'(1);
  assign step_age  = a_push_q ? push_age_q : mac_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb2_a_valid_q <= '0;
      hb2_b_valid_q <= '0;
      hb2_centre_valid_q <= 1'b0;
    end else begin
      for (int p = 0; p < PairsPerStep; p++) begin
        hb2_a_valid_q[p] <= step_age >= AgeW'(PairsPerStep * step_next + p);
        hb2_b_valid_q[p] <= step_age >= AgeW'(Hb2ATaps - 1 - PairsPerStep * step_next - p);
      end
      if (a_push_d) begin
        hb2_centre_valid_q <= {push_age_d, push_meta_d.channel[SlotW-1:0]} >=
            (AgeW + SlotW)'(Hb2Taps - 1);
      end
    end
  end

  // Follow the HB2 step through the MAC stages, with the coefficients that
  // every lane multiplies by
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_h2_q <= '0;
      step_h3_q <= '0;
      step_h4_q <= '0;
      step_valid_h2_q <= 1'b0;
      step_valid_h3_q <= 1'b0;
      step_valid_h4_q <= 1'b0;
      last_h5_q <= 1'b0;
    end else begin
      step_h2_q <= step_q;
      step_h3_q <= step_h2_q;
      step_h4_q <= step_h3_q;
      step_valid_h2_q <= step_valid_q;
      step_valid_h3_q <= step_valid_h2_q;
      step_valid_h4_q <= step_valid_h3_q;
      last_h5_q <= step_valid_h4_q && step_h4_q == StepW'(Steps - 1);
    end
  end

  assign acc_first_h4 = step_h4_q == '0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PairsPerStep; p++) begin
      hb2_coeff_h2[p] <= HbCoeffW'(Hb2Coeff[2*(PairsPerStep*step_q+p)]);
    end
  end

  // Follow the pushed sample to the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '{default: '0};
    end else begin
      meta_q[1] <= a_push_q ? push_meta_q : '0;
      for (int k = 2; k <= MacStages; k++) begin
        meta_q[k] <= meta_q[k-1];
      end
    end
  end

  // Number the RF frame, four per round
  assign frame_d0 = {afe_all_sched_q.round[FrameW-1:0], afe_all_sched_q.cycle[ChannelIdxW+:SlotW]};

  jbf_demod_nco u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_demod_nco_step(regs_demod_cfg_q.nco_step),
      .ctrl_nco_frame_d0  (frame_d0),
      .nco_lane_cos_q6    (nco_lane_cos_q6),
      .nco_lane_nsin_q6   (nco_lane_nsin_q6)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    jbf_demod_lane #(
        .Channels(Channels)
    ) u_lane (
        .clk                         (clk),
        .afe_lane_valid              (afe_demod_sample_q[lane].valid),
        .afe_lane_sample             (afe_demod_sample_q[lane].sample),
        .regs_lane_gain_trim         (regs_demod_cfg_q.gain_trim[lane*LaneChannels+:LaneChannels]),
        .regs_lane_dc_shift          (regs_demod_cfg_q.dc_shift),
        .ctrl_lane_channel_q2        (sched_q[2].cycle[ChannelIdxW-1:0]),
        .ctrl_lane_first_q1          (first_q1),
        .ctrl_lane_same_q9           (same_q9),
        .ctrl_lane_other_q9          (other_q9),
        .ctrl_lane_same_valid_q9     (same_valid_q9),
        .ctrl_lane_centre_valid_q9   (centre_valid_q9),
        .nco_lane_cos_q6             (nco_lane_cos_q6),
        .nco_lane_nsin_q6            (nco_lane_nsin_q6),
        .ctrl_lane_b_push_q14        (b_push_q14),
        .ctrl_lane_a_push_q          (a_push_q),
        .ctrl_lane_a_select_q        (a_select_q),
        .ctrl_lane_step_q            (step_q),
        .ctrl_lane_hb2_a_valid_q     (hb2_a_valid_q),
        .ctrl_lane_hb2_b_valid_q     (hb2_b_valid_q),
        .ctrl_lane_hb2_centre_valid_q(hb2_centre_valid_q),
        .ctrl_lane_hb2_coeff_h2      (hb2_coeff_h2),
        .ctrl_lane_acc_valid_h4      (step_valid_h4_q),
        .ctrl_lane_acc_first_h4      (acc_first_h4),
        .ctrl_lane_last_h5           (last_h5_q),
        .lane_echo_i_q               (lane_echo_i_q[lane]),
        .lane_echo_q_q               (lane_echo_q_q[lane]),
        .lane_demod_trim_clip_q5     (lane_demod_trim_clip_q5[lane]),
        .lane_demod_hb1_clip_q14     (lane_demod_hb1_clip_q14[lane]),
        .lane_demod_hb2_clip_h6      (lane_demod_hb2_clip_h6[lane])
    );

    assign demod_echo_write_q[lane] = '{
            valid: meta_q[MacStages].valid,
            channel: meta_q[MacStages].channel,
            index: meta_q[MacStages].round,
            i: lane_echo_i_q[lane],
            q: lane_echo_q_q[lane]
        };
  end

  // Collect the clamps of each lane. A stage's flag counts only for a sample
  // presented while run was high, which also masks the unreset lane flags
  // after a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_lane_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        clipped_lane_q[lane] <= (sched_q[TrimStage].run && lane_demod_trim_clip_q5[lane]) ||
            (hb1_read_q14 && |lane_demod_hb1_clip_q14[lane]) ||
            (meta_q[MacStages].valid && |lane_demod_hb2_clip_h6[lane]);
      end
    end
  end

  // Merge the lanes into one pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demod_all_clipped_q <= 1'b0;
    end else begin
      demod_all_clipped_q <= |clipped_lane_q;
    end
  end

  // Capture the phase of the line's first frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_round_q <= '0;
      fire_step_q <= '0;
      fire_pending_q <= 1'b0;
      demod_delay_nco_phase_q <= '0;
    end else begin
      fire_pending_q <= seq_all_fire_q;
      if (seq_all_fire_q) begin
        fire_round_q <= afe_all_sched_q.round[FrameW-1:0];
        fire_step_q  <= regs_demod_cfg_q.nco_step;
      end
      if (fire_pending_q) begin
        demod_delay_nco_phase_q <= PhaseW'(fire_step_q * {fire_round_q, SlotW'(0)});
      end
    end
  end

endmodule
