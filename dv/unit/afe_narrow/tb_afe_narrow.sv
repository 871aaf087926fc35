// Receive front testbench top, two lanes of two channels

module tb_afe_narrow
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Channels = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [Lanes-1:0]                               afe_frame_clk,
    input logic [Lanes-1:0]                               afe_rst_n,
    input logic [Lanes-1:0]                               afe_frame_valid,
    input logic [Lanes-1:0][   Channels-1:0][SampleW-1:0] afe_frame_data,
    input logic [Lanes-1:0][FrameIndexW-1:0]              afe_frame_index,

    input logic [NumElements-1:0][ElementW-1:0] tb_channel_map,
    input logic [NumElements-1:0]               tb_dead_mask,
    input logic [   NumLanes-1:0]               tb_lane_enable,
    input logic                                 tb_reacquire_pulse,
    input logic                                 seq_afe_idle_q,

    output logic                                 tb_sched_run,
    output logic [RoundCycleW-1:0]               tb_sched_cycle,
    output logic [     RoundW-1:0]               tb_sched_round,
    output logic [      Lanes-1:0]               tb_sample_valid,
    output logic [      Lanes-1:0]               tb_sample_zeroed,
    output logic [      Lanes-1:0][ChannelW-1:0] tb_sample_channel,
    output logic [      Lanes-1:0][ SampleW-1:0] tb_sample_value,
    output logic [   NumLanes-1:0]               tb_event_slip,
    output logic [   NumLanes-1:0]               tb_event_missing,
    output logic [   NumLanes-1:0]               tb_event_lost,
    output logic [   NumLanes-1:0]               tb_event_overflow,
    output logic [   NumLanes-1:0]               tb_event_silent,
    output logic [   NumLanes-1:0]               tb_event_mark,
    output logic                                 tb_event_acquired,
    output logic [   NumLanes-1:0]               tb_lane_up
);

  tb_afe #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_tb_afe (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_frame_clk     (afe_frame_clk),
      .afe_rst_n         (afe_rst_n),
      .afe_frame_valid   (afe_frame_valid),
      .afe_frame_data    (afe_frame_data),
      .afe_frame_index   (afe_frame_index),
      .tb_channel_map    (tb_channel_map),
      .tb_dead_mask      (tb_dead_mask),
      .tb_lane_enable    (tb_lane_enable),
      .tb_reacquire_pulse(tb_reacquire_pulse),
      .seq_afe_idle_q    (seq_afe_idle_q),
      .tb_sched_run      (tb_sched_run),
      .tb_sched_cycle    (tb_sched_cycle),
      .tb_sched_round    (tb_sched_round),
      .tb_sample_valid   (tb_sample_valid),
      .tb_sample_zeroed  (tb_sample_zeroed),
      .tb_sample_channel (tb_sample_channel),
      .tb_sample_value   (tb_sample_value),
      .tb_event_slip     (tb_event_slip),
      .tb_event_missing  (tb_event_missing),
      .tb_event_lost     (tb_event_lost),
      .tb_event_overflow (tb_event_overflow),
      .tb_event_silent   (tb_event_silent),
      .tb_event_mark     (tb_event_mark),
      .tb_event_acquired (tb_event_acquired),
      .tb_lane_up        (tb_lane_up),
      .tb_fifo_up        (),
      .tb_fifo_valid     (),
      .tb_fifo_count     (),
      .tb_fifo_head      (),
      .tb_fifo_overflow_q()
  );

endmodule
