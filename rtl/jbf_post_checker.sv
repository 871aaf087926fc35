// Post filter assertions

`ifndef SYNTHESIS
// The reset is sampled by the assertions, which is not a second use as a flop reset
/* verilator lint_off SYNCASYNCNET */
module jbf_post_checker
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
#(
    parameter int unsigned DataW = 30
) (
    input logic                     clk,
    input logic                     rst_n,
    input post_cfg_t                regs_post_cfg_q,
    input logic                     seq_all_fire_q,
    // Only depth and beam_count_m1 are used
    /* verilator lint_off UNUSEDSIGNAL */
    input line_desc_t               seq_all_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    // The sample values are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input beam_sample_t             sum_post_sample_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     in_data,
    input logic         [      1:0] line_count_q,
    input logic signed  [DataW-1:0] result_i_q,
    input logic signed  [DataW-1:0] result_q_q,
    input out_sample_t              post_out_sample_q,
    input logic                     post_all_saturated_q
);

  localparam int unsigned TokenSpacing = 16;
  localparam int unsigned Centre = (Hb2Taps - 1) / 2;
  localparam int unsigned Products = (Hb2Taps + 1) / 4 + 1;
  localparam int unsigned CascadeGainLimit = 158;
  localparam int unsigned OutGainW = 16;
  localparam int unsigned LineSlots = 2;

  // Cycles from sum_post_sample_q to post_out_sample_q, and from the filter result to the output
  localparam int unsigned Latency = 21;
  localparam int unsigned GainLatency = 4;
  // Expected tokens enter at the cycle after the registered input and leave with the output
  localparam int unsigned ExpectDepth = Latency - 1;
  localparam int unsigned ResultStage = ExpectDepth - 1 - GainLatency;

  // Input of each beam that sends output 0 at decimation 2, 4 and 8 (31 HB2 taps)
  localparam int unsigned FirstOutput1 = 15;
  localparam int unsigned FirstOutput2 = 46;
  localparam int unsigned FirstOutput3 = 108;

  // The product p = y * g has 20 fraction bits, the wide output keeps 16
  localparam int unsigned NarrowShift = 20;
  localparam int unsigned WideShift = 4;
  localparam longint NarrowMax = 32767;
  localparam longint NarrowMin = -32768;
  localparam longint WideMax = 32767 * 65536;
  localparam longint WideMin = -32768 * 65536;

  typedef struct packed {
    logic [DepthW-1:0] out_count;
    logic [1:0] decim_log2;
    logic [OutGainW-1:0] gain;
    logic wide;
    logic [BeamW-1:0] beam_last;
  } line_t;

  // A token whose kind or line is unknown is not compared. The reset value is an idle token.
  typedef struct packed {
    logic kind_unknown;
    logic line_unknown;
    out_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic close;
    logic [DepthW-1:0] out_count;
    logic [BeamW-1:0] beam_last;
    logic wide;
    logic [OutGainW-1:0] gain;
    logic saturated;
    logic signed [OutWideW-1:0] i;
    logic signed [OutWideW-1:0] q;
  } expect_t;

  // Own line queue and sample counts, from the fire and input handshakes
  typedef struct packed {
    beam_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
  } in_token_t;

  in_token_t in_token_q;
  line_t line_new;
  line_t [LineSlots:0] wait_line_q;
  logic [1:0] wait_count_q;
  logic [1:0] wait_count_next;
  line_t wait_head;
  logic wait_push;
  logic wait_pop;
  logic [DepthW-1:0] input_index_q[NumBeams];
  logic token_data;
  logic token_abort;
  logic token_line_end;
  logic [DepthW-1:0] token_index;
  logic [DepthW-1:0] token_first;
  logic [DepthW-1:0] token_offset;
  logic [DepthW-1:0] token_output;
  logic token_due;
  expect_t token_expect;
  expect_t expect_q[ExpectDepth];
  expect_t result_expect;
  logic result_saturated_i;
  logic result_saturated_q;
  // The gain of the expected token is used only at the result stage
  /* verilator lint_off UNUSEDSIGNAL */
  expect_t want;
  /* verilator lint_on UNUSEDSIGNAL */

  // Samples of each beam seen at the output in the current line
  logic [DepthW-1:0] output_count_q[NumBeams];
  logic [DepthW-1:0] output_count[NumBeams];
  logic line_samples_ok;

  out_kind_e post_out_kind;
  logic out_sample;
  logic line_start;
  logic sample_seen_q;
  logic sample_wide_q;

  logic [31:0] abs_sum;

  logic [4:0] since_sample_q;
  logic [4:0] since_output_q;

  // Round half away from zero, dropping shift bits of p
  function automatic longint round_away(input longint p, input int unsigned shift);
    longint magnitude;
    magnitude = p < 0 ? -p : p;
    magnitude = (magnitude + (longint'(1) <<< (shift - 1))) >>> shift;
    return p < 0 ? -magnitude : magnitude;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    return value > high ? high : (value < low ? low : value);
  endfunction

  // Apply the output gain of the specification to one filter output
  function automatic logic signed [OutWideW-1:0] gain_value(
      input logic signed [DataW-1:0] y, input logic [OutGainW-1:0] gain, input logic wide,
      output logic saturated);
    longint product;
    longint rounded;
    longint clamped;
    product = longint'(y) * longint'({1'b0, gain});
    if (wide) begin
      rounded = round_away(product, WideShift);
      clamped = clamp(rounded, WideMin, WideMax);
    end else begin
      rounded = round_away(product, NarrowShift);
      clamped = clamp(rounded, NarrowMin, NarrowMax);
    end
    saturated = clamped != rounded;
    return OutWideW'(clamped);
  endfunction

  // Check the half-band shape the datapath relies on
  initial begin
    assert (Hb2Taps % 4 == 3)
    else $error("Hb2Taps must be 4k+3");
    assert (Products < TokenSpacing)
    else $error("HB2 needs more products than one token slot holds");
    assert (Hb2FracW == 15 && Hb2CoeffW <= 16)
    else $error("HB2 coefficient format outside the multiplier split");
    assert (Centre == 15)
    else $error("output schedule constants assume 31 HB2 taps");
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

  // Register the input token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_token_q <= '0;
    end else begin
      in_token_q.kind <= sum_post_sample_q.kind;
      in_token_q.beam <= sum_post_sample_q.beam;
      in_token_q.sample_first <= sum_post_sample_q.sample_first;
      in_token_q.sample_last <= sum_post_sample_q.sample_last;
    end
  end

  // Decode the token against the oldest waiting line
  always_comb begin
    line_new.out_count = seq_all_line_q.scan.depth >> regs_post_cfg_q.decim_log2;
    line_new.decim_log2 = regs_post_cfg_q.decim_log2;
    line_new.gain = regs_post_cfg_q.out_gain;
    line_new.wide = regs_post_cfg_q.out_wide;
    line_new.beam_last = seq_all_line_q.scan.beam_count_m1;
    wait_head = wait_line_q[0];

    token_data = in_token_q.kind == BeamData;
    token_abort = in_token_q.kind == BeamAbort;
    token_line_end = token_abort ||
        (token_data && in_token_q.sample_last && in_token_q.beam == wait_head.beam_last);
    token_index = in_token_q.sample_first ? '0 : input_index_q[in_token_q.beam];

    // Output m is sent at input D m + P
    unique case (wait_head.decim_log2)
      2'd0: token_first = '0;
      2'd1: token_first = DepthW'(FirstOutput1);
      2'd2: token_first = DepthW'(FirstOutput2);
      default: token_first = DepthW'(FirstOutput3);
    endcase
    token_offset = token_index - token_first;
    token_due = token_index >= token_first &&
        (token_offset & ((DepthW'(1) << wait_head.decim_log2) - DepthW'(1))) == '0;
    token_output = token_offset >> wait_head.decim_log2;

    token_expect = '0;
    token_expect.kind_unknown = token_data && wait_count_q == 2'd0;
    token_expect.line_unknown = wait_count_q == 2'd0;
    token_expect.beam = in_token_q.beam;
    token_expect.out_count = wait_head.out_count;
    token_expect.beam_last = wait_head.beam_last;
    token_expect.wide = wait_head.wide;
    token_expect.gain = wait_head.gain;
    if (token_abort) begin
      token_expect.kind  = OutAbort;
      token_expect.close = 1'b1;
    end else if (token_data && token_due && token_output < wait_head.out_count) begin
      token_expect.kind = OutSample;
      token_expect.sample_first = token_output == '0;
      token_expect.sample_last = token_output == wait_head.out_count - DepthW'(1);
      token_expect.close = token_expect.sample_last && in_token_q.beam == wait_head.beam_last;
    end else if (token_data && token_line_end && wait_head.out_count == '0) begin
      token_expect.kind = OutEnd;
      token_expect.sample_last = 1'b1;
      token_expect.close = 1'b1;
    end else begin
      token_expect.kind = OutIdle;
    end

    wait_push = seq_all_fire_q;
    wait_pop = token_line_end && wait_count_q != 2'd0;
    wait_count_next = wait_count_q + 2'(wait_push) - 2'(wait_pop);
  end

  // Keep the fired lines that wait for their samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_line_q  <= '0;
      wait_count_q <= 2'd0;
    end else begin
      if (wait_pop) begin
        for (int k = 0; k < LineSlots; k++) begin
          wait_line_q[k] <= wait_line_q[k+1];
        end
      end
      if (wait_push && wait_count_q - 2'(wait_pop) <= 2'(LineSlots)) begin
        wait_line_q[wait_count_q-2'(wait_pop)] <= line_new;
      end
      // Hold the count at three, one past the queue of the design
      if (!(wait_push && !wait_pop && wait_count_q == 2'd3)) begin
        wait_count_q <= wait_count_next;
      end
    end
  end

  // Count the input samples of each beam
  for (genvar b = 0; b < NumBeams; b++) begin : g_input_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        input_index_q[b] <= '0;
      end else if (token_data && in_token_q.beam == BeamW'(b)) begin
        input_index_q[b] <= token_index + DepthW'(1);
      end
    end
  end

  // Fill in the sample value from the filter result, by the gain of the specification
  always_comb begin
    result_expect = expect_q[ResultStage];
    result_saturated_i = 1'b0;
    result_saturated_q = 1'b0;
    if (result_expect.kind == OutSample) begin
      result_expect.i =
          gain_value(result_i_q, result_expect.gain, result_expect.wide, result_saturated_i);
      result_expect.q =
          gain_value(result_q_q, result_expect.gain, result_expect.wide, result_saturated_q);
      result_expect.saturated = result_saturated_i || result_saturated_q;
    end
  end

  // Carry the expected tokens to the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < ExpectDepth; k++) begin
        expect_q[k] <= '0;
      end
    end else begin
      expect_q[0] <= token_expect;
      for (int k = 1; k < ExpectDepth; k++) begin
        expect_q[k] <= (k == ResultStage + 1) ? result_expect : expect_q[k-1];
      end
    end
  end

  // Decode the output token
  always_comb begin
    want = expect_q[ExpectDepth-1];
    post_out_kind = post_out_sample_q.kind;
    out_sample = post_out_kind == OutSample;
    // The first output of a line is sample 0 of beam 0
    line_start = post_out_sample_q.sample_first && post_out_sample_q.beam == '0;
  end

  // Count the output samples of each beam until the token that closes the line
  always_comb begin
    line_samples_ok = 1'b1;
    for (int b = 0; b < NumBeams; b++) begin
      output_count[b] = output_count_q[b] +
          DepthW'(out_sample && post_out_sample_q.beam == BeamW'(b));
      if (b <= int'(want.beam_last) && output_count[b] != want.out_count) begin
        line_samples_ok = 1'b0;
      end
    end
  end

  for (genvar b = 0; b < NumBeams; b++) begin : g_output_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        output_count_q[b] <= '0;
      end else if (want.close) begin
        output_count_q[b] <= '0;
      end else begin
        output_count_q[b] <= output_count[b];
      end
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

  // Check the line queue against the fired lines that still wait for their last input
  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n) line_count_q == wait_count_q)
  else
    $error("post line count %0d, but %0d fired lines wait for samples", line_count_q, wait_count_q);

  // Check every token against the input that causes it, Latency cycles earlier
  a_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.kind_unknown |-> post_out_kind == want.kind)
  else $error("post output kind %0d, want %0d", post_out_kind, want.kind);

  a_token_wide :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.line_unknown && want.kind != OutIdle |-> post_out_sample_q.wide == want.wide)
  else $error("post output token not in the format of its line");

  a_sample_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.line_unknown && (want.kind == OutSample || want.kind == OutEnd) |->
      post_out_sample_q.beam == want.beam &&
      post_out_sample_q.sample_first == want.sample_first &&
      post_out_sample_q.sample_last == want.sample_last)
  else
    $error(
        "post output beam %0d first %0d last %0d, want beam %0d first %0d last %0d",
        post_out_sample_q.beam,
        post_out_sample_q.sample_first,
        post_out_sample_q.sample_last,
        want.beam,
        want.sample_first,
        want.sample_last
    );

  // Check the gain, rounding and clamp from the unsaturated filter result
  a_sample_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.line_unknown && want.kind == OutSample && out_sample |->
      post_out_sample_q.i == want.i && post_out_sample_q.q == want.q)
  else
    $error(
        "post output I %0d Q %0d, want %0d and %0d",
        post_out_sample_q.i,
        post_out_sample_q.q,
        want.i,
        want.q
    );

  a_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.kind_unknown |-> post_all_saturated_q == want.saturated)
  else $error("post saturation flag %0d, want %0d", post_all_saturated_q, want.saturated);

  // A line that ends normally delivers depth >> decim_log2 samples of every beam
  a_line_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    !want.line_unknown && want.close && want.kind != OutAbort |-> line_samples_ok)
  else $error("post line closed without %0d samples on each of its beams", want.out_count);

  // Check the output values against the clamp of their format
  a_wide_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sample && post_out_sample_q.wide |->
      post_out_sample_q.i <= OutWideW'(WideMax) && post_out_sample_q.q <= OutWideW'(WideMax))
  else $error("wide output sample above the clamp");

  a_narrow_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sample && !post_out_sample_q.wide |->
      post_out_sample_q.i >= OutWideW'(NarrowMin) && post_out_sample_q.i <= OutWideW'(NarrowMax) &&
      post_out_sample_q.q >= OutWideW'(NarrowMin) && post_out_sample_q.q <= OutWideW'(NarrowMax))
  else $error("16-bit output sample not sign-extended");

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

bind jbf_post jbf_post_checker #(
    .DataW(DataW)
) u_jbf_post_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_post_cfg_q     (regs_post_cfg_q),
    .seq_all_fire_q      (seq_all_fire_q),
    .seq_all_line_q      (seq_all_line_q),
    .sum_post_sample_q   (sum_post_sample_q),
    .in_data             (in_data),
    .line_count_q        (line_count_q),
    .result_i_q          (result_q.i),
    .result_q_q          (result_q.q),
    .post_out_sample_q   (post_out_sample_q),
    .post_all_saturated_q(post_all_saturated_q)
);
`endif
