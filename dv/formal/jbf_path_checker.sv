// Sample path checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
// The ring writes leave 25 and 26 cycles after their last sample, by specification.
/* verilator lint_off TICKCOUNT */
module jbf_path_checker
  import jbf_pkg::*;
#(
    parameter  int unsigned Lanes    = 2,
    parameter  int unsigned Channels = 2,
    localparam int unsigned ColorW   = 2,
    localparam int unsigned Banks    = TapCount,
    localparam int unsigned Groups   = Channels
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic           [     Lanes-1:0]                                 afe_frame_clk,
    input logic           [     Lanes-1:0][  ColorW-1:0]                   frame_color,
    input sched_t                                                          afe_all_sched_q,
    input afe_sample_t    [     Lanes-1:0]                                 afe_demod_sample_q,
    input afe_event_t                                                      afe_all_event_q,
    input logic           [  NumLanes-1:0]                                 afe_regs_lane_up_q,
    input echo_write_t    [     Lanes-1:0]                                 demod_echo_write_q,
    input logic           [     Lanes-1:0]                                 fifo_wr_clk_up,
    input logic           [     Lanes-1:0]                                 fifo_accept,
    input logic           [     Lanes-1:0]                                 fifo_drop,
    input logic           [     Lanes-1:0]                                 fifo_overflow,
    input logic           [     Lanes-1:0]                                 fifo_take,
    input logic           [     Lanes-1:0]                                 fifo_flush,
    input logic           [     Lanes-1:0][  ColorW-1:0]                   fifo_head_color,
    input logic           [     Lanes-1:0]                                 lane_off,
    input logic           [     Lanes-1:0][   Banks-1:0][Groups-1:0]       macro_write,
    input logic           [     Lanes-1:0][   Banks-1:0][Groups-1:0]       macro_both,
    input logic           [     Lanes-1:0][   Banks-1:0][Groups-1:0][ 7:0] macro_addr,
    input logic           [     Lanes-1:0][   Banks-1:0][Groups-1:0][31:0] macro_wdata,
    input weighted_pair_t [     Lanes-1:0]                                 read_pair,
    input logic           [     Lanes-1:0]                                 read_valid,
    input logic           [     Lanes-1:0][TapCount-1:0]                   read_held,
    input iq_t            [     Lanes-1:0][TapCount-1:0]                   read_taps,
    input logic           [     Lanes-1:0]                                 read_flag,
    input logic           [RingIndexW-1:0]                                 track_index,
    input logic                                                            track_channel
);

  localparam logic [ColorW-1:0] ColorFirst = 2'd1;
  localparam logic [ColorW-1:0] ColorSecond = 2'd2;
  localparam int unsigned ColorLsb = 12;
  localparam int unsigned DropWindow = 8;
  localparam int unsigned LastCycle1 = 3;
  localparam int unsigned WriteDelay0 = 25;
  localparam int unsigned WriteDelay1 = 26;
  localparam int unsigned LandLimit = Channels / 2 + Channels + 1;
  localparam int unsigned DistanceW = $clog2(RingDepth);

  // Checks that fired, for the run report
  int unsigned shown_checks;
  int unsigned read_checks;
  int unsigned land_checks;
  int unsigned colored_shown;
  int unsigned unheld_checks;
  int unsigned lapped_checks;
  int unsigned wrapped_checks;

  // Slot output of every lane
  logic [Lanes-1:0] slot_start;
  logic [Lanes-1:0] shown;
  logic [Lanes-1:0][ColorW-1:0] shown_color;
  logic [Lanes-1:0][FrameIndexW-1:0] shown_index;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_slot
    assign slot_start[lane] = afe_demod_sample_q[lane].valid && afe_demod_sample_q[lane].channel == '0;
    assign shown[lane] = slot_start[lane] && !afe_demod_sample_q[lane].zeroed;
    assign shown_color[lane] = afe_demod_sample_q[lane].sample[ColorLsb+:ColorW];
    assign shown_index[lane] = afe_demod_sample_q[lane].sample[FrameIndexW-1:0];
  end

  // Frames of each lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic first_in_q;
    logic second_in_q;
    logic first_taken_q;
    logic second_taken_q;
    logic first_shown_q;
    logic second_shown_q;
    logic first_queued;
    logic second_queued;
    logic take_first;
    logic take_second;
    logic excuse;
    logic first_excused_q;
    logic second_excused_q;

    // Note acceptance in the frame clock and removal in the core clock
    always_ff @(posedge afe_frame_clk[lane] or negedge fifo_wr_clk_up[lane]) begin
      if (!fifo_wr_clk_up[lane]) begin
        first_in_q  <= 1'b0;
        second_in_q <= 1'b0;
      end else if (fifo_accept[lane]) begin
        if (frame_color[lane] == ColorFirst) first_in_q <= 1'b1;
        if (frame_color[lane] == ColorSecond) second_in_q <= 1'b1;
      end
    end

    assign take_first  = fifo_take[lane] && fifo_head_color[lane] == ColorFirst;
    assign take_second = fifo_take[lane] && fifo_head_color[lane] == ColorSecond;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_taken_q  <= 1'b0;
        second_taken_q <= 1'b0;
        first_shown_q  <= 1'b0;
        second_shown_q <= 1'b0;
      end else begin
        if (fifo_flush[lane]) begin
          first_taken_q  <= 1'b0;
          second_taken_q <= 1'b0;
        end else begin
          if (take_first) first_taken_q <= 1'b1;
          if (take_second) second_taken_q <= 1'b1;
        end
        if (shown[lane] && shown_color[lane] == ColorFirst) first_shown_q <= 1'b1;
        if (shown[lane] && shown_color[lane] == ColorSecond) second_shown_q <= 1'b1;
      end
    end

    assign first_queued  = first_in_q && !first_taken_q;
    assign second_queued = second_in_q && !second_taken_q;

    a_first_leaves_once :
    assert property (@(posedge clk) disable iff (!rst_n) take_first |-> first_queued);

    a_second_leaves_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_second |-> second_queued && !first_queued);

    a_first_shown_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        shown[lane] && shown_color[lane] == ColorFirst |-> !first_shown_q && !second_shown_q);

    a_second_shown_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        shown[lane] && shown_color[lane] == ColorSecond |-> !second_shown_q);

    // A frame taken without being shown needs a lane event, a lane that is not up or a stop
    assign excuse = !afe_regs_lane_up_q[lane] || afe_all_event_q.slip[lane] ||
        afe_all_event_q.lost[lane] || !afe_all_sched_q.run;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_excused_q  <= 1'b0;
        second_excused_q <= 1'b0;
      end else begin
        if (take_first) first_excused_q <= 1'b0;
        else if (excuse || (shown[lane] && shown_color[lane] == ColorFirst))
          first_excused_q <= 1'b1;
        if (take_second) second_excused_q <= 1'b0;
        else if (excuse || (shown[lane] && shown_color[lane] == ColorSecond))
          second_excused_q <= 1'b1;
      end
    end

    a_first_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_first |-> ##DropWindow first_excused_q);

    a_second_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_second |-> ##DropWindow second_excused_q);

    // Flag a frame that finds the queue full unless the queue is reset first
    logic overflow_owed_q;
    logic [3:0] overflow_age_q;
    logic drop_prev_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) drop_prev_q <= 1'b0;
      else drop_prev_q <= fifo_drop[lane];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_owed_q <= 1'b0;
        overflow_age_q  <= '0;
      end else if (fifo_flush[lane] || lane_off[lane] || afe_all_event_q.overflow[lane]) begin
        overflow_owed_q <= 1'b0;
      end else if (fifo_drop[lane] && !drop_prev_q) begin
        overflow_owed_q <= 1'b1;
        overflow_age_q  <= '0;
      end else if (overflow_owed_q) begin
        overflow_age_q <= overflow_age_q + 4'd1;
      end
    end

    a_overflow_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        overflow_owed_q |-> overflow_age_q < 4'd12);

    // Raise no overflow event without a frame that found the queue full
    logic [3:0] drop_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_age_q <= '1;
      end else if (fifo_drop[lane]) begin
        drop_age_q <= '0;
      end else if (drop_age_q != '1) begin
        drop_age_q <= drop_age_q + 4'd1;
      end
    end

    // Pulse the FIFO's overflow once for every refused frame
    logic [3:0] refused_q;
    logic       refused_toggle_q;
    logic [3:0] pulses_q;
    logic       toggle_seen_q;
    logic [2:0] quiet_q;

    always_ff @(posedge afe_frame_clk[lane] or negedge fifo_wr_clk_up[lane]) begin
      if (!fifo_wr_clk_up[lane]) begin
        refused_q        <= '0;
        refused_toggle_q <= 1'b0;
      end else if (fifo_drop[lane]) begin
        refused_q        <= refused_q + 4'd1;
        refused_toggle_q <= !refused_toggle_q;
      end
    end

    always_ff @(posedge clk or posedge fifo_flush[lane]) begin
      if (fifo_flush[lane]) begin
        pulses_q      <= '0;
        toggle_seen_q <= 1'b0;
        quiet_q       <= '0;
      end else begin
        if (fifo_overflow[lane]) pulses_q <= pulses_q + 4'd1;
        toggle_seen_q <= refused_toggle_q;
        if (toggle_seen_q != refused_toggle_q) quiet_q <= '0;
        else if (quiet_q != 3'd5) quiet_q <= quiet_q + 3'd1;
      end
    end

    a_overflow_not_extra :
    assert property (@(posedge clk) disable iff (!rst_n || fifo_flush[lane] || !fifo_wr_clk_up[lane])
        4'(refused_q - pulses_q) <= 4'd4);

    a_overflow_all_pulsed :
    assert property (@(posedge clk) disable iff (!rst_n || fifo_flush[lane] || !fifo_wr_clk_up[lane])
        quiet_q == 3'd5 && toggle_seen_q == refused_toggle_q |-> pulses_q == refused_q);

    a_overflow_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        afe_all_event_q.overflow[lane] |-> drop_age_q < 4'd12);
  end

  // Released indices step by one per slot
  logic slot_known_q;
  logic [FrameIndexW-1:0] slot_index_q;
  logic any_shown;
  logic [FrameIndexW-1:0] any_index;

  always_comb begin
    any_shown = 1'b0;
    any_index = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (shown[lane]) begin
        any_shown = 1'b1;
        any_index = shown_index[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_known_q <= 1'b0;
      slot_index_q <= '0;
      shown_checks <= 0;
    end else if (!afe_demod_sample_q[0].valid) begin
      slot_known_q <= 1'b0;
    end else if (slot_start[0]) begin
      slot_known_q <= slot_known_q || any_shown;
      slot_index_q <= (any_shown ? any_index : slot_index_q) + FrameIndexW'(1);
      if (slot_known_q && any_shown) shown_checks <= shown_checks + 1;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_index
    a_index_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_known_q && shown[lane] |-> shown_index[lane] == slot_index_q);
  end

  // Keep the schedule to the counts that the write and ring proofs assume
  localparam int unsigned RoundLength = NumSlots * Channels;
  localparam int unsigned RestCycles = 2 * Channels + 3;

  sched_t sched_last_q;
  logic sched_going;
  logic sched_wrap;
  int unsigned low_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_last_q <= '0;
    end else begin
      sched_last_q <= afe_all_sched_q;
    end
  end

  assign sched_going = afe_all_sched_q.run && sched_last_q.run;
  assign sched_wrap  = sched_last_q.cycle == RoundCycleW'(RoundLength - 1);

  a_sched_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_going ? afe_all_sched_q.cycle == (sched_wrap ? '0 : sched_last_q.cycle + RoundCycleW'(1)) &&
      afe_all_sched_q.round == sched_last_q.round + RoundW'(sched_wrap) :
      afe_all_sched_q.cycle == '0 && afe_all_sched_q.round == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count_q <= 0;
    end else if (afe_all_sched_q.run) begin
      low_count_q <= 0;
    end else if (low_count_q < RestCycles) begin
      low_count_q <= low_count_q + 1;
    end
  end

  a_sched_rested :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_all_sched_q.run && !sched_last_q.run |-> low_count_q == RestCycles);

  // Ring writes follow the last sample of each channel in its round
  logic last0;
  logic last1;
  int unsigned since_reset_q;

  assign last0 = afe_all_sched_q.run && afe_all_sched_q.cycle == '0;
  assign last1 = afe_all_sched_q.run && afe_all_sched_q.cycle == RoundCycleW'(LastCycle1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= 0;
    end else if (since_reset_q < WriteDelay1 + 1) begin
      since_reset_q <= since_reset_q + 1;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_write
    a_write_first_channel :
    assert property (@(posedge clk) disable iff (!rst_n) since_reset_q > WriteDelay1 && $past(
        last0, WriteDelay0
    ) |-> demod_echo_write_q[lane].valid && demod_echo_write_q[lane].channel == '0 &&
        demod_echo_write_q[lane].index == $past(
        afe_all_sched_q.round, WriteDelay0
    ));

    a_write_second_channel :
    assert property (@(posedge clk) disable iff (!rst_n) since_reset_q > WriteDelay1 && $past(
        last1, WriteDelay1
    ) |-> demod_echo_write_q[lane].valid && demod_echo_write_q[lane].channel == ChannelW'(1) &&
        demod_echo_write_q[lane].index == $past(
        afe_all_sched_q.round, WriteDelay1
    ));

    a_write_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) demod_echo_write_q[lane].valid |-> $past(
        last0, WriteDelay0
    ) || $past(
        last1, WriteDelay1
    ));
  end

  // Never read and write one macro in the same cycle
  a_macro_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) macro_both == '0);

  // The tracked write lands at its macro and address and reads back intact
  logic [1:0] track_bank;
  logic [7:0] track_addr;

  assign track_bank = track_index[1:0];
  assign track_addr = 8'(track_index[2+:$clog2(RingDepth)-2]);

  logic [Lanes-1:0] lapped_read;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_ring
    logic arrive;
    logic land;
    logic owed_q;
    logic [31:0] owed_word_q;
    logic [3:0] owed_age_q;
    logic stored_q;
    logic [31:0] stored_word_q;
    logic [1:0] stored_d_q;
    logic [1:0][31:0] stored_word_d_q;

    assign arrive = demod_echo_write_q[lane].valid &&
        demod_echo_write_q[lane].channel == ChannelW'(track_channel) &&
        demod_echo_write_q[lane].index == track_index;
    assign land = macro_write[lane][track_bank][track_channel] &&
        macro_addr[lane][track_bank][track_channel] == track_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q        <= 1'b0;
        owed_word_q   <= '0;
        owed_age_q    <= '0;
        stored_q      <= 1'b0;
        stored_word_q <= '0;
      end else begin
        if (arrive) begin
          owed_q      <= 1'b1;
          owed_word_q <= {demod_echo_write_q[lane].i, demod_echo_write_q[lane].q};
          owed_age_q  <= '0;
        end else if (owed_q && land) begin
          owed_q <= 1'b0;
        end else if (owed_q) begin
          owed_age_q <= owed_age_q + 4'd1;
        end
        if (owed_q && land) begin
          stored_q      <= 1'b1;
          stored_word_q <= owed_word_q;
        end
      end
    end

    // Keep what the macros held when the read was issued. Explicit stages are
    // used because $past inside this generate loop returned the value of the
    // first lane in Verilator 5.052.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_d_q      <= '0;
        stored_word_d_q <= '0;
      end else begin
        stored_d_q      <= {stored_d_q[0], stored_q};
        stored_word_d_q <= {stored_word_d_q[0], stored_word_q};
      end
    end

    a_write_lands_intact :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_q && land |-> macro_wdata[lane][track_bank][track_channel] == owed_word_q);

    a_write_lands_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q |-> owed_age_q < 4'(LandLimit));

    a_write_not_doubled :
    assert property (@(posedge clk) disable iff (!rst_n) arrive |-> !owed_q);

    for (genvar tap = 0; tap < TapCount; tap++) begin : g_tap
      logic hit;

      assign hit = read_valid[lane] && read_pair[lane].pair.channel == ChannelW'(track_channel) &&
          read_pair[lane].pair.window_index + RingIndexW'(tap) == track_index &&
          read_held[lane][tap] && !read_pair[lane].pair.tap_before_start[tap];

      a_read_returns_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit |-> stored_d_q[1] && read_taps[lane][tap] == stored_word_d_q[1]);
    end

    // Follow the tracked channel's write history at the macro pins
    logic channel_arrive;
    logic channel_land;
    logic channel_follows;
    logic pending_q;
    logic [RingIndexW-1:0] pending_index_q;
    logic history_q;
    logic [RingIndexW-1:0] newest_q;
    logic due_q;
    logic [DistanceW-1:0] distance_q;
    logic lapped_q;
    logic [1:0] due_d_q;
    logic [1:0] lapped_d_q;
    logic weighted;

    assign channel_arrive = demod_echo_write_q[lane].valid &&
        demod_echo_write_q[lane].channel == ChannelW'(track_channel);
    assign channel_land = macro_write[lane][0][track_channel] ||
        macro_write[lane][1][track_channel] || macro_write[lane][2][track_channel] ||
        macro_write[lane][3][track_channel];
    assign channel_follows = history_q && pending_index_q == newest_q + RingIndexW'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q       <= 1'b0;
        pending_index_q <= '0;
      end else if (channel_arrive) begin
        pending_q       <= 1'b1;
        pending_index_q <= demod_echo_write_q[lane].index;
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
        lapped_q   <= 1'b0;
      end else if (channel_land) begin
        history_q <= 1'b1;
        newest_q  <= pending_index_q;
        if (pending_index_q == track_index) begin
          due_q      <= 1'b1;
          distance_q <= '0;
          lapped_q   <= 1'b0;
        end else if (due_q && channel_follows && distance_q != DistanceW'(RingDepth - 1)) begin
          distance_q <= distance_q + DistanceW'(1);
        end else begin
          due_q <= 1'b0;
          if (due_q && channel_follows) lapped_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due_d_q    <= '0;
        lapped_d_q <= '0;
      end else begin
        due_d_q    <= {due_d_q[0], due_q};
        lapped_d_q <= {lapped_d_q[0], lapped_q};
      end
    end

    assign lapped_read[lane] = lapped_d_q[1];

    a_land_expected :
    assert property (@(posedge clk) disable iff (!rst_n) channel_land |-> pending_q);

    assign weighted = read_pair[lane].in_aperture && !read_pair[lane].dead &&
        read_pair[lane].weight != '0;

    // A tap of the tracked index is held exactly when it must be
    for (genvar tap = 0; tap < TapCount; tap++) begin : g_held
      logic hit;
      logic before_start;

      assign hit = read_valid[lane] && read_pair[lane].pair.channel == ChannelW'(track_channel) &&
          read_pair[lane].pair.window_index + RingIndexW'(tap) == track_index;
      assign before_start = read_pair[lane].pair.tap_before_start[tap];

      a_held_when_due :
      assert property (@(posedge clk) disable iff (!rst_n) hit |-> read_held[lane][tap] == due_d_q[1]);

      a_unheld_reads_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit && (!due_d_q[1] || before_start) |-> read_taps[lane][tap] == '0);

      a_unheld_flagged :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit && !due_d_q[1] && !before_start && weighted |-> read_flag[lane]);
    end
  end

  // Count the checks that had something to compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_checks    <= 0;
      land_checks    <= 0;
      colored_shown  <= 0;
      unheld_checks  <= 0;
      lapped_checks  <= 0;
      wrapped_checks <= 0;
    end else begin
      colored_shown <= colored_shown + $countones(
          shown & {shown_color[1][0] | shown_color[1][1], shown_color[0][0] | shown_color[0][1]}
      );
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int tap = 0; tap < TapCount; tap++) begin
          if (read_valid[lane] && read_pair[lane].pair.channel == ChannelW'(track_channel) &&
              read_pair[lane].pair.window_index + RingIndexW'(tap) == track_index &&
              read_held[lane][tap]) begin
            read_checks <= read_checks + 1;
            if (track_index >= RingIndexW'(RingDepth)) wrapped_checks <= wrapped_checks + 1;
          end
          if (read_valid[lane] && read_pair[lane].pair.channel == ChannelW'(track_channel) &&
              read_pair[lane].pair.window_index + RingIndexW'(tap) == track_index &&
              !read_held[lane][tap]) begin
            unheld_checks <= unheld_checks + 1;
            if (lapped_read[lane]) lapped_checks <= lapped_checks + 1;
          end
        end
        if (macro_write[lane][track_bank][track_channel] &&
            macro_addr[lane][track_bank][track_channel] == track_addr) begin
          land_checks <= land_checks + 1;
        end
      end
    end
  end

endmodule

bind tb_path jbf_path_checker #(
    .Lanes   (Lanes),
    .Channels(Channels)
) u_path_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .afe_frame_clk     (afe_frame_clk),
    .frame_color       (frame_color),
    .afe_all_sched_q   (afe_all_sched_q),
    .afe_demod_sample_q(afe_demod_sample_q),
    .afe_all_event_q   (afe_all_event_q),
    .afe_regs_lane_up_q(afe_regs_lane_up_q),
    .demod_echo_write_q(demod_echo_write_q),
    .fifo_wr_clk_up    (fifo_wr_clk_up),
    .fifo_accept       (fifo_accept),
    .fifo_drop         (fifo_drop),
    .fifo_overflow     (fifo_overflow),
    .fifo_take         (fifo_take),
    .fifo_flush        (fifo_flush),
    .fifo_head_color   (fifo_head_color),
    .lane_off          (lane_off),
    .macro_write       (macro_write),
    .macro_both        (macro_both),
    .macro_addr        (macro_addr),
    .macro_wdata       (macro_wdata),
    .read_pair         (read_pair),
    .read_valid        (read_valid),
    .read_held         (read_held),
    .read_taps         (read_taps),
    .read_flag         (read_flag),
    .track_index       (track_index),
    .track_channel     (track_channel)
);

`endif
