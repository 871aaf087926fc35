// Gate-level bench: register file and sequencer

`timescale 1ns / 1ps
`include "jbf_regs.svh"
`include `WIDTHS

module tb_gate_regs_seq;

  localparam int unsigned Firings = 5;
  localparam int unsigned Frames = 2;
  localparam int unsigned ScanEntries = 16;
  localparam int unsigned LineCycles = 300;
  localparam int unsigned OutLatency = 40;
  localparam int unsigned ReadyLatency = 24;

  // Short list and lines of the abort phase
  localparam int unsigned AbortFirings = 1;
  localparam int unsigned AbortLineCycles = 64;
  localparam int unsigned FreezeWait = 100;
  localparam int unsigned AbortSettle = 160;
  localparam int unsigned FrameEndMargin = 80;
  localparam int unsigned FireTimeout = 1000;
  localparam int unsigned AbortWrites = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg checking = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer mismatches = 0;
  integer unknowns = 0;
  integer last_unknown = 0;
  integer fires = 0;
  integer aborts = 0;
  integer line_cycles = LineCycles;

  // APB and environment inputs
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [`W_apb_paddr-1:0] apb_paddr = '0;
  reg [`W_apb_pwdata-1:0] apb_pwdata = '0;
  reg [`W_apb_pstrb-1:0] apb_pstrb = '0;
  reg sched_run = 1'b0;
  reg [5:0] sched_cycle = '0;
  reg [15:0] sched_round = '0;
  reg trig_sync = 1'b0;
  reg tx_seq_ready_q = 1'b0;
  reg delay_seq_line_done_q = 1'b0;
  reg out_seq_line_done_q = 1'b0;

  // Register file outputs, as the RTL gives them
  wire [`W_apb_prdata-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire [`W_regs_all_cfg_q-1:0] regs_all_cfg_q;
  wire [`W_regs_all_ctrl_q-1:0] regs_all_ctrl_q;
  wire [`W_regs_seq_cfg_q-1:0] regs_seq_cfg_q;
  wire regs_seq_fire_valid_q;
  wire [`W_regs_seq_fire_entry_q-1:0] regs_seq_fire_entry_q;
  wire regs_seq_swap_pending_q;
  wire regs_seq_copy_busy_q;
  wire irq;

  // Sequencer outputs, as the RTL gives them
  wire seq_regs_fire_req_q;
  wire [`W_seq_regs_fire_addr_q-1:0] seq_regs_fire_addr_q;
  wire seq_regs_swap_apply_q;
  wire seq_tx_prep_valid_q;
  wire [`W_seq_tx_prep_line_q-1:0] seq_tx_prep_line_q;
  wire seq_all_fire_q;
  wire [`W_seq_all_line_q-1:0] seq_all_line_q;
  wire seq_all_abort_q;
  wire seq_afe_idle_q;
  wire seq_regs_scanning_q;
  wire seq_regs_frozen_q;
  wire [`W_seq_regs_event_q-1:0] seq_regs_event_q;

  wire [`W_afe_all_sched_q-1:0] sched = {sched_run, sched_cycle, sched_round};
  reg regs_mismatch;
  reg regs_x;
  reg seq_mismatch;
  reg seq_x;

  cmp_jbf_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (3'b000),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .regs_all_cfg_q         (regs_all_cfg_q),
      .regs_all_ctrl_q        (regs_all_ctrl_q),
      .seq_regs_fire_req_q    (seq_regs_fire_req_q),
      .seq_regs_fire_addr_q   (seq_regs_fire_addr_q),
      .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
      .regs_seq_fire_entry_q  (regs_seq_fire_entry_q),
      .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
      .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
      .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
      .seq_regs_scanning_q    (seq_regs_scanning_q),
      .seq_regs_frozen_q      (seq_regs_frozen_q),
      .seq_regs_line_q        (seq_all_line_q),
      .seq_regs_event_q       (seq_regs_event_q),
      .afe_regs_event_q       ('0),
      .afe_regs_lane_up_q     ('0),
      .afe_regs_sched_q       (sched),
      .echo_regs_oow_q        ('0),
      .post_regs_saturated_q  (1'b0),
      .demod_regs_clipped_q   (1'b0),
      .out_regs_event_q       ('0),
      .irq                    (irq)
  );

  // Slice the sequencer view as jbf_top does
  assign regs_seq_cfg_q = jbf_pkg::seq_cfg(regs_all_cfg_q);

  cmp_jbf_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_cfg_q         (regs_seq_cfg_q),
      .regs_all_ctrl_q        (regs_all_ctrl_q),
      .afe_all_sched_q        (sched),
      .trig_sync              (trig_sync),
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
      .seq_regs_scanning_q    (seq_regs_scanning_q),
      .seq_regs_frozen_q      (seq_regs_frozen_q),
      .seq_regs_event_q       (seq_regs_event_q)
  );

  always #5 clk = !clk;

  // Compare both units on every cycle after reset
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle % 5000 == 0) begin
      $display("cycle %0d, %0d errors", cycle, errors);
      $fflush;
    end
    u_regs.compare(regs_mismatch, regs_x, 1'b0);
    u_seq.compare(seq_mismatch, seq_x, 1'b0);
    if (checking && (regs_mismatch || regs_x || seq_mismatch || seq_x)) begin
      errors = errors + 1;
      mismatches = mismatches + (regs_mismatch || seq_mismatch);
      unknowns = unknowns + (regs_x || seq_x);
      if ((regs_x || seq_x)) begin
        last_unknown = cycle;
      end
      if (errors <= 5) begin
        $display("cycle %0d: regs mismatch %b x %b, seq mismatch %b x %b", cycle, regs_mismatch,
                 regs_x, seq_mismatch, seq_x);
        u_regs.compare(regs_mismatch, regs_x, 1'b1);
        u_seq.compare(seq_mismatch, seq_x, 1'b1);
      end
    end
  end

  // Answer preparation, line end and output done as the other units would
  integer ready_at = -1;
  integer done_at = -1;
  integer out_at = -1;
  reg abort_prev = 1'b0;
  always @(posedge clk) begin
    tx_seq_ready_q <= ready_at >= 0 && cycle >= ready_at;
    delay_seq_line_done_q <= cycle == done_at;
    out_seq_line_done_q <= cycle == out_at;
    abort_prev <= seq_all_abort_q === 1'b1;

    // Drop the transmit delays on an abort
    if (seq_all_abort_q === 1'b1) begin
      ready_at <= -1;
      if (!abort_prev) begin
        aborts <= aborts + 1;
      end
    end
    if (seq_tx_prep_valid_q) begin
      ready_at <= cycle + ReadyLatency;
    end
    if (seq_all_fire_q) begin
      fires <= fires + 1;
      ready_at <= -1;
      done_at <= cycle + line_cycles;
      out_at <= cycle + line_cycles + OutLatency;
    end
    if (sched_run) begin
      sched_cycle <= sched_cycle + 1'b1;
      if (sched_cycle == 6'd63) begin
        sched_round <= sched_round + 1'b1;
      end
    end
  end

  task automatic apb(input reg write, input [31:0] address, input [31:0] data,
                     output [31:0] result);
    begin
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = address[`W_apb_paddr-1:0];
      apb_pwdata = data;
      apb_pstrb = 4'hf;
      @(negedge clk);
      apb_penable = 1'b1;
      while (!apb_pready) begin
        @(negedge clk);
      end
      result = apb_prdata;
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  task automatic write_reg(input [31:0] address, input [31:0] data);
    reg [31:0] unused;
    begin
      apb(1'b1, address, data, unused);
    end
  endtask

  task automatic run_cycles(input integer count);
    begin
      repeat (count) @(negedge clk);
    end
  endtask

  // Wait for a number of fires, or give up after a limit
  task automatic wait_fires(input integer count, input integer limit);
    integer deadline;
    begin
      deadline = cycle + limit;
      while (fires < count && cycle < deadline) begin
        @(negedge clk);
      end
    end
  endtask

  // Start early in a round, so that a SINGLE and an ABORT written next see no firing decision
  task automatic align_round;
    begin
      while (sched_cycle != 6'd4) begin
        @(negedge clk);
      end
    end
  endtask

  integer index;
  reg [31:0] word;
  reg [31:0] position_before;
  reg [31:0] position_after;
  integer fires_before;
  integer fires_aborted;
  integer fires_both;
  integer fires_single;
  integer abort_start;
  initial begin
    // Reset with every flop unknown
    run_cycles(4);
    rst_n = 1'b1;
    checking = 1'b1;
    sched_run = 1'b1;
    $display("reset released at cycle %0d", cycle);

    // Make every pattern valid
    for (index = 0; index < `JBF_PATTERN_COUNT; index = index + 1) begin
      write_reg(`JBF_PATTERN_TIME(index),
                ((1 + index) << `JBF_PATTERN_TIME_LENGTH_SHIFT) |
                (4 << `JBF_PATTERN_TIME_HALF_CYCLE_SHIFT));
    end

    // Load a list of five firings into the shadow copy
    write_reg(`JBF_FIRING_COUNT, Firings);
    write_reg(`JBF_POST, 32'h0100 << `JBF_POST_GAIN_SHIFT);
    for (index = 0; index < ScanEntries; index = index + 1) begin
      write_reg(`JBF_SCAN_WORD0(index),
                ((index % 4) << `JBF_SCAN_BEAMS_M1_SHIFT) |
                ((1 + index % 4) << `JBF_SCAN_DEPTH_SHIFT) |
                ((index % 4) << `JBF_SCAN_PATTERN_SHIFT) |
                ((index * 37 % 256) << `JBF_SCAN_MLA_SPACING_SHIFT));
      write_reg(`JBF_SCAN_WORD1(index),
                ((index % 9) << `JBF_SCAN_PRI_SHIFT) |
                ((index * 29 % 512) << `JBF_SCAN_TX_ANGLE_SHIFT));
    end
    for (index = 0; index < Firings; index = index + 1) begin
      write_reg(`JBF_FIRING(index),
                ((index % 3) << `JBF_FIRING_MODE_SHIFT) |
                ((index * 5 % 16) << `JBF_FIRING_SCAN_INDEX_SHIFT) |
                ((index * 101 % 1024) << `JBF_FIRING_ORIGIN_SHIFT) |
                ((index * 67 % 512) << `JBF_FIRING_ANGLE_SHIFT) |
                ((index * 23 % 128) << `JBF_FIRING_FOCUS_SHIFT));
    end

    // Swap the list in while idle, then run two frames
    write_reg(`JBF_CMD, `JBF_CMD_SWAP_MASK);
    run_cycles(600);
    write_reg(`JBF_CTRL, `JBF_CTRL_RUN_MASK);
    while (fires < Frames * Firings && cycle < 400000) begin
      @(negedge clk);
    end
    apb(1'b0, `JBF_POSITION, 0, word);
    $display("%0d fires by cycle %0d, POSITION %h", fires, cycle, word);

    // Stop at the frame boundary and read back the status
    write_reg(`JBF_CTRL, 0);
    run_cycles(1000);
    apb(1'b0, `JBF_STATUS, 0, word);
    apb(1'b0, `JBF_ERR, 0, word);

    // Swap in a one-entry list with shorter lines for the aborts
    abort_start = cycle;
    write_reg(`JBF_FIRING_COUNT, AbortFirings);
    write_reg(`JBF_CMD, `JBF_CMD_SWAP_MASK);
    line_cycles = AbortLineCycles;
    apb(1'b0, `JBF_POSITION, 0, position_before);
    fires_before = fires;

    // Abort a single frame a few cycles after starting it
    align_round();
    write_reg(`JBF_CMD, `JBF_CMD_SINGLE_MASK);
    run_cycles(4);
    write_reg(`JBF_CMD, `JBF_CMD_ABORT_MASK);
    run_cycles(AbortSettle);

    // Abort a single frame that waits on FREEZE, then release the freeze
    write_reg(`JBF_CTRL, `JBF_CTRL_FREEZE_MASK);
    write_reg(`JBF_CMD, `JBF_CMD_SINGLE_MASK);
    run_cycles(FreezeWait);
    write_reg(`JBF_CMD, `JBF_CMD_ABORT_MASK);
    write_reg(`JBF_CTRL, 0);
    run_cycles(AbortSettle);
    apb(1'b0, `JBF_POSITION, 0, position_after);
    fires_aborted = fires - fires_before;
    $display("%0d fires after the two aborted frames by cycle %0d, POSITION %h before and %h after",
             fires_aborted, cycle, position_before, position_after);

    // Abort and start a frame in one write
    write_reg(`JBF_CMD, `JBF_CMD_SINGLE_MASK | `JBF_CMD_ABORT_MASK);
    wait_fires(fires_before + fires_aborted + AbortFirings, FireTimeout);
    run_cycles(AbortLineCycles + OutLatency + FrameEndMargin);
    fires_both = fires - fires_before - fires_aborted;

    // Run one more single frame
    write_reg(`JBF_CMD, `JBF_CMD_SINGLE_MASK);
    wait_fires(fires_before + fires_aborted + fires_both + AbortFirings, FireTimeout);
    run_cycles(AbortLineCycles + OutLatency + FrameEndMargin);
    fires_single = fires - fires_before - fires_aborted - fires_both;
    apb(1'b0, `JBF_STATUS, 0, word);
    apb(1'b0, `JBF_ERR, 0, word);
    $display("%0d aborts, %0d fires in %0d cycles (%0d aborted, %0d SINGLE|ABORT, %0d SINGLE)",
             aborts, fires - fires_before, cycle - abort_start, fires_aborted, fires_both,
             fires_single);

    if (fires_before < Frames * Firings) begin
      $display("FAIL %s: %0d fires, expected %0d", `BENCH, fires_before, Frames * Firings);
    end else if (aborts != AbortWrites) begin
      $display("FAIL %s: %0d aborts, expected %0d", `BENCH, aborts, AbortWrites);
    end else if (fires_aborted != 0 || fires_both != AbortFirings ||
                 fires_single != AbortFirings) begin
      $display("FAIL %s: %0d, %0d and %0d fires after the aborts, expected 0, %0d and %0d", `BENCH,
               fires_aborted, fires_both, fires_single, AbortFirings, AbortFirings);
    end else if ((position_after & `JBF_POSITION_FRAME_MASK) !=
                 (position_before & `JBF_POSITION_FRAME_MASK)) begin
      $display("FAIL %s: POSITION %h after the aborted frames, frame index of %h expected", `BENCH,
               position_after, position_before);
    end else if (errors != 0) begin
      $display("FAIL %s: %0d cycles with a mismatch or an unknown output", `BENCH, errors);
      $display("  %0d cycles with a mismatch, %0d with an unknown output, the last at cycle %0d",
               mismatches, unknowns, last_unknown);
    end else begin
      $display("PASS %s: %0d cycles compared, %0d fires", `BENCH, cycle, fires);
    end
    $finish;
  end

endmodule
