// Sequencer assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_seq_checker
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the list length and the run, freeze and single controls are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_cfg_t regs_seq_cfg_q,
    input ctrl_t    regs_all_ctrl_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input sched_t   afe_all_sched_q,

    input logic                             seq_regs_fire_req_q,
    input logic          [FiringIndexW-1:0] seq_regs_fire_addr_q,
    input logic                             regs_seq_fire_valid_q,
    input firing_entry_t                    regs_seq_fire_entry_q,
    input logic                             regs_seq_swap_pending_q,
    input logic                             seq_regs_swap_apply_q,
    input logic                             regs_seq_copy_busy_q,

    input logic       seq_tx_prep_valid_q,
    input line_desc_t seq_tx_prep_line_q,
    input logic       tx_seq_ready_q,

    input logic       seq_all_fire_q,
    input line_desc_t seq_all_line_q,
    input logic       seq_all_abort_q,
    input logic       seq_afe_idle_q,
    input logic       delay_seq_line_done_q,
    input logic       out_seq_line_done_q,

    // Only the invalid-entry event ends a frame
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_event_t seq_regs_event_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One line drains at the output while the next one is in flight
  localparam int unsigned LinesOutMax = 2;
  localparam int unsigned LinesOutW = 3;

  // Line state seen at the ports
  logic line_open_q;
  logic [LinesOutW-1:0] lines_out_q;
  logic [FiringIndexW-1:0] next_index_q;
  logic last_entry;
  logic frame_end;

  // Scan state seen at the ports
  logic single_q;
  logic single_prev_q;
  logic scan_idle;
  logic frame_fresh_q;

  // Fetched entry and prepared line
  logic fetch_open_q;
  logic [FiringIndexW-1:0] fetch_addr_q;
  logic entry_live_q;
  firing_entry_t entry_q;
  logic prepared_q;
  // The fire round is taken at the fire, not at the preparation
  /* verilator lint_off UNUSEDSIGNAL */
  line_desc_t prepared_line_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic delays_ready_q;
  logic fired_as_prepared;
  logic discard;

  assign last_entry = 11'(seq_all_line_q.firing_index) + 11'd1 >= regs_seq_cfg_q.firing_count;
  assign frame_end = seq_all_abort_q || seq_regs_event_q.config_invalid;
  assign discard = seq_all_abort_q || seq_regs_swap_apply_q;

  // Compare the fired line with the prepared one, but for the fire round
  assign fired_as_prepared = seq_all_line_q.frame_index == prepared_line_q.frame_index &&
      seq_all_line_q.firing_index == prepared_line_q.firing_index &&
      seq_all_line_q.first_beam == prepared_line_q.first_beam &&
      seq_all_line_q.firing == prepared_line_q.firing &&
      seq_all_line_q.scan == prepared_line_q.scan;

  // Track the line at the delay unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
    end else if (seq_all_fire_q) begin
      line_open_q <= 1'b1;
    end else if (delay_seq_line_done_q || seq_all_abort_q) begin
      line_open_q <= 1'b0;
    end
  end

  // Count lines not yet consumed by the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_out_q <= '0;
    end else if (seq_all_fire_q && !out_seq_line_done_q && lines_out_q != '1) begin
      lines_out_q <= lines_out_q + 1'b1;
    end else if (!seq_all_fire_q && out_seq_line_done_q && lines_out_q != '0) begin
      lines_out_q <= lines_out_q - 1'b1;
    end
  end

  // Track the position in the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (frame_end) begin
      next_index_q <= '0;
    end else if (seq_all_fire_q) begin
      next_index_q <= last_entry ? '0 : seq_all_line_q.firing_index + 1'b1;
    end
  end

  // Track a requested single frame until its first fire, an abort or an
  // invalid entry. A CMD.SINGLE in the write of the abort starts a new frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_prev_q <= 1'b0;
    end else begin
      single_prev_q <= regs_all_ctrl_q.single_pulse;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q <= 1'b0;
    end else if (regs_all_ctrl_q.single_pulse) begin
      single_q <= 1'b1;
    end else if ((seq_all_fire_q && seq_all_line_q.firing_index == '0) ||
                 (seq_all_abort_q && !single_prev_q) || seq_regs_event_q.config_invalid) begin
      single_q <= 1'b0;
    end
  end

  // Idle: no frame wanted or under way, every line out and no copy-back
  assign scan_idle = next_index_q == '0 && !regs_all_ctrl_q.run && !single_q &&
      !line_open_q && lines_out_q == '0 && !regs_seq_copy_busy_q;

  // Mark the frame that a swap opens until its first fire, its end or an idle scan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_fresh_q <= 1'b0;
    end else if (seq_all_fire_q || frame_end) begin
      frame_fresh_q <= 1'b0;
    end else if (seq_regs_swap_apply_q) begin
      frame_fresh_q <= 1'b1;
    end else if (scan_idle) begin
      frame_fresh_q <= 1'b0;
    end
  end

  // Capture the answer to a table read made since the last abort or swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_open_q <= 1'b0;
      fetch_addr_q <= '0;
      entry_live_q <= 1'b0;
      entry_q <= '0;
    end else if (discard) begin
      fetch_open_q <= 1'b0;
      entry_live_q <= 1'b0;
    end else begin
      if (seq_regs_fire_req_q) begin
        fetch_open_q <= 1'b1;
        fetch_addr_q <= seq_regs_fire_addr_q;
      end else if (regs_seq_fire_valid_q) begin
        fetch_open_q <= 1'b0;
      end
      if (regs_seq_fire_valid_q && fetch_open_q) begin
        entry_live_q <= 1'b1;
        entry_q <= regs_seq_fire_entry_q;
      end else if (seq_tx_prep_valid_q) begin
        entry_live_q <= 1'b0;
      end
    end
  end

  // Hold the prepared line until it fires, and see its delays become ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q <= 1'b0;
      prepared_line_q <= '0;
      delays_ready_q <= 1'b0;
    end else if (discard || seq_all_fire_q) begin
      prepared_q <= 1'b0;
      delays_ready_q <= 1'b0;
    end else if (seq_tx_prep_valid_q) begin
      prepared_q <= 1'b1;
      prepared_line_q <= seq_tx_prep_line_q;
      delays_ready_q <= 1'b0;
    end else if (prepared_q && tx_seq_ready_q) begin
      delays_ready_q <= 1'b1;
    end
  end

  // Fire in the cycle after a round boundary, with the round of that boundary
  a_fire_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> $past(
      afe_all_sched_q.run && afe_all_sched_q.cycle == '0
  ) && seq_all_line_q.fire_round == $past(
      afe_all_sched_q.round
  ))
  else $error("jbf_seq: fire off a round boundary");

  // Start a frame only while RUN is set or a single frame is wanted. The
  // tracked request clears one cycle after the abort, when no line can fire.
  a_fire_wanted :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_fire_q && seq_all_line_q.firing_index == '0 |-> $past(
      regs_all_ctrl_q.run || single_q
  ))
  else $error("jbf_seq: frame started with RUN clear and no single frame wanted");

  // Fire only once the previous line is done and the scan is not frozen
  a_fire_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> $past(
      !seq_all_fire_q && !(line_open_q && !delay_seq_line_done_q) && !regs_all_ctrl_q.freeze
  ))
  else $error("jbf_seq: fire with a line in flight or while frozen");

  // Fire the prepared line once its delays are ready
  a_fire_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> $past(
      delays_ready_q
  ) && fired_as_prepared)
  else $error("jbf_seq: fire without ready delays or of another line than prepared");

  // Walk the list from entry 0 in order
  a_fire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_fire_q |-> seq_all_line_q.firing_index == next_index_q)
  else $error("jbf_seq: fired entry out of order");

  // Fire, abort and swap are separate events
  a_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_fire_q |-> !seq_all_abort_q && !seq_regs_swap_apply_q)
  else $error("jbf_seq: fire together with abort or swap");

  // Prepare only an entry read since the last abort or swap
  a_prep_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tx_prep_valid_q |->
      entry_live_q && seq_tx_prep_line_q.firing_index == fetch_addr_q &&
      seq_tx_prep_line_q.firing == entry_q)
  else $error("jbf_seq: preparation of an entry that was not fetched");

  // One read in flight, answered two cycles later
  a_fetch_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_fire_req_q |=> !seq_regs_fire_req_q ##1 regs_seq_fire_valid_q)
  else $error("jbf_seq: table read not answered in two cycles");

  // One swap for each request
  a_swap_requested :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_swap_apply_q |-> $past(
      regs_seq_swap_pending_q && !seq_regs_swap_apply_q
  ))
  else $error("jbf_seq: swap without a new request");

  // Swap at a frame boundary, with every fired line out and no copy-back
  a_swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_swap_apply_q |-> next_index_q == '0)
  else $error("jbf_seq: swap inside a frame");

  a_swap_lines_out :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_swap_apply_q |->
      lines_out_q == '0 && !line_open_q && !regs_seq_copy_busy_q)
  else $error("jbf_seq: swap with a line outstanding or during the copy-back");

  // Keep a second swap out of the frame that a swap opened
  a_swap_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_swap_apply_q |-> !frame_fresh_q)
  else $error("jbf_seq: swap before the first fire of the frame that a swap opened");

  // At most two fired lines wait for the output
  a_lines_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lines_out_q <= LinesOutW'(LinesOutMax))
  else $error("jbf_seq: more than two lines outstanding");

  // Idle from the abort, or the cycle after the line is done, to the next fire
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_afe_idle_q == (seq_all_abort_q || !(seq_all_fire_q || line_open_q)))
  else $error("jbf_seq: idle flag disagrees with the line in flight");

endmodule

bind jbf_seq jbf_seq_checker u_seq_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_seq_cfg_q         (regs_seq_cfg_q),
    .regs_all_ctrl_q        (regs_all_ctrl_q),
    .afe_all_sched_q        (afe_all_sched_q),
    .seq_regs_fire_req_q    (seq_regs_fire_req_q),
    .seq_regs_fire_addr_q   (seq_regs_fire_addr_q),
    .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
    .regs_seq_fire_entry_q  (regs_seq_fire_entry_q),
    .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
    .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
    .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
    .seq_tx_prep_valid_q    (seq_tx_prep_valid_q),
    .seq_tx_prep_line_q     (seq_tx_prep_line_q),
    .tx_seq_ready_q         (tx_seq_ready_q),
    .seq_all_fire_q         (seq_all_fire_q),
    .seq_all_line_q         (seq_all_line_q),
    .seq_all_abort_q        (seq_all_abort_q),
    .seq_afe_idle_q         (seq_afe_idle_q),
    .delay_seq_line_done_q  (delay_seq_line_done_q),
    .out_seq_line_done_q    (out_seq_line_done_q),
    .seq_regs_event_q       (seq_regs_event_q)
);
`endif
