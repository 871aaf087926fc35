// Echo ring proof harness

module jbf_formal_ring
  import jbf_pkg::*;
#(
    parameter  int unsigned Lanes       = 2,
    parameter  int unsigned Channels    = 2,
    // Pair stream latency of the ring under proof
    parameter  int unsigned PairLatency = 3,
    localparam int unsigned Banks       = TapCount,
    localparam int unsigned Groups      = Channels,
    localparam int unsigned AddrW       = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic       [Lanes-1:0]                  afe_frame_clk,
    input logic       [Lanes-1:0]                  afe_rst_n,
    input logic       [Lanes-1:0]                  afe_frame_valid,
    input logic       [Lanes-1:0][FrameIndexW-1:0] afe_frame_index,
    input logic       [Lanes-1:0]                  lane_enable,
    input logic                                    reacquire,
    input logic                                    seq_idle,
    input pair_kind_e [Lanes-1:0]                  pair_kind,
    input logic       [Lanes-1:0][ RingIndexW-1:0] pair_window_index,
    input logic       [Lanes-1:0][   TapCount-1:0] pair_before_start,
    input logic       [Lanes-1:0]                  pair_weighted
);

  localparam int unsigned HalfSlot = Channels / 2;
  localparam int unsigned SlotCycles = Channels;
  // A write of channel c leaves 4c + 25 cycles after its round starts, which
  // is c + 25 cycles after its last sample (cycle 3c of the round)
  localparam int unsigned LastCycle1 = 3;
  localparam int unsigned WriteDelay0 = 25;
  localparam int unsigned WriteDelay1 = 26;
  // Cycles from arrival at the ring to the macro write, at most
  localparam int unsigned LandLimit = HalfSlot + SlotCycles + 1;

  logic           [   Lanes-1:0][Channels-1:0][SampleW-1:0] afe_frame_data;
  cfg_t                                                     cfg;
  ctrl_t                                                    ctrl;
  sched_t                                                   afe_all_sched_q;
  afe_sample_t    [   Lanes-1:0]                            afe_demod_sample_q;
  afe_event_t                                               afe_all_event_q;
  logic           [NumLanes-1:0]                            afe_regs_lane_up_q;
  echo_write_t    [   Lanes-1:0]                            demod_echo_write_q;
  logic           [  PhaseW-1:0]                            demod_delay_nco_phase_q;
  weighted_pair_t [   Lanes-1:0]                            apod_echo_pair_q;
  window_pair_t   [   Lanes-1:0]                            echo_sum_pair_q;
  logic           [NumLanes-1:0]                            echo_all_oow_q;

  always_comb begin
    afe_frame_data = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      afe_frame_data[lane][0][FrameIndexW-1:0] = afe_frame_index[lane];
    end
    cfg = '0;
    ctrl = '0;
    ctrl.lane_enable[Lanes-1:0] = lane_enable;
    ctrl.reacquire_pulse = reacquire;
  end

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
      .regs_all_cfg_q    (cfg),
      .regs_all_ctrl_q   (ctrl),
      .seq_afe_idle_q    (seq_idle),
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
      .regs_all_cfg_q         (cfg),
      .afe_all_sched_q        (afe_all_sched_q),
      .afe_demod_sample_q     (afe_demod_sample_q),
      .seq_all_fire_q         (1'b0),
      .demod_echo_write_q     (demod_echo_write_q),
      .demod_delay_nco_phase_q(demod_delay_nco_phase_q)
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

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Pick the tracked lane, channel and index once
  logic                  track_lane_q;
  logic                  track_channel_q;
  logic [RingIndexW-1:0] track_index_q;

  always_ff @(posedge clk) begin
    track_lane_q    <= track_lane_q;
    track_channel_q <= track_channel_q;
    track_index_q   <= track_index_q;
  end

  // Send pairs in channel order at the ring's latency from the schedule
  logic [PairLatency:1] pair_run_q;
  logic [PairLatency:1] pair_channel_q;
  logic                 pair_run;
  logic                 pair_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_run_q     <= '0;
      pair_channel_q <= '0;
    end else begin
      pair_run_q[1]     <= afe_all_sched_q.run;
      pair_channel_q[1] <= afe_all_sched_q.cycle[0];
      for (int k = 2; k <= PairLatency; k++) begin
        pair_run_q[k]     <= pair_run_q[k-1];
        pair_channel_q[k] <= pair_channel_q[k-1];
      end
    end
  end

  assign pair_run = pair_run_q[PairLatency];
  assign pair_channel = pair_channel_q[PairLatency];

  always_comb begin
    apod_echo_pair_q = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (pair_run) begin
        apod_echo_pair_q[lane].pair.kind = pair_kind[lane];
        apod_echo_pair_q[lane].pair.channel = ChannelW'(pair_channel);
        apod_echo_pair_q[lane].pair.window_index = pair_window_index[lane];
        apod_echo_pair_q[lane].pair.tap_before_start = pair_before_start[lane];
        apod_echo_pair_q[lane].in_aperture = pair_weighted[lane];
        apod_echo_pair_q[lane].weight = WeightW'(pair_weighted[lane]);
      end
    end
  end

  // Follow the last sample of each channel to the write it completes
  logic [WriteDelay1:1]                 last0_q;
  logic [WriteDelay1:1]                 last1_q;
  logic [WriteDelay1:1][RingIndexW-1:0] last_round_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last0_q      <= '0;
      last1_q      <= '0;
      last_round_q <= '0;
    end else begin
      last0_q <= {last0_q[WriteDelay1-1:1], afe_all_sched_q.run && afe_all_sched_q.cycle == '0};
      last1_q <= {
        last1_q[WriteDelay1-1:1],
        afe_all_sched_q.run && afe_all_sched_q.cycle == RoundCycleW'(LastCycle1)
      };
      last_round_q <= {last_round_q[WriteDelay1-1:1], afe_all_sched_q.round};
    end
  end

  echo_write_t write;

  assign write = demod_echo_write_q[track_lane_q];

  // Write one sample per channel for every round whose frame was presented
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_write_when_due : assert (write.valid == (last0_q[WriteDelay0] || last1_q[WriteDelay1]));
      if (last0_q[WriteDelay0]) begin
        a_write_first_channel :
        assert (write.channel == '0 && write.index == last_round_q[WriteDelay0]);
      end
      if (last1_q[WriteDelay1]) begin
        a_write_second_channel :
        assert (write.channel == ChannelW'(1) && write.index == last_round_q[WriteDelay1]);
      end
    end
  end

  // Look at the macro pins of the tracked lane
  logic [Banks-1:0][Groups-1:0]            macro_write;
  logic [Banks-1:0][Groups-1:0][AddrW-1:0] macro_addr;
  logic [Banks-1:0][Groups-1:0][     31:0] macro_wdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [Lanes-1:0]            lane_write;
      logic [Lanes-1:0][AddrW-1:0] lane_addr;
      logic [Lanes-1:0][     31:0] lane_wdata;
      logic [Lanes-1:0][AddrW-1:0] lane_track_addr;

      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_write[lane] = u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.ce &&
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.we;
        assign lane_addr[lane] = u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.addr;
        assign lane_wdata[lane] = u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.wdata;
        assign lane_track_addr[lane] =
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.track_addr_q;

        // Make every macro keep the word of the tracked sample's address
        always_comb begin
          assume (lane_track_addr[lane] == AddrW'(track_index_q[RingIndexW-1:2]));
        end
      end

      assign macro_write[bank][group] = lane_write[track_lane_q];
      assign macro_addr[bank][group]  = lane_addr[track_lane_q];
      assign macro_wdata[bank][group] = lane_wdata[track_lane_q];
    end
  end

  // Never read and write one macro in the same cycle
  logic [Lanes-1:0][Banks-1:0][Groups-1:0] lane_macro_read;
  logic [Lanes-1:0][Banks-1:0][Groups-1:0] lane_macro_write;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_exclusive
    assign lane_macro_read[lane]  = u_echo.g_lane[lane].u_lane.macro_read;
    assign lane_macro_write[lane] = u_echo.g_lane[lane].u_lane.macro_write;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_macro_exclusive :
      assert ((lane_macro_read[track_lane_q] & lane_macro_write[track_lane_q]) == '0);
    end
  end

  // Follow the tracked write from the ring input to its macro
  logic              track_arrive;
  logic              track_land;
  logic              owed_q;
  logic [31:0]       owed_word_q;
  logic [ 3:0]       owed_age_q;
  logic              stored_q;
  logic [31:0]       stored_word_q;
  logic [ 1:0]       stored_d_q;
  logic [ 1:0][31:0] stored_word_d_q;
  logic [ 1:0]       track_bank;

  assign track_bank = track_index_q[1:0];
  assign track_arrive = write.valid && write.channel == ChannelW'(track_channel_q) &&
      write.index == track_index_q;
  assign track_land = macro_write[track_bank][track_channel_q] &&
      macro_addr[track_bank][track_channel_q] == AddrW'(track_index_q[RingIndexW-1:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= 1'b0;
      owed_word_q   <= '0;
      owed_age_q    <= '0;
      stored_q      <= 1'b0;
      stored_word_q <= '0;
    end else begin
      if (track_arrive) begin
        owed_q      <= 1'b1;
        owed_word_q <= {write.i, write.q};
        owed_age_q  <= '0;
      end else if (owed_q && track_land) begin
        owed_q <= 1'b0;
      end else if (owed_q) begin
        owed_age_q <= owed_age_q + 4'd1;
      end
      if (owed_q && track_land) begin
        stored_q      <= 1'b1;
        stored_word_q <= owed_word_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && owed_q && track_land) begin
      a_write_lands_intact : assert (macro_wdata[track_bank][track_channel_q] == owed_word_q);
    end
    if (rst_n && owed_q) begin
      a_write_lands_in_time : assert (owed_age_q < 4'(LandLimit));
    end
    if (rst_n && track_arrive) begin
      a_write_not_doubled : assert (!owed_q);
    end
  end

  // Keep what the macros held when the read was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_d_q      <= '0;
      stored_word_d_q <= '0;
    end else begin
      stored_d_q      <= {stored_d_q[0], stored_q};
      stored_word_d_q <= {stored_word_d_q[0], stored_word_q};
    end
  end

  // A held tap of the tracked index returns the word stored for it
  weighted_pair_t                              read_pair;
  logic                                        read_valid;
  logic           [TapCount-1:0]               read_held;
  iq_t            [TapCount-1:0]               read_taps;

  weighted_pair_t [   Lanes-1:0]               lane_pair;
  logic           [   Lanes-1:0]               lane_read;
  logic           [   Lanes-1:0][TapCount-1:0] lane_held;
  iq_t            [   Lanes-1:0][TapCount-1:0] lane_taps;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read
    assign lane_pair[lane] = u_echo.g_lane[lane].u_lane.pair_q4;
    assign lane_read[lane] = u_echo.g_lane[lane].u_lane.read_q4;
    assign lane_held[lane] = u_echo.g_lane[lane].u_lane.held_q4;
    assign lane_taps[lane] = u_echo.g_lane[lane].u_lane.out_d4.taps;
  end

  assign read_pair  = lane_pair[track_lane_q];
  assign read_valid = lane_read[track_lane_q];
  assign read_held  = lane_held[track_lane_q];
  assign read_taps  = lane_taps[track_lane_q];

  for (genvar tap = 0; tap < TapCount; tap++) begin : g_tap
    always_ff @(posedge clk) begin
      if (rst_n && read_valid && read_pair.pair.channel == ChannelW'(track_channel_q) &&
          read_pair.pair.window_index + RingIndexW'(tap) == track_index_q &&
          read_held[tap] && !read_pair.pair.tap_before_start[tap]) begin
        a_read_returns_write : assert (stored_d_q[1] && read_taps[tap] == stored_word_d_q[1]);
        c_read_checked : cover (stored_d_q[1]);
      end
    end
  end

endmodule
