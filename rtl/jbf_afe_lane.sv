// Receive front lane

module jbf_afe_lane
  import jbf_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    localparam int unsigned ChannelSelW = $clog2(Channels),
    // A slot shorter than 16 cycles leaves too little of the FIFO for skew
    // once the clock crossing is paid, so such builds get twice the depth.
    localparam int unsigned FifoFrames = (Channels < LaneChannels) ? 2 * AfeFifoFrames : AfeFifoFrames,
    localparam int unsigned CountW = $clog2(FifoFrames) + 1
) (
    input logic clk,
    input logic rst_n,

    // Front end, own frame clock
    input logic                                afe_frame_clk,
    input logic                                afe_rst_n,
    input logic                                afe_frame_valid,
    input logic [   Channels-1:0][SampleW-1:0] afe_frame_data,
    input logic [FrameIndexW-1:0]              afe_frame_index,

    // Alignment control
    input logic                   ctl_lane_acq_start,
    input logic                   ctl_lane_enable,
    input logic                   ctl_lane_wait,
    input logic                   ctl_lane_timeout,
    input logic                   ctl_lane_search_timeout,
    input logic                   ctl_lane_rewait,
    input logic                   ctl_lane_restart_drop,
    input logic                   ctl_lane_search,
    input logic                   ctl_lane_expected_valid,
    input logic [FrameIndexW-1:0] ctl_lane_target_q,
    input logic                   ctl_lane_target_valid_q,
    input logic [FrameIndexW-1:0] ctl_lane_expected_q,
    input logic                   ctl_lane_decide_q,
    input logic                   ctl_lane_idle_q,
    input logic [ChannelSelW-1:0] ctl_lane_channel_q,
    input logic                   ctl_lane_sample_valid_q,

    // Element of each channel, and the dead-element mask
    input logic [   Channels-1:0][ElementW-1:0] regs_lane_map_q,
    input logic [NumElements-1:0]               regs_lane_dead_mask_q,

    output logic                   lane_ctl_acq,
    output logic                   lane_ctl_up,
    output logic                   lane_ctl_presented,
    output logic                   lane_ctl_settled,
    output logic                   lane_ctl_ahead_q,
    output logic                   lane_ctl_at_target_q,
    output logic [FrameIndexW-1:0] lane_ctl_head_q,
    output logic                   lane_ctl_slip_q,
    output logic                   lane_ctl_missing_q,
    output logic                   lane_ctl_lost_q,
    output logic                   lane_ctl_overflow_q,
    output logic                   lane_ctl_silent_q,

    output afe_sample_t afe_demod_sample_q
);

  // Frames a lane keeps while the other lanes are awaited
  localparam int unsigned AcqKeep = 1;
  // Index window of the steady-state decisions, a power of two
  localparam int unsigned Window = 8;
  localparam int unsigned WindowW = $clog2(Window);
  // In-sequence heads a lost lane drops before the one it rejoins with
  localparam int unsigned RejoinRun = 3;
  localparam int unsigned RunW = $clog2(RejoinRun + 1);

  typedef struct packed {
    logic [FrameIndexW-1:0]           index;
    logic [Channels-1:0][SampleW-1:0] samples;
  } frame_t;

  typedef enum logic [1:0] {
    LaneOff  = 2'd0,
    LaneAcq  = 2'd1,
    LaneUp   = 2'd2,
    LaneLost = 2'd3
  } lane_state_e;

  frame_t                                     fifo_head;
  logic                                       fifo_up;
  logic                                       fifo_valid;
  logic        [     CountW-1:0]              fifo_count;
  logic                                       fifo_overflow_q;
  logic                                       fifo_pop;

  lane_state_e                                state_q;
  lane_state_e                                state_next;
  logic                                       seen_q;
  logic                                       settled_q;
  logic                                       slip_pending_q;
  logic                                       slip_pending_next;
  logic        [       RunW-1:0]              run_q;
  logic        [       RunW-1:0]              run_next;
  logic                                       run_done;
  logic                                       release_frame;
  logic                                       slip_now;
  logic                                       missing_now;
  logic                                       lost_now;
  logic                                       silent_now;

  logic        [FrameIndexW-1:0]              expected_diff;
  logic                                       expected_behind;
  logic                                       expected_match;
  logic                                       expected_forward;
  logic        [FrameIndexW-1:0]              target_diff;
  logic                                       target_behind;
  logic                                       target_ahead;
  logic                                       target_near;

  logic        [   Channels-1:0][SampleW-1:0] frame_samples_q;
  logic                                       frame_zero_q;

  logic                                       stage1_valid_q;
  logic                                       stage1_zero_q;
  logic        [ChannelSelW-1:0]              stage1_channel_q;
  logic        [   ElementW-1:0]              stage1_element_q;
  logic        [    SampleW-1:0]              stage1_sample_q;
  logic                                       stage1_dead;

  // Frame FIFO
  jbf_afifo #(
      .Width($bits(frame_t)),
      .Depth(FifoFrames)
  ) u_fifo (
      .wr_clk       (afe_frame_clk),
      .wr_rst_n     (afe_rst_n),
      .wr_valid     (afe_frame_valid),
      .wr_data      ({afe_frame_index, afe_frame_data}),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_pop       (fifo_pop),
      .rd_up        (fifo_up),
      .rd_valid     (fifo_valid),
      .rd_data      (fifo_head),
      .rd_count     (fifo_count),
      .rd_overflow_q(fifo_overflow_q)
  );

  // Compare the head with the expected index and the acquisition target
  assign expected_diff = fifo_head.index - ctl_lane_expected_q;
  assign expected_behind = &expected_diff[FrameIndexW-1:WindowW];
  assign expected_match = expected_diff == '0;
  assign expected_forward = expected_diff <= FrameIndexW'(Window);

  assign target_diff = fifo_head.index - ctl_lane_target_q;
  assign target_behind = target_diff[FrameIndexW-1];
  assign target_ahead = !target_diff[FrameIndexW-1] && (target_diff != '0);
  // Only a head within the index window may move the target
  assign target_near = target_ahead && (target_diff <= FrameIndexW'(Window));

  assign lane_ctl_acq = state_q == LaneAcq;
  assign lane_ctl_up = state_q == LaneUp;
  assign lane_ctl_presented = seen_q || fifo_valid;
  assign lane_ctl_settled = settled_q || (fifo_count <= CountW'(AcqKeep));

  // Leave out a lane that presents nothing, or whose head does not reach the
  // target while another lane's does, unless the acquisition restarts
  assign silent_now = lane_ctl_acq && !ctl_lane_acq_start &&
      ((ctl_lane_timeout && !lane_ctl_presented) ||
       (ctl_lane_search_timeout && !lane_ctl_at_target_q));

  assign run_done = run_q == RunW'(RejoinRun);

  // Decide drops, releases and lane events
  always_comb begin
    state_next        = state_q;
    slip_pending_next = slip_pending_q;
    run_next          = '0;
    fifo_pop          = 1'b0;
    release_frame     = 1'b0;
    slip_now          = 1'b0;
    missing_now       = 1'b0;
    lost_now          = 1'b0;

    if (ctl_lane_acq_start) begin
      state_next        = ctl_lane_enable ? LaneAcq : LaneOff;
      slip_pending_next = 1'b0;
      // A restart that the lanes caused keeps the drops of the cycle
      if (ctl_lane_restart_drop) begin
        fifo_pop = fifo_valid && ((state_q == LaneOff) ||
            (state_q == LaneLost && !(ctl_lane_expected_valid && expected_forward)));
      end
    end else begin
      unique case (state_q)
        LaneOff: begin
          fifo_pop = fifo_valid;
        end

        LaneAcq: begin
          if (silent_now) begin
            state_next = LaneLost;
          end
          if (ctl_lane_wait) begin
            fifo_pop = fifo_valid && (fifo_count > CountW'(AcqKeep));
          end else if (ctl_lane_search) begin
            fifo_pop = fifo_valid && ctl_lane_target_valid_q && target_behind;
          end else if (ctl_lane_expected_valid) begin
            state_next = LaneUp;
          end
        end

        LaneUp: begin
          if (ctl_lane_decide_q) begin
            slip_pending_next = 1'b0;
            if (!fifo_up) begin
              lost_now   = 1'b1;
              state_next = LaneLost;
            end else if (fifo_valid && !expected_behind && !expected_forward) begin
              lost_now   = 1'b1;
              fifo_pop   = 1'b1;
              state_next = LaneLost;
            end else if (fifo_valid && expected_match) begin
              release_frame = 1'b1;
              fifo_pop      = 1'b1;
              slip_now      = slip_pending_q;
            end else if (fifo_valid && expected_behind) begin
              slip_now = 1'b1;
              fifo_pop = 1'b1;
            end else begin
              slip_now    = slip_pending_q;
              missing_now = !slip_pending_q;
            end
          end else if (fifo_valid && expected_behind) begin
            fifo_pop          = 1'b1;
            slip_pending_next = 1'b1;
          end
        end

        LaneLost: begin
          // Rejoin only after a run of expected frames, one per release. A
          // head that is ahead is kept until the cadence reaches it, which
          // avoids a MISSING event for every frame of slack.
          if (ctl_lane_decide_q && fifo_valid && expected_match) begin
            fifo_pop = 1'b1;
            if (run_done && ctl_lane_idle_q) begin
              state_next    = LaneUp;
              release_frame = 1'b1;
            end else begin
              run_next = run_done ? run_q : run_q + RunW'(1);
            end
          end else begin
            fifo_pop = fifo_valid && !(ctl_lane_expected_valid && expected_forward);
            // Hold the run between releases unless a head is dropped
            if (!ctl_lane_decide_q && !fifo_pop && fifo_up) begin
              run_next = run_q;
            end
          end
        end

        default: begin
          state_next = LaneOff;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= LaneOff;
      slip_pending_q <= 1'b0;
      run_q          <= '0;
    end else begin
      state_q        <= state_next;
      slip_pending_q <= slip_pending_next;
      run_q          <= run_next;
    end
  end

  // Note whether the lane presented a frame during this acquisition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (ctl_lane_acq_start || !fifo_up) begin
      seen_q <= 1'b0;
    end else if (lane_ctl_acq && fifo_valid) begin
      seen_q <= 1'b1;
    end
  end

  // Remember that the lane got down to its newest frame. The flag is kept
  // because with a two-cycle slot a new frame can arrive in every cycle in
  // which another lane gets down to one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else if (ctl_lane_acq_start || ctl_lane_rewait || !fifo_up) begin
      settled_q <= 1'b0;
    end else if (lane_ctl_acq && ctl_lane_wait && (fifo_count <= CountW'(AcqKeep))) begin
      settled_q <= 1'b1;
    end
  end

  // Report the head to the target search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ctl_ahead_q     <= 1'b0;
      lane_ctl_at_target_q <= 1'b0;
      lane_ctl_head_q      <= '0;
    end else begin
      lane_ctl_ahead_q     <= fifo_valid && (!ctl_lane_target_valid_q || target_near);
      lane_ctl_at_target_q <= fifo_valid && ctl_lane_target_valid_q && (target_diff == '0);
      lane_ctl_head_q      <= fifo_head.index;
    end
  end

  // Register lane events, silent on a disabled lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ctl_slip_q     <= 1'b0;
      lane_ctl_missing_q  <= 1'b0;
      lane_ctl_lost_q     <= 1'b0;
      lane_ctl_overflow_q <= 1'b0;
      lane_ctl_silent_q   <= 1'b0;
    end else begin
      lane_ctl_slip_q     <= slip_now;
      lane_ctl_missing_q  <= missing_now;
      lane_ctl_lost_q     <= lost_now;
      lane_ctl_overflow_q <= fifo_overflow_q && (state_q != LaneOff);
      lane_ctl_silent_q   <= silent_now;
    end
  end

  // Hold the released frame for its slot
  always_ff @(posedge clk) begin
    if (release_frame) begin
      frame_samples_q <= fifo_head.samples;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_zero_q <= 1'b1;
    end else if (ctl_lane_decide_q) begin
      frame_zero_q <= !release_frame;
    end
  end

  // Select the channel and look up its element
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage1_zero_q  <= 1'b1;
    end else begin
      stage1_valid_q <= ctl_lane_sample_valid_q;
      stage1_zero_q  <= frame_zero_q;
    end
  end

  always_ff @(posedge clk) begin
    stage1_channel_q <= ctl_lane_channel_q;
    stage1_element_q <= regs_lane_map_q[ctl_lane_channel_q];
    stage1_sample_q  <= frame_samples_q[ctl_lane_channel_q];
  end

  // Zero dead elements, zero frames and lanes that are down
  assign stage1_dead = regs_lane_dead_mask_q[stage1_element_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afe_demod_sample_q <= '0;
    end else begin
      afe_demod_sample_q.valid <= stage1_valid_q;
      afe_demod_sample_q.zeroed <= stage1_valid_q && (stage1_zero_q || stage1_dead);
      afe_demod_sample_q.channel <= stage1_valid_q ? ChannelW'(stage1_channel_q) : '0;
      afe_demod_sample_q.sample  <=
          (stage1_valid_q && !stage1_zero_q && !stage1_dead) ? stage1_sample_q : '0;
    end
  end

endmodule
