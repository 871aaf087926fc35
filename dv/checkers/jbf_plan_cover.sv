// Test plan cover points

module jbf_plan_cover
  import jbf_pkg::*;
#(
  parameter int unsigned Lanes = NumLanes
) (
  input logic clk,
  input logic core_rst_n,
  input logic [Lanes-1:0] afe_rst_n,
  input cfg_t cfg_q,
  input ctrl_t ctrl_q,
  input sched_t afe_all_sched_q,
  input logic seq_all_fire_q,
  input line_desc_t seq_all_line_q,
  input logic seq_all_abort_q,
  input logic seq_regs_swap_apply_q,
  input logic regs_seq_copy_busy_q,
  input logic seq_regs_frozen_q,
  input seq_event_t seq_regs_event_q,
  input afe_event_t afe_all_event_q,
  input window_pair_t [Lanes-1:0] echo_sum_pair_q,
  input logic [NumLanes-1:0] echo_all_oow_q,
  input logic post_all_saturated_q,
  input out_sample_t post_out_sample_q,
  input logic demod_all_clipped_q,
  input logic out_seq_line_done_q,
  input out_event_t out_regs_event_q,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic axis_tvalid,
  input logic axis_tready,
  input logic irq
);

  localparam int unsigned StallW = $clog2(OutFifoDepth) + 2;

  logic [Lanes-1:0] pair_before_start;
  logic [Lanes-1:0] pair_dead_in_aperture;
  logic [StallW-1:0] stall_cycles_q;
  logic long_stall;
  logic apb_access;
  logic fired_once_q;
  logic fire_wide_q;
  logic sample_wide_q;
  logic [1:0] open_lines_q;
  logic format_change;

  // Per-lane pair conditions
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      pair_before_start[lane] = echo_sum_pair_q[lane].wpair.pair.kind == PairData &&
                                echo_sum_pair_q[lane].wpair.pair.tap_before_start != '0;
      pair_dead_in_aperture[lane] = echo_sum_pair_q[lane].wpair.pair.kind == PairData &&
                                    echo_sum_pair_q[lane].wpair.in_aperture &&
                                    echo_sum_pair_q[lane].wpair.dead;
    end
  end

  // Count the cycles a beat waits for TREADY, saturating past the output FIFO's depth
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stall_cycles_q <= '0;
    end else if (axis_tvalid && !axis_tready) begin
      if (stall_cycles_q != '1) begin
        stall_cycles_q <= stall_cycles_q + 1'b1;
      end
    end else begin
      stall_cycles_q <= '0;
    end
  end

  assign long_stall = stall_cycles_q > StallW'(OutFifoDepth);

  // Remember the format of the previous fire and of the newest output token
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fired_once_q  <= 1'b0;
      fire_wide_q   <= 1'b0;
      sample_wide_q <= 1'b0;
    end else begin
      if (seq_all_fire_q) begin
        fired_once_q <= 1'b1;
        fire_wide_q  <= cfg_q.out_wide;
      end
      if (post_out_sample_q.kind != OutIdle) begin
        sample_wide_q <= post_out_sample_q.wide;
      end
    end
  end

  assign format_change = seq_all_fire_q && fired_once_q && cfg_q.out_wide != fire_wide_q;

  // Count the lines open at the output, from the fire to the line-done pulse
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_lines_q <= '0;
    end else if (seq_all_fire_q != out_seq_line_done_q) begin
      if (seq_all_fire_q) begin
        open_lines_q <= open_lines_q + 1'b1;
      end else if (open_lines_q != '0) begin
        open_lines_q <= open_lines_q - 1'b1;
      end
    end
  end
  assign apb_access = apb_psel && apb_penable && apb_pready;

  // Firings by mode, array, beams, window and rate
  cover_focused: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.firing.mode == TxFocused);
  cover_plane: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.firing.mode == TxPlane);
  cover_diverging: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.firing.mode == TxDiverging);
  cover_linear: cover property (@(posedge clk) seq_all_fire_q && cfg_q.array_type == ArrayLinear);
  cover_curved: cover property (@(posedge clk) seq_all_fire_q && cfg_q.array_type == ArrayCurved);
  cover_phased: cover property (@(posedge clk) seq_all_fire_q && cfg_q.array_type == ArrayPhased);
  cover_one_beam: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.scan.beam_count_m1 == 2'd0);
  cover_two_beams: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.scan.beam_count_m1 == 2'd1);
  cover_three_beams: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.scan.beam_count_m1 == 2'd2);
  cover_four_beams: cover property (@(posedge clk) seq_all_fire_q && seq_all_line_q.scan.beam_count_m1 == 2'd3);
  cover_window_rect: cover property (@(posedge clk) seq_all_fire_q && cfg_q.window == WindowRect);
  cover_window_hann: cover property (@(posedge clk) seq_all_fire_q && cfg_q.window == WindowHann);
  cover_window_tukey: cover property (@(posedge clk) seq_all_fire_q && cfg_q.window == WindowTukey);
  cover_decim_1: cover property (@(posedge clk) seq_all_fire_q && cfg_q.decim_log2 == 2'd0);
  cover_decim_2: cover property (@(posedge clk) seq_all_fire_q && cfg_q.decim_log2 == 2'd1);
  cover_decim_4: cover property (@(posedge clk) seq_all_fire_q && cfg_q.decim_log2 == 2'd2);
  cover_decim_8: cover property (@(posedge clk) seq_all_fire_q && cfg_q.decim_log2 == 2'd3);
  cover_triggered: cover property (@(posedge clk) seq_all_fire_q && ctrl_q.trig_ext);

  // Sequencer controls and table swaps
  cover_abort: cover property (@(posedge clk) seq_all_abort_q);
  cover_freeze: cover property (@(posedge clk) seq_regs_frozen_q);
  cover_swap: cover property (@(posedge clk) seq_regs_swap_apply_q);
  cover_copy_access: cover property (@(posedge clk) regs_seq_copy_busy_q && apb_psel);
  cover_pri_stretch: cover property (@(posedge clk) seq_regs_event_q.pri_stretch);
  cover_trigger_early: cover property (@(posedge clk) seq_regs_event_q.trigger_early);
  cover_config_invalid: cover property (@(posedge clk) seq_regs_event_q.config_invalid);

  // Receive-front events
  cover_acquired: cover property (@(posedge clk) afe_all_event_q.acquired);
  cover_slip: cover property (@(posedge clk) afe_all_event_q.slip != '0);
  cover_missing: cover property (@(posedge clk) afe_all_event_q.missing != '0);
  cover_lost: cover property (@(posedge clk) afe_all_event_q.lost != '0);
  cover_overflow: cover property (@(posedge clk) afe_all_event_q.overflow != '0);
  cover_silent: cover property (@(posedge clk) afe_all_event_q.silent != '0);
  cover_lane_reset_running: cover property (@(posedge clk) afe_all_sched_q.run && afe_rst_n != '1);

  // Echo ring corner cases
  cover_before_start: cover property (@(posedge clk) pair_before_start != '0);
  cover_out_of_window: cover property (@(posedge clk) echo_all_oow_q != '0);
  cover_dead_in_aperture: cover property (@(posedge clk) pair_dead_in_aperture != '0);

  // Output stream and registers
  cover_saturated: cover property (@(posedge clk) post_all_saturated_q);
  cover_truncated: cover property (@(posedge clk) out_regs_event_q.truncated);
  cover_dropped: cover property (@(posedge clk) out_regs_event_q.dropped);
  cover_long_stall: cover property (@(posedge clk) long_stall);

  // Output formats
  cover_wide_line: cover property (@(posedge clk) seq_all_fire_q && cfg_q.out_wide);
  cover_format_change: cover property (@(posedge clk) format_change);
  cover_wide_truncated: cover property (@(posedge clk) out_regs_event_q.truncated && sample_wide_q);
  cover_wide_saturated: cover property (@(posedge clk) post_all_saturated_q && post_out_sample_q.wide);
  cover_clipped_open: cover property (@(posedge clk) demod_all_clipped_q && open_lines_q != '0);
  cover_slverr: cover property (@(posedge clk) apb_access && apb_pslverr);
  cover_irq: cover property (@(posedge clk) irq);

endmodule

bind jbf_top jbf_plan_cover #(
  .Lanes(Lanes)
) u_plan_cover (.*);
