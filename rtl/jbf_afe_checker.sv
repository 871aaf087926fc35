// Receive front checker

`ifndef SYNTHESIS

module jbf_afe_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    localparam int unsigned ChannelSelW = $clog2(Channels),
    localparam int unsigned RoundLength = NumSlots * Channels
) (
    input logic                          clk,
    input logic                          rst_n,
    input sched_t                        afe_all_sched_q,
    input afe_sample_t [      Lanes-1:0] afe_demod_sample_q,
    input afe_event_t                    afe_all_event_q,
    input logic        [   NumLanes-1:0] afe_regs_lane_up_q,
    input logic                          decide_q,
    input logic                          run_q,
    input logic                          match,
    input logic                          acq_start,
    input logic                          idle_q,
    input logic        [FrameIndexW-1:0] expected_q,
    input logic        [      Lanes-1:0] lane_ctl_acq,
    input logic        [      Lanes-1:0] lane_ctl_up
);

  // In-sequence releases a lost lane drops before it rejoins
  localparam int unsigned RejoinRun = 3;
  localparam int unsigned RunW = $clog2(RejoinRun + 1);

  logic slot_start;
  logic [NumLanes-1:0] lane_events;
  logic expected_check_q;
  logic [FrameIndexW-1:0] expected_next_q;
  sched_t sched_prev_q;
  logic [Lanes-1:0] lane_up_prev_q;
  logic round_end;
  logic run_rise;
  logic [RoundCycleW-1:0] cycle_next;
  logic [RoundW-1:0] round_next;

  assign slot_start  = afe_all_sched_q.run && (afe_all_sched_q.cycle[ChannelSelW-1:0] == '0);
  assign lane_events = afe_all_event_q.slip | afe_all_event_q.missing | afe_all_event_q.lost;

  // Keep the previous outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_prev_q   <= '0;
      lane_up_prev_q <= '0;
    end else begin
      sched_prev_q   <= afe_all_sched_q;
      lane_up_prev_q <= afe_regs_lane_up_q[Lanes-1:0];
    end
  end

  assign run_rise   = afe_all_sched_q.run && !sched_prev_q.run;
  assign round_end  = sched_prev_q.cycle == RoundCycleW'(RoundLength - 1);
  assign cycle_next = round_end ? '0 : sched_prev_q.cycle + RoundCycleW'(1);
  assign round_next = round_end ? sched_prev_q.round + RoundW'(1) : sched_prev_q.round;

  // Schedule
  if (RoundLength < (1 << RoundCycleW)) begin : g_short_round
    a_cycle_in_round :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_all_sched_q.run |-> afe_all_sched_q.cycle < RoundCycleW'(RoundLength));
  end

  a_cycle_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_all_sched_q.run && sched_prev_q.run |-> afe_all_sched_q.cycle == cycle_next);

  a_round_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_all_sched_q.run && sched_prev_q.run |-> afe_all_sched_q.round == round_next);

  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_rise |-> afe_all_sched_q.cycle == '0 && afe_all_sched_q.round == '0 &&
      afe_all_event_q.acquired);

  a_acquired_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) afe_all_event_q.acquired |-> run_rise);

  // Samples follow the schedule
  for (genvar lane = 0; lane < int'(Lanes); lane++) begin : g_lane
    a_sample_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_demod_sample_q[lane].valid == afe_all_sched_q.run);

    a_sample_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_demod_sample_q[lane].valid |->
        afe_demod_sample_q[lane].channel == ChannelW'(afe_all_sched_q.cycle[ChannelSelW-1:0]));

    a_zeroed_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_demod_sample_q[lane].zeroed || !afe_demod_sample_q[lane].valid |->
        afe_demod_sample_q[lane].sample == '0);

    a_one_lane_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {afe_all_event_q.slip[lane], afe_all_event_q.missing[lane], afe_all_event_q.lost[lane]}
    ));

    a_lost_drops_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_all_event_q.lost[lane] |-> !afe_regs_lane_up_q[lane] && lane_up_prev_q[lane]);
  end

  // Lane events come with the first sample of their slot
  a_events_at_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n) (|lane_events) |-> slot_start);

  if (Lanes < NumLanes) begin : g_unused_lanes
    a_no_events_beyond_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_events | afe_all_event_q.overflow | afe_all_event_q.silent |
         afe_all_event_q.mark | afe_regs_lane_up_q) >> Lanes == '0);
  end

  // Every slip, missing and lost event marks the line, and an overflow only on a lane that was up
  a_line_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_all_event_q.mark[Lanes-1:0] == (lane_events[Lanes-1:0]
      | (afe_all_event_q.overflow[Lanes-1:0] & lane_up_prev_q)));

  // Silent lanes are found only while acquiring
  a_silent_not_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|afe_all_event_q.silent) |-> !afe_all_sched_q.run);

  // Internal cadence
  a_decide_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) decide_q |-> run_q);

  // Arm the check one decision ahead; the reset clears it even when it
  // falls between two clock edges.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_check_q <= 1'b0;
      expected_next_q  <= '0;
    end else begin
      expected_check_q <= decide_q && !acq_start;
      expected_next_q  <= expected_q + FrameIndexW'(1);
    end
  end

  a_expected_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_check_q |-> expected_q == expected_next_q);

  a_match_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) match |-> !run_q);

  // Rejoin of a lost lane. The run is counted again here from the heads that
  // the lane's FIFO showed at each release, so a lane that comes up without
  // the run fails even when its own counter agrees with it.
  for (genvar lane = 0; lane < int'(Lanes); lane++) begin : g_rejoin
    logic            head_valid;
    logic            head_pop;
    logic            head_fifo_up;
    logic            head_expected;
    logic [RunW-1:0] run_count_q;
    logic            ready_q;
    logic            lane_down_q;
    logic            rejoin;

    assign head_valid = jbf_afe.g_lane[lane].u_lane.fifo_valid;
    assign head_pop = jbf_afe.g_lane[lane].u_lane.fifo_pop;
    assign head_fifo_up = jbf_afe.g_lane[lane].u_lane.fifo_up;
    assign head_expected = head_valid && (jbf_afe.g_lane[lane].u_lane.fifo_head.index == expected_q);

    // Count releases that find the expected head, restarting on any other head or a drop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_count_q <= '0;
      end else if (lane_ctl_up[lane] || lane_ctl_acq[lane] || acq_start || !head_fifo_up) begin
        run_count_q <= '0;
      end else if (decide_q) begin
        if (!head_expected) begin
          run_count_q <= '0;
        end else if (run_count_q != RunW'(RejoinRun)) begin
          run_count_q <= run_count_q + RunW'(1);
        end
      end else if (head_pop) begin
        run_count_q <= '0;
      end
    end

    // Note a release that may bring the lane back, and whether the lane was lost
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q     <= 1'b0;
        lane_down_q <= 1'b0;
      end else begin
        ready_q <= decide_q && idle_q && head_expected && (run_count_q == RunW'(RejoinRun)) &&
            !lane_ctl_up[lane] && !lane_ctl_acq[lane] && !acq_start;
        lane_down_q <= !lane_ctl_up[lane] && !lane_ctl_acq[lane];
      end
    end

    assign rejoin = lane_ctl_up[lane] && lane_down_q;

    a_rejoin_after_run :
    assert property (@(posedge clk) disable iff (!rst_n) rejoin |-> ready_q);

    c_rejoin :
    cover property (@(posedge clk) disable iff (!rst_n) rejoin);
  end

  // Events seen
  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n) |afe_all_event_q.slip);

  c_missing :
  cover property (@(posedge clk) disable iff (!rst_n) |afe_all_event_q.missing);

  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |afe_all_event_q.lost);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) |afe_all_event_q.overflow);

  c_overflow_unmarked :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(afe_all_event_q.overflow[Lanes-1:0] & ~lane_up_prev_q));

  c_silent :
  cover property (@(posedge clk) disable iff (!rst_n) |afe_all_event_q.silent);

endmodule

bind jbf_afe jbf_afe_checker #(
    .Lanes   (Lanes),
    .Channels(Channels)
) u_checker (.*);

`endif
