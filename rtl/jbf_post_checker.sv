// Post filter assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_post_checker
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_data,
    input logic        [1:0] line_count_q,
    input logic              line_push,
    input logic              line_pop,
    // The last-sample flag is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input out_sample_t       post_out_sample_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              post_all_saturated_q
);

  localparam int unsigned TokenSpacing = 16;
  localparam int unsigned Centre = (Hb2Taps - 1) / 2;
  localparam int unsigned Products = (Hb2Taps + 1) / 4 + 1;
  localparam int unsigned CascadeGainLimit = 158;

  // Clamp limits of the two output formats
  localparam logic signed [OutWideW-1:0] NarrowMax = OutWideW'(32767);
  localparam logic signed [OutWideW-1:0] NarrowMin = -OutWideW'(32768);
  localparam logic signed [OutWideW-1:0] WideMax = OutWideW'(32767) <<< OutWideFracW;
  localparam logic signed [OutWideW-1:0] WideMin = -(OutWideW'(32768) <<< OutWideFracW);

  out_kind_e post_out_kind;
  logic out_sample;
  logic line_start;
  logic at_limit_i;
  logic at_limit_q;
  logic sample_seen_q;
  logic sample_wide_q;

  logic [31:0] abs_sum;

  logic [4:0] since_sample_q;
  logic [4:0] since_output_q;

  // Check the half-band shape the datapath relies on
  initial begin
    assert (Hb2Taps % 4 == 3)
    else $error("Hb2Taps must be 4k+3");
    assert (Products < TokenSpacing)
    else $error("HB2 needs more products than one token slot holds");
    assert (Hb2FracW == 15 && Hb2CoeffW <= 16)
    else $error("HB2 coefficient format outside the multiplier split");
    abs_sum = 0;
    for (int k = 0; k < Hb2Taps; k++) begin
      abs_sum += 32'(Hb2Coeff[k] < 0 ? -Hb2Coeff[k] : Hb2Coeff[k]);
    end
    // A cube below 4 keeps three stages inside the two bits of filter headroom
    assert (abs_sum * 100 < CascadeGainLimit * (32'(1) << Hb2FracW))
    else $error("HB2 gain exceeds the filter headroom");
    for (int k = 0; k < Hb2Taps; k++) begin
      assert (Hb2Coeff[k] == Hb2Coeff[Hb2Taps-1-k])
      else $error("HB2 coefficient %0d is not symmetric", k);
      if (k != Centre && (k % 2) == 1) begin
        assert (Hb2Coeff[k] == 0)
        else $error("HB2 coefficient %0d should be zero", k);
      end
    end
  end

  // Decode the output token
  always_comb begin
    post_out_kind = post_out_sample_q.kind;
    out_sample = post_out_kind == OutSample;
    // The first output of a line is sample 0 of beam 0
    line_start = post_out_sample_q.sample_first && post_out_sample_q.beam == '0;
    if (post_out_sample_q.wide) begin
      at_limit_i = post_out_sample_q.i == WideMax || post_out_sample_q.i == WideMin;
      at_limit_q = post_out_sample_q.q == WideMax || post_out_sample_q.q == WideMin;
    end else begin
      at_limit_i = post_out_sample_q.i == NarrowMax || post_out_sample_q.i == NarrowMin;
      at_limit_q = post_out_sample_q.q == NarrowMax || post_out_sample_q.q == NarrowMin;
    end
  end

  // Measure the spacing of samples in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_sample_q <= 5'd31;
      since_output_q <= 5'd31;
    end else begin
      if (in_data) begin
        since_sample_q <= 5'd1;
      end else if (since_sample_q != 5'd31) begin
        since_sample_q <= since_sample_q + 5'd1;
      end
      if (post_out_kind == OutSample) begin
        since_output_q <= 5'd1;
      end else if (since_output_q != 5'd31) begin
        since_output_q <= since_output_q + 5'd1;
      end
    end
  end

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_data |-> since_sample_q >= 5'(TokenSpacing))
  else $error("post input samples closer than %0d cycles", TokenSpacing);

  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_out_kind == OutSample |-> since_output_q >= 5'(TokenSpacing))
  else $error("post output samples closer than %0d cycles", TokenSpacing);

  a_data_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) in_data |-> line_count_q != 2'd0)
  else $error("post sample with no fired line");

  a_line_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_push && !line_pop |-> line_count_q != 2'd2)
  else $error("post line queue overflow");

  a_line_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) line_count_q <= 2'd2);

  a_saturated_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_all_saturated_q |-> post_out_kind == OutSample);

  // Check the output values against the clamp of their format
  a_wide_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sample && post_out_sample_q.wide |->
      post_out_sample_q.i <= WideMax && post_out_sample_q.q <= WideMax)
  else $error("wide output sample above the clamp");

  a_narrow_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sample && !post_out_sample_q.wide |->
      post_out_sample_q.i >= NarrowMin && post_out_sample_q.i <= NarrowMax &&
      post_out_sample_q.q >= NarrowMin && post_out_sample_q.q <= NarrowMax)
  else $error("16-bit output sample not sign-extended");

  a_saturated_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_all_saturated_q |-> at_limit_i || at_limit_q)
  else $error("saturated output sample with neither component at a clamp limit");

  a_marker_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_sample |-> post_out_sample_q.i == '0 && post_out_sample_q.q == '0);

  // Every sample of a line carries the line's format
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_seen_q <= 1'b0;
      sample_wide_q <= 1'b0;
    end else if (out_sample) begin
      sample_seen_q <= 1'b1;
      sample_wide_q <= post_out_sample_q.wide;
    end
  end

  a_wide_within_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sample && !line_start && sample_seen_q |-> post_out_sample_q.wide == sample_wide_q)
  else $error("output sample format changed within a line");

endmodule

bind jbf_post jbf_post_checker u_jbf_post_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .in_data             (in_data),
    .line_count_q        (line_count_q),
    .line_push           (line_push),
    .line_pop            (line_pop),
    .post_out_sample_q   (post_out_sample_q),
    .post_all_saturated_q(post_all_saturated_q)
);
`endif
