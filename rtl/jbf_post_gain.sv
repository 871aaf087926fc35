// Post filter output gain, rounding and saturation in the line's format

module jbf_post_gain
  import jbf_pkg::*;
#(
    parameter int unsigned DataW = 30,
    parameter int unsigned DataFracW = 12,
    parameter int unsigned OutGainW = 16
) (
    input logic clk,
    input logic rst_n,

    // Filter result and its token
    input out_kind_e                  result_kind,
    input logic        [   BeamW-1:0] result_beam,
    input logic                       result_first,
    input logic                       result_last,
    input logic                       result_wide,
    input logic        [OutGainW-1:0] result_gain,
    input logic signed [   DataW-1:0] result_i_q,
    input logic signed [   DataW-1:0] result_q_q,

    output out_sample_t post_out_sample_q,
    output logic        post_all_saturated_q
);

  // Output gain, unsigned 8.8. The exact product p has DataFracW + OutGainFracW fraction bits.
  localparam int unsigned OutGainFracW = 8;
  localparam int unsigned GainLoW = DataW - 16;
  localparam int unsigned GainProductW = 32;
  // The sum of the high and low products is p >> GainLoW. The 16-bit format drops GainShift more
  // bits of it.
  localparam int unsigned GainShift = DataFracW + OutGainFracW - GainLoW;
  localparam logic signed [GainProductW-1:0] GainHalf = GainProductW'(1) <<< (GainShift - 1);
  localparam int unsigned RoundedW = GainProductW - GainShift;
  // The wide format drops WideShift bits of p. The WideLowW low product bits between its LSB and
  // the LSB of the sum extend the sum to the wide value.
  localparam int unsigned WideShift = DataFracW + OutGainFracW - OutWideFracW;
  localparam int unsigned WideLowW = GainLoW - WideShift;
  localparam int unsigned WideRoundW = GainProductW + WideLowW;

  // Clamp limits of the two formats, -32768 and 32767 output LSB
  localparam logic signed [WideRoundW-1:0] NarrowMax = WideRoundW'(32767);
  localparam logic signed [WideRoundW-1:0] NarrowMin = -WideRoundW'(32768);
  localparam logic signed [WideRoundW-1:0] WideMax = WideRoundW'(32767) <<< OutWideFracW;
  localparam logic signed [WideRoundW-1:0] WideMin = -(WideRoundW'(32768) <<< OutWideFracW);
  localparam logic signed [OutWideW-1:0] NarrowOutMax = OutWideW'(NarrowMax);
  localparam logic signed [OutWideW-1:0] NarrowOutMin = OutWideW'(NarrowMin);
  localparam logic signed [OutWideW-1:0] WideOutMax = OutWideW'(WideMax);
  localparam logic signed [OutWideW-1:0] WideOutMin = OutWideW'(WideMin);

  typedef struct packed {
    out_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic wide;
  } post_token_t;

  post_token_t gain_token_a_q;
  post_token_t gain_token_b_q;
  post_token_t gain_token_c_q;
  logic signed [GainProductW-1:0] gain_hi_i_q;
  logic signed [GainProductW-1:0] gain_hi_q_q;
  logic [GainLoW+OutGainW-1:0] gain_lo_i_q;
  logic [GainLoW+OutGainW-1:0] gain_lo_q_q;
  logic signed [GainProductW-1:0] gain_sum_i_q;
  logic signed [GainProductW-1:0] gain_sum_q_q;
  logic gain_exact_i_q;
  logic gain_exact_q_q;
  logic [WideLowW-1:0] gain_wide_low_i_q;
  logic [WideLowW-1:0] gain_wide_low_q_q;
  logic gain_wide_carry_i_q;
  logic gain_wide_carry_q_q;
  // Rounded value in the token's format, the 16-bit one sign-extended: one register serves both
  logic signed [WideRoundW-1:0] gain_round_i_q;
  logic signed [WideRoundW-1:0] gain_round_q_q;
  logic signed [OutWideW-1:0] sat_i;
  logic signed [OutWideW-1:0] sat_q;
  logic sat_hit_i;
  logic sat_hit_q;

  // Round half away from zero to the 16-bit format. A negative sum whose discarded low product
  // bits are all zero takes one less bias, so that a negative half also rounds away from zero.
  function automatic logic signed [RoundedW-1:0] round_gain(
      input logic signed [GainProductW-1:0] sum, input logic exact);
    logic signed [GainProductW-1:0] bias;
    logic signed [GainProductW-1:0] biased;
    bias   = (sum < 0 && exact) ? GainHalf - GainProductW'(1) : GainHalf;
    biased = sum + bias;
    return RoundedW'(biased >>> GainShift);
  endfunction

  // Round the low product to the wide format: the bits above the wide LSB plus the rounding
  // step, which is 1 when the bits below reach one half (positive p) or pass it (negative p),
  // so that a half rounds away from zero. p is negative exactly when the high product is. A step
  // that wraps the low bits carries into the sum.
  function automatic logic [WideLowW:0] round_wide_low(input logic [GainLoW+OutGainW-1:0] lo,
                                                       input logic negative);
    logic step;
    step = lo[WideShift-1] && (!negative || lo[WideShift-2:0] != '0);
    return {(&lo[GainLoW-1:WideShift]) && step, lo[GainLoW-1:WideShift] + WideLowW'(step)};
  endfunction

  // Saturate a rounded value to the clamp of its format
  function automatic logic signed [OutWideW-1:0] clamp_out(
      input logic signed [WideRoundW-1:0] value, input logic wide);
    logic signed [OutWideW-1:0] clamped;
    if (wide) begin
      clamped = OutWideW'(value);
      if (value > WideMax) begin
        clamped = WideOutMax;
      end else if (value < WideMin) begin
        clamped = WideOutMin;
      end
    end else begin
      clamped = OutWideW'($signed(value[IqW-1:0]));
      if (value > NarrowMax) begin
        clamped = NarrowOutMax;
      end else if (value < NarrowMin) begin
        clamped = NarrowOutMin;
      end
    end
    return clamped;
  endfunction

  function automatic logic clamp_hit(input logic signed [WideRoundW-1:0] value, input logic wide);
    return wide ? (value > WideMax || value < WideMin) : (value > NarrowMax || value < NarrowMin);
  endfunction

  // Apply the output gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_token_a_q <= '0;
      gain_token_b_q <= '0;
      gain_token_c_q <= '0;
    end else begin
      gain_token_a_q.kind <= result_kind;
      gain_token_a_q.beam <= result_beam;
      gain_token_a_q.sample_first <= result_first;
      gain_token_a_q.sample_last <= result_last;
      gain_token_a_q.wide <= result_wide;
      gain_token_b_q <= gain_token_a_q;
      gain_token_c_q <= gain_token_b_q;
    end
  end

  always_ff @(posedge clk) begin
    gain_hi_i_q <= GainProductW'($signed(
        result_i_q[DataW-1:GainLoW]
    ) * $signed(
        {1'b0, result_gain}
    ));
    gain_hi_q_q <= GainProductW'($signed(
        result_q_q[DataW-1:GainLoW]
    ) * $signed(
        {1'b0, result_gain}
    ));
    gain_lo_i_q <= result_i_q[GainLoW-1:0] * result_gain;
    gain_lo_q_q <= result_q_q[GainLoW-1:0] * result_gain;

    // The sum of the products, and beside it the low bits of the wide value
    gain_sum_i_q <= gain_hi_i_q + GainProductW'(gain_lo_i_q >> GainLoW);
    gain_sum_q_q <= gain_hi_q_q + GainProductW'(gain_lo_q_q >> GainLoW);
    gain_exact_i_q <= gain_lo_i_q[GainLoW-1:0] == '0;
    gain_exact_q_q <= gain_lo_q_q[GainLoW-1:0] == '0;
    {gain_wide_carry_i_q, gain_wide_low_i_q} <= round_wide_low(gain_lo_i_q, gain_hi_i_q < 0);
    {gain_wide_carry_q_q, gain_wide_low_q_q} <= round_wide_low(gain_lo_q_q, gain_hi_q_q < 0);

    // Round in the token's format: output LSB, or 2^-16 output LSB in the wide format
    if (gain_token_b_q.wide) begin
      gain_round_i_q <= {gain_sum_i_q + GainProductW'(gain_wide_carry_i_q), gain_wide_low_i_q};
      gain_round_q_q <= {gain_sum_q_q + GainProductW'(gain_wide_carry_q_q), gain_wide_low_q_q};
    end else begin
      gain_round_i_q <= WideRoundW'(round_gain(gain_sum_i_q, gain_exact_i_q));
      gain_round_q_q <= WideRoundW'(round_gain(gain_sum_q_q, gain_exact_q_q));
    end
  end

  // Saturate to the clamp of the format. The 16-bit value leaves sign-extended.
  always_comb begin
    sat_hit_i = clamp_hit(gain_round_i_q, gain_token_c_q.wide);
    sat_hit_q = clamp_hit(gain_round_q_q, gain_token_c_q.wide);
    sat_i = clamp_out(gain_round_i_q, gain_token_c_q.wide);
    sat_q = clamp_out(gain_round_q_q, gain_token_c_q.wide);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_out_sample_q <= '0;
      post_all_saturated_q <= 1'b0;
    end else begin
      post_out_sample_q.kind <= gain_token_c_q.kind;
      post_out_sample_q.beam <= gain_token_c_q.beam;
      post_out_sample_q.sample_first <= gain_token_c_q.sample_first;
      post_out_sample_q.sample_last <= gain_token_c_q.sample_last;
      post_out_sample_q.wide <= gain_token_c_q.wide;
      post_out_sample_q.i <= (gain_token_c_q.kind == OutSample) ? sat_i : '0;
      post_out_sample_q.q <= (gain_token_c_q.kind == OutSample) ? sat_q : '0;
      post_all_saturated_q <= (gain_token_c_q.kind == OutSample) && (sat_hit_i || sat_hit_q);
    end
  end
endmodule
