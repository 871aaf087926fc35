// Sample path testbench top

module tb_path
  import jbf_pkg::*;
#(
    parameter  int unsigned Lanes    = 2,
    parameter  int unsigned Channels = 2,
    // Longer than the fastest re-acquisition, so pairs of two cadences meet
    parameter  int unsigned PairLatency = 9,
    localparam int unsigned ColorW   = 2,
    localparam int unsigned Banks    = TapCount,
    localparam int unsigned Groups   = Channels
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [     Lanes-1:0]                  afe_frame_clk,
    input  logic [     Lanes-1:0]                  afe_rst_n,
    input  logic [     Lanes-1:0]                  afe_frame_valid,
    input  logic [     Lanes-1:0][FrameIndexW-1:0] afe_frame_index,
    input  logic [     Lanes-1:0][     ColorW-1:0] frame_color,
    input  logic [     Lanes-1:0][    SampleW-1:0] frame_fill,
    input  logic [     Lanes-1:0]                  lane_enable,
    input  logic                                   reacquire,
    input  logic [RingIndexW-1:0]                  read_lag,
    input  logic [RingIndexW-1:0]                  track_index,
    input  logic                                   track_channel,
    output logic                                   run,
    output logic [    RoundW-1:0]                  round,
    output logic [  NumLanes-1:0]                  lane_up,
    output logic [          31:0]                  events_seen,
    output logic [          31:0]                  missing_seen,
    output logic [  NumLanes-1:0]                  silent_seen,
    output logic [          31:0]                  shown_checks,
    output logic [          31:0]                  read_checks,
    output logic [          31:0]                  land_checks,
    output logic [          31:0]                  colored_shown,
    output logic [          31:0]                  unheld_checks,
    output logic [          31:0]                  lapped_checks,
    output logic [          31:0]                  wrapped_checks
);

  localparam int unsigned ColorLsb = 12;

  logic           [   Lanes-1:0][Channels-1:0][SampleW-1:0] afe_frame_data;
  cfg_t                                                     cfg;
  ctrl_t                                                    ctrl;
  sched_t                                                   afe_all_sched_q;
  afe_sample_t    [   Lanes-1:0]                            afe_demod_sample_q;
  afe_event_t                                               afe_all_event_q;
  logic           [NumLanes-1:0]                            afe_regs_lane_up_q;
  echo_write_t    [   Lanes-1:0]                            demod_echo_write_q;
  // Outputs that the path test does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  PhaseW-1:0]                            demod_delay_nco_phase_q;
  weighted_pair_t [   Lanes-1:0]                            apod_echo_pair_q;
  window_pair_t   [   Lanes-1:0]                            echo_sum_pair_q;
  logic           [NumLanes-1:0]                            echo_all_oow_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry the color and the index in sample 0
  always_comb begin
    afe_frame_data = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      afe_frame_data[lane][0][ColorLsb+:ColorW] = frame_color[lane];
      afe_frame_data[lane][0][FrameIndexW-1:0]  = afe_frame_index[lane];
      afe_frame_data[lane][1]                   = frame_fill[lane];
    end
  end

  // Run the demodulator at unity gain with the mean removal off
  // The configuration is wider than the replication limit, which is harmless here
  /* verilator lint_off WIDTHCONCAT */
  always_comb begin
    cfg = '0;
    cfg.nco_step = 16'd4096;
    for (int slot = 0; slot < NumElements; slot++) begin
      cfg.gain_trim[slot] = GainW'(1024);
    end
    ctrl = '0;
    ctrl.lane_enable[Lanes-1:0] = lane_enable;
    ctrl.reacquire_pulse = reacquire;
  end
  /* verilator lint_on WIDTHCONCAT */

  jbf_afe #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_afe (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_frame_clk     (afe_frame_clk),
      .afe_rst_n         (afe_rst_n),
      .afe_frame_valid   (afe_frame_valid),
      .afe_frame_data    (afe_frame_data),
      .afe_frame_index   (afe_frame_index),
      .regs_afe_cfg_q    (afe_cfg(cfg)),
      .regs_all_ctrl_q   (ctrl),
      .seq_afe_idle_q    (1'b1),
      .afe_all_sched_q   (afe_all_sched_q),
      .afe_demod_sample_q(afe_demod_sample_q),
      .afe_all_event_q   (afe_all_event_q),
      .afe_regs_lane_up_q(afe_regs_lane_up_q)
  );

  jbf_demod #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_demod (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_demod_cfg_q       (demod_cfg(cfg)),
      .afe_all_sched_q        (afe_all_sched_q),
      .afe_demod_sample_q     (afe_demod_sample_q),
      .seq_all_fire_q         (1'b0),
      .demod_echo_write_q     (demod_echo_write_q),
      .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
      .demod_all_clipped_q    ()
  );

  jbf_echo #(
      .Lanes      (Lanes),
      .Channels   (Channels),
      .PairLatency(PairLatency)
  ) u_echo (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_all_sched_q   (afe_all_sched_q),
      .demod_echo_write_q(demod_echo_write_q),
      .apod_echo_pair_q  (apod_echo_pair_q),
      .echo_sum_pair_q   (echo_sum_pair_q),
      .echo_all_oow_q    (echo_all_oow_q)
  );

  // Send one weighted pair per cycle, the ring's latency behind the schedule
  sched_t sched_q[PairLatency];
  sched_t pair_sched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q <= '{default: '0};
    end else begin
      sched_q[0] <= afe_all_sched_q;
      for (int stage = 1; stage < PairLatency; stage++) begin
        sched_q[stage] <= sched_q[stage-1];
      end
    end
  end

  assign pair_sched = sched_q[PairLatency-1];

  always_comb begin
    apod_echo_pair_q = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (pair_sched.run) begin
        apod_echo_pair_q[lane].pair.kind = PairData;
        apod_echo_pair_q[lane].pair.channel = ChannelW'(pair_sched.cycle[$clog2(Channels)-1:0]);
        apod_echo_pair_q[lane].pair.window_index =
            pair_sched.round - read_lag + RingIndexW'(pair_sched.cycle[2:1]);
        apod_echo_pair_q[lane].in_aperture = 1'b1;
        apod_echo_pair_q[lane].weight = WeightW'(1);
      end
    end
  end

  // Look into the queues, the lanes and the macros for the path checker
  logic           [Lanes-1:0]                                 fifo_wr_clk_up;
  logic           [Lanes-1:0]                                 fifo_accept;
  logic           [Lanes-1:0]                                 fifo_drop;
  logic           [Lanes-1:0]                                 fifo_overflow;
  logic           [Lanes-1:0]                                 fifo_take;
  logic           [Lanes-1:0]                                 fifo_flush;
  logic           [Lanes-1:0][  ColorW-1:0]                   fifo_head_color;
  logic           [Lanes-1:0]                                 lane_off;
  logic           [Lanes-1:0][   Banks-1:0][Groups-1:0]       macro_write;
  logic           [Lanes-1:0][   Banks-1:0][Groups-1:0]       macro_both;
  logic           [Lanes-1:0][   Banks-1:0][Groups-1:0][ 7:0] macro_addr;
  logic           [Lanes-1:0][   Banks-1:0][Groups-1:0][31:0] macro_wdata;
  weighted_pair_t [Lanes-1:0]                                 read_pair;
  logic           [Lanes-1:0]                                 read_valid;
  logic           [Lanes-1:0][TapCount-1:0]                   read_held;
  iq_t            [Lanes-1:0][TapCount-1:0]                   read_taps;
  logic           [Lanes-1:0]                                 read_flag;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_peek
    assign fifo_wr_clk_up[lane] = u_afe.g_lane[lane].u_lane.u_fifo.wr_side_rst_n;
    assign fifo_accept[lane] = u_afe.g_lane[lane].u_lane.u_fifo.wr_accept;
    assign fifo_drop[lane] = u_afe.g_lane[lane].u_lane.u_fifo.wr_overflow;
    assign fifo_overflow[lane] = u_afe.g_lane[lane].u_lane.u_fifo.rd_overflow_q;
    assign fifo_take[lane] = u_afe.g_lane[lane].u_lane.u_fifo.rd_pop_accept;
    assign fifo_flush[lane] = !u_afe.g_lane[lane].u_lane.u_fifo.rd_side_rst_n;
    assign fifo_head_color[lane] = u_afe.g_lane[lane].u_lane.fifo_head.samples[0][ColorLsb+:ColorW];
    assign lane_off[lane] = u_afe.g_lane[lane].u_lane.state_q == 2'd0;
    assign read_pair[lane] = u_echo.g_lane[lane].u_lane.pair_q4;
    assign read_valid[lane] = u_echo.g_lane[lane].u_lane.read_q4;
    assign read_held[lane] = u_echo.g_lane[lane].u_lane.held_q4;
    assign read_taps[lane] = u_echo.g_lane[lane].u_lane.out_d4.taps;
    assign read_flag[lane] = u_echo.g_lane[lane].u_lane.out_d4.out_of_window;

    assign macro_both[lane] = u_echo.g_lane[lane].u_lane.macro_read &
        u_echo.g_lane[lane].u_lane.macro_write;

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar group = 0; group < Groups; group++) begin : g_group
        assign macro_write[lane][bank][group] =
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.ce &&
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.we;
        assign macro_addr[lane][bank][group] =
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.addr;
        assign macro_wdata[lane][bank][group] =
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.wdata;
      end
    end
  end

  assign run = afe_all_sched_q.run;
  assign shown_checks = u_path_checker.shown_checks;
  assign read_checks = u_path_checker.read_checks;
  assign land_checks = u_path_checker.land_checks;
  assign colored_shown = u_path_checker.colored_shown;
  assign unheld_checks = u_path_checker.unheld_checks;
  assign lapped_checks = u_path_checker.lapped_checks;
  assign wrapped_checks = u_path_checker.wrapped_checks;
  assign round = afe_all_sched_q.round;
  assign lane_up = afe_regs_lane_up_q;

  // Count lane events for the progress report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_seen <= '0;
    end else if (|{afe_all_event_q.slip, afe_all_event_q.missing, afe_all_event_q.lost,
                   afe_all_event_q.overflow}) begin
      events_seen <= events_seen + 32'd1;
    end
  end

  // Count MISSING events and note the lanes left out at acquisition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_seen <= '0;
      silent_seen  <= '0;
    end else begin
      if (|afe_all_event_q.missing) begin
        missing_seen <= missing_seen + 32'd1;
      end
      silent_seen <= silent_seen | afe_all_event_q.silent;
    end
  end

endmodule
