// Gate-level bench: output stream

`timescale 1ns / 1ps
`include `WIDTHS

module tb_gate_out
  import jbf_pkg::*;
;

  localparam int unsigned Lines = 24;
  localparam int unsigned TokenSpacing = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg checking = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer mismatches = 0;
  integer unknowns = 0;
  integer last_unknown = 0;
  integer beats = 0;
  integer packets = 0;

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

  always #5 clk = !clk;

  // Compare on every cycle after reset, and count the stream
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

  always @(posedge clk) begin
    if (rst_n && axis_tvalid && axis_tready) begin
      beats <= beats + 1;
      packets <= packets + axis_tlast;
    end
  end

  // Stall the stream for a while on every seventh line
  task automatic stall(input integer count);
    begin
      @(negedge clk);
      axis_tready = 1'b0;
      repeat (count) @(negedge clk);
      axis_tready = 1'b1;
    end
  endtask

  integer k;
  integer beams;
  integer per_beam;
  integer m;
  integer b;
  reg aborted;
  initial begin
    cfg = '0;
    line = '0;
    sample = '0;
    afe_event = '0;

    // Reset with every flop unknown
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (20) @(negedge clk);

    for (k = 0; k < Lines; k = k + 1) begin
      // Fire a line of one to four beams at decimation 1 to 8
      beams = 1 + k % 4;
      cfg.decim_log2 = 2'(k % 4);
      per_beam = 1 + (k * 7) % 12;
      line = '0;
      line.frame_index = 16'h1200 + 16'(k / 8);
      line.firing_index = 10'((k % 8) * 3 + 1);
      line.first_beam = 12'((k * 389) % 4096);
      line.scan.beam_count_m1 = 2'(beams - 1);
      line.scan.depth = DepthW'((per_beam << (k % 4)) + (k % 2));
      @(negedge clk);
      fire = 1'b1;
      @(negedge clk);
      fire = 1'b0;
      repeat (64) @(negedge clk);
      if (k % 7 == 3) begin
        fork
          stall(200);
        join_none
      end

      // Send the samples of every beam, or abort line 11 in its middle
      aborted = 1'b0;
      for (m = 0; m < per_beam && !aborted; m = m + 1) begin
        for (b = 0; b < beams && !aborted; b = b + 1) begin
          aborted = k == 11 && m == per_beam / 2;
          if (aborted) begin
            sample.kind = OutAbort;
          end else begin
            sample.kind = OutSample;
          end
          sample.beam = BeamW'(b);
          sample.sample_first = m == 0;
          sample.sample_last = m == per_beam - 1;
          sample.i = IqW'(k * 4099 + m * 257 + b * 31);
          sample.q = IqW'(-(k * 3001) + m * 113 - b * 7);
          saturated = (k * 13 + m) % 29 == 0;
          lag_error = m == 1 && b == 0 && k % 5 == 2;
          @(negedge clk);
          sample = '0;
          saturated = 1'b0;
          lag_error = 1'b0;
          repeat (TokenSpacing - 1) @(negedge clk);
        end
      end
      repeat (100) @(negedge clk);
    end
    repeat (3000) @(negedge clk);

    if (packets < Lines - 1) begin
      $display("FAIL out: %0d packets, expected at least %0d", packets, Lines - 1);
    end else if (errors != 0) begin
      $display("FAIL out: %0d cycles with a mismatch or an unknown output", errors);
      $display("  %0d cycles with a mismatch, %0d with an unknown output, the last at cycle %0d",
               mismatches, unknowns, last_unknown);
    end else begin
      $display("PASS out: %0d cycles compared, %0d packets, %0d beats", cycle, packets, beats);
    end
    $finish;
  end

endmodule
