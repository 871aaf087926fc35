// Gate-level bench: output stream

`timescale 1ns / 1ps
`include `WIDTHS

module tb_gate_out
  import jbf_pkg::*;
;

  localparam int unsigned Lines = 34;
  localparam int unsigned TokenSpacing = 16;
  localparam int unsigned FireToSample = 64;
  localparam logic [FrameCountW-1:0] FirstFrame = 16'h1200;
  localparam int ClockPeriod = 10;

  // Out-of-window attribution, and the margin kept from its edges
  localparam int YoungCycles = 512;
  localparam int EdgeGuard = 4;

  // Spacing of the drawn line events, in cycles
  localparam int EventGapMin = 16;
  localparam int EventGapSpan = 64;
  localparam logic [NumLanes-1:0] LaneOne = 1;

  // Clamp values of the wide format, -32,768 and 32,767 output LSB
  localparam logic signed [OutWideW-1:0] WideLow = -32'sd32768 * 32'sd65536;
  localparam logic signed [OutWideW-1:0] WideHigh = 32'sd32767 * 32'sd65536;

  // Format of each line, bit k for line k (1 = wide)
  localparam logic [Lines-1:0] FormatPattern = 34'b01_0101_1010_0110_1010_1101_0011_0011_0110;

  // Lines with their own case
  localparam int unsigned WideTruncLine = 5;
  localparam int unsigned WideAbortLine = 9;
  localparam int unsigned NarrowAbortLine = 11;
  localparam int unsigned NarrowTruncLine = 13;
  localparam int unsigned WideEmptyLine = 17;
  localparam int unsigned NarrowEmptyLine = 18;
  localparam int unsigned WideEarlyAbortLine = 21;
  localparam int unsigned EarlyNextLine = 32;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg checking = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer mismatches = 0;
  integer unknowns = 0;
  integer last_unknown = 0;
  integer seed = 1;

  cfg_t cfg;
  line_desc_t line;
  out_sample_t sample;
  afe_event_t afe_event;
  reg fire = 1'b0;
  reg saturated = 1'b0;
  reg [NumLanes-1:0] oow = '0;
  reg lag_error = 1'b0;
  reg axis_tready = 1'b1;

  wire out_seq_line_done_q;
  wire [`W_out_regs_event_q-1:0] out_regs_event_q;
  wire [`W_axis_tdata-1:0] axis_tdata;
  wire axis_tvalid;
  wire axis_tlast;
  wire [`W_axis_tuser-1:0] axis_tuser;
  reg mismatch;
  reg gate_x;

  cmp_jbf_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_out_cfg_q      (out_cfg(cfg)),
      .seq_all_fire_q      (fire),
      .seq_all_line_q      (line),
      .post_out_sample_q   (sample),
      .afe_out_event_q     (afe_event),
      .echo_out_oow_q      (oow),
      .delay_out_lag_error_q(lag_error),
      .post_out_saturated_q(saturated),
      .demod_out_clipped_q (saturated),
      .out_seq_line_done_q (out_seq_line_done_q),
      .out_regs_event_q    (out_regs_event_q),
      .axis_tdata          (axis_tdata),
      .axis_tvalid         (axis_tvalid),
      .axis_tready         (axis_tready),
      .axis_tlast          (axis_tlast),
      .axis_tuser          (axis_tuser)
  );

  always #(ClockPeriod / 2) clk = !clk;

  // Cycle of the current falling edge, taken from the time so that it does not race the compare
  function automatic integer now();
    now = integer'($time / ClockPeriod);
  endfunction

  // Compare on every cycle after reset
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle % 5000 == 0) begin
      $display("cycle %0d, %0d errors", cycle, errors);
      $fflush;
    end
    u_out.compare(mismatch, gate_x, 1'b0);
    if (checking && (mismatch || gate_x)) begin
      errors = errors + 1;
      mismatches = mismatches + mismatch;
      unknowns = unknowns + gate_x;
      if (gate_x) begin
        last_unknown = cycle;
      end
      if (errors <= 5) begin
        $display("cycle %0d: mismatch %b x %b", cycle, mismatch, gate_x);
        u_out.compare(mismatch, gate_x, 1'b1);
      end
    end
  end

  // Stream counts per format, from the RTL side of the comparison
  integer beats = 0;
  integer packets = 0;
  integer wide_packets = 0;
  integer narrow_beats = 0;
  integer wide_beats = 0;
  integer narrow_sample_beats = 0;
  integer wide_sample_beats = 0;
  integer truncated_narrow = 0;
  integer truncated_wide = 0;
  integer aborted_narrow = 0;
  integer aborted_wide = 0;
  integer dropped = 0;
  integer format_errors = 0;
  reg open = 1'b0;
  reg open_wide = 1'b0;
  reg [AxisDataW-1:0] open_header;
  integer open_samples = 0;
  integer open_line;
  reg line_wide[0:Lines-1];
  reg line_sent[0:Lines-1];

  // Line events as the bench drove them, and the trailer flags they set
  integer fired_count = 0;
  integer closed_count = 0;
  integer edge_cycle = 0;
  integer quiet_until = 0;
  integer fire_cycle[0:Lines-1];
  reg expect_lane[0:Lines-1];
  reg expect_oow[0:Lines-1];
  reg expect_acquired[0:Lines-1];
  integer flag_errors = 0;
  integer flagged_lane = 0;
  integer flagged_oow = 0;
  integer flagged_acquired = 0;
  integer checked_trailers = 0;

  // Report a stream that breaks the packet rules of the output stream
  task automatic stream_error(input [1023:0] reason);
    begin
      format_errors = format_errors + 1;
      if (format_errors <= 5) begin
        $display("cycle %0d: %0s", cycle, reason);
      end
    end
  endtask

  // Compare one trailer flag with the events driven while its line was open
  task automatic flag_check(input [255:0] name, input integer bit_index, input logic expected);
    begin
      if (axis_tdata[bit_index] !== expected) begin
        flag_errors = flag_errors + 1;
        if (flag_errors <= 5) begin
          $display("cycle %0d: line %0d trailer bit %0d (%0s) is %b, the driven events give %b",
                   cycle, open_line, bit_index, name, axis_tdata[bit_index], expected);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && axis_tvalid && axis_tready) begin
      beats = beats + 1;

      // Check a header against the line that was fired
      if (axis_tuser == UserHeader) begin
        if (open) begin
          stream_error("header inside an open packet");
        end
        open = 1'b1;
        open_wide = axis_tdata[HeaderWide];
        open_header = axis_tdata;
        open_samples = 0;
        open_line = (int'(axis_tdata[15:0]) - int'(FirstFrame)) * 8 + (int'(axis_tdata[25:16]) - 1) / 3;
        dropped = dropped + int'(axis_tdata[60:53]);
        if (open_line < 0 || open_line >= Lines) begin
          stream_error("header of a line never fired");
        end else begin
          line_sent[open_line] = 1'b1;
        end
        if (open_line >= 0 && open_line < Lines && open_wide !== line_wide[open_line]) begin
          $display("  line %0d fired with WIDE %0d, header bit 61 is %0d",
                   open_line, line_wide[open_line], open_wide);
          stream_error("header format differs from the fired line");
        end
      end

      // Count beats by the format of their packet
      if (open_wide) begin
        wide_beats = wide_beats + 1;
      end else begin
        narrow_beats = narrow_beats + 1;
      end
      if (axis_tuser == UserSample) begin
        if (!open) begin
          stream_error("sample beat outside a packet");
        end
        open_samples = open_samples + 1;
        if (open_wide) begin
          wide_sample_beats = wide_sample_beats + 1;
        end else begin
          narrow_sample_beats = narrow_sample_beats + 1;
        end
      end

      // Check a trailer against its header and its sample beats
      if (axis_tuser == UserTrailer) begin
        if (!open) begin
          stream_error("trailer outside a packet");
        end
        if (axis_tdata[TrailerWide] !== open_wide) begin
          stream_error("trailer format differs from the header");
        end
        if (axis_tdata[47:32] !== open_header[15:0] || axis_tdata[57:48] !== open_header[25:16]) begin
          stream_error("trailer indices differ from the header");
        end
        if (open_samples != (open_wide ? int'(axis_tdata[15:0]) : (int'(axis_tdata[15:0]) + 1) / 2)) begin
          $display("  %0d sample beats for a count of %0d, wide %0d", open_samples,
                   axis_tdata[15:0], open_wide);
          stream_error("sample beats differ from the trailer count");
        end
        if (!axis_tlast) begin
          stream_error("trailer without TLAST");
        end
        if (open_line >= 0 && open_line < Lines) begin
          flag_check("lane event", TrailerLaneEvent, expect_lane[open_line]);
          flag_check("out of window", TrailerOutOfWindow, expect_oow[open_line]);
          flag_check("acquired", TrailerAcquired, expect_acquired[open_line]);
          checked_trailers = checked_trailers + 1;
          flagged_lane = flagged_lane + expect_lane[open_line];
          flagged_oow = flagged_oow + expect_oow[open_line];
          flagged_acquired = flagged_acquired + expect_acquired[open_line];
        end
        packets = packets + 1;
        wide_packets = wide_packets + open_wide;
        if (open_wide) begin
          truncated_wide = truncated_wide + axis_tdata[TrailerTruncated];
          aborted_wide = aborted_wide + axis_tdata[TrailerAborted];
        end else begin
          truncated_narrow = truncated_narrow + axis_tdata[TrailerTruncated];
          aborted_narrow = aborted_narrow + axis_tdata[TrailerAborted];
        end
        open = 1'b0;
      end
    end
  end

  // Hold TREADY low for a number of cycles
  task automatic stall(input integer count);
    begin
      @(negedge clk);
      axis_tready = 1'b0;
      repeat (count) @(negedge clk);
      axis_tready = 1'b1;
    end
  endtask

  // Wait, telling the event driver that no fire or line end comes before the wait is over
  task automatic idle(input integer count);
    begin
      quiet_until = now() + count;
      repeat (count) @(negedge clk);
    end
  endtask

  // Note the token that ends the open line
  task automatic line_end();
    begin
      closed_count = closed_count + 1;
      edge_cycle = now();
    end
  endtask

  // Draw line events, and give each one to the lines the trailer rules name
  integer event_seed = 7;
  integer event_due = 0;
  integer event_held = 0;
  integer event_choice;
  integer event_age;
  integer event_open;
  integer event_line;
  integer oow_none = 0;
  integer oow_single_recent = 0;
  integer oow_single_settled = 0;
  integer oow_pair_recent = 0;
  integer oow_pair_settled = 0;
  integer lane_events = 0;
  integer acquired_events = 0;
  reg events_on = 1'b0;

  // An event is held back near a fire, a line end or the 512-cycle mark, because the cycle in
  // which jbf_out takes those is not visible at its ports.
  function automatic logic event_clear(input integer at, input integer age);
    event_clear = at - edge_cycle >= EdgeGuard && quiet_until - at >= EdgeGuard &&
        (age <= YoungCycles - EdgeGuard || age >= YoungCycles + EdgeGuard);
  endfunction

  always @(negedge clk) begin
    #1;
    oow = '0;
    afe_event = '0;
    event_open = fired_count - closed_count;
    event_age = fired_count > 0 ? now() - fire_cycle[fired_count-1] : 2 * YoungCycles;
    if (events_on && now() >= event_due && !event_clear(now(), event_age)) begin
      event_held = event_held + (now() == event_due);
    end else if (events_on && now() >= event_due) begin
      event_choice = {$random(event_seed)} % 16;
      if (event_choice < 12) begin
        oow = LaneOne << ({$random(event_seed)} % NumLanes);
        if (event_open == 0) begin
          oow_none = oow_none + 1;
        end else if (event_open == 1 && event_age < YoungCycles) begin
          oow_single_recent = oow_single_recent + 1;
        end else if (event_open == 1) begin
          oow_single_settled = oow_single_settled + 1;
          expect_oow[fired_count-1] = 1'b1;
        end else if (event_age < YoungCycles) begin
          oow_pair_recent = oow_pair_recent + 1;
          expect_oow[closed_count] = 1'b1;
        end else begin
          oow_pair_settled = oow_pair_settled + 1;
          expect_oow[fired_count-1] = 1'b1;
        end
      end else begin
        // Lane events and acquisitions mark every open line
        if (event_choice < 14) begin
          afe_event.mark = LaneOne << ({$random(event_seed)} % NumLanes);
          lane_events = lane_events + 1;
        end else begin
          afe_event.acquired = 1'b1;
          acquired_events = acquired_events + 1;
        end
        for (event_line = closed_count; event_line < fired_count; event_line = event_line + 1) begin
          if (event_choice < 14) begin
            expect_lane[event_line] = 1'b1;
          end else begin
            expect_acquired[event_line] = 1'b1;
          end
        end
      end
      event_due = now() + EventGapMin + {$random(event_seed)} % EventGapSpan;
    end
  end

  // Plan of one line
  integer plan_beams;
  integer plan_decim;
  integer plan_per_beam;
  integer plan_abort_at;
  integer plan_stall;
  reg plan_empty;
  reg plan_overlap;
  reg plan_early;
  reg plan_flip;

  function automatic logic special(input integer n);
    special = n == WideTruncLine || n == WideAbortLine || n == NarrowAbortLine ||
        n == NarrowTruncLine || n == WideEmptyLine || n == NarrowEmptyLine ||
        n == WideEarlyAbortLine || n == EarlyNextLine;
  endfunction

  // Choose the shape of one line
  task automatic plan(input integer n);
    begin
      plan_beams = 1 + n % 4;
      plan_decim = (n + n / 4) % 4;
      plan_per_beam = 1 + (n * 7) % 12;
      plan_abort_at = -1;
      plan_empty = 1'b0;
      plan_early = 1'b0;
      plan_stall = n % 7 == 3 ? 200 : 0;
      plan_flip = n % 3 == 1;
      plan_overlap = n + 1 < Lines && !special(n) && !special(n + 1) &&
          (n % 4 == 2 || n % 7 == 0);
      case (n)
        WideTruncLine: begin
          // Queue past the wide format's 62 beats, and drop the next line whole
          plan_beams = 4;
          plan_per_beam = 20;
          plan_stall = 1700;
        end
        NarrowTruncLine: begin
          // Queue past the 16-bit format's 124 samples, and drop the lines fired in the stall
          plan_beams = 4;
          plan_per_beam = 36;
          plan_stall = 2700;
        end
        WideAbortLine, NarrowAbortLine: plan_abort_at = plan_per_beam / 2;
        WideEarlyAbortLine: plan_abort_at = 0;
        WideEmptyLine, NarrowEmptyLine: plan_empty = 1'b1;
        EarlyNextLine: begin
          // Fire the next line after the first sample, so that both stay open past 512 cycles
          plan_beams = 4;
          plan_per_beam = 16;
          plan_early = 1'b1;
        end
        default: ;
      endcase
    end
  endtask

  // Set up and fire one line, two cycles
  task automatic fire_line(input integer n);
    begin
      plan(n);
      line_wide[n] = FormatPattern[n];
      cfg.decim_log2 = 2'(plan_decim);
      cfg.out_wide = FormatPattern[n];
      line = '0;
      line.frame_index = FirstFrame + 16'(n / 8);
      line.firing_index = 10'((n % 8) * 3 + 1);
      line.first_beam = 12'((n * 389) % 4096);
      line.scan.beam_count_m1 = 2'(plan_beams - 1);
      if (plan_empty) begin
        line.scan.depth = DepthW'((1 << plan_decim) - 1);
      end else begin
        line.scan.depth = DepthW'((plan_per_beam << plan_decim) + (n % 2));
      end
      @(negedge clk);
      fire = 1'b1;
      fire_cycle[n] = now();
      fired_count = fired_count + 1;
      edge_cycle = now();
      @(negedge clk);
      fire = 1'b0;
    end
  endtask

  // Draw a sample component in the line's format, with the clamp values now and then
  function automatic logic signed [OutWideW-1:0] component(input logic wide, input logic extreme,
                                                           input logic negative);
    logic signed [OutWideW-1:0] value;
    value = $random(seed);
    if (wide) begin
      if (extreme) begin
        value = negative ? WideLow : WideHigh;
      end else if (value > WideHigh) begin
        value = WideHigh;
      end
    end else begin
      if (extreme) begin
        value = negative ? -32'sd32768 : 32'sd32767;
      end else begin
        value = {{(OutWideW - IqW){value[IqW-1]}}, value[IqW-1:0]};
      end
    end
    component = value;
  endfunction

  integer k;
  integer m;
  integer b;
  integer wide_lines = 0;
  integer format_changes = 0;
  reg fired_next;
  reg aborted;
  reg extreme;
  reg line_format;
  reg failed;
  initial begin
    for (k = 0; k < Lines; k = k + 1) begin
      line_sent[k] = 1'b0;
      expect_lane[k] = 1'b0;
      expect_oow[k] = 1'b0;
      expect_acquired[k] = 1'b0;
    end
    cfg = '0;
    line = '0;
    sample = '0;
    afe_event = '0;

    // Reset with every flop unknown
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    events_on = 1'b1;
    idle(20);

    fired_next = 1'b0;
    for (k = 0; k < Lines; k = k + 1) begin
      // Fire the line unless the previous one fired it while draining
      if (!fired_next) begin
        fire_line(k);
      end else begin
        plan(k);
      end
      fired_next = 1'b0;
      line_format = FormatPattern[k];
      wide_lines = wide_lines + line_format;
      if (k > 0 && line_format != FormatPattern[k-1]) begin
        format_changes = format_changes + 1;
      end
      $display("line %0d: %0s, %0d beams, %0d samples per beam, decimation %0d%0s%0s%0s%0s",
               k, line_format ? "wide" : "16-bit", plan_beams, plan_empty ? 0 : plan_per_beam,
               1 << plan_decim, plan_overlap ? ", next fired while draining" : "",
               plan_early ? ", next fired after the first sample" : "",
               plan_flip ? ", WIDE toggled in the line" : "",
               plan_abort_at >= 0 ? ", aborted" : "");
      $fflush;
      idle(FireToSample);
      if (plan_stall > 0) begin
        fork
          stall(plan_stall);
        join_none
      end

      // Close an empty line with its end marker
      if (plan_empty) begin
        sample.kind = OutEnd;
        sample.wide = line_format;
        line_end();
        @(negedge clk);
        sample = '0;
        idle(TokenSpacing - 1);
      end

      // Send the samples of every beam, or abort in the line
      aborted = 1'b0;
      for (m = 0; m < plan_per_beam && !aborted && !plan_empty; m = m + 1) begin
        // Change the register in mid-line, which the open line must ignore
        if (plan_flip && m == plan_per_beam / 2) begin
          cfg.out_wide = !line_format;
        end
        for (b = 0; b < plan_beams && !aborted; b = b + 1) begin
          aborted = m == plan_abort_at && b == 0;
          if (aborted) begin
            sample.kind = OutAbort;
          end else begin
            sample.kind = OutSample;
          end
          sample.beam = BeamW'(b);
          sample.sample_first = m == 0;
          sample.sample_last = m == plan_per_beam - 1;
          sample.wide = line_format;
          extreme = (m + b + k) % 11 == 5;
          sample.i = component(line_format, extreme, (m + k) % 2 == 1);
          sample.q = component(line_format, extreme, (m + k) % 2 == 0);
          saturated = extreme || (k * 13 + m) % 29 == 0;
          lag_error = m == 1 && b == 0 && k % 5 == 2;
          if (aborted || (m == plan_per_beam - 1 && b == plan_beams - 1)) begin
            line_end();
          end
          @(negedge clk);
          sample = '0;
          saturated = 1'b0;
          lag_error = 1'b0;

          // Fire the next line in the gap after the first token of the last group, or of the first
          if ((plan_overlap && m == plan_per_beam - 1 && b == 0) ||
              (plan_early && m == 0 && b == 0)) begin
            fire_line(k + 1);
            plan(k);
            fired_next = 1'b1;
            idle(TokenSpacing - 3);
          end else begin
            idle(TokenSpacing - 1);
          end
        end
      end
      if (!fired_next) begin
        idle(100);
      end
    end
    idle(3000);

    $display("%0d lines fired, %0d wide, %0d in another format than the line before", Lines,
             wide_lines, format_changes);
    $display("%0d packets, %0d wide; %0d lines dropped", packets, wide_packets, dropped);
    for (k = 0; k < Lines; k = k + 1) begin
      if (!line_sent[k]) begin
        $display("  line %0d (%0s) dropped", k, line_wide[k] ? "wide" : "16-bit");
      end
    end
    $display("16-bit packets: %0d beats, %0d sample beats, %0d truncated, %0d aborted",
             narrow_beats, narrow_sample_beats, truncated_narrow, aborted_narrow);
    $display("wide packets: %0d beats, %0d sample beats, %0d truncated, %0d aborted",
             wide_beats, wide_sample_beats, truncated_wide, aborted_wide);
    $display("out-of-window events: %0d with no line open, %0d with one in its first 512 cycles,",
             oow_none, oow_single_recent);
    $display("  %0d with one past them, %0d with two and the younger in its first 512 cycles,",
             oow_single_settled, oow_pair_recent);
    $display("  %0d with two and the younger past them", oow_pair_settled);
    $display("%0d lane events, %0d acquisitions, %0d events held back near an edge", lane_events,
             acquired_events, event_held);
    $display("%0d trailers checked: %0d with a lane event, %0d out of window, %0d acquired",
             checked_trailers, flagged_lane, flagged_oow, flagged_acquired);

    // Report every failed check
    failed = 1'b0;
    if (wide_packets == 0 || wide_sample_beats == 0 || narrow_sample_beats == 0) begin
      $display("FAIL out: %0d wide packets, %0d wide and %0d 16-bit sample beats, both formats needed",
               wide_packets, wide_sample_beats, narrow_sample_beats);
      failed = 1'b1;
    end
    if (packets + dropped != Lines || open) begin
      $display("FAIL out: %0d packets and %0d dropped lines for %0d fired", packets, dropped, Lines);
      failed = 1'b1;
    end
    if (format_errors != 0) begin
      $display("FAIL out: %0d beats break the packet rules", format_errors);
      failed = 1'b1;
    end
    if (oow_single_recent == 0 || oow_single_settled == 0 || oow_pair_recent == 0 ||
        oow_pair_settled == 0) begin
      $display("FAIL out: out-of-window cases %0d, %0d, %0d and %0d, each one needed",
               oow_single_recent, oow_single_settled, oow_pair_recent, oow_pair_settled);
      failed = 1'b1;
    end
    if (flagged_oow == 0 || flagged_oow == checked_trailers) begin
      $display("FAIL out: %0d of %0d trailers expect the out-of-window flag, both values needed",
               flagged_oow, checked_trailers);
      failed = 1'b1;
    end
    if (flag_errors != 0) begin
      $display("FAIL out: %0d trailer flags differ from the events driven", flag_errors);
      failed = 1'b1;
    end
    if (errors != 0) begin
      $display("FAIL out: %0d cycles with a mismatch or an unknown output", errors);
      $display("  %0d cycles with a mismatch, %0d with an unknown output, the last at cycle %0d",
               mismatches, unknowns, last_unknown);
      failed = 1'b1;
    end
    if (!failed) begin
      $display("PASS out: %0d cycles compared, %0d packets, %0d beats (%0d 16-bit, %0d wide)",
               cycle, packets, beats, narrow_beats, wide_beats);
    end
    $finish;
  end

endmodule
