// Echo ring proof harness

module jbf_formal_ring
  import jbf_pkg::*;
#(
    parameter  int unsigned Lanes       = 2,
    parameter  int unsigned Channels    = 2,
    // Pair stream latency of the ring under proof
    parameter  int unsigned PairLatency = 3,
    // Ring under proof, narrowed by default for the quick check
    parameter  int unsigned RingSamples = 8,
    parameter  int unsigned IndexW      = 4,
    // Sample bits carried in I and in Q, the rest are zero
    parameter  int unsigned DataW       = 2,
    // Keep only the covers of lapped reads, which need RingSamples rounds
    parameter  bit          LapCovers   = 1'b0,
    localparam int unsigned Banks       = TapCount,
    localparam int unsigned Groups      = Channels,
    localparam int unsigned AddrW       = 8,
    localparam int unsigned BankW       = $clog2(Banks),
    localparam int unsigned RowW        = $clog2(RingSamples) - BankW
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    run,
    input logic       [ Lanes-1:0][     DataW-1:0] write_i,
    input logic       [ Lanes-1:0][     DataW-1:0] write_q,
    input logic       [IndexW-1:0]                 start_index,
    input pair_kind_e [ Lanes-1:0]                 pair_kind,
    input logic       [ Lanes-1:0][RingIndexW-1:0] pair_window_index,
    input logic       [ Lanes-1:0][  TapCount-1:0] pair_before_start,
    input logic       [ Lanes-1:0]                 pair_weighted
);

  localparam int unsigned HalfSlot = Channels / 2;
  localparam int unsigned SlotCycles = Channels;
  // A write of channel c leaves c + 25 cycles after its last sample (cycle 3c
  // of the round), as the write proof shows for jbf_demod
  localparam int unsigned LastCycle1 = 3;
  localparam int unsigned WriteDelay0 = 25;
  localparam int unsigned WriteDelay1 = 26;
  // Cycles from arrival at the ring to the macro write, at most
  localparam int unsigned LandLimit = HalfSlot + SlotCycles + 1;

  sched_t                        sched;
  echo_write_t    [   Lanes-1:0] demod_echo_write_q;
  weighted_pair_t [   Lanes-1:0] apod_echo_pair_q;
  window_pair_t   [   Lanes-1:0] echo_sum_pair_q;
  logic           [NumLanes-1:0] echo_all_oow_q;

  // Start in reset, keep run low while in reset and let it rise only after a
  // rest, as jbf_afe does
  logic                          init_q = 1'b1;
  logic                          rested;
  logic                          sched_last_run;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!rst_n) assume (!run);
    if (run && !sched_last_run) assume (rested);
  end

  assign sched_last_run = u_sched.last_q.run;

  jbf_formal_sched #(
      .Channels(Channels)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .run   (run),
      .sched (sched),
      .rested(rested)
  );

  // Write one sample per channel for every round whose frame was presented.
  // Only the ring's own index bits are carried, because jbf_echo drops the
  // others at its input. The schedule history runs three cycles past the
  // write for the lemmas.
  localparam int unsigned History = WriteDelay1 + 3;

  logic [    History:1]             last0_q;
  logic [    History:1]             last1_q;
  logic [WriteDelay1:1][IndexW-1:0] last_round_q;

  // Start every cadence at a free ring index. The schedule itself starts at
  // round zero, and another start only shifts the indices, so the proof keeps
  // that case and reaches the end of the ring without 256 rounds of warm-up.
  logic [   IndexW-1:0]             index_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_base_q <= '0;
    end else if (!sched.run) begin
      index_base_q <= start_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last0_q      <= '0;
      last1_q      <= '0;
      last_round_q <= '0;
    end else begin
      last0_q <= {last0_q[History-1:1], sched.run && sched.cycle == '0};
      last1_q <= {last1_q[History-1:1], sched.run && sched.cycle == RoundCycleW'(LastCycle1)};
      last_round_q <= {last_round_q[WriteDelay1-1:1], sched.round[IndexW-1:0] + index_base_q};
    end
  end

  always_comb begin
    demod_echo_write_q = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      demod_echo_write_q[lane].i = IqW'(write_i[lane]);
      demod_echo_write_q[lane].q = IqW'(write_q[lane]);
      if (last0_q[WriteDelay0]) begin
        demod_echo_write_q[lane].valid = 1'b1;
        demod_echo_write_q[lane].index = RingIndexW'(last_round_q[WriteDelay0]);
      end
      if (last1_q[WriteDelay1]) begin
        demod_echo_write_q[lane].valid   = 1'b1;
        demod_echo_write_q[lane].channel = ChannelW'(1);
        demod_echo_write_q[lane].index   = RingIndexW'(last_round_q[WriteDelay1]);
      end
    end
  end

  jbf_echo #(
      .Lanes      (Lanes),
      .Channels   (Channels),
      .RingSamples(RingSamples),
      .IndexW     (IndexW),
      .PairLatency(PairLatency)
  ) u_echo (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_all_sched_q   (sched),
      .demod_echo_write_q(demod_echo_write_q),
      .apod_echo_pair_q  (apod_echo_pair_q),
      .echo_sum_pair_q   (echo_sum_pair_q),
      .echo_all_oow_q    (echo_all_oow_q)
  );

  // Pick the tracked lane, channel and index once
  logic              track_lane_q;
  logic              track_channel_q;
  logic [IndexW-1:0] track_index_q;

  // Track a lane that exists, also in a ring of one lane
  always_comb begin
    assume (int'(track_lane_q) < Lanes);
  end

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
      pair_run_q[1]     <= sched.run;
      pair_channel_q[1] <= sched.cycle[0];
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

  echo_write_t write;

  assign write = demod_echo_write_q[track_lane_q];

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
          assume (lane_track_addr[lane] == AddrW'(track_index_q[2+:RowW]));
        end
      end

      assign macro_write[bank][group] = lane_write[track_lane_q];
      assign macro_addr[bank][group]  = lane_addr[track_lane_q];
      assign macro_wdata[bank][group] = lane_wdata[track_lane_q];
    end
  end

  // Collect the writes of each channel group
  logic [Groups-1:0] macro_write_group;

  always_comb begin
    macro_write_group = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      macro_write_group |= macro_write[bank];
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
      write.index[IndexW-1:0] == track_index_q;
  assign track_land = macro_write[track_bank][track_channel_q] &&
      macro_addr[track_bank][track_channel_q] == AddrW'(track_index_q[2+:RowW]);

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
  logic           [   Lanes-1:0]               lane_flag;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read
    assign lane_pair[lane] = u_echo.g_lane[lane].u_lane.pair_q4;
    assign lane_read[lane] = u_echo.g_lane[lane].u_lane.read_q4;
    assign lane_held[lane] = u_echo.g_lane[lane].u_lane.held_q4;
    assign lane_taps[lane] = u_echo.g_lane[lane].u_lane.out_d4.taps;
    assign lane_flag[lane] = u_echo.g_lane[lane].u_lane.out_d4.out_of_window;
  end

  assign read_pair  = lane_pair[track_lane_q];
  assign read_valid = lane_read[track_lane_q];
  assign read_held  = lane_held[track_lane_q];
  assign read_taps  = lane_taps[track_lane_q];

  for (genvar tap = 0; tap < TapCount; tap++) begin : g_tap
    always_ff @(posedge clk) begin
      if (rst_n && read_valid && read_pair.pair.channel == ChannelW'(track_channel_q) &&
          read_pair.pair.window_index[IndexW-1:0] + IndexW'(tap) == track_index_q &&
          read_held[tap] && !read_pair.pair.tap_before_start[tap]) begin
        a_read_returns_write : assert (stored_d_q[1] && read_taps[tap] == stored_word_d_q[1]);
        if (!LapCovers) begin
          c_read_checked : cover (stored_d_q[1]);
        end
      end
    end
  end

  // Follow the tracked channel's write history at the macro pins. The tracked
  // index must be held from its own store until a write breaks the run of
  // consecutive indices, or until RingSamples later writes have followed it.
  localparam int unsigned DistanceW = $clog2(RingSamples);

  logic                 channel_arrive;
  logic                 channel_land;
  logic                 channel_follows;
  logic                 pending_q;
  logic [   IndexW-1:0] pending_index_q;
  logic                 history_q;
  logic [   IndexW-1:0] newest_q;
  logic                 due_q;
  logic [DistanceW-1:0] distance_q;
  logic                 moved_q;
  logic [          1:0] due_d_q;
  logic [          1:0] moved_d_q;

  assign channel_arrive = write.valid && write.channel == ChannelW'(track_channel_q);
  assign channel_land = |macro_write_group[track_channel_q];
  assign channel_follows = history_q && pending_index_q == newest_q + IndexW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      pending_index_q <= '0;
    end else if (channel_arrive) begin
      pending_q       <= 1'b1;
      pending_index_q <= write.index[IndexW-1:0];
    end else if (channel_land) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q  <= 1'b0;
      newest_q   <= '0;
      due_q      <= 1'b0;
      distance_q <= '0;
      moved_q    <= 1'b0;
    end else if (channel_land) begin
      history_q <= 1'b1;
      newest_q  <= pending_index_q;
      if (pending_index_q == track_index_q) begin
        due_q      <= 1'b1;
        distance_q <= '0;
        moved_q    <= 1'b0;
      end else if (due_q && channel_follows && distance_q != DistanceW'(RingSamples - 1)) begin
        distance_q <= distance_q + DistanceW'(1);
      end else begin
        due_q <= 1'b0;
        if (stored_q && pending_index_q[BankW+:RowW] == track_index_q[BankW+:RowW] &&
            pending_index_q[BankW-1:0] == track_bank) begin
          moved_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && channel_land) begin
      a_land_expected : assert (pending_q);
    end
  end

  // Classify the read against the history of the cycle its macro read left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_d_q   <= '0;
      moved_d_q <= '0;
    end else begin
      due_d_q   <= {due_d_q[0], due_q};
      moved_d_q <= {moved_d_q[0], moved_q};
    end
  end

  // A tap of the tracked index is held exactly when it must be, reads zero
  // otherwise, and a weighted pair flags it
  logic                read_weighted;
  logic                read_flag;
  logic [TapCount-1:0] tap_hit;
  logic [TapCount-1:0] tap_across_end;

  assign read_weighted = read_pair.in_aperture && !read_pair.dead && read_pair.weight != '0;
  assign read_flag = lane_flag[track_lane_q];

  for (genvar tap = 0; tap < TapCount; tap++) begin : g_held
    assign tap_hit[tap] = read_valid && read_pair.pair.channel == ChannelW'(track_channel_q) &&
        read_pair.pair.window_index[IndexW-1:0] + IndexW'(tap) == track_index_q;
    assign tap_across_end[tap] =
        int'(read_pair.pair.window_index[BankW+RowW-1:0]) + tap >= RingSamples;

    always_ff @(posedge clk) begin
      if (rst_n && tap_hit[tap]) begin
        a_held_when_due : assert (read_held[tap] == due_d_q[1]);
      end
      if (rst_n && tap_hit[tap] && (!due_d_q[1] || read_pair.pair.tap_before_start[tap])) begin
        a_unheld_reads_zero : assert (read_taps[tap] == '0);
      end
      if (rst_n && tap_hit[tap] && !due_d_q[1] && !read_pair.pair.tap_before_start[tap] &&
          read_weighted) begin
        a_unheld_flagged : assert (read_flag);
      end
    end
  end

  // Reach a held read across the end of the ring, and unheld reads before the
  // first store and after the address was written again
  logic tap_checked;
  logic tap_across;

  assign tap_checked = |(tap_hit & ~read_pair.pair.tap_before_start);
  assign tap_across  = |(tap_hit & tap_across_end & ~read_pair.pair.tap_before_start);

  always_ff @(posedge clk) begin
    if (rst_n && !LapCovers) begin
      c_held_across_end : cover (tap_across && due_d_q[1]);
      c_unheld_unwritten : cover (tap_checked && !stored_d_q[1] && read_weighted && read_flag);
      c_unheld_moved :
      cover (tap_checked && !due_d_q[1] && moved_d_q[1] && read_weighted && read_flag);
    end
  end

  // Reach an unheld read of the tracked index after RingSamples consecutive
  // writes have lapped it, and a held read of it when RingSamples consecutive
  // writes came before its own, so its store replaced one the ring held. The
  // run of consecutive writes is counted here, not taken from the lane.
  if (LapCovers) begin : g_lap_cover
    localparam int unsigned RunW = DistanceW + 1;

    logic [RunW-1:0] run_length_q;
    logic            lapped_q;
    logic            wrapped_q;
    logic [     1:0] lapped_d_q;
    logic [     1:0] wrapped_d_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_length_q <= '0;
        lapped_q     <= 1'b0;
        wrapped_q    <= 1'b0;
      end else if (channel_land) begin
        if (!channel_follows) begin
          run_length_q <= RunW'(1);
        end else if (run_length_q != RunW'(RingSamples)) begin
          run_length_q <= run_length_q + RunW'(1);
        end
        if (pending_index_q == track_index_q) begin
          lapped_q  <= 1'b0;
          wrapped_q <= channel_follows && run_length_q == RunW'(RingSamples);
        end else if (due_q && channel_follows && distance_q == DistanceW'(RingSamples - 1)) begin
          lapped_q <= 1'b1;
        end
      end
    end

    // Classify the read as the history above
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lapped_d_q  <= '0;
        wrapped_d_q <= '0;
      end else begin
        lapped_d_q  <= {lapped_d_q[0], lapped_q};
        wrapped_d_q <= {wrapped_d_q[0], wrapped_q};
      end
    end

    // Take the held state and the word from the lane itself
    logic [TapCount-1:0] tap_unheld;
    logic [TapCount-1:0] tap_returned;

    for (genvar tap = 0; tap < TapCount; tap++) begin : g_tap
      assign tap_unheld[tap] = tap_hit[tap] && !read_held[tap] &&
          !read_pair.pair.tap_before_start[tap];
      assign tap_returned[tap] = tap_hit[tap] && read_held[tap] &&
          !read_pair.pair.tap_before_start[tap] && read_taps[tap] == stored_word_d_q[1];
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        c_unheld_lapped :
        cover (|tap_unheld && !due_d_q[1] && lapped_d_q[1] && read_weighted && read_flag);
        c_held_wrapped : cover (|tap_returned && due_d_q[1] && wrapped_d_q[1]);
      end
    end
  end

  // Lemmas that make the properties inductive

  localparam int unsigned RoundLength = NumSlots * Channels;
  localparam int unsigned RestCycles = 2 * Channels + 3;
  localparam int unsigned WriteGap = RoundLength;
  // Writes of the two channels leave at least four cycles apart
  localparam int unsigned ChannelGap = LastCycle1 + 1;
  localparam int unsigned RestW = $clog2(RestCycles + 1);

  logic [Lanes-1:0] lane_pair_q1;

  // Keep the schedule model in its own reachable states
  always_comb begin
    l_sched_state :
    assert (u_sched.last_q.cycle < RoundCycleW'(RoundLength) &&
        u_sched.low_count_q <= RestW'(RestCycles) &&
        (!u_sched.last_q.run || u_sched.low_count_q == '0) &&
        (u_sched.last_q.run || u_sched.last_q.cycle == '0));
  end

  // The pair stream and the ring's copy of run are the same delay line
  always_comb begin
    l_pair_delay :
    assert (pair_run_q == u_echo.run_late_q && pair_run_q[1] == u_sched.last_q.run &&
        pair_channel_q[1] == u_sched.last_q.cycle[0]);
    if (u_echo.run_q1) begin
      l_position : assert (u_echo.position_q1 == lane_pair_q1[track_lane_q]);
    end
  end

  for (genvar k = 1; k < PairLatency; k++) begin : g_pair_lemma
    always_comb begin
      if (pair_run_q[k] && pair_run_q[k+1]) begin
        l_pair_steps : assert (pair_channel_q[k] != pair_channel_q[k+1]);
      end
      if (pair_run_q[k] && !pair_run_q[k+1]) begin
        l_pair_starts : assert (!pair_channel_q[k]);
      end
    end
  end

  // Each pending write knows the cycle of the schedule that made it
  for (genvar j = 1; j <= WriteGap; j++) begin : g_cycle_lemma
    always_comb begin
      if (last0_q[j]) begin
        l_write0_cycle :
        assert (u_sched.last_q.run ?
            u_sched.last_q.cycle == RoundCycleW'(j - 1) : int'(u_sched.low_count_q) < j);
      end
      if (last1_q[j]) begin
        l_write1_cycle :
        assert (u_sched.last_q.run ?
            u_sched.last_q.cycle == RoundCycleW'((LastCycle1 + j - 1) % RoundLength) :
            int'(u_sched.low_count_q) < j);
      end
    end
  end

  // Writes of one channel are a round apart, and of two channels four cycles
  for (genvar i = 1; i <= History; i++) begin : g_apart_lemma
    for (genvar j = i + 1; j <= History && j < i + WriteGap; j++) begin : g_later
      always_comb begin
        l_write0_apart : assert (!(last0_q[i] && last0_q[j]));
        l_write1_apart : assert (!(last1_q[i] && last1_q[j]));
      end
    end
    for (genvar j = 1; j <= History; j++) begin : g_other
      if (j + ChannelGap > i + 1 && j < i + 1 + ChannelGap) begin : g_near
        always_comb begin
          l_writes_apart : assert (!(last0_q[i] && last1_q[j]));
        end
      end
    end
  end

  // The tracked write waits in the hold or the write register until it lands
  logic                                                lane_hold_valid;
  logic [  IndexW-1:0]                                 lane_hold_index;
  logic [  IndexW-1:0]                                 lane_newest;
  logic [        31:0]                                 lane_hold_word;
  logic                                                lane_stage_valid;
  logic [ChannelW-1:0]                                 lane_stage_channel;
  logic [  IndexW-1:0]                                 lane_stage_index;
  logic [        31:0]                                 lane_stage_word;
  logic [    IndexW:0]                                 lane_count;
  logic [        31:0]                                 lane_ram_word;
  logic                                                track_held;
  logic                                                hold_tracked;
  logic                                                stage_tracked;

  logic [   Lanes-1:0][  Groups-1:0]                   all_hold_valid;
  logic [   Lanes-1:0][  Groups-1:0][IndexW-1:0]       all_hold_index;
  logic [   Lanes-1:0][  Groups-1:0][      31:0]       all_hold_word;
  logic [   Lanes-1:0]                                 all_stage_valid;
  logic [   Lanes-1:0][ChannelW-1:0]                   all_stage_channel;
  logic [   Lanes-1:0][  IndexW-1:0]                   all_stage_index;
  logic [   Lanes-1:0][        31:0]                   all_stage_word;
  logic [   Lanes-1:0][Channels-1:0][IndexW-1:0]       all_newest;
  logic [   Lanes-1:0][Channels-1:0][  IndexW:0]       all_count;
  logic [   Lanes-1:0][   Banks-1:0][Groups-1:0][31:0] all_ram_word;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lemma
    assign lane_pair_q1[lane] = u_echo.g_lane[lane].u_lane.pair_q1.pair.channel[0];
    assign all_stage_valid[lane] = u_echo.g_lane[lane].u_lane.write_valid_q2;
    assign all_stage_channel[lane] = u_echo.g_lane[lane].u_lane.write_channel_q2;
    assign all_stage_index[lane] = u_echo.g_lane[lane].u_lane.write_index_q2;
    assign all_stage_word[lane] = u_echo.g_lane[lane].u_lane.write_word_q2;
    for (genvar group = 0; group < Groups; group++) begin : g_group
      assign all_hold_valid[lane][group] = u_echo.g_lane[lane].u_lane.hold_valid_q[group];
      assign all_hold_index[lane][group] = u_echo.g_lane[lane].u_lane.hold_q[group].index;
      assign all_hold_word[lane][group] = u_echo.g_lane[lane].u_lane.hold_q[group].sample;
      assign all_newest[lane][group] = u_echo.g_lane[lane].u_lane.newest_q[group];
      assign all_count[lane][group] = u_echo.g_lane[lane].u_lane.count_q[group];
      for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
        assign all_ram_word[lane][bank][group] =
            u_echo.g_lane[lane].u_lane.g_bank[bank].g_group[group].u_ram.track_word_q;
      end
    end
  end

  assign lane_hold_valid = all_hold_valid[track_lane_q][track_channel_q];
  assign lane_hold_index = all_hold_index[track_lane_q][track_channel_q];
  assign lane_hold_word = all_hold_word[track_lane_q][track_channel_q];
  assign lane_stage_valid = all_stage_valid[track_lane_q];
  assign lane_stage_channel = all_stage_channel[track_lane_q];
  assign lane_stage_index = all_stage_index[track_lane_q];
  assign lane_stage_word = all_stage_word[track_lane_q];
  assign lane_newest = all_newest[track_lane_q][track_channel_q];
  assign lane_count = all_count[track_lane_q][track_channel_q];
  assign lane_ram_word = all_ram_word[track_lane_q][track_bank][track_channel_q];

  assign hold_tracked = lane_hold_valid && lane_hold_index == track_index_q;
  assign stage_tracked = lane_stage_valid && lane_stage_channel == ChannelW'(track_channel_q) &&
      lane_stage_index == track_index_q;
  assign track_held = IndexW'(lane_newest - track_index_q) < IndexW'(lane_count);

  always_comb begin
    l_owed_where :
    assert (owed_q == (hold_tracked || stage_tracked) && !(hold_tracked && stage_tracked));
    if (hold_tracked) begin
      l_owed_held : assert (owed_age_q <= 4'd1 && owed_word_q == lane_hold_word);
    end
    if (stage_tracked) begin
      l_owed_staged : assert (owed_age_q <= 4'd2 && owed_word_q == lane_stage_word);
    end
  end

  // Every write waits at most one cycle in the hold and one in the write
  // register, in the group of its own channel
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_hold_lemma
    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic hold_valid;
      logic stage_valid;
      logic hold_new;
      logic hold_old;
      logic stage_new;
      logic stage_old;

      assign hold_valid = all_hold_valid[lane][group];
      assign stage_valid = all_stage_valid[lane] && all_stage_channel[lane] == ChannelW'(group);
      assign hold_new = group == 0 ? last0_q[WriteDelay0+1] : last1_q[WriteDelay1+1];
      assign hold_old = group == 0 ? last0_q[WriteDelay0+2] : last1_q[WriteDelay1+2];
      assign stage_new = hold_old;
      assign stage_old = group == 0 ? last0_q[WriteDelay0+3] : last1_q[WriteDelay1+3];

      always_comb begin
        if (hold_valid) begin
          l_hold_channel :
          assert (u_echo.g_lane[lane].u_lane.hold_q[group].channel ==
              ChannelW'(group) && (hold_new || hold_old));
        end
        if (hold_valid && !hold_new) begin
          l_hold_release : assert (!u_echo.run_q1 || u_echo.position_q1 == 1'(group + HalfSlot));
        end
        if (hold_new) begin
          l_hold_filled : assert (hold_valid);
        end
        if (stage_valid) begin
          l_stage_recent : assert (stage_new || stage_old);
        end
      end
    end

    always_comb begin
      if (all_stage_valid[lane]) begin
        l_stage_channel : assert (all_stage_channel[lane] < ChannelW'(Channels));
      end
    end
  end

  // Leave a round between the tracked write and the next of its channel
  for (genvar m = 0; m < WriteGap - 1; m++) begin : g_alone_lemma
    always_comb begin
      if (owed_q && 4'(m) + owed_age_q < 4'(WriteGap - 1)) begin
        l_owed_alone : assert (track_channel_q ? !last1_q[WriteDelay1-m] : !last0_q[WriteDelay0-m]);
      end
    end
  end

  // A held index reads back the word stored for it
  always_comb begin
    l_count_bound : assert (lane_count <= (IndexW + 1)'(RingSamples));
    if (track_held) begin
      l_held_word : assert (stored_q && lane_ram_word == stored_word_q);
    end
  end

  // The history model agrees with the lane's newest index and count
  logic channel_hold;
  logic channel_stage;

  assign channel_hold  = lane_hold_valid;
  assign channel_stage = lane_stage_valid && lane_stage_channel == ChannelW'(track_channel_q);

  always_comb begin
    l_pending_where :
    assert (pending_q == (channel_hold || channel_stage) && !(channel_hold && channel_stage));
    if (channel_hold) begin
      l_pending_held : assert (pending_index_q == lane_hold_index);
    end
    if (channel_stage) begin
      l_pending_staged : assert (pending_index_q == lane_stage_index);
    end
    l_history : assert (history_q == (lane_count != '0));
    if (history_q) begin
      l_newest : assert (newest_q == lane_newest);
    end
    l_due : assert (due_q == track_held);
    if (due_q) begin
      l_distance :
      assert (lane_newest - track_index_q == IndexW'(distance_q) &&
          lane_count > (IndexW + 1)'(distance_q));
    end
  end

endmodule
