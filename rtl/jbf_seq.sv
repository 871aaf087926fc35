// Scan sequencer

module jbf_seq
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the list length, scan table, pattern validity, decimation and scan controls are used
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_cfg_t regs_seq_cfg_q,
    input ctrl_t regs_all_ctrl_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input sched_t afe_all_sched_q,
    input logic trig_sync,

    // Firing table and swap
    output logic                             seq_regs_fire_req_q,
    output logic          [FiringIndexW-1:0] seq_regs_fire_addr_q,
    input  logic                             regs_seq_fire_valid_q,
    input  firing_entry_t                    regs_seq_fire_entry_q,
    input  logic                             regs_seq_swap_pending_q,
    output logic                             seq_regs_swap_apply_q,
    input  logic                             regs_seq_copy_busy_q,

    // Transmit preparation
    output logic       seq_tx_prep_valid_q,
    output line_desc_t seq_tx_prep_line_q,
    input  logic       tx_seq_ready_q,

    // Line events
    output logic       seq_all_fire_q,
    output line_desc_t seq_all_line_q,
    output logic       seq_all_abort_q,
    output logic       seq_afe_idle_q,
    input  logic       delay_seq_line_done_q,
    input  logic       out_seq_line_done_q,

    // Status
    output logic       seq_regs_scanning_q,
    output logic       seq_regs_frozen_q,
    output seq_event_t seq_regs_event_q
);

  localparam int unsigned OutstandingW = 3;

  // A line runs depth + 15 (D - 1) samples, for the post filter's tail at a
  // decimation of D, and the sum must fit the 12-bit sample count
  localparam int unsigned SampleCountMax = 2 ** DepthW - 1;
  localparam int unsigned PostTail = 15;

  typedef enum logic [2:0] {
    SlotEmpty,
    SlotFetch,
    SlotCheck,
    SlotPrep,
    SlotReady
  } slot_e;

  // Next line to fire
  slot_e slot_q;
  logic [FiringIndexW-1:0] next_index_q;
  logic [FrameCountW-1:0] frame_index_q;
  logic [LineCountW-1:0] first_beam_q;
  firing_entry_t slot_firing_q;
  scan_entry_t slot_scan_q;
  logic [PriW-1:0] slot_pri_wait_q;

  // Scan state
  logic fetch_busy_q;
  logic single_pending_q;
  logic stopped_q;
  logic run_prev_q;
  logic line_in_flight_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic [PriW-1:0] rounds_q;
  logic stretch_flagged_q;
  logic trig_prev_q;
  logic trig_armed_q;
  logic frame_fresh_q;

  // Decisions of this cycle
  logic round_start;
  logic frame_start;
  logic scan_wanted;
  logic swap_held;
  logic abort_now;
  logic apply_now;
  logic fetch_now;
  logic timing_met;
  logic fire_now;
  logic last_entry;
  logic trig_rise;
  logic line_open;
  scan_entry_t check_scan;
  logic [DepthW-1:0] depth_limit;
  logic check_invalid;

  assign round_start = afe_all_sched_q.run && afe_all_sched_q.cycle == '0;
  assign frame_start = next_index_q == '0;
  assign scan_wanted = !stopped_q && (!frame_start || regs_all_ctrl_q.run || single_pending_q);
  assign last_entry = 11'(next_index_q) + 11'd1 >= regs_seq_cfg_q.firing_count;
  assign trig_rise = trig_sync && !trig_prev_q;

  // The delay unit closes a line on the round boundary after its last round,
  // so take the close in that cycle to let the next line fire on it
  assign line_open = line_in_flight_q && !delay_seq_line_done_q;

  // Abort on command, or when the cadence stops under a line
  assign abort_now = regs_all_ctrl_q.abort_pulse || (line_in_flight_q && !afe_all_sched_q.run);

  // Hold a second swap until the frame that the first one opened has run. The
  // scan waits at entry 0 until the copy-back ends, and a request made then
  // would otherwise take the frame from the list it was swapped in for. An
  // idle scan ends that frame, so a later request is not held.
  assign swap_held = frame_fresh_q && scan_wanted;

  // Swap at a frame boundary once every fired line has left the output
  assign apply_now = !abort_now && regs_seq_swap_pending_q && frame_start && !swap_held &&
      outstanding_q == '0 && !line_in_flight_q && !regs_seq_copy_busy_q &&
      !seq_regs_swap_apply_q && !fetch_busy_q;

  // Prefetch, never entry 0 while a swap waits
  assign fetch_now = !abort_now && !apply_now && slot_q == SlotEmpty && !fetch_busy_q &&
      scan_wanted && !(frame_start && regs_seq_swap_pending_q && !swap_held) &&
      !seq_regs_swap_apply_q;

  // Fire on a round boundary
  assign timing_met = regs_all_ctrl_q.trig_ext ? trig_armed_q : rounds_q >= slot_pri_wait_q;
  assign fire_now = !abort_now && round_start && slot_q == SlotReady && !line_open &&
      timing_met && !regs_all_ctrl_q.freeze && scan_wanted &&
      !(frame_start && regs_seq_swap_pending_q && !swap_held);

  // Limit the depth by the decimation
  always_comb begin
    unique case (regs_seq_cfg_q.decim_log2)
      2'd0: depth_limit = DepthW'(SampleCountMax);
      2'd1: depth_limit = DepthW'(SampleCountMax - PostTail);
      2'd2: depth_limit = DepthW'(SampleCountMax - 3 * PostTail);
      default: depth_limit = DepthW'(SampleCountMax - 7 * PostTail);
    endcase
  end

  // Check the fetched entry and its scan entry
  assign check_scan = regs_seq_cfg_q.scan[slot_firing_q.scan_index];
  assign check_invalid = slot_firing_q.mode == 2'd3 || check_scan.depth == '0 ||
      check_scan.depth > depth_limit ||
      !regs_seq_cfg_q.pattern_valid[check_scan.pattern_sel] ||
      (frame_start && (regs_seq_cfg_q.firing_count == '0 ||
       regs_seq_cfg_q.firing_count > 11'(FiringEntries)));

  // Slot for the next line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= SlotEmpty;
    end else if (abort_now || apply_now) begin
      slot_q <= SlotEmpty;
    end else begin
      unique case (slot_q)
        SlotEmpty: begin
          if (fetch_now) begin
            slot_q <= SlotFetch;
          end
        end
        SlotFetch: begin
          if (regs_seq_fire_valid_q) begin
            slot_q <= SlotCheck;
          end
        end
        SlotCheck: slot_q <= check_invalid ? SlotEmpty : SlotPrep;
        // Ready from the previous preparation is still high in the request
        // cycle, because the transmit unit drops it one cycle later.
        SlotPrep: begin
          if (tx_seq_ready_q && !seq_tx_prep_valid_q) begin
            slot_q <= SlotReady;
          end
        end
        SlotReady: begin
          if (fire_now) begin
            slot_q <= SlotEmpty;
          end
        end
        default:   slot_q <= SlotEmpty;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
    end else if (fetch_now) begin
      fetch_busy_q <= 1'b1;
    end else if (regs_seq_fire_valid_q) begin
      fetch_busy_q <= 1'b0;
    end
  end

  // Capture the fetched entry and its scan entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_firing_q <= '0;
    end else if (slot_q == SlotFetch && regs_seq_fire_valid_q) begin
      slot_firing_q <= regs_seq_fire_entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_scan_q <= '0;
      slot_pri_wait_q <= '0;
    end else if (slot_q == SlotCheck) begin
      slot_scan_q <= check_scan;
      slot_pri_wait_q <= check_scan.pri == '0 ? '0 : check_scan.pri - 1'b1;
    end
  end

  // Table read request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_fire_req_q  <= 1'b0;
      seq_regs_fire_addr_q <= '0;
    end else begin
      seq_regs_fire_req_q <= fetch_now;
      if (fetch_now) begin
        seq_regs_fire_addr_q <= next_index_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_swap_apply_q <= 1'b0;
    end else begin
      seq_regs_swap_apply_q <= apply_now;
    end
  end

  // Transmit preparation of the checked entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tx_prep_valid_q <= 1'b0;
    end else begin
      seq_tx_prep_valid_q <= !abort_now && !apply_now && slot_q == SlotCheck && !check_invalid;
    end
  end

  // Reset the descriptor too, so that the port is known from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tx_prep_line_q <= '0;
    end else if (slot_q == SlotCheck) begin
      seq_tx_prep_line_q.frame_index <= frame_index_q;
      seq_tx_prep_line_q.firing_index <= next_index_q;
      seq_tx_prep_line_q.first_beam <= first_beam_q;
      seq_tx_prep_line_q.fire_round <= '0;
      seq_tx_prep_line_q.firing <= slot_firing_q;
      seq_tx_prep_line_q.scan <= check_scan;
    end
  end

  // Position in the list, advanced by fires and ended by aborts or errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q  <= '0;
      frame_index_q <= '0;
      first_beam_q  <= '0;
    end else if (abort_now || (slot_q == SlotCheck && check_invalid)) begin
      if (!frame_start) begin
        frame_index_q <= frame_index_q + 1'b1;
      end
      next_index_q <= '0;
      first_beam_q <= '0;
    end else if (fire_now) begin
      if (last_entry) begin
        next_index_q  <= '0;
        frame_index_q <= frame_index_q + 1'b1;
        first_beam_q  <= '0;
      end else begin
        next_index_q <= next_index_q + 1'b1;
        first_beam_q <= first_beam_q + LineCountW'(slot_scan_q.beam_count_m1) + 1'b1;
      end
    end
  end

  // Start and stop requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_pending_q <= 1'b0;
      stopped_q <= 1'b0;
      run_prev_q <= 1'b0;
    end else begin
      run_prev_q <= regs_all_ctrl_q.run;
      if (slot_q == SlotCheck && check_invalid && !abort_now && !apply_now) begin
        single_pending_q <= 1'b0;
        stopped_q <= 1'b1;
      end else begin
        if (regs_all_ctrl_q.single_pulse) begin
          single_pending_q <= 1'b1;
        end else if (abort_now || (fire_now && frame_start)) begin
          single_pending_q <= 1'b0;
        end
        if (regs_all_ctrl_q.single_pulse || (regs_all_ctrl_q.run && !run_prev_q) ||
            seq_regs_swap_apply_q) begin
          stopped_q <= 1'b0;
        end
      end
    end
  end

  // Frame opened by a swap, until its first fire, an abort, an invalid entry
  // or an idle scan. The swap waited for every fired line to leave, so while
  // the flag is set the scan is idle once no frame is wanted and the
  // copy-back has ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_fresh_q <= 1'b0;
    end else if (fire_now || abort_now || (slot_q == SlotCheck && check_invalid)) begin
      frame_fresh_q <= 1'b0;
    end else if (seq_regs_swap_apply_q) begin
      frame_fresh_q <= 1'b1;
    end else if (!scan_wanted && !regs_seq_copy_busy_q) begin
      frame_fresh_q <= 1'b0;
    end
  end

  // Lines in flight at the delay unit and at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_in_flight_q <= 1'b0;
    end else if (abort_now) begin
      line_in_flight_q <= 1'b0;
    end else if (fire_now) begin
      line_in_flight_q <= 1'b1;
    end else if (delay_seq_line_done_q) begin
      line_in_flight_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (fire_now && !(out_seq_line_done_q && outstanding_q != '0)) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!fire_now && out_seq_line_done_q && outstanding_q != '0) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Rounds since the last fire, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rounds_q <= '1;
    end else if (fire_now) begin
      rounds_q <= '0;
    end else if (round_start && rounds_q != '1) begin
      rounds_q <= rounds_q + 1'b1;
    end
  end

  // External trigger, armed once the previous line is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_prev_q  <= 1'b0;
      trig_armed_q <= 1'b0;
    end else begin
      trig_prev_q <= trig_sync;
      if (fire_now || !regs_all_ctrl_q.trig_ext) begin
        trig_armed_q <= 1'b0;
      end else if (trig_rise && !line_in_flight_q) begin
        trig_armed_q <= 1'b1;
      end
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stretch_flagged_q <= 1'b0;
      seq_regs_event_q  <= '0;
    end else begin
      seq_regs_event_q.pri_stretch <= 1'b0;
      seq_regs_event_q.trigger_early <= regs_all_ctrl_q.trig_ext && trig_rise && line_in_flight_q;
      seq_regs_event_q.config_invalid <= slot_q == SlotCheck && check_invalid &&
          !abort_now && !apply_now;
      if (fire_now || abort_now) begin
        stretch_flagged_q <= 1'b0;
      end else if (round_start && !regs_all_ctrl_q.trig_ext && line_open &&
                   (slot_q == SlotPrep || slot_q == SlotReady) &&
                   rounds_q >= slot_pri_wait_q && !stretch_flagged_q) begin
        stretch_flagged_q <= 1'b1;
        seq_regs_event_q.pri_stretch <= 1'b1;
      end
    end
  end

  // Fire and abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_all_fire_q  <= 1'b0;
      seq_all_abort_q <= 1'b0;
      seq_all_line_q  <= '0;
    end else begin
      seq_all_fire_q  <= fire_now;
      seq_all_abort_q <= abort_now;
      if (fire_now) begin
        seq_all_line_q.frame_index <= frame_index_q;
        seq_all_line_q.firing_index <= next_index_q;
        seq_all_line_q.first_beam <= first_beam_q;
        seq_all_line_q.fire_round <= afe_all_sched_q.round;
        seq_all_line_q.firing <= slot_firing_q;
        seq_all_line_q.scan <= slot_scan_q;
      end
    end
  end

  // Status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_afe_idle_q <= 1'b1;
      seq_regs_scanning_q <= 1'b0;
      seq_regs_frozen_q <= 1'b0;
    end else begin
      seq_afe_idle_q <= !fire_now && (abort_now || delay_seq_line_done_q || !line_in_flight_q);
      seq_regs_scanning_q <= scan_wanted || line_in_flight_q;
      seq_regs_frozen_q <= regs_all_ctrl_q.freeze && scan_wanted && !line_in_flight_q;
    end
  end

endmodule
