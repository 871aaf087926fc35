// Receive front testbench top

module tb_afe
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels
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
    output logic [   NumLanes-1:0]               tb_lane_up,

    // Core side of each lane's FIFO, for the checks around a front-end reset.
    // The count and the head are widened to fixed sizes for the harness.
    output logic [Lanes-1:0]                     tb_fifo_up,
    output logic [Lanes-1:0]                     tb_fifo_valid,
    output logic [Lanes-1:0][              7:0]  tb_fifo_count,
    output logic [Lanes-1:0][            255:0]  tb_fifo_head,
    output logic [Lanes-1:0]                     tb_fifo_overflow_q
);

  cfg_t                    cfg;
  ctrl_t                   ctrl;
  sched_t                  afe_all_sched_q;
  afe_sample_t [Lanes-1:0] afe_demod_sample_q;
  afe_event_t              afe_all_event_q;
  logic                    core_rst_n;

  // Drive only the fields the receive front reads
  // The zero fill of the whole configuration is wider than Verilator's
  // replication limit, which is harmless here.
  /* verilator lint_off WIDTHCONCAT */
  always_comb begin
    cfg                  = '0;
    cfg.channel_map      = tb_channel_map;
    cfg.dead_mask        = tb_dead_mask;
    ctrl                 = '0;
    ctrl.lane_enable     = tb_lane_enable;
    ctrl.reacquire_pulse = tb_reacquire_pulse;
  end
  /* verilator lint_on WIDTHCONCAT */

  // Release the core reset two edges after the pin, as the synchronizer in
  // jbf_top does, so that the timing follows its pins. The stages start
  // released, like the pin, so that its first falling edge reaches every
  // asynchronous reset behind them.
  logic [1:0] core_rst_q = '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_rst_q <= '0;
    end else begin
      core_rst_q <= {core_rst_q[0], 1'b1};
    end
  end

  assign core_rst_n = core_rst_q[1];

  jbf_afe #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_afe (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .afe_frame_clk     (afe_frame_clk),
      .afe_rst_n         (afe_rst_n),
      .afe_frame_valid   (afe_frame_valid),
      .afe_frame_data    (afe_frame_data),
      .afe_frame_index   (afe_frame_index),
      .regs_afe_cfg_q    (afe_cfg(cfg)),
      .regs_all_ctrl_q   (ctrl),
      .seq_afe_idle_q    (seq_afe_idle_q),
      .afe_all_sched_q   (afe_all_sched_q),
      .afe_demod_sample_q(afe_demod_sample_q),
      .afe_all_event_q   (afe_all_event_q),
      .afe_regs_lane_up_q(tb_lane_up)
  );

  // Flatten the outputs for the harness
  assign tb_sched_run   = afe_all_sched_q.run;
  assign tb_sched_cycle = afe_all_sched_q.cycle;
  assign tb_sched_round = afe_all_sched_q.round;

  for (genvar lane = 0; lane < int'(Lanes); lane++) begin : g_lane
    assign tb_sample_valid[lane]   = afe_demod_sample_q[lane].valid;
    assign tb_sample_zeroed[lane]  = afe_demod_sample_q[lane].zeroed;
    assign tb_sample_channel[lane] = afe_demod_sample_q[lane].channel;
    assign tb_sample_value[lane]   = afe_demod_sample_q[lane].sample;

    // Outputs of the lane's FIFO instance (u_fifo), by hierarchical reference
    assign tb_fifo_up[lane]         = u_afe.g_lane[lane].u_lane.fifo_up;
    assign tb_fifo_valid[lane]      = u_afe.g_lane[lane].u_lane.fifo_valid;
    assign tb_fifo_count[lane]      = 8'(u_afe.g_lane[lane].u_lane.fifo_count);
    assign tb_fifo_head[lane]       = 256'(u_afe.g_lane[lane].u_lane.fifo_head);
    assign tb_fifo_overflow_q[lane] = u_afe.g_lane[lane].u_lane.fifo_overflow_q;
  end

  assign tb_event_slip     = afe_all_event_q.slip;
  assign tb_event_missing  = afe_all_event_q.missing;
  assign tb_event_lost     = afe_all_event_q.lost;
  assign tb_event_overflow = afe_all_event_q.overflow;
  assign tb_event_silent   = afe_all_event_q.silent;
  assign tb_event_mark     = afe_all_event_q.mark;
  assign tb_event_acquired = afe_all_event_q.acquired;

endmodule
